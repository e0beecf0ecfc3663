# bounded: the bmc tasks check every property in the first 9 cycles after reset at full rate and
# the first 8 at half rate, and each cover task reaches every cover within the depth of its bmc.
# The narrow tasks run the full rate for 13 cycles in a narrower environment, where F2 is
# reached at step 11, and the bmc task checks every property from cycle 10 on.
[tasks]
bmc full
cover full
halfbmc half
halfcover half
narrowbmc narrow
narrowcover narrow

[options]
bmc: mode bmc
halfbmc: mode bmc
cover: mode cover
halfcover: mode cover
narrowbmc: mode bmc
narrowcover: mode cover
full: depth 9
half: depth 8
narrow: depth 13
narrowbmc: skip 9

[engines]
smtbmc bitwuzla

[script]
full: read_slang -D FORMAL -G HalfRate=0 orw_pkg.sv orw_rfcwb_pkg.sv orw_skid.sv orw_rfc.sv orw_wb.sv orw_wb_decide.sv orw_wb_half.sv orw_wb_queue.sv orw_wb_stage2.sv orw_rfc_props.sv orw_rfcwb_props.sv orw_rfc_formal.sv --top orw_rfc_formal
half: read_slang -D FORMAL -G HalfRate=1 orw_pkg.sv orw_rfcwb_pkg.sv orw_skid.sv orw_rfc.sv orw_wb.sv orw_wb_decide.sv orw_wb_half.sv orw_wb_queue.sv orw_wb_stage2.sv orw_rfc_props.sv orw_rfcwb_props.sv orw_rfc_formal.sv --top orw_rfc_formal
narrow: read_slang -D FORMAL -D RFC_NARROW -G HalfRate=0 orw_pkg.sv orw_rfcwb_pkg.sv orw_skid.sv orw_rfc.sv orw_wb.sv orw_wb_decide.sv orw_wb_half.sv orw_wb_queue.sv orw_wb_stage2.sv orw_rfc_props.sv orw_rfcwb_props.sv orw_rfc_formal.sv --top orw_rfc_formal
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
