TOPLEVEL = npl_rx_backend_tb
SOURCES = dv/tests/rx_backend/npl_rx_backend_tb.v
COCOTB_TEST_MODULES = test_rx_backend
