# An entry of the slot age matrix is read only when both of its slots run a warp, and binding
# a warp to a slot writes that slot's row and column.

# full rate in partition 0, half rate in partition 1
[tasks]
full
half

[options]
mode prove

[engines]
abc scorr; pdr

[script]
full: read_slang gold/orw_pkg.sv gold/orw_rfcwb_pkg.sv gold/orw_sched_pkg.sv gold/orw_pick_lowest.sv gold/orw_pick_rotate.sv gold/orw_sched_pick.sv gold/orw_sched_issue.sv gold/orw_sched_slot.sv gold/orw_sched.sv --top orw_sched
half: read_slang gold/orw_pkg.sv gold/orw_rfcwb_pkg.sv gold/orw_sched_pkg.sv gold/orw_pick_lowest.sv gold/orw_pick_rotate.sv gold/orw_sched_pick.sv gold/orw_sched_issue.sv gold/orw_sched_slot.sv gold/orw_sched.sv --top orw_sched -G HalfRate=1 -G PartitionId=1
rename orw_sched gold
full: read_slang gate/orw_pkg.sv gate/orw_rfcwb_pkg.sv gate/orw_sched_pkg.sv gate/orw_pick_lowest.sv gate/orw_pick_rotate.sv gate/orw_sched_pick.sv gate/orw_sched_issue.sv gate/orw_sched_slot.sv gate/orw_sched.sv --top orw_sched
half: read_slang gate/orw_pkg.sv gate/orw_rfcwb_pkg.sv gate/orw_sched_pkg.sv gate/orw_pick_lowest.sv gate/orw_pick_rotate.sv gate/orw_sched_pick.sv gate/orw_sched_issue.sv gate/orw_sched_slot.sv gate/orw_sched.sv --top orw_sched -G HalfRate=1 -G PartitionId=1
rename orw_sched gate
proc
# an undefined value is zero in both copies, not two free values
setundef -zero
miter -equiv -flatten gold gate miter
expose miter/w:gold.u_slot.slot_state_q miter/w:gold.u_slot.slot_older_q miter/w:gate.u_slot.slot_older_q
hierarchy -top miter
async2sync
# both copies start from their own reset values
sim -clock in_clk -resetn in_rst_n -rstlen 1 -n 1 -w miter
# the inputs of both copies are left free
read_slang gold/orw_pkg.sv gold/orw_sched_pkg.sv orw_sched_age_check.sv --top orw_sched_age_check -Wno-unconnected-input-port
hierarchy -top orw_sched_age_check
flatten
setundef -undriven -anyseq

[files]
gold/orw_pkg.sv gold/rtl/orw_pkg.sv
gold/orw_rfcwb_pkg.sv gold/rtl/orw_rfcwb_pkg.sv
gold/orw_sched_pkg.sv gold/rtl/orw_sched_pkg.sv
gold/orw_pick_lowest.sv gold/rtl/orw_pick_lowest.sv
gold/orw_pick_rotate.sv gold/rtl/orw_pick_rotate.sv
gold/orw_sched_pick.sv gold/rtl/orw_sched_pick.sv
gold/orw_sched_issue.sv gold/rtl/orw_sched_issue.sv
gold/orw_sched_slot.sv gold/rtl/orw_sched_slot.sv
gold/orw_sched.sv gold/rtl/orw_sched.sv
gate/orw_pkg.sv gate/rtl/orw_pkg.sv
gate/orw_rfcwb_pkg.sv gate/rtl/orw_rfcwb_pkg.sv
gate/orw_sched_pkg.sv gate/rtl/orw_sched_pkg.sv
gate/orw_pick_lowest.sv gate/rtl/orw_pick_lowest.sv
gate/orw_pick_rotate.sv gate/rtl/orw_pick_rotate.sv
gate/orw_sched_pick.sv gate/rtl/orw_sched_pick.sv
gate/orw_sched_issue.sv gate/rtl/orw_sched_issue.sv
gate/orw_sched_slot.sv gate/rtl/orw_sched_slot.sv
gate/orw_sched.sv gate/rtl/orw_sched.sv
orw_sched_age_check.sv gold/dv/mutants/orw_sched_age_check.sv
