TOPLEVEL = npl_ram_sp
COCOTB_TEST_MODULES = test_ram_sp
SOURCES = +define+NPL_SYNTH_MACROS +define+NPL_SRAM_MODEL dv/models/npl_sram_model.v
PARAMS = DEPTH=512 WIDTH=96 MASK_W=3 REQ_W=1
PYTHONPATH_EXTRA = dv/tests/ram_sp
