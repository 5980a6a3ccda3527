`verilator_config

// A checker takes whole ports of the unit it is bound to and reads only the fields
// that its properties need.
lint_off -rule UNUSEDSIGNAL -file "*dv/checkers/*"
lint_off -rule UNUSEDPARAM -file "*dv/checkers/*"

// the FIFO checker of the host interface sits in the file of the interface's checker
lint_off -rule DECLFILENAME -file "*dv/checkers/npl_hif_chk.sv" -match "*'npl_hif_fifo_chk'*"

// the ranging invariants and the counter history are bound as modules of their own in
// the files of the checkers whose units they watch
lint_off -rule DECLFILENAME -file "*dv/checkers/npl_key_chk.sv" -match "*'npl_key_ctr_chk'*"
lint_off -rule DECLFILENAME -file "*dv/checkers/npl_rrc_chk.sv" -match "*'npl_rrc_rng_chk'*"
lint_off -rule DECLFILENAME -file "*dv/checkers/npl_top_chk.sv" -match "*'npl_top_rng_chk'*"

// the soft-bit check looks back over the demodulator latency, which costs only
// simulation time
lint_off -rule TICKCOUNT -file "*dv/checkers/npl_pay_chk.sv"

// tags, counts and indices compared with integer loop indices and constants, widened
// as meant
lint_off -rule WIDTHEXPAND -file "*dv/checkers/npl_key_chk.sv" -match "*'t'*"
lint_off -rule WIDTHEXPAND -file "*dv/checkers/npl_key_chk.sv" -match "*_tag' generates 3 bits*"
lint_off -rule WIDTHEXPAND -file "*dv/checkers/npl_acq_chk.sv" -match "*'since_edge'*"
lint_off -rule WIDTHEXPAND -file "*dv/checkers/npl_acq_chk.sv" -match "*'sts_symbols'*"
lint_off -rule WIDTHEXPAND -file "*dv/checkers/npl_rrc_tof_chk.sv" -match "*'age'*"
lint_off -rule WIDTHEXPAND -file "*dv/checkers/npl_rrc_pick_chk.sv" -match "*'pick_index'*"

// Checkers sample the reset in their properties, which the linter reports as a
// synchronous use of the asynchronous reset. The pass without checkers keeps this rule.
lint_off -rule SYNCASYNCNET

// in the small build the per-session arrays have one entry, still indexed by the 3-bit
// tag or session index
lint_off -rule WIDTHTRUNC -file "*dv/checkers/npl_key_chk.sv" -match "*requires 1 bit index, not 3 bits*"
lint_off -rule WIDTHTRUNC -file "*dv/checkers/npl_rrc_pick_chk.sv" -match "*requires 1 bit index, not 3 bits*"
