TOPLEVEL = npl_ppm_target_tb
DUT = npl_top
SOURCES = dv/tests/ppm_target/npl_ppm_target_tb.sv
PYTHONPATH_EXTRA = dv/tests/ppm_target
COCOTB_TEST_MODULES = test_data_fer
