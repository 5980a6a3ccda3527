TOPLEVEL = npl_ppm_target_tb
DUT = npl_top
SOURCES = dv/tests/ppm_target/npl_ppm_target_tb.sv
COCOTB_TEST_MODULES = test_rxreset
PYTHONPATH_EXTRA = dv/tests/top_rxfront
