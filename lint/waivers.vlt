`verilator_config

// the request vector of the RAM wrapper is read only by its bound checker
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/npl_ram_sp.v" -match "*'req'*"

// The shared include files declare more constants than any one module uses. Their
// names all start with NPL_, so they are matched by name, because a waiver by file does
// not reach the copies that the linter makes of modules with parameters.
lint_off -rule UNUSEDPARAM -file "*" -match "*Parameter is not used: 'NPL_*"

// the host interface ignores the two byte-address bits of every word access
lint_off -rule UNUSEDSIGNAL -file "*rtl/hif/npl_hif.v" -match "*'paddr'[1:0]*"

// front end: low bits dropped by the block averages, rounding and the tone table address
lint_off -rule UNUSEDSIGNAL -file "*rtl/fe/npl_fe.v" -match "*'dc_?_sum'[3:0]*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/fe/npl_fe_dc.v" -match "*'block_mean'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/fe/npl_fe_dc.v" -match "*'level_next'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/fe/npl_fe_agc.v" -match "*'square_?'[15]*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/fe/npl_fe_notch.v" -match "*'lane_phase'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/fe/npl_fe_notch.v" -match "*'step_?'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/fe/npl_fe_notch.v" -match "*'turn_norm'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/fe/npl_fe_notch_lane.v" -match "*'tone_?_s3'*"

// tracker: sign-only high bits of the arctangent shifts, phase bits below the table
// address, and frame fields the tracker does not need; CIR_TAPS is kept so that every
// receive unit takes the same parameter list
lint_off -rule UNUSEDSIGNAL -file "*rtl/trk/npl_trk_atan.v" -match "*'xt'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/trk/npl_trk_atan.v" -match "*'yt'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/trk/npl_trk_atan.v" -match "*'next_x'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/trk/npl_trk_nco.v" -match "*'phase_sum'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/trk/npl_trk.v" -match "*'cfg_frm'*"
lint_off -rule UNUSEDPARAM -file "*rtl/trk/npl_trk.v" -match "*'CIR_TAPS'*"

// acquisition: fields of the shared blocks it does not use, low bits dropped by the
// energy and threshold scaling, lane and row bits that a block address does not need,
// and delay-line entries that no tap of a lane reads (synthesis removes them)
lint_off -rule UNUSEDSIGNAL -file "*rtl/acq/npl_acq.v" -match "*'cfg'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/acq/npl_acq.v" -match "*'best_energy'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/acq/npl_acq_ctl.v" -match "*'cfg_frm'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/acq/npl_acq_win.v" -match "*'edge_lane_now'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/acq/npl_acq_win.v" -match "*'shut'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/acq/npl_acq_win.v" -match "*'start_wrap'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/acq/npl_acq_hist.v" -match "*'edge_lane_now'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/acq/npl_acq_derot.v" -match "*'tap'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/acq/npl_acq_derot.v" -match "*'turned_*_r2'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/acq/npl_acq_hist.v" -match "*'tap_b'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/acq/npl_acq_hist.v" -match "*'block'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/acq/npl_acq_eval.v" -match "*'tap'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/acq/npl_acq_eval.v" -match "*'en_sum'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/acq/npl_acq_mf_lane.v" -match "*'line_?'*"

// tracker solution: the products are read in the slices that each step needs, the reference
// average drops its half bit, and a moved angle keeps the turn bits of its slope times distance
lint_off -rule UNUSEDSIGNAL -file "*rtl/trk/npl_trk_solve.v" -match "*'product'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/trk/npl_trk_solve.v" -match "*'moved'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/trk/npl_trk_fit.v" -match "*'reference_sum'[0]*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/trk/npl_trk_fit.v" -match "*'whole?'*"
