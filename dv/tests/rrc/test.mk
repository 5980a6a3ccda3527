TOPLEVEL = npl_rrc
COCOTB_TEST_MODULES = test_rrc,test_sched,test_outcomes,test_exchange_stops,test_mutant_kills
