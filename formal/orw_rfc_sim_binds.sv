// cache and write-back properties at four registers of warp 0 of the unit testbench
bind tb_rfc orw_rfcwb_props #(
    .Tracks(4)
) u_orw_rfcwb_props (
    .clk(clk),
    .rst_n(rst_n),
    .track_warp('0),
    .track_reg({8'd11, 8'd6, 8'd1, 8'd0}),
    .track_row({
      u_wb.warp_info[0].reg_base + 10'd11,
      u_wb.warp_info[0].reg_base + 10'd6,
      u_wb.warp_info[0].reg_base + 10'd1,
      u_wb.warp_info[0].reg_base + 10'd0
    }),
    .track_owned('1),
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
