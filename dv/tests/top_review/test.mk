TOPLEVEL = npl_top_tb
DUT = npl_top
SOURCES = dv/tests/top/npl_top_tb.sv
COCOTB_TEST_MODULES = test_review_keys,test_review_timing,test_review_host,test_review_reset,test_review_sts,test_reset_traffic,test_tx_status,test_review_attacks,test_review_lock,test_review_formats,test_review_masks
