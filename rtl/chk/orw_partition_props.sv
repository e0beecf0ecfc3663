// cache and write-back properties at three busy registers of warp 0
bind orw_partition orw_rfcwb_props #(
    .Tracks(3)
) u_orw_rfcwb_props (
    .clk(clk),
    .rst_n(rst_n),
    .track_warp('0),
    .track_reg({8'd80, 8'd3, 8'd1}),
    .track_row({
      u_wb.warp_info[0].reg_base + 10'd80,
      u_wb.warp_info[0].reg_base + 10'd3,
      u_wb.warp_info[0].reg_base + 10'd1
    }),
    // a followed row is warp 0's only while it is resident and holds that register
    .track_owned({
      u_sched.resident_q[0] && u_wb.warp_info[0].reg_count > 9'd80,
      u_sched.resident_q[0] && u_wb.warp_info[0].reg_count > 9'd3,
      u_sched.resident_q[0] && u_wb.warp_info[0].reg_count > 9'd1
    }),
    .wb_go_s1(u_wb.go_s1),
    .wb_action_s1(u_wb.action_s1),
    .wb_head_s1(u_wb.head_s1),
    .wb_dst_s1(u_wb.u_decide.dst_s1),
    .wb_mask_s1(u_wb.mask_s1),
    .wb_data_s1(u_wb.data_s1),
    .collect_rfc_lookup_valid(u_rfc.collect_rfc_lookup_valid),
    .collect_rfc_lookup_slot(u_rfc.collect_rfc_lookup_slot),
    .collect_rfc_lookup_reg(u_rfc.collect_rfc_lookup_reg),
    .rfc_collect_hit_mask(u_rfc.rfc_collect_hit_mask),
    .rfc_collect_data(u_rfc.rfc_collect_data),
    .rfc_wb_slot_bound(u_rfc.rfc_wb_slot_bound),
    .rfc_wb_slot_warp(u_rfc.rfc_wb_slot_warp),
    .wb_rf_write_valid(u_wb.wb_rf_write_valid),
    .wb_bank_evict_q(u_wb.u_stage2.bank_evict_q),
    .wb_rf_write_row(u_wb.wb_rf_write_row),
    .wb_rf_write_mask(u_wb.wb_rf_write_mask),
    .wb_rf_write_data(u_wb.wb_rf_write_data)
);
