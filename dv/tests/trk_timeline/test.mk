TOPLEVEL = npl_ppm_target_tb
DUT = npl_top
SOURCES = dv/tests/ppm_target/npl_ppm_target_tb.sv
PARAMS = DEPTH=65536
PYTHONPATH_EXTRA = dv/tests/top_rxfront dv/tests/top_rxclean
COCOTB_TEST_MODULES = test_timeline
