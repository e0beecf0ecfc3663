# bounded: every property holds for the first 8 cycles after reset
[tasks]
bmc

[options]
mode bmc
depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL orw_pkg.sv orw_rfcwb_pkg.sv orw_rfc.sv orw_rfc_props.sv orw_rfc_formal.sv --top orw_rfc_formal
prep -top orw_rfc_formal

[files]
rtl/orw_pkg.sv
rtl/orw_rfcwb_pkg.sv
rtl/orw_rfc.sv
rtl/chk/orw_rfc_props.sv
formal/orw_rfc_formal.sv
