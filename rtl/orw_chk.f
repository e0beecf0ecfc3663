rtl/chk/orw_ram_sp_chk.sv
rtl/chk/orw_fetch_chk.sv
rtl/chk/orw_decode_chk.sv
rtl/chk/orw_scoreboard_chk.sv
rtl/chk/orw_scoreboard_retire_chk.sv
rtl/chk/orw_complete_chk.sv
rtl/chk/orw_sched_chk.sv
rtl/chk/orw_sched_slot_chk.sv
rtl/chk/orw_simt_chk.sv
rtl/chk/orw_collect_chk.sv
rtl/chk/orw_collect_issue_chk.sv
rtl/chk/orw_collect_release_chk.sv
rtl/chk/orw_rf_chk.sv
rtl/chk/orw_rfc_chk.sv
rtl/chk/orw_wb_chk.sv
rtl/chk/orw_wb_decide_chk.sv
rtl/chk/orw_skid_chk.sv
rtl/chk/orw_operand_chk.sv
rtl/chk/orw_port_arb_chk.sv
rtl/chk/orw_lsu_order_chk.sv
rtl/chk/orw_warpctl_chk.sv
rtl/chk/orw_trap_chk.sv
rtl/chk/orw_partition_chk.sv
rtl/chk/orw_port_arb_props.sv
rtl/chk/orw_port_arb_sfu_props.sv
rtl/chk/orw_simt_props.sv
rtl/chk/orw_rfc_props.sv
rtl/chk/orw_rfcwb_props.sv
rtl/chk/orw_partition_props.sv
rtl/chk/orw_binds.sv
