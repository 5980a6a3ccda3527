TOPLEVEL = npl_top_tb
DUT = npl_top
BUILD = wide
SOURCES = dv/tests/top/npl_top_tb.sv
COCOTB_TEST_MODULES = test_review_wide
