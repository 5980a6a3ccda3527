[gold]
read_verilog -sv -I gold/include gold/rrc/npl_rrc_frame.v gold/rrc/npl_rrc_seq.v
prep -top npl_rrc_seq
flatten
memory_map

[gate]
read_verilog -sv -I gate/include gate/rrc/npl_rrc_frame.v gate/rrc/npl_rrc_seq.v
prep -top npl_rrc_seq
flatten
memory_map

[match *]
gold-nomatch u_frame.res_phr_ok
gate-nomatch u_frame.res_phr_ok
gold-nomatch state
gate-nomatch state

[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
engine abc pdr
