module orw_scoreboard_chk
  import orw_pkg::*;
  import orw_sched_pkg::*;
(
    input logic                                                  clk,
    input logic                                                  rst_n,
    input logic                                                  sched_issue_valid,
    input warp_id_t                                              issue_warp,
    input entry_id_t                                             issue_entry,
    // verilator lint_off UNUSEDSIGNAL
    // only the register, predicate and class fields are compared
    input inst_t                                                 issue_inst,
    // verilator lint_on UNUSEDSIGNAL
    input sb_entry_t [WarpsPerPartition-1:0][PendingEntries-1:0] entry_q,
    input entry_id_t [WarpsPerPartition-1:0]                     head_q,
    input logic      [WarpsPerPartition-1:0][PendingEntries-1:0] valid_q,
    input logic      [WarpsPerPartition-1:0][PendingEntries-1:0] done_q,
    input entry_id_t [WarpsPerPartition-1:0]                     tail_q,
    input logic      [WarpsPerPartition-1:0]                     retire_grant,
    input logic      [    NumCollectors-1:0]                     collect_sb_war_valid,
    input warp_id_t  [    NumCollectors-1:0]                     collect_sb_war_warp,
    input reg_idx_t  [    NumCollectors-1:0][    NumSources-1:0] collect_sb_war_reg,
    input logic      [    NumCollectors-1:0][    NumSources-1:0] collect_sb_war_pending,
    input logic      [      ResultBuses-1:0]                     wb_sb_release_valid,
    input tag_t      [      ResultBuses-1:0]                     wb_sb_release_tag,
    input logic                                                  simt_sb_complete_valid,
    input warp_id_t                                              simt_sb_complete_warp,
    input entry_id_t                                             simt_sb_complete_entry,
    input logic                                                  collect_sb_drop_valid,
    input warp_id_t                                              collect_sb_drop_warp,
    input entry_id_t                                             collect_sb_drop_entry
);

  localparam int W = WarpsPerPartition;

  // the instruction reads the destination of the entry
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic reads_entry(inst_t inst, sb_entry_t entry);
    logic hit;
    hit = 1'b0;
    if (entry.dst_valid && !entry.dst_predicate) begin
      for (int s = 0; s < NumSources; s++) begin
        hit |= inst.src_valid[s] && inst.src[s] == entry.dst;
      end
    end
    if (entry.dst_valid && entry.dst_predicate) begin
      hit |= inst.guard != PredTrue && inst.guard == entry.dst[PredWidth-1:0];
      hit |= inst.pred_src_valid && inst.pred_src != PredTrue
           && inst.pred_src == entry.dst[PredWidth-1:0];
    end
    return hit;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // the instruction writes the destination of the entry
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic writes_entry(inst_t inst, sb_entry_t entry);
    if (!inst.dst_valid || !entry.dst_valid || inst.dst_predicate != entry.dst_predicate) begin
      return 1'b0;
    end
    if (inst.dst_predicate) begin
      return inst.dst[PredWidth-1:0] == entry.dst[PredWidth-1:0];
    end
    return inst.dst == entry.dst;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // hazards against the pending entries of the issuing warp, in the issue cycle
  logic                      issue_checked;
  logic [PendingEntries-1:0] issue_pending;
  logic [PendingEntries-1:0] issue_raw;
  logic [PendingEntries-1:0] issue_waw;
  logic [PendingEntries-1:0] issue_store_order;
  logic [PendingEntries-1:0] issue_control;
  logic [PendingEntries-1:0] issue_memory;
  logic [PendingEntries-1:0] issue_store;
  logic [ NumCollectors-1:0] issue_war;

  assign issue_checked = sched_issue_valid && !issue_inst.fault;
  assign issue_pending = valid_q[issue_warp] & ~done_q[issue_warp];

  always_comb begin
    for (int e = 0; e < PendingEntries; e++) begin
      issue_raw[e] = issue_pending[e] && reads_entry(issue_inst, entry_q[issue_warp][e]);
      issue_waw[e] = issue_pending[e] && writes_entry(issue_inst, entry_q[issue_warp][e]);
      issue_store_order[e] = issue_pending[e] && issue_inst.is_store
                           && entry_q[issue_warp][e].port inside {PortAlu, PortFma, PortSfu, PortMedia};
      issue_control[e] = issue_pending[e] && entry_q[issue_warp][e].port == PortCtrl;
      issue_memory[e] = issue_pending[e] && entry_q[issue_warp][e].port == PortLsu;
      issue_store[e] = issue_memory[e] && entry_q[issue_warp][e].is_store;
    end
  end

  // every source of an older instruction that a collector has not read yet
  always_comb begin
    for (int c = 0; c < NumCollectors; c++) begin
      issue_war[c] = 1'b0;
      for (int s = 0; s < NumSources; s++) begin
        issue_war[c] |= collect_sb_war_valid[c] && collect_sb_war_warp[c] == issue_warp
                      && collect_sb_war_pending[c][s] && collect_sb_war_reg[c][s] == issue_inst.dst;
      end
      issue_war[c] &= issue_inst.dst_valid && !issue_inst.dst_predicate;
    end
  end

  issue_raw_a :
  assert property (@(posedge clk) disable iff (!rst_n) issue_checked |-> issue_raw == '0);

  issue_waw_a :
  assert property (@(posedge clk) disable iff (!rst_n) issue_checked |-> issue_waw == '0);

  issue_war_a :
  assert property (@(posedge clk) disable iff (!rst_n) issue_checked |-> issue_war == '0);

  issue_store_order_a :
  assert property (@(posedge clk) disable iff (!rst_n) issue_checked |-> issue_store_order == '0);

  issue_after_control_a :
  assert property (@(posedge clk) disable iff (!rst_n) issue_checked |-> issue_control == '0);

  issue_bar_alone_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    issue_checked && issue_inst.opcode == OpBar |-> valid_q[issue_warp] == '0);

  // loads and stores issued beside older pending loads and stores of the warp
  store_beside_memory_c :
  cover property (@(posedge clk) disable iff (!rst_n)
    issue_checked && issue_inst.is_store && |issue_memory);

  load_beside_store_c :
  cover property (@(posedge clk) disable iff (!rst_n)
    issue_checked && issue_inst.is_load && |issue_store);

  // a write issued while an older result of the warp is still pending
  issue_beside_pending_c :
  cover property (@(posedge clk) disable iff (!rst_n)
    issue_checked && issue_inst.dst_valid && |issue_pending);

  // every issued instruction completes once before it retires
  for (genvar w = 0; w < W; w++) begin : g_retire
    retire_done_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      retire_grant[w] |-> valid_q[w][head_q[w]] && done_q[w][head_q[w]]);
  end

  // allocation at the tail of a table with room
  issue_entry_is_tail_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_issue_valid |-> issue_entry == tail_q[issue_warp]);

  issue_table_not_full_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_issue_valid |-> !(&valid_q[issue_warp]));

  issue_entry_free_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_issue_valid |-> !valid_q[issue_warp][issue_entry]);

  issue_warp_in_range_a :
  assert property (@(posedge clk) disable iff (!rst_n) sched_issue_valid |-> 32'(issue_warp) < W);

  // every completion lands on an entry that waits for it
  for (genvar b = 0; b < ResultBuses; b++) begin : g_release
    release_pending_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      wb_sb_release_valid[b] && !wb_sb_release_tag[b].simt
      |-> valid_q[wb_sb_release_tag[b].warp][wb_sb_release_tag[b].entry]
          && !done_q[wb_sb_release_tag[b].warp][wb_sb_release_tag[b].entry]);
  end

  complete_pending_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    simt_sb_complete_valid
    |-> valid_q[simt_sb_complete_warp][simt_sb_complete_entry]
        && !done_q[simt_sb_complete_warp][simt_sb_complete_entry]);

  drop_pending_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    collect_sb_drop_valid
    |-> valid_q[collect_sb_drop_warp][collect_sb_drop_entry]
        && !done_q[collect_sb_drop_warp][collect_sb_drop_entry]);

endmodule

bind orw_scoreboard orw_scoreboard_chk u_orw_scoreboard_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .sched_issue_valid     (sched_issue_valid),
    .issue_warp            (sched_issue.warp),
    .issue_entry           (sched_issue.entry),
    .issue_inst            (sched_issue.inst),
    .entry_q               (entry_q),
    .head_q                (head_q),
    .valid_q               (valid_q),
    .done_q                (done_q),
    .tail_q                (tail_q),
    .retire_grant          (retire_grant),
    .collect_sb_war_valid  (collect_sb_war_valid),
    .collect_sb_war_warp   (collect_sb_war_warp),
    .collect_sb_war_reg    (collect_sb_war_reg),
    .collect_sb_war_pending(collect_sb_war_pending),
    .wb_sb_release_valid   (wb_sb_release_valid),
    .wb_sb_release_tag     (wb_sb_release_tag),
    .simt_sb_complete_valid(simt_sb_complete_valid),
    .simt_sb_complete_warp (simt_sb_complete_warp),
    .simt_sb_complete_entry(simt_sb_complete_entry),
    .collect_sb_drop_valid (collect_sb_drop_valid),
    .collect_sb_drop_warp  (collect_sb_drop_warp),
    .collect_sb_drop_entry (collect_sb_drop_entry)
);
