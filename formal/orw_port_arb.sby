# bounded: every property holds for the first 20 cycles after reset
[tasks]
full
half

[options]
mode bmc
depth 20

[engines]
smtbmc bitwuzla

[script]
full: read_slang -D FORMAL -G HalfRate=0 orw_pkg.sv orw_port_arb_port.sv orw_port_arb.sv orw_port_arb_props.sv orw_port_arb_formal.sv --top orw_port_arb_formal
half: read_slang -D FORMAL -G HalfRate=1 orw_pkg.sv orw_port_arb_port.sv orw_port_arb.sv orw_port_arb_props.sv orw_port_arb_formal.sv --top orw_port_arb_formal
prep -top orw_port_arb_formal

[files]
rtl/orw_pkg.sv
rtl/orw_port_arb_port.sv
rtl/orw_port_arb.sv
rtl/chk/orw_port_arb_props.sv
formal/orw_port_arb_formal.sv
