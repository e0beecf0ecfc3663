# bounded: the bmc task checks every property in the first 8 cycles after reset, and the cover
# task reaches every cover within the same 8 cycles
[tasks]
bmc
cover

[options]
bmc: mode bmc
cover: mode cover
depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL orw_pkg.sv orw_rfcwb_pkg.sv orw_skid.sv orw_rfc.sv orw_wb.sv orw_wb_decide.sv orw_wb_half.sv orw_wb_queue.sv orw_wb_stage2.sv orw_rfc_props.sv orw_rfcwb_props.sv orw_rfc_formal.sv --top orw_rfc_formal
prep -top orw_rfc_formal

[files]
rtl/orw_pkg.sv
rtl/orw_rfcwb_pkg.sv
rtl/orw_skid.sv
rtl/orw_rfc.sv
rtl/orw_wb.sv
rtl/orw_wb_decide.sv
rtl/orw_wb_half.sv
rtl/orw_wb_queue.sv
rtl/orw_wb_stage2.sv
rtl/chk/orw_rfc_props.sv
rtl/chk/orw_rfcwb_props.sv
formal/orw_rfc_formal.sv
