TOPLEVEL = npl_tx_tb
DUT = npl_tx_tb
SOURCES = dv/tests/tx/npl_tx_tb.v
COCOTB_TEST_MODULES = test_tx
