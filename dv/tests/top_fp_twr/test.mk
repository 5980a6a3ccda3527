TOPLEVEL = npl_top_tb
DUT = npl_top
SOURCES = dv/tests/top/npl_top_tb.sv
COCOTB_TEST_MODULES = test_top_fp_twr
PYTHONPATH_EXTRA = dv/tests/top_ranging
