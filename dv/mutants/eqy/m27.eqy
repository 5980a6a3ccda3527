[gold]
read_verilog -sv -I gold/include gold/trk/npl_trk_est.v
read_verilog -sv -lib -I gold/include gold/trk/npl_trk_branch.v gold/trk/npl_trk_zkin.v gold/trk/npl_trk_fine.v gold/trk/npl_trk_accum.v gold/trk/npl_trk_timing.v gold/trk/npl_trk_fit.v gold/trk/npl_trk_solve.v gold/trk/npl_trk_atan.v gold/trk/npl_trk_recip.v
prep -top npl_trk_est
memory_map

[gate]
read_verilog -sv -I gate/include gate/trk/npl_trk_est.v
read_verilog -sv -lib -I gate/include gate/trk/npl_trk_branch.v gate/trk/npl_trk_zkin.v gate/trk/npl_trk_fine.v gate/trk/npl_trk_accum.v gate/trk/npl_trk_timing.v gate/trk/npl_trk_fit.v gate/trk/npl_trk_solve.v gate/trk/npl_trk_atan.v gate/trk/npl_trk_recip.v
prep -top npl_trk_est
memory_map

[strategy sat]
use sat
depth 1
