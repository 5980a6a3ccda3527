TOPLEVEL = npl_rrc
COCOTB_TEST_MODULES = test_rrc,test_sched,test_outcomes,test_exchange_stops,test_session_index,test_lock_cases
BUILD = small
PYTHONPATH_EXTRA = dv/tests/rrc
