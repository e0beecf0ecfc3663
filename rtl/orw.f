rtl/orw_pkg.sv
rtl/orw_collect_pkg.sv
rtl/orw_front_pkg.sv
rtl/orw_rfcwb_pkg.sv
rtl/orw_sched_pkg.sv
rtl/orw_simt_pkg.sv
rtl/ram/orw_ram_sp.sv
rtl/orw_collect.sv
rtl/orw_collect_bank_arb.sv
rtl/orw_collect_dispatch.sv
rtl/orw_collect_issue.sv
rtl/orw_collect_lsu_order.sv
rtl/orw_collect_release.sv
rtl/orw_collect_unit.sv
rtl/orw_decode.sv
rtl/orw_decode_word.sv
rtl/orw_fetch.sv
rtl/orw_fetch_miss.sv
rtl/orw_pick_lowest.sv
rtl/orw_pick_rotate.sv
rtl/orw_port_arb.sv
rtl/orw_port_arb_port.sv
rtl/orw_rf.sv
rtl/orw_rfc.sv
rtl/orw_sched.sv
rtl/orw_sched_issue.sv
rtl/orw_sched_pick.sv
rtl/orw_sched_slot.sv
rtl/orw_scoreboard.sv
rtl/orw_scoreboard_hazard.sv
rtl/orw_scoreboard_ready.sv
rtl/orw_scoreboard_retire.sv
rtl/orw_simt.sv
rtl/orw_simt_arb.sv
rtl/orw_simt_brx.sv
rtl/orw_simt_exec.sv
rtl/orw_simt_pcs.sv
rtl/orw_simt_pred.sv
rtl/orw_simt_select.sv
rtl/orw_simt_slot.sv
rtl/orw_simt_state.sv
rtl/orw_skid.sv
rtl/orw_trap.sv
rtl/orw_warpctl.sv
rtl/orw_wb.sv
rtl/orw_wb_decide.sv
rtl/orw_wb_half.sv
rtl/orw_wb_queue.sv
rtl/orw_wb_stage2.sv
rtl/orw_partition.sv
rtl/orw_top.sv
