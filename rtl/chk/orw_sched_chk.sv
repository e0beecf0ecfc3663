module orw_sched_chk
  import orw_pkg::*;
  import orw_sched_pkg::*;
  import orw_rfcwb_pkg::PredPorts;
(
    input logic                                                   clk,
    input logic                                                   rst_n,
    input logic                                                   sched_issue_valid,
    input warp_id_t                                               issue_warp,
    input logic                                                   issue_slot_valid,
    input logic       [WarpsPerPartition-1:0]                     warp_run_q,
    input logic       [WarpsPerPartition-1:0]                     pick,
    input logic                                                   select_ok,
    input lane_mask_t                                             select_mask,
    input lane_mask_t [WarpsPerPartition-1:0]                     simt_sched_active,
    input warp_id_t                                               pick_warp_q,
    input logic                                                   demote_commit,
    input logic                                                   pick_collector_q,
    input logic       [   FreeCountWidth-1:0]                     collect_sched_free_count,
    input logic       [   PendingEntries-1:0]                     pick_depend_q,
    input logic       [WarpsPerPartition-1:0][PendingEntries-1:0] sb_sched_pending,
    input logic       [WarpsPerPartition-1:0]                     sb_sched_fault,
    input logic       [WarpsPerPartition-1:0]                     sb_sched_stopped,
    input logic       [WarpsPerPartition-1:0]                     warp_flushing,
    input warp_id_t                                               demote_warp_q,
    input logic                                                   sched_decode_pop_valid,
    input logic                                                   sched_trace_issue_valid,
    input logic                                                   sched_trace_stall_valid,
    input issue_t                                                 sched_issue,
    input logic                                                   sched_collect_issue_valid,
    input issue_t                                                 sched_collect_issue,
    input issue_t                                                 sched_collect_lookup_issue,
    input issue_t                                                 sched_collect_read_issue,
    input logic                                                   sched_simt_issue_valid,
    input issue_t                                                 sched_simt_issue,
    input logic                                                   sched_rfc_issue_valid,
    input issue_t                                                 sched_rfc_issue,
    input warp_id_t                                               sched_decode_pop_warp,
    input logic       [      ActiveSlots-1:0]                     sched_slot_valid,
    input warp_id_t   [      ActiveSlots-1:0]                     sched_slot_warp,
    input logic                                                   sched_rfc_bind_valid,
    input warp_id_t                                               sched_rfc_bind_warp,
    input logic       [        PredPorts-1:0]                     wb_simt_pred_valid,
    input warp_id_t   [        PredPorts-1:0]                     wb_simt_pred_warp,
    input logic       [WarpsPerPartition-1:0]                     live,
    input logic       [WarpsPerPartition-1:0]                     sb_sched_wait_long,
    input logic       [WarpsPerPartition-1:0]                     decode_sched_head_valid,
    // verilator lint_off UNUSEDSIGNAL
    // only the opcode of the head is read
    input inst_t      [WarpsPerPartition-1:0]                     decode_sched_head
    // verilator lint_on UNUSEDSIGNAL
);

  localparam int W = WarpsPerPartition;

  // issue only from running warps, one pick at a time
  pick_onehot_a :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(pick));

  pick_running_a :
  assert property (@(posedge clk) disable iff (!rst_n) (pick & ~warp_run_q) == '0);

  issue_running_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_issue_valid |-> warp_run_q[issue_warp] && issue_slot_valid);

  issue_mask_active_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    select_ok |-> (select_mask & ~simt_sched_active[pick_warp_q]) == '0);

  // register copies of the issue record
  issue_copies_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_collect_issue_valid == sched_issue_valid && sched_simt_issue_valid == sched_issue_valid
    && sched_rfc_issue_valid == sched_issue_valid && sched_collect_issue == sched_issue
    && sched_collect_lookup_issue == sched_issue && sched_collect_read_issue == sched_issue
    && sched_simt_issue == sched_issue
    && sched_rfc_issue == sched_issue);

  // a select that needs a collector finds one
  collector_available_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    select_ok && pick_collector_q |-> collect_sched_free_count != '0);

  // a select passes only once the writes it reads have happened
  select_after_write_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    select_ok |-> (pick_depend_q & sb_sched_pending[pick_warp_q]) == '0);

  // nothing of a warp issues after its fault is seen
  select_not_faulted_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    select_ok |-> !sb_sched_fault[pick_warp_q] && !sb_sched_stopped[pick_warp_q]);

  // nothing issues into a flushing slot or from a warp being demoted
  select_not_flushing_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    select_ok |-> !warp_flushing[pick_warp_q] && !(demote_commit && demote_warp_q == pick_warp_q));

  pop_at_select_a :
  assert property (@(posedge clk) disable iff (!rst_n) sched_decode_pop_valid == select_ok);

  // one issue or stall record per cycle from the first edge after reset
  logic out_of_reset_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_of_reset_q <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;
    end
  end

  trace_one_record_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_of_reset_q |-> sched_trace_issue_valid != sched_trace_stall_valid);

  // warp numbers to decode, the rfc, and from write-back
  pop_warp_range_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_decode_pop_valid |-> 32'(sched_decode_pop_warp) < W);

  bind_warp_range_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_rfc_bind_valid |-> 32'(sched_rfc_bind_warp) < W);

  for (genvar s = 0; s < ActiveSlots; s++) begin : g_slot_range
    slot_warp_range_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      sched_slot_valid[s] |-> 32'(sched_slot_warp[s]) < W);
  end

  for (genvar p = 0; p < PredPorts; p++) begin : g_pred_range
    pred_warp_range_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      wb_simt_pred_valid[p] |-> 32'(wb_simt_pred_warp[p]) < W);
  end

  // a long wait demotes a warp although every live warp can hold a slot
  logic long_wait_alone;

  assign long_wait_alone = demote_commit && 32'(demote_warp_q) < W && live[demote_warp_q] &&
      sb_sched_wait_long[demote_warp_q] && $countones(
      live
  ) <= ActiveSlots;

  long_wait_alone_c :
  cover property (@(posedge clk) disable iff (!rst_n) long_wait_alone);

  long_wait_alone_bar_c :
  cover property (@(posedge clk) disable iff (!rst_n)
    long_wait_alone && decode_sched_head_valid[demote_warp_q] &&
    decode_sched_head[demote_warp_q].opcode == OpBar);

  back_to_back_c :
  cover property (@(posedge clk) disable iff (!rst_n)
    select_ok && sched_issue_valid && issue_warp == pick_warp_q);

  initial begin
    if (W > 32) $error("orw_sched_chk: warp count over 32");
  end

endmodule

bind orw_sched orw_sched_chk u_orw_sched_chk (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .sched_issue_valid         (sched_issue_valid),
    .issue_warp                (sched_issue.warp),
    .issue_slot_valid          (sched_issue.slot_valid),
    .warp_run_q                (warp_run_q),
    .pick                      (pick),
    .select_ok                 (select_ok),
    .select_mask               (select_mask),
    .simt_sched_active         (simt_sched_active),
    .pick_warp_q               (pick_warp_q),
    .demote_commit             (demote_commit),
    .pick_collector_q          (pick_collector_q),
    .collect_sched_free_count  (collect_sched_free_count),
    .pick_depend_q             (pick_depend_q),
    .sb_sched_pending          (sb_sched_pending),
    .sb_sched_fault            (sb_sched_fault),
    .sb_sched_stopped          (sb_sched_stopped),
    .warp_flushing             (warp_flushing),
    .demote_warp_q             (demote_warp_q),
    .sched_decode_pop_valid    (sched_decode_pop_valid),
    .sched_trace_issue_valid   (sched_trace_issue_valid),
    .sched_trace_stall_valid   (sched_trace_stall_valid),
    .sched_issue               (sched_issue),
    .sched_collect_issue_valid (sched_collect_issue_valid),
    .sched_collect_issue       (sched_collect_issue),
    .sched_collect_lookup_issue(sched_collect_lookup_issue),
    .sched_collect_read_issue  (sched_collect_read_issue),
    .sched_simt_issue_valid    (sched_simt_issue_valid),
    .sched_simt_issue          (sched_simt_issue),
    .sched_rfc_issue_valid     (sched_rfc_issue_valid),
    .sched_rfc_issue           (sched_rfc_issue),
    .sched_decode_pop_warp     (sched_decode_pop_warp),
    .sched_slot_valid          (sched_slot_valid),
    .sched_slot_warp           (sched_slot_warp),
    .sched_rfc_bind_valid      (sched_rfc_bind_valid),
    .sched_rfc_bind_warp       (sched_rfc_bind_warp),
    .wb_simt_pred_valid        (wb_simt_pred_valid),
    .wb_simt_pred_warp         (wb_simt_pred_warp),
    .live                      (live),
    .sb_sched_wait_long        (sb_sched_wait_long),
    .decode_sched_head_valid   (decode_sched_head_valid),
    .decode_sched_head         (decode_sched_head)
);
