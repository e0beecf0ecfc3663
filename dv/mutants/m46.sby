# A kill or stop of a warp holds while its selection moves on, so a selection halted at Compare
# is still halted at Commit. There both copies drop it and restore its group, and the outputs
# that the mutant loads at Compare are withdrawn.

[options]
mode prove

[engines]
abc scorr; pdr

[script]
read_slang gold/orw_pkg.sv gold/orw_simt_pkg.sv gold/orw_pick_lowest.sv gold/orw_pick_rotate.sv gold/orw_simt_arb.sv gold/orw_simt_pred.sv gold/orw_simt_brx.sv gold/orw_simt_slot.sv gold/orw_simt_exec.sv gold/orw_simt_pcs.sv gold/orw_simt_select.sv gold/orw_simt_state.sv gold/orw_simt.sv --top orw_simt -G Warps=3 -G Lanes=2 -G Barriers=2
rename orw_simt gold
read_slang gate/orw_pkg.sv gate/orw_simt_pkg.sv gate/orw_pick_lowest.sv gate/orw_pick_rotate.sv gate/orw_simt_arb.sv gate/orw_simt_pred.sv gate/orw_simt_brx.sv gate/orw_simt_slot.sv gate/orw_simt_exec.sv gate/orw_simt_pcs.sv gate/orw_simt_select.sv gate/orw_simt_state.sv gate/orw_simt.sv --top orw_simt -G Warps=3 -G Lanes=2 -G Barriers=2
rename orw_simt gate
proc
# an undefined value is zero in both copies, not two free values
setundef -zero
miter -equiv -flatten -make_outputs gold gate miter
expose miter/w:gold.u_select.select_valid_q miter/w:gold.u_select.select_warp_q miter/w:gold.u_select.compare_valid_q miter/w:gold.u_select.compare_warp_q miter/w:gold.u_select.commit_valid_q miter/w:gold.commit_warp miter/w:gold.u_select.select_dropped_q miter/w:gold.u_select.compare_dropped_q miter/w:gold.u_select.commit_grant_q miter/w:gold.u_select.commit_dropped_q miter/w:gold.redirect_valid_q miter/w:gold.exit_valid_q miter/w:gold.switch_valid_q miter/w:gold.yield_valid_q miter/w:gold.complete_fault_q miter/w:gold.complete_cause_q miter/w:gate.u_select.commit_dropped_q miter/w:gate.redirect_valid_q miter/w:gate.exit_valid_q miter/w:gate.switch_valid_q miter/w:gate.yield_valid_q miter/w:gate.complete_fault_q miter/w:gate.complete_cause_q
hierarchy -top miter
async2sync
# both copies start from their own reset values, and storage without a reset from zero
sim -clock in_clk -resetn in_rst_n -rstlen 1 -n 1 -zinit -w miter
setundef -zero -init
# the inputs of both copies are left free
read_slang gold/orw_pkg.sv orw_simt_drop_check.sv --top orw_simt_drop_check -G Warps=3 -Wno-unconnected-input-port
hierarchy -top orw_simt_drop_check
flatten
setundef -undriven -anyseq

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
orw_simt_drop_check.sv gold/dv/mutants/orw_simt_drop_check.sv
