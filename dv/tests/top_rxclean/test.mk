TOPLEVEL = npl_ppm_target_tb
DUT = npl_top
SOURCES = dv/tests/ppm_target/npl_ppm_target_tb.sv
PARAMS = DEPTH=65536
PYTHONPATH_EXTRA = dv/tests/top_rxfront
COCOTB_TEST_MODULES = test_clean,test_formats,test_config_masks,test_checkers,test_lock_error,test_long_preamble,test_long_sts,test_short_k31
