TOPLEVEL = tb_trk
DUT = npl_trk
SOURCES = dv/tests/trk/tb_trk.v
COCOTB_TEST_MODULES = test_trk,test_mutants,test_trk_steps,test_lock_time
