# unbounded: k-induction proves every property in every reachable state, with 3 steps at full
# rate and 10 at half rate, where a request can wait out an 8-cycle sfu occupancy
[tasks]
full
half

[options]
mode prove
full: depth 3
half: depth 10

[engines]
smtbmc bitwuzla

[script]
full: read_slang -D FORMAL -G HalfRate=0 orw_pkg.sv orw_port_arb_port.sv orw_port_arb.sv orw_port_arb_props.sv orw_port_arb_sfu_props.sv orw_port_arb_formal.sv --top orw_port_arb_formal
half: read_slang -D FORMAL -G HalfRate=1 orw_pkg.sv orw_port_arb_port.sv orw_port_arb.sv orw_port_arb_props.sv orw_port_arb_sfu_props.sv orw_port_arb_formal.sv --top orw_port_arb_formal
prep -top orw_port_arb_formal

[files]
rtl/orw_pkg.sv
rtl/orw_port_arb_port.sv
rtl/orw_port_arb.sv
rtl/chk/orw_port_arb_props.sv
rtl/chk/orw_port_arb_sfu_props.sv
formal/orw_port_arb_formal.sv
