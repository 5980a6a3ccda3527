KIND = plain
TOPLEVEL = npl_acq_target_tb
SOURCES = dv/tests/acq_target/npl_acq_target_tb.sv
DRIVER = test_acq_target.py
PLAIN_NAME = acquisition_target
PYTHONPATH_EXTRA = dv/tests/acq
