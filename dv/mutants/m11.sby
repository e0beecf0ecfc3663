# The quantum count is read only while no slot is free, which never holds in the first cycle
# after reset, and that cycle clears the count.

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
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter
async2sync
# both copies start from their own reset values
sim -clock in_clk -resetn in_rst_n -rstlen 1 -n 1 -w miter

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
