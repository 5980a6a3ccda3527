[gold]
read_verilog -sv -I gold/include gold/fe/npl_fe_notch.v gold/fe/npl_fe_notch_lane.v gold/fe/npl_fe_sincos.v
prep -top npl_fe_notch
flatten
memory_map

[gate]
read_verilog -sv -I gate/include gate/fe/npl_fe_notch.v gate/fe/npl_fe_notch_lane.v gate/fe/npl_fe_sincos.v
prep -top npl_fe_notch
flatten
memory_map

# the products are written one update stage before they are summed, so the proof keeps them
# with the update pipeline that orders the two
[match *]
gold-nomatch prod_*
gate-nomatch prod_*
gold-nomatch update_pipe
gate-nomatch update_pipe

[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
engine abc pdr
