# The warp number of the Read stage is the encoded one-hot grant of the pick arbiter, or zero
# after reset, so it never passes the last warp and the default value past it is never read.

[options]
mode prove

[engines]
abc scorr; pdr

[script]
read_slang gold/orw_pkg.sv gold/orw_simt_pkg.sv gold/orw_pick_lowest.sv gold/orw_pick_rotate.sv gold/orw_simt_arb.sv gold/orw_simt_pred.sv gold/orw_simt_brx.sv gold/orw_simt_slot.sv gold/orw_simt_exec.sv gold/orw_simt_pcs.sv gold/orw_simt_select.sv gold/orw_simt_state.sv gold/orw_simt.sv --top orw_simt -G Warps=6 -G Lanes=4 -G Barriers=2
rename orw_simt gold
read_slang gate/orw_pkg.sv gate/orw_simt_pkg.sv gate/orw_pick_lowest.sv gate/orw_pick_rotate.sv gate/orw_simt_arb.sv gate/orw_simt_pred.sv gate/orw_simt_brx.sv gate/orw_simt_slot.sv gate/orw_simt_exec.sv gate/orw_simt_pcs.sv gate/orw_simt_select.sv gate/orw_simt_state.sv gate/orw_simt.sv --top orw_simt -G Warps=6 -G Lanes=4 -G Barriers=2
rename orw_simt gate
proc
# an undefined value is zero in both copies, not two free values
setundef -zero
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter
async2sync
# both copies start from their own reset values, and storage without a reset from zero
sim -clock in_clk -resetn in_rst_n -rstlen 1 -n 1 -zinit -w miter
setundef -zero -init

[files]
gold/orw_pkg.sv gold/rtl/orw_pkg.sv
gold/orw_simt_pkg.sv gold/rtl/orw_simt_pkg.sv
gold/orw_pick_lowest.sv gold/rtl/orw_pick_lowest.sv
gold/orw_pick_rotate.sv gold/rtl/orw_pick_rotate.sv
gold/orw_simt_arb.sv gold/rtl/orw_simt_arb.sv
gold/orw_simt_pred.sv gold/rtl/orw_simt_pred.sv
gold/orw_simt_brx.sv gold/rtl/orw_simt_brx.sv
gold/orw_simt_slot.sv gold/rtl/orw_simt_slot.sv
gold/orw_simt_exec.sv gold/rtl/orw_simt_exec.sv
gold/orw_simt_pcs.sv gold/rtl/orw_simt_pcs.sv
gold/orw_simt_select.sv gold/rtl/orw_simt_select.sv
gold/orw_simt_state.sv gold/rtl/orw_simt_state.sv
gold/orw_simt.sv gold/rtl/orw_simt.sv
gate/orw_pkg.sv gate/rtl/orw_pkg.sv
gate/orw_simt_pkg.sv gate/rtl/orw_simt_pkg.sv
gate/orw_pick_lowest.sv gate/rtl/orw_pick_lowest.sv
gate/orw_pick_rotate.sv gate/rtl/orw_pick_rotate.sv
gate/orw_simt_arb.sv gate/rtl/orw_simt_arb.sv
gate/orw_simt_pred.sv gate/rtl/orw_simt_pred.sv
gate/orw_simt_brx.sv gate/rtl/orw_simt_brx.sv
gate/orw_simt_slot.sv gate/rtl/orw_simt_slot.sv
gate/orw_simt_exec.sv gate/rtl/orw_simt_exec.sv
gate/orw_simt_pcs.sv gate/rtl/orw_simt_pcs.sv
gate/orw_simt_select.sv gate/rtl/orw_simt_select.sv
gate/orw_simt_state.sv gate/rtl/orw_simt_state.sv
gate/orw_simt.sv gate/rtl/orw_simt.sv
