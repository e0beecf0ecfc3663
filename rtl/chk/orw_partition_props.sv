// ownership of warp 0's rows, from its launch to the fall of its kill after the exit record
module orw_partition_props
  import orw_pkg::*;
#(
    parameter bit PartitionId = 1'b0
) (
    input logic         clk,
    input logic         rst_n,
    input logic         launch_valid,
    input global_warp_t launch_warp,
    input logic         warp_kill
);

  localparam global_warp_t FirstWarp = global_warp_t'(int'(PartitionId) * WarpsPerPartition);

  logic launch_hit;
  logic kill_q;
  logic owned_q;

  assign launch_hit = launch_valid && launch_warp == FirstWarp;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kill_q  <= 1'b0;
      owned_q <= 1'b0;
    end else begin
      kill_q <= warp_kill;
      if (launch_hit) begin
        owned_q <= 1'b1;
      end else if (kill_q && !warp_kill) begin
        owned_q <= 1'b0;
      end
    end
  end

endmodule

bind orw_partition orw_partition_props #(
    .PartitionId(PartitionId)
) u_orw_partition_props (
    .clk         (clk),
    .rst_n       (rst_n),
    .launch_valid(launch_valid),
    .launch_warp (launch.warp),
    .warp_kill   (warp_kill[0])
);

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
    // a followed row is warp 0's only while it owns its rows and holds that register
    .track_owned({
      u_orw_partition_props.owned_q && u_wb.warp_info[0].reg_count > 9'd80,
      u_orw_partition_props.owned_q && u_wb.warp_info[0].reg_count > 9'd3,
      u_orw_partition_props.owned_q && u_wb.warp_info[0].reg_count > 9'd1
    }),
    .wb_head_valid_s1(u_wb.head_valid_s1),
    .wb_control_s1(u_wb.control_s1),
    .wb_go_s1(u_wb.go_s1),
    .wb_action_s1(u_wb.action_s1),
    .wb_head_s1(u_wb.head_s1),
    .wb_mask_s1(u_wb.mask_s1),
    .wb_data_s1(u_wb.data_s1),
    .wb_match_s1(u_wb.match_s1),
    .wb_fits_s1(u_wb.fits_s1),
    .wb_install_match_s1(u_wb.install_match_s1),
    .wb_warp_match_s1(u_wb.warp_match_s1),
    .wb_dst_s2(u_wb.dst_s2),
    .rfc_wb_entry(u_rfc.rfc_wb_entry),
    .wb_rfc_installed_s2(u_wb.wb_rfc_installed_s2),
    .rfc_flush_end(u_rfc.flush_end),
    .rfc_slot_flushing(u_rfc.rfc_sched_slot_flushing),
    .sb_squash(u_wb.sb_squash),
    .wb_queue_valid(u_wb.u_queue.queue_out_valid),
    .wb_queue_ready(u_wb.u_queue.queue_in_ready),
    .wb_queue_pop(u_wb.u_queue.queue_pop),
    .wb_flush_take_s1(u_wb.u_decide.flush_take_s1),
    .wb_evict_request_s1(u_wb.u_decide.evict_request_s1),
    .wb_bank_request_s1(u_wb.u_decide.bank_request_s1),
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
