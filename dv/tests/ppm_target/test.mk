TOPLEVEL = npl_ppm_target_tb
DUT = npl_top
SOURCES = dv/tests/ppm_target/npl_ppm_target_tb.sv
COCOTB_TEST_MODULES = test_ppm_target,test_fit_full
