TOPLEVEL = npl_acq_target_tb
SOURCES = dv/tests/acq_target/npl_acq_target_tb.sv
COCOTB_TEST_MODULES = test_acq_target
