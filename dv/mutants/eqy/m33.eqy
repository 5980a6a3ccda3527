[gold]
read_verilog -sv -I gold/include gold/common/npl_div.v gold/rrc/npl_rrc_tof.v
prep -top npl_rrc_tof
flatten
memory_map

[gate]
read_verilog -sv -I gate/include gate/common/npl_div.v gate/rrc/npl_rrc_tof.v
prep -top npl_rrc_tof
flatten
memory_map

[match *]
gold-nomatch negative_q
gate-nomatch negative_q
gold-nomatch phase_q
gate-nomatch phase_q

[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
engine abc pdr
