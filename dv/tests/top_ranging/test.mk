TOPLEVEL = npl_top_tb
DUT = npl_top
SOURCES = dv/tests/top/npl_top_tb.sv
COCOTB_TEST_MODULES = $(if $(NPL_RANGING_LONG),test_ranging_long,test_ranging)
