module orw_sched
  import orw_pkg::*;
  import orw_sched_pkg::*;
  import orw_rfcwb_pkg::PredPorts;
#(
    parameter bit HalfRate = 1'b0,
    parameter bit PartitionId = 1'b0
) (
    input logic  clk,
    input logic  rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // the quantum and the warp number of a launch are the only fields read
    input ctrl_t ctrl,

    // warps
    input logic                            launch_valid,
    input launch_t                         launch,
    // verilator lint_on UNUSEDSIGNAL
    input logic    [WarpsPerPartition-1:0] warp_kill,

    // instruction buffer heads
    input  logic     [WarpsPerPartition-1:0] decode_sched_head_valid,
    input  inst_t    [WarpsPerPartition-1:0] decode_sched_head,
    input  logic     [WarpsPerPartition-1:0] decode_sched_next_valid,
    input  inst_t    [WarpsPerPartition-1:0] decode_sched_next,
    output logic                             sched_decode_pop_valid,
    output warp_id_t                         sched_decode_pop_warp,
    output logic     [WarpsPerPartition-1:0] sched_fetch_eligible,

    // scoreboard
    input logic      [WarpsPerPartition-1:0]                     sb_sched_ready,
    input logic      [WarpsPerPartition-1:0]                     sb_sched_next_ready,
    input logic      [WarpsPerPartition-1:0][PendingEntries-1:0] sb_sched_depend,
    input logic      [WarpsPerPartition-1:0][PendingEntries-1:0] sb_sched_next_depend,
    input logic      [WarpsPerPartition-1:0][PendingEntries-1:0] sb_sched_pending,
    input logic      [WarpsPerPartition-1:0]                     sb_sched_fault,
    input logic      [WarpsPerPartition-1:0]                     sb_sched_wait_long,
    input entry_id_t [WarpsPerPartition-1:0]                     sb_sched_entry,
    input seq_t      [WarpsPerPartition-1:0]                     sb_sched_seq,
    input logic      [WarpsPerPartition-1:0]                     sb_sched_stopped,

    // SIMT unit
    input lane_mask_t [WarpsPerPartition-1:0]                    simt_sched_active,
    input lane_mask_t [WarpsPerPartition-1:0][NumPredicates-2:0] simt_sched_pred,
    input logic       [WarpsPerPartition-1:0]                    simt_sched_wait,
    input logic       [WarpsPerPartition-1:0]                    simt_sched_wait_long,

    // predicates written in write-back stage 2
    input logic       [PredPorts-1:0]                wb_simt_pred_valid,
    input warp_id_t   [PredPorts-1:0]                wb_simt_pred_warp,
    input logic       [PredPorts-1:0][PredWidth-1:0] wb_simt_pred_index,
    input lane_mask_t [PredPorts-1:0]                wb_simt_pred_mask,
    input lane_mask_t [PredPorts-1:0]                wb_simt_pred_value,

    // collectors and shared ports
    input  logic [FreeCountWidth-1:0] collect_sched_free_count,
    input  logic [NumSharedPorts-1:0] arb_sched_grant,
    input  logic [NumSharedPorts-1:0] arb_sched_last_grant,
    input  logic [NumSharedPorts-1:0] collect_sched_credit_return,
    input  logic                      arb_sched_sfu_credit_turn,
    output logic                      sched_arb_sfu_take,
    output logic                      sched_arb_sfu_cancel,

    // register-file cache slots
    input  logic     [      ActiveSlots-1:0] rfc_sched_slot_clean,
    input  logic     [      ActiveSlots-1:0] rfc_sched_slot_flushing,
    output logic     [      ActiveSlots-1:0] sched_slot_valid,
    output warp_id_t [      ActiveSlots-1:0] sched_slot_warp,
    output logic     [WarpsPerPartition-1:0] sched_warp_active,
    output slot_id_t [WarpsPerPartition-1:0] sched_warp_slot,
    output logic                             sched_rfc_bind_valid,
    output slot_id_t                         sched_rfc_bind_slot,
    output warp_id_t                         sched_rfc_bind_warp,
    output logic                             sched_rfc_flush_valid,
    output slot_id_t                         sched_rfc_flush_slot,
    output logic                             sched_rfc_flush_drop,

    // issue
    output logic          sched_issue_valid,
    output issue_t        sched_issue,
    output logic          sched_collect_issue_valid,
    output issue_t        sched_collect_issue,
    output issue_t        sched_collect_lookup_issue,
    output issue_t        sched_collect_read_issue,
    output logic          sched_simt_issue_valid,
    output issue_t        sched_simt_issue,
    output logic          sched_rfc_issue_valid,
    output issue_t        sched_rfc_issue,
    output logic          sched_trace_issue_valid,
    output trace_issue_t  sched_trace_issue,
    output logic          sched_trace_stall_valid,
    output stall_reason_e sched_trace_stall,
    output logic          sched_event_issued
);

  localparam int W = WarpsPerPartition;
  localparam warp_id_t LastWarp = warp_id_t'(W - 1);

  // warp residency
  logic [W-1:0] resident_q;
  logic [W-1:0] seen_live_q;
  logic [W-1:0] launch_hit;
  logic [W-1:0] ended;
  logic [W-1:0] live;

  always_comb begin
    for (int w = 0; w < W; w++) begin
      launch_hit[w] = launch_valid && warp_in_partition(launch.warp, PartitionId) &&
          local_warp(launch.warp, PartitionId) == warp_id_t'(w);
      // the mask is also empty while a group switch runs, so the warp has ended only once the
      // SIMT unit holds nothing of it
      ended[w] = seen_live_q[w] && simt_sched_active[w] == '0 && !simt_sched_wait[w];
    end
  end

  assign live = resident_q & ~warp_kill & ~ended;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resident_q  <= '0;
      seen_live_q <= '0;
    end else begin
      for (int w = 0; w < W; w++) begin
        if (launch_hit[w]) begin
          resident_q[w]  <= 1'b1;
          seen_live_q[w] <= 1'b0;
        end else begin
          // A trapped warp gets its running group back from the SIMT unit, so it never looks
          // ended here. Its residency goes with the kill, which falls only after the exit record.
          if (warp_kill[w]) begin
            resident_q[w] <= 1'b0;
          end
          if (resident_q[w] && simt_sched_active[w] != '0) begin
            seen_live_q[w] <= 1'b1;
          end
        end
      end
    end
  end

  // slots
  logic     [             W-1:0] warp_bound_q;
  logic     [             W-1:0] warp_run_q;
  slot_id_t [             W-1:0] warp_slot_q;
  warp_id_t                      demote_warp_q;
  logic                          demote_commit;
  logic     [             W-1:0] demote_block;

  // issue pipeline
  logic                          pick_valid_q;
  warp_id_t                      pick_warp_q;
  logic                          pick_collector_q;
  logic     [NumSharedPorts-1:0] pick_port_q;
  logic                          pick_control_q;
  logic     [PendingEntries-1:0] pick_depend_q;
  logic                          select_ok;
  logic                          cancel_q;
  warp_id_t                      cancel_warp_q;
  logic     [             W-1:0] taken_select;
  logic     [             W-1:0] taken_pick;
  logic     [             W-1:0] use_head;
  logic     [             W-1:0] use_next;
  logic     [             W-1:0] control_flight;
  logic                          issue_collector_q;
  logic                          post_valid_q;
  warp_id_t                      post_warp_q;
  logic                          post_control_q;
  logic     [             W-1:0] in_flight;
  logic     [             W-1:0] control_barred;
  logic     [             W-1:0] post_barred;
  logic     [             W-1:0] barred;

  // a pick behind a cancelled select of the same warp is cancelled too
  always_comb begin
    for (int w = 0; w < W; w++) begin
      taken_select[w] = sched_issue_valid && sched_issue.warp == warp_id_t'(w);
      taken_pick[w] = pick_valid_q && pick_warp_q == warp_id_t'(w)
                    && !(cancel_q && cancel_warp_q == warp_id_t'(w));
      in_flight[w] = (pick_valid_q && pick_warp_q == warp_id_t'(w)) || taken_select[w];
      control_barred[w] = post_valid_q && post_control_q && post_warp_q == warp_id_t'(w);
      post_barred[w] = post_valid_q && post_warp_q == warp_id_t'(w);
      control_flight[w] = (pick_valid_q && pick_control_q && pick_warp_q == warp_id_t'(w))
                        || (taken_select[w] && sched_issue.inst.port == PortCtrl);
    end
  end

  // the head is next when no instruction of the warp was taken last cycle, the entry behind it when one was
  assign use_head = ~taken_select & ~taken_pick;
  assign use_next = taken_select ^ taken_pick;

  assign barred   = in_flight | post_barred;

  // readiness seen by the pick, registered with the scoreboard's
  logic [W-1:0]                     head_valid_q;
  logic [W-1:0]                     next_valid_q;
  logic [W-1:0]                     control_wait_q;
  logic [W-1:0]                     held_q;
  logic [W-1:0]                     head_collector_q;
  logic [W-1:0]                     next_collector_q;
  logic [W-1:0]                     head_control_q;
  logic [W-1:0]                     next_control_q;
  logic [W-1:0][NumSharedPorts-1:0] head_port_q;
  logic [W-1:0][NumSharedPorts-1:0] next_port_q;
  logic [W-1:0]                     inst_valid;
  logic [W-1:0]                     inst_ready;
  logic [W-1:0]                     need_collector;
  logic [W-1:0]                     need_control;
  logic [W-1:0][NumSharedPorts-1:0] need_port;
  logic [W-1:0][PendingEntries-1:0] need_depend;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q <= '0;
      next_valid_q <= '0;
      control_wait_q <= '0;
      held_q <= '0;
      head_collector_q <= '0;
      next_collector_q <= '0;
      head_control_q <= '0;
      next_control_q <= '0;
      head_port_q <= '0;
      next_port_q <= '0;
    end else begin
      head_valid_q <= decode_sched_head_valid;
      next_valid_q <= decode_sched_next_valid;
      control_wait_q <= simt_sched_wait;
      held_q <= warp_kill | sb_sched_stopped | launch_hit;
      for (int w = 0; w < W; w++) begin
        head_collector_q[w] <= inst_needs_collector(decode_sched_head[w]);
        next_collector_q[w] <= inst_needs_collector(decode_sched_next[w]);
        head_control_q[w] <= decode_sched_head[w].port == PortCtrl;
        next_control_q[w] <= decode_sched_next[w].port == PortCtrl;
        head_port_q[w] <= inst_shared_port(decode_sched_head[w]);
        next_port_q[w] <= inst_shared_port(decode_sched_next[w]);
      end
    end
  end

  // the instruction each warp would issue next
  always_comb begin
    for (int w = 0; w < W; w++) begin
      inst_valid[w] = use_head[w] ? head_valid_q[w] : use_next[w] & next_valid_q[w];
      inst_ready[w] = use_head[w] ? sb_sched_ready[w] : use_next[w] & sb_sched_next_ready[w];
      need_collector[w] = use_head[w] ? head_collector_q[w] : next_collector_q[w];
      need_control[w] = use_head[w] ? head_control_q[w] : next_control_q[w];
      need_port[w] = use_head[w] ? head_port_q[w] : next_port_q[w];
      need_depend[w] = use_head[w] ? sb_sched_depend[w] : sb_sched_next_depend[w];
    end
  end

  // shared-port credits and collectors
  logic [NumSharedPorts-1:0][CreditWidth-1:0] credit_count_q;
  logic [NumSharedPorts-1:0]                  credit_q;
  logic [NumSharedPorts-1:0]                  credit_free;
  logic [FreeCountWidth-1:0]                  collectors_reserved;
  logic                                       collector_free;

  always_comb begin
    for (int p = 0; p < NumSharedPorts; p++) begin
      credit_q[p] = credit_count_q[p] != '0;
    end
    credit_free = credit_q;
    if (HalfRate) begin
      credit_free[SharedSfu] = credit_q[SharedSfu] & arb_sched_sfu_credit_turn;
    end
  end

  assign collectors_reserved = FreeCountWidth'(pick_valid_q & pick_collector_q)
                             + FreeCountWidth'(sched_issue_valid & issue_collector_q);
  assign collector_free = collect_sched_free_count > collectors_reserved;

  // pick: starved first, then greedy, then oldest
  logic          [             W-1:0] pick;
  logic                               pick_any;
  warp_id_t                           pick_warp;
  logic                               pick_collector;
  logic          [NumSharedPorts-1:0] pick_port;
  logic                               pick_control;
  logic          [PendingEntries-1:0] pick_depend;
  stall_reason_e                      pick_stall;

  // a warp whose slot flushes must not write it again, or the flush may never end
  logic          [             W-1:0] warp_flushing;

  always_comb begin
    for (int w = 0; w < W; w++) begin
      warp_flushing[w] = warp_bound_q[w] && rfc_sched_slot_flushing[warp_slot_q[w]];
    end
  end

  orw_sched_pick u_pick (
      .clk           (clk),
      .rst_n         (rst_n),
      .launch_hit    (launch_hit),
      .warp_run_q    (warp_run_q),
      .barred        (barred),
      .inst_valid    (inst_valid),
      .inst_ready    (inst_ready),
      .control_wait_q(control_wait_q),
      .held_q        (held_q),
      .control_barred(control_barred),
      .control_flight(control_flight),
      .demote_block  (demote_block),
      .warp_flushing (warp_flushing),
      .need_collector(need_collector),
      .need_port     (need_port),
      .collector_free(collector_free),
      .credit_free   (credit_free),
      .pick          (pick),
      .pick_any      (pick_any),
      .pick_warp     (pick_warp),
      .pick_stall    (pick_stall)
  );

  // needs of the picked warp
  always_comb begin
    pick_collector = 1'b0;
    pick_port = '0;
    pick_control = 1'b0;
    pick_depend = '0;
    for (int w = 0; w < W; w++) begin
      if (pick_warp == warp_id_t'(w)) begin
        pick_collector = need_collector[w];
        pick_port = need_port[w];
        pick_control = need_control[w];
        pick_depend = need_depend[w];
      end
    end
  end

  // pick stage
  stall_reason_e pick_stall_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_valid_q <= 1'b0;
      pick_warp_q <= '0;
      pick_collector_q <= 1'b0;
      pick_port_q <= '0;
      pick_control_q <= 1'b0;
      pick_depend_q <= '0;
      pick_stall_q <= StallNoWarp;
      cancel_q <= 1'b0;
      cancel_warp_q <= '0;
    end else begin
      pick_valid_q <= pick_any;
      pick_stall_q <= pick_stall;
      cancel_q <= pick_valid_q & ~select_ok;
      cancel_warp_q <= pick_warp_q;
      if (pick_any) begin
        pick_warp_q <= pick_warp;
        pick_collector_q <= pick_collector;
        pick_port_q <= pick_port;
        pick_control_q <= pick_control;
        pick_depend_q <= pick_depend;
      end
    end
  end

  // select stage: the head of the picked warp and its lane mask
  inst_t                           select_head;
  logic                            select_head_valid;
  logic                            select_kill;
  logic                            select_fault;
  logic                            select_stopped;
  logic                            select_flushing;
  logic                            select_bound;
  logic       [PendingEntries-1:0] select_pending;
  lane_mask_t                      select_active;
  lane_mask_t [ NumPredicates-2:0] select_preds;
  slot_id_t                        select_slot;
  entry_id_t                       select_entry;
  seq_t                            select_seq;
  logic                            select_same_issue;
  logic                            select_late;
  logic                            select_chained;
  lane_mask_t                      select_guard;
  lane_mask_t                      select_mask;
  lane_mask_t                      select_pred;
  issue_t                          select_issue;

  // predicate lanes, with the lanes that write-back writes in this cycle
  function automatic lane_mask_t select_pred_lanes(logic [PredWidth-1:0] index);
    lane_mask_t lanes;
    lanes = index < PredTrue ? select_preds[index] : '0;
    for (int p = 0; p < PredPorts; p++) begin
      if (wb_simt_pred_valid[p] && wb_simt_pred_warp[p] == pick_warp_q
          && wb_simt_pred_index[p] == index) begin
        lanes = (lanes & ~wb_simt_pred_mask[p]) | (wb_simt_pred_value[p] & wb_simt_pred_mask[p]);
      end
    end
    return lanes;
  endfunction

  // reads of the picked warp, zero past the last warp
  always_comb begin
    select_head = '0;
    select_head_valid = 1'b0;
    select_kill = 1'b0;
    select_fault = 1'b0;
    select_stopped = 1'b0;
    select_flushing = 1'b0;
    select_bound = 1'b0;
    select_pending = '0;
    select_active = '0;
    select_preds = '0;
    select_slot = '0;
    select_entry = '0;
    select_seq = '0;
    if (pick_warp_q <= LastWarp) begin
      select_head = decode_sched_head[pick_warp_q];
      select_head_valid = decode_sched_head_valid[pick_warp_q];
      select_kill = warp_kill[pick_warp_q];
      select_fault = sb_sched_fault[pick_warp_q];
      select_stopped = sb_sched_stopped[pick_warp_q];
      select_flushing = warp_flushing[pick_warp_q];
      select_bound = warp_bound_q[pick_warp_q];
      select_pending = sb_sched_pending[pick_warp_q];
      select_active = simt_sched_active[pick_warp_q];
      select_preds = simt_sched_pred[pick_warp_q];
      select_slot = warp_slot_q[pick_warp_q];
      select_entry = sb_sched_entry[pick_warp_q];
      select_seq = sb_sched_seq[pick_warp_q];
    end
  end

  // a fault seen now or before, a write still to come, or a cancelled select ahead cancel it
  always_comb begin
    select_same_issue = sched_issue_valid && sched_issue.warp == pick_warp_q;
    select_late = |(pick_depend_q & select_pending);
    select_chained = cancel_q && cancel_warp_q == pick_warp_q;
    select_ok = pick_valid_q & select_head_valid & ~select_kill & ~select_fault & ~select_stopped
              & ~select_late & ~select_chained & ~select_flushing
              & ~(demote_commit & demote_warp_q == pick_warp_q);

    if (select_head.guard == PredTrue) begin
      select_guard = '1;
    end else begin
      select_guard = select_pred_lanes(select_head.guard);
    end
    if (select_head.fault) begin
      select_mask = select_active;
    end else begin
      select_mask = select_active & (select_head.guard_negate ? ~select_guard : select_guard);
    end

    if (!select_head.pred_src_valid) begin
      select_pred = '0;
    end else if (select_head.pred_src == PredTrue) begin
      select_pred = '1;
    end else begin
      select_pred = select_pred_lanes(select_head.pred_src);
    end

    select_issue.warp = pick_warp_q;
    select_issue.slot = select_slot;
    select_issue.slot_valid = select_bound;
    select_issue.entry = select_entry + entry_id_t'(select_same_issue);
    select_issue.seq = select_seq + seq_t'(select_same_issue);
    select_issue.mask = select_mask;
    select_issue.pred_value = select_pred;
    select_issue.inst = select_head;
  end

  // decode ignores a pop of a buffer that it empties in the same cycle
  assign sched_decode_pop_valid = select_ok;
  assign sched_decode_pop_warp  = pick_warp_q;

  orw_sched_issue #(
      .PartitionId(PartitionId)
  ) u_issue (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .select_ok                 (select_ok),
      .select_issue              (select_issue),
      .pick_valid_q              (pick_valid_q),
      .pick_stall_q              (pick_stall_q),
      .pick_collector_q          (pick_collector_q),
      .sched_issue_valid         (sched_issue_valid),
      .sched_issue               (sched_issue),
      .issue_collector_q         (issue_collector_q),
      .post_valid_q              (post_valid_q),
      .post_warp_q               (post_warp_q),
      .post_control_q            (post_control_q),
      .sched_collect_issue_valid (sched_collect_issue_valid),
      .sched_collect_issue       (sched_collect_issue),
      .sched_collect_lookup_issue(sched_collect_lookup_issue),
      .sched_collect_read_issue  (sched_collect_read_issue),
      .sched_simt_issue_valid    (sched_simt_issue_valid),
      .sched_simt_issue          (sched_simt_issue),
      .sched_rfc_issue_valid     (sched_rfc_issue_valid),
      .sched_rfc_issue           (sched_rfc_issue),
      .sched_trace_issue_valid   (sched_trace_issue_valid),
      .sched_trace_issue         (sched_trace_issue),
      .sched_trace_stall_valid   (sched_trace_stall_valid),
      .sched_trace_stall         (sched_trace_stall),
      .sched_event_issued        (sched_event_issued)
  );
  // the shared sfu credit of the half-rate variant is taken in the cycle it is offered
  assign sched_arb_sfu_take   = pick_any & pick_port[SharedSfu];
  assign sched_arb_sfu_cancel = pick_valid_q & ~select_ok & pick_port_q[SharedSfu];

  // credits are taken at the pick and given back at the last grant, a drop or a cancelled select
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < NumSharedPorts; p++) begin
        credit_count_q[p] <= port_credits(p);
      end
    end else begin
      for (int p = 0; p < NumSharedPorts; p++) begin
        logic [CreditWidth-1:0] back;
        if (p == int'(SharedSfu)) begin
          back = CreditWidth'(arb_sched_grant[p]);
        end else begin
          back = CreditWidth'(arb_sched_last_grant[p]) + CreditWidth'(collect_sched_credit_return[p]);
        end
        credit_count_q[p] <= credit_count_q[p] - CreditWidth'(pick_any && pick_port[p])
                           + CreditWidth'(pick_valid_q && !select_ok && pick_port_q[p]) + back;
      end
    end
  end

  // promotion and demotion
  orw_sched_slot u_slot (
      .clk                  (clk),
      .rst_n                (rst_n),
      .ctrl_quantum         (ctrl.quantum),
      .launch_hit           (launch_hit),
      .live                 (live),
      .ended                (ended),
      .barred               (barred),
      .warp_kill            (warp_kill),
      .sb_sched_wait_long   (sb_sched_wait_long),
      .simt_sched_wait_long (simt_sched_wait_long),
      .rfc_sched_slot_clean (rfc_sched_slot_clean),
      .warp_bound_q         (warp_bound_q),
      .warp_run_q           (warp_run_q),
      .warp_slot_q          (warp_slot_q),
      .demote_warp_q        (demote_warp_q),
      .demote_commit        (demote_commit),
      .demote_block         (demote_block),
      .sched_slot_valid     (sched_slot_valid),
      .sched_slot_warp      (sched_slot_warp),
      .sched_warp_active    (sched_warp_active),
      .sched_warp_slot      (sched_warp_slot),
      .sched_fetch_eligible (sched_fetch_eligible),
      .sched_rfc_bind_valid (sched_rfc_bind_valid),
      .sched_rfc_bind_slot  (sched_rfc_bind_slot),
      .sched_rfc_bind_warp  (sched_rfc_bind_warp),
      .sched_rfc_flush_valid(sched_rfc_flush_valid),
      .sched_rfc_flush_slot (sched_rfc_flush_slot),
      .sched_rfc_flush_drop (sched_rfc_flush_drop)
  );
endmodule
