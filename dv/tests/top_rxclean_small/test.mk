TOPLEVEL = npl_ppm_target_tb
DUT = npl_top
BUILD = small
SOURCES = dv/tests/ppm_target/npl_ppm_target_tb.sv
PYTHONPATH_EXTRA = dv/tests/top_rxfront dv/tests/top_rxclean
COCOTB_TEST_MODULES = test_rxclean_small
