# make formal copies this file to a folder two levels under the repository and runs it there
[tasks]
rec rrc_free
rec_reach rrc_free
sched_out
prove rrc
reach rrc
stop_one

[options]
rec: mode prove
rec: depth 4
rec_reach: mode cover
rec_reach: depth 24
sched_out: mode prove
prove: mode bmc
reach: mode cover
rrc: depth 20
stop_one: mode bmc
stop_one: depth 12

[engines]
rec: smtbmc yices
rec_reach: smtbmc yices
sched_out: abc pdr
prove: smtbmc bitwuzla
reach: smtbmc yices
stop_one: smtbmc yices

[script]
rrc: read_slang --top npl_rrc_formal -I include npl_div.v npl_rrc_tof.v npl_rrc_pick.v npl_rrc_aes.v npl_rrc_frame.v npl_rrc_seq.v npl_rrc_sched_time.v npl_rrc_sched_due.v npl_rrc_sched.v npl_rrc_xchg.v npl_rrc.v npl_hif_fifo.v npl_ram_sp.v npl_ram_sp_tiles.v npl_ram_sp_macro.v npl_rrc_formal.sv
rrc: prep -top npl_rrc_formal
rrc_free: read_slang -D NPL_FREE_SCHED --top npl_rrc_formal -I include npl_div.v npl_rrc_tof.v npl_rrc_pick.v npl_rrc_aes.v npl_rrc_frame.v npl_rrc_seq.v npl_rrc_sched_time.v npl_rrc_sched_due.v npl_rrc_sched.v npl_rrc_xchg.v npl_rrc.v npl_hif_fifo.v npl_ram_sp.v npl_ram_sp_tiles.v npl_ram_sp_macro.v npl_rrc_formal.sv
rrc_free: cutpoint w:u_rrc.u_sched.op_* w:u_rrc.u_sched.plan_* w:u_rrc.u_sched.draw_* w:u_rrc.u_sched.overrun
rrc_free: prep -top npl_rrc_formal
sched_out: read_slang -D NPL_SCHED_OUT --top npl_rrc_sched_formal -I include npl_rrc_pick.v npl_rrc_sched_time.v npl_rrc_sched_due.v npl_rrc_sched.v npl_rrc_sched_formal.sv
sched_out: prep -top npl_rrc_sched_formal
sched_out: chformal -assume -remove
sched_out: chformal -cover -remove
sched_out: chformal -assert -remove n:*ctl_* n:*cpy_* n:*grd_* n:*pln_* n:*txp_* n:*txz_* n:*prp_*
sched_out: async2sync
sched_out: flatten
sched_out: opt -fast
sched_out: techmap t:$shiftx
sched_out: opt -fast
sched_out: setundef -anyseq
stop_one: read_slang -D NPL_STOP_ONE --top npl_rrc_sched_formal -I include npl_rrc_pick.v npl_rrc_sched_time.v npl_rrc_sched_due.v npl_rrc_sched.v npl_rrc_sched_formal.sv
stop_one: prep -top npl_rrc_sched_formal
stop_one: chformal -assert -remove n:*ctl_* n:*cpy_* n:*grd_* n:*pln_* n:*txp_* n:*txz_* n:*prp_*

[files]
../../rtl/rrc/npl_rrc_tof.v
../../rtl/rrc/npl_rrc_pick.v
../../rtl/rrc/npl_rrc_aes.v
../../rtl/rrc/npl_rrc_frame.v
../../rtl/rrc/npl_rrc_seq.v
../../rtl/rrc/npl_rrc_sched_time.v
../../rtl/rrc/npl_rrc_sched_due.v
../../rtl/rrc/npl_rrc_sched.v
../../rtl/rrc/npl_rrc_xchg.v
../../rtl/rrc/npl_rrc.v
../../rtl/hif/npl_hif_fifo.v
../../rtl/common/npl_ram_sp.v
../../rtl/common/npl_ram_sp_tiles.v
../../rtl/common/npl_ram_sp_macro.v
../../rtl/common/npl_div.v
include/ ../../rtl/include/
../../formal/npl_rrc_formal.sv
../../formal/npl_rrc_sched_formal.sv
