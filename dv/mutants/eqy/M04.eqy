# M04 widens the prefix loop by one stage, which ORs in a shift by the full width

[gold]
read_verilog -sv gold.sv
prep -top asu_priority_pick

[gate]
read_verilog -sv gate.sv
prep -top asu_priority_pick

[strategy sat]
use sat
depth 1
