[gold]
read_verilog -sv -I gold/include gold/tx/npl_tx_gen.v gold/tx/npl_tx_out.v gold/tx/npl_tx.v
prep -top npl_tx
flatten
memory_map

[gate]
read_verilog -sv -I gate/include gate/tx/npl_tx_gen.v gate/tx/npl_tx_out.v gate/tx/npl_tx.v
prep -top npl_tx
flatten
memory_map

# the antenna delay is loaded on every accepted arm, so the proof keeps it with the state that
# leads from idle to the timestamp
[match *]
gold-nomatch ant_delay_q
gate-nomatch ant_delay_q
gold-nomatch state_q
gate-nomatch state_q

[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
engine abc pdr
