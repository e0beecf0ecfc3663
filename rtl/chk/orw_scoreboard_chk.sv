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
    input logic      [      ResultBuses-1:0]                     wb_sb_wake_valid,
    input tag_t      [      ResultBuses-1:0]                     wb_sb_wake_tag,
    input logic      [      ResultBuses-1:0]                     wb_sb_stall_valid,
    input tag_t      [      ResultBuses-1:0]                     wb_sb_stall_tag,
    input logic      [WarpsPerPartition-1:0][PendingEntries-1:0] woken_q,
    input logic      [WarpsPerPartition-1:0]                     sb_sched_wait_long,
    input logic      [WarpsPerPartition-1:0]                     decode_sched_head_valid,
    // verilator lint_off UNUSEDSIGNAL
    // only the opcode of the head is read
    input inst_t     [WarpsPerPartition-1:0]                     decode_sched_head,
    // verilator lint_on UNUSEDSIGNAL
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
      wb_sb_release_valid[b]
      |-> valid_q[wb_sb_release_tag[b].warp][wb_sb_release_tag[b].entry]
          && !done_q[wb_sb_release_tag[b].warp][wb_sb_release_tag[b].entry]);
  end

  complete_pending_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    simt_sb_complete_valid
    |-> valid_q[simt_sb_complete_warp][simt_sb_complete_entry]
        && !done_q[simt_sb_complete_warp][simt_sb_complete_entry]);

  // warp numbers from write-back
  for (genvar b = 0; b < ResultBuses; b++) begin : g_bus_range
    release_warp_range_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      wb_sb_release_valid[b] |-> 32'(wb_sb_release_tag[b].warp) < W);

    wake_warp_range_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      wb_sb_wake_valid[b] |-> 32'(wb_sb_wake_tag[b].warp) < W);

    stall_warp_range_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      wb_sb_stall_valid[b] |-> 32'(wb_sb_stall_tag[b].warp) < W);
  end

  // long wait on an unanswered store: the oldest entry of a full table, or a store before a bar
  logic [W-1:0][PendingEntries-1:0] wake_entry;
  logic [W-1:0][PendingEntries-1:0] stall_entry;
  logic [W-1:0][PendingEntries-1:0] release_entry;
  logic [W-1:0][PendingEntries-1:0] store_waited;
  logic [W-1:0]                     store_oldest_unanswered;
  logic [W-1:0]                     wake_ends;
  logic [W-1:0]                     stall_rises;
  logic [W-1:0]                     release_ends;
  logic [W-1:0]                     wake_ends_q;
  logic [W-1:0]                     stall_rises_q;
  logic [W-1:0]                     release_ends_q;

  always_comb begin
    wake_entry = '0;
    stall_entry = '0;
    release_entry = '0;
    for (int b = 0; b < ResultBuses; b++) begin
      if (wb_sb_wake_valid[b] && 32'(wb_sb_wake_tag[b].warp) < W) begin
        wake_entry[wb_sb_wake_tag[b].warp][wb_sb_wake_tag[b].entry] = 1'b1;
      end
      if (wb_sb_stall_valid[b] && 32'(wb_sb_stall_tag[b].warp) < W) begin
        stall_entry[wb_sb_stall_tag[b].warp][wb_sb_stall_tag[b].entry] = 1'b1;
      end
      if (wb_sb_release_valid[b] && 32'(wb_sb_release_tag[b].warp) < W) begin
        release_entry[wb_sb_release_tag[b].warp][wb_sb_release_tag[b].entry] = 1'b1;
      end
    end
    for (int w = 0; w < W; w++) begin
      for (int e = 0; e < PendingEntries; e++) begin
        store_waited[w][e] = valid_q[w][e] && !done_q[w][e] && entry_q[w][e].is_store &&
            ((&valid_q[w] && entry_id_t'(e) == head_q[w]) ||
             (decode_sched_head_valid[w] && decode_sched_head[w].opcode == OpBar));
      end
      store_oldest_unanswered[w] = &valid_q[w] && store_waited[w][head_q[w]] &&
          !woken_q[w][head_q[w]];
      wake_ends[w] = sb_sched_wait_long[w] && |(store_waited[w] & ~woken_q[w] & wake_entry[w]);
      stall_rises[w] = !sb_sched_wait_long[w] && |(store_waited[w] & stall_entry[w]);
      release_ends[w] = sb_sched_wait_long[w] &&
          |(store_waited[w] & ~woken_q[w] & ~wake_entry[w] & release_entry[w]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wake_ends_q <= '0;
      stall_rises_q <= '0;
      release_ends_q <= '0;
    end else begin
      wake_ends_q <= wake_ends;
      stall_rises_q <= stall_rises;
      release_ends_q <= release_ends;
    end
  end

  // the wait falls in the cycle after the store is woken, and a stall report raises it again
  long_wait_store_woken_c :
  cover property (@(posedge clk) disable iff (!rst_n) |(wake_ends_q & ~sb_sched_wait_long));

  long_wait_store_stall_c :
  cover property (@(posedge clk) disable iff (!rst_n) |(stall_rises_q & sb_sched_wait_long));

  // a store released without a wake-up ends the wait at its release
  long_wait_store_release_c :
  cover property (@(posedge clk) disable iff (!rst_n) |(release_ends_q & ~sb_sched_wait_long));

  // with the buffer empty a full table behind an unanswered store is no long wait
  long_wait_empty_buffer_c :
  cover property (@(posedge clk) disable iff (!rst_n)
    |(store_oldest_unanswered & ~decode_sched_head_valid & ~sb_sched_wait_long));

  drop_pending_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    collect_sb_drop_valid
    |-> valid_q[collect_sb_drop_warp][collect_sb_drop_entry]
        && !done_q[collect_sb_drop_warp][collect_sb_drop_entry]);

endmodule

bind orw_scoreboard orw_scoreboard_chk u_orw_scoreboard_chk (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .sched_issue_valid      (sched_issue_valid),
    .issue_warp             (sched_issue.warp),
    .issue_entry            (sched_issue.entry),
    .issue_inst             (sched_issue.inst),
    .entry_q                (entry_q),
    .head_q                 (head_q),
    .valid_q                (valid_q),
    .done_q                 (done_q),
    .tail_q                 (tail_q),
    .retire_grant           (retire_grant),
    .collect_sb_war_valid   (collect_sb_war_valid),
    .collect_sb_war_warp    (collect_sb_war_warp),
    .collect_sb_war_reg     (collect_sb_war_reg),
    .collect_sb_war_pending (collect_sb_war_pending),
    .wb_sb_release_valid    (wb_sb_release_valid),
    .wb_sb_release_tag      (wb_sb_release_tag),
    .wb_sb_wake_valid       (wb_sb_wake_valid),
    .wb_sb_wake_tag         (wb_sb_wake_tag),
    .wb_sb_stall_valid      (wb_sb_stall_valid),
    .wb_sb_stall_tag        (wb_sb_stall_tag),
    .woken_q                (woken_q),
    .sb_sched_wait_long     (sb_sched_wait_long),
    .decode_sched_head_valid(decode_sched_head_valid),
    .decode_sched_head      (decode_sched_head),
    .simt_sb_complete_valid (simt_sb_complete_valid),
    .simt_sb_complete_warp  (simt_sb_complete_warp),
    .simt_sb_complete_entry (simt_sb_complete_entry),
    .collect_sb_drop_valid  (collect_sb_drop_valid),
    .collect_sb_drop_warp   (collect_sb_drop_warp),
    .collect_sb_drop_entry  (collect_sb_drop_entry)
);
