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

    // stack unit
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
  localparam int S = ActiveSlots;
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
      // an EXIT that empties the top entry leaves the mask empty while the stack pops further,
      // so the warp has ended only once the stack unit holds nothing of it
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
        end else if (resident_q[w] && simt_sched_active[w] != '0) begin
          seen_live_q[w] <= 1'b1;
        end
      end
    end
  end

  // launch order, oldest first at issue
  logic [W-1:0][W-1:0] launch_older_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      launch_older_q <= '0;
    end else begin
      for (int i = 0; i < W; i++) begin
        for (int j = 0; j < W; j++) begin
          if (launch_hit[i]) begin
            launch_older_q[i][j] <= 1'b0;
          end else if (launch_hit[j]) begin
            launch_older_q[i][j] <= 1'b1;
          end
        end
      end
    end
  end

  // slots
  slot_state_e [             S-1:0]                  slot_state_q;
  warp_id_t    [             S-1:0]                  slot_warp_q;
  logic        [             S-1:0][SettleWidth-1:0] slot_settle_q;
  logic        [             S-1:0][          S-1:0] slot_older_q;
  logic        [             W-1:0]                  warp_bound_q;
  logic        [             W-1:0]                  warp_run_q;
  slot_id_t    [             W-1:0]                  warp_slot_q;

  // issue pipeline
  logic                                              pick_valid_q;
  warp_id_t                                          pick_warp_q;
  logic                                              pick_collector_q;
  logic        [NumSharedPorts-1:0]                  pick_port_q;
  logic                                              pick_control_q;
  logic        [PendingEntries-1:0]                  pick_depend_q;
  logic                                              select_ok;
  logic                                              cancel_q;
  warp_id_t                                          cancel_warp_q;
  logic        [             W-1:0]                  taken_select;
  logic        [             W-1:0]                  taken_pick;
  logic        [             W-1:0]                  use_head;
  logic        [             W-1:0]                  use_next;
  logic        [             W-1:0]                  control_flight;
  logic                                              issue_collector_q;
  logic                                              post_valid_q;
  warp_id_t                                          post_warp_q;
  logic                                              post_control_q;
  logic        [             W-1:0]                  in_flight;
  logic        [             W-1:0]                  control_barred;
  logic        [             W-1:0]                  post_barred;
  logic        [             W-1:0]                  barred;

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
  logic [W-1:0]                     stack_wait_q;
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
      stack_wait_q <= '0;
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
      stack_wait_q <= simt_sched_wait;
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

  // demotion request, committed one cycle later
  logic             demote_req_q;
  logic             demote_commit;
  warp_id_t         demote_warp_q;
  slot_id_t         demote_slot;
  logic             demote_quantum_q;
  logic     [W-1:0] demote_block;

  always_comb begin
    demote_block = '0;
    demote_block[demote_warp_q] = demote_req_q;
  end

  // pick: starved first, then greedy, then oldest
  logic     [             W-1:0]                     candidate;
  logic     [             W-1:0]                     starved;
  logic     [             W-1:0][IssueWaitWidth-1:0] issue_wait_q;
  logic                                              greedy_valid_q;
  warp_id_t                                          greedy_q;
  logic     [             W-1:0]                     oldest_all;
  logic     [             W-1:0]                     first_starved;
  logic     [             W-1:0]                     starve_above_q;
  logic     [             W-1:0]                     pick;
  logic                                              pick_any;
  warp_id_t                                          pick_warp;
  logic                                              pick_collector;
  logic     [NumSharedPorts-1:0]                     pick_port;
  logic                                              pick_control;
  logic     [PendingEntries-1:0]                     pick_depend;
  logic     [             W-1:0]                     eligible;

  // a warp whose slot flushes must not write it again, or the flush may never end
  logic     [             W-1:0]                     warp_flushing;

  always_comb begin
    for (int w = 0; w < W; w++) begin
      warp_flushing[w] = warp_bound_q[w] && rfc_sched_slot_flushing[warp_slot_q[w]];
    end
  end

  assign eligible = inst_valid & inst_ready & ~stack_wait_q & ~held_q & ~control_barred & warp_run_q
                  & ~demote_block & ~warp_flushing;

  always_comb begin
    for (int w = 0; w < W; w++) begin
      candidate[w] = eligible[w] && (!need_collector[w] || collector_free)
                   && !(|(need_port[w] & ~credit_free));
      starved[w] = candidate[w] && issue_wait_q[w] >= IssueWaitWidth'(IssueBound);
    end
  end

  always_comb begin
    for (int i = 0; i < W; i++) begin
      logic older_all;
      older_all = 1'b0;
      for (int j = 0; j < W; j++) begin
        older_all |= candidate[j] & launch_older_q[j][i];
      end
      oldest_all[i] = candidate[i] & ~older_all;
    end
  end

  // or of the lower bits by a log-depth prefix
  function automatic logic [2*W-1:0] lower_or(logic [2*W-1:0] bits);
    logic [2*W-1:0] lower;
    lower = bits << 1;
    for (int step = 1; step < 2 * W; step = step * 2) begin
      lower = lower | (lower << step);
    end
    return lower;
  endfunction

  logic greedy_run;
  logic greedy_barred;
  logic greedy_candidate;

  always_comb begin
    greedy_run = 1'b0;
    greedy_barred = 1'b0;
    greedy_candidate = 1'b0;
    if (greedy_q <= LastWarp) begin
      greedy_run = warp_run_q[greedy_q];
      greedy_barred = barred[greedy_q];
      greedy_candidate = candidate[greedy_q];
    end
  end

  // starved candidates are served in rotation, so that older warps cannot hold one back
  always_comb begin
    logic [2*W-1:0] ordered;
    logic [2*W-1:0] first;
    ordered = {starved, starved & starve_above_q};
    first = ordered & ~lower_or(ordered);
    first_starved = first[W+:W] | first[0+:W];
  end

  always_comb begin
    if (|starved) begin
      pick = first_starved;
    end else if (greedy_valid_q && greedy_candidate) begin
      pick = '0;
      pick[greedy_q] = 1'b1;
    end else begin
      pick = oldest_all;
    end
    pick_any  = |pick;
    pick_warp = '0;
    for (int w = 0; w < W; w++) begin
      if (pick[w]) begin
        pick_warp = warp_id_t'(w);
      end
    end
  end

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

  // stall reason of a pick that finds no candidate, the furthest warp's obstacle
  logic          [W-1:0] stall_other;
  logic          [W-1:0] stall_stack;
  logic          [W-1:0] stall_buffer;
  logic          [W-1:0] stall_scoreboard;
  logic          [W-1:0] stall_credit;
  logic          [W-1:0] reach_stack;
  logic          [W-1:0] reach_buffer;
  logic          [W-1:0] reach_scoreboard;
  logic          [W-1:0] reach_credit;
  logic          [W-1:0] reach_collector;
  stall_reason_e         pick_stall;

  always_comb begin
    for (int w = 0; w < W; w++) begin
      stall_other[w] = held_q[w] | demote_block[w] | warp_flushing[w];
      stall_stack[w] = stack_wait_q[w] | control_barred[w] | control_flight[w];
      stall_buffer[w] = ~inst_valid[w];
      stall_scoreboard[w] = ~inst_ready[w];
      stall_credit[w] = |(need_port[w] & ~credit_free);
    end

    reach_stack = warp_run_q & ~stall_other;
    reach_buffer = reach_stack & ~stall_stack;
    reach_scoreboard = reach_buffer & ~stall_buffer;
    reach_credit = reach_scoreboard & ~stall_scoreboard;
    reach_collector = reach_credit & ~stall_credit;

    if (warp_run_q == '0) begin
      pick_stall = StallNoWarp;
    end else if (|reach_collector) begin
      pick_stall = StallCollector;
    end else if (|reach_credit) begin
      pick_stall = StallCredit;
    end else if (|reach_scoreboard) begin
      pick_stall = StallScoreboard;
    end else if (|reach_buffer) begin
      pick_stall = StallBuffer;
    end else if (|reach_stack) begin
      pick_stall = StallStack;
    end else begin
      pick_stall = StallOther;
    end
  end

  // greedy warp and ready-wait counters
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      greedy_valid_q <= 1'b0;
      greedy_q <= '0;
      issue_wait_q <= '0;
      starve_above_q <= '0;
    end else begin
      if (|starved) begin
        starve_above_q <= W'(lower_or((2 * W)'(pick)));
      end

      if (pick_any) begin
        if (!(greedy_valid_q && greedy_run && (greedy_barred || greedy_candidate))) begin
          greedy_valid_q <= 1'b1;
          greedy_q <= pick_warp;
        end
      end else if (greedy_valid_q && !greedy_run) begin
        greedy_valid_q <= 1'b0;
      end

      // a warp held back only by a collector or a port credit keeps its count without adding to it
      for (int w = 0; w < W; w++) begin
        if (pick[w] || !eligible[w]) begin
          issue_wait_q[w] <= '0;
        end else if (candidate[w] && issue_wait_q[w] < IssueWaitWidth'(IssueBound)) begin
          issue_wait_q[w] <= issue_wait_q[w] + 1'b1;
        end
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

  // issue register copies, one per group of readers
  typedef struct packed {
    warp_id_t  warp;
    entry_id_t entry;
    logic      fault;
    opcode_e   opcode;
    port_e     port;
  } collect_copy_t;

  typedef struct packed {
    warp_id_t                  warp;
    slot_id_t                  slot;
    logic                      slot_valid;
    lane_mask_t                mask;
    logic [NumSources-1:0]     src_valid;
    reg_idx_t [NumSources-1:0] src;
  } collect_read_copy_t;

  typedef struct packed {
    warp_id_t warp;
    logic     fault;
    opcode_e  opcode;
    port_e    port;
  } simt_copy_t;

  typedef struct packed {
    warp_id_t                  warp;
    slot_id_t                  slot;
    logic                      slot_valid;
    logic [NumSources-1:0]     src_valid;
    reg_idx_t [NumSources-1:0] src;
  } rfc_copy_t;

  logic               issue_copy_collect_valid_q;
  collect_copy_t      issue_copy_collect_q;
  collect_read_copy_t issue_copy_collect_read_q;
  logic               issue_copy_simt_valid_q;
  simt_copy_t         issue_copy_simt_q;
  logic               issue_copy_rfc_valid_q;
  rfc_copy_t          issue_copy_rfc_q;

  // decode ignores a pop of a buffer that it empties in the same cycle
  assign sched_decode_pop_valid = select_ok;
  assign sched_decode_pop_warp  = pick_warp_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_issue_valid <= 1'b0;
      sched_issue <= '0;
      issue_collector_q <= 1'b0;
      sched_trace_issue_valid <= 1'b0;
      sched_trace_issue <= '0;
      sched_trace_stall_valid <= 1'b0;
      sched_trace_stall <= StallNoWarp;
      sched_event_issued <= 1'b0;
      post_valid_q <= 1'b0;
      post_warp_q <= '0;
      post_control_q <= 1'b0;
      issue_copy_collect_valid_q <= 1'b0;
      issue_copy_collect_q <= '0;
      issue_copy_collect_read_q <= '0;
      issue_copy_simt_valid_q <= 1'b0;
      issue_copy_simt_q <= '0;
      issue_copy_rfc_valid_q <= 1'b0;
      issue_copy_rfc_q <= '0;
    end else begin
      sched_issue_valid <= select_ok;
      issue_copy_collect_valid_q <= select_ok;
      issue_copy_simt_valid_q <= select_ok;
      issue_copy_rfc_valid_q <= select_ok;
      sched_trace_issue_valid <= select_ok;
      sched_trace_stall_valid <= !select_ok;
      sched_trace_stall <= pick_valid_q ? StallCancel : pick_stall_q;
      sched_event_issued <= select_ok;
      issue_collector_q <= select_ok & pick_collector_q;
      if (select_ok) begin
        sched_issue <= select_issue;

        issue_copy_collect_q.warp <= select_issue.warp;
        issue_copy_collect_q.entry <= select_issue.entry;
        issue_copy_collect_q.fault <= select_head.fault;
        issue_copy_collect_q.opcode <= select_head.opcode;
        issue_copy_collect_q.port <= select_head.port;

        issue_copy_collect_read_q.warp <= select_issue.warp;
        issue_copy_collect_read_q.slot <= select_issue.slot;
        issue_copy_collect_read_q.slot_valid <= select_issue.slot_valid;
        issue_copy_collect_read_q.mask <= select_mask;
        issue_copy_collect_read_q.src_valid <= select_head.src_valid;
        issue_copy_collect_read_q.src <= select_head.src;

        issue_copy_simt_q.warp <= select_issue.warp;
        issue_copy_simt_q.fault <= select_head.fault;
        issue_copy_simt_q.opcode <= select_head.opcode;
        issue_copy_simt_q.port <= select_head.port;

        issue_copy_rfc_q.warp <= select_issue.warp;
        issue_copy_rfc_q.slot <= select_issue.slot;
        issue_copy_rfc_q.slot_valid <= select_issue.slot_valid;
        issue_copy_rfc_q.src_valid <= select_head.src_valid;
        issue_copy_rfc_q.src <= select_head.src;

        sched_trace_issue.warp <= global_warp(pick_warp_q, PartitionId);
        sched_trace_issue.entry <= select_issue.entry;
        sched_trace_issue.seq <= select_issue.seq;
        sched_trace_issue.pc <= select_head.pc;
        sched_trace_issue.mask <= select_mask;
        sched_trace_issue.opcode <= select_head.opcode;
      end

      post_valid_q <= sched_issue_valid;
      post_warp_q <= sched_issue.warp;
      post_control_q <= sched_issue.inst.port == PortCtrl;
    end
  end

  // A copy holds only the fields that its readers decode and takes the others from sched_issue,
  // because synthesis keeps every copy flop, read or not.
  always_comb begin
    sched_collect_issue = sched_issue;
    sched_collect_issue.warp = issue_copy_collect_q.warp;
    sched_collect_issue.entry = issue_copy_collect_q.entry;
    sched_collect_issue.inst.fault = issue_copy_collect_q.fault;
    sched_collect_issue.inst.opcode = issue_copy_collect_q.opcode;
    sched_collect_issue.inst.port = issue_copy_collect_q.port;

    sched_collect_read_issue = sched_issue;
    sched_collect_read_issue.warp = issue_copy_collect_read_q.warp;
    sched_collect_read_issue.slot = issue_copy_collect_read_q.slot;
    sched_collect_read_issue.slot_valid = issue_copy_collect_read_q.slot_valid;
    sched_collect_read_issue.mask = issue_copy_collect_read_q.mask;
    sched_collect_read_issue.inst.src_valid = issue_copy_collect_read_q.src_valid;
    sched_collect_read_issue.inst.src = issue_copy_collect_read_q.src;

    sched_simt_issue = sched_issue;
    sched_simt_issue.warp = issue_copy_simt_q.warp;
    sched_simt_issue.inst.fault = issue_copy_simt_q.fault;
    sched_simt_issue.inst.opcode = issue_copy_simt_q.opcode;
    sched_simt_issue.inst.port = issue_copy_simt_q.port;

    sched_rfc_issue = sched_issue;
    sched_rfc_issue.warp = issue_copy_rfc_q.warp;
    sched_rfc_issue.slot = issue_copy_rfc_q.slot;
    sched_rfc_issue.slot_valid = issue_copy_rfc_q.slot_valid;
    sched_rfc_issue.inst.src_valid = issue_copy_rfc_q.src_valid;
    sched_rfc_issue.inst.src = issue_copy_rfc_q.src;
  end

  assign sched_collect_issue_valid = issue_copy_collect_valid_q;
  assign sched_simt_issue_valid = issue_copy_simt_valid_q;
  assign sched_rfc_issue_valid = issue_copy_rfc_valid_q;

  // the shared sfu credit of the half-rate variant is taken in the cycle it is offered
  assign sched_arb_sfu_take = pick_any & pick_port[SharedSfu];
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

  // promotion candidates, longest pending first
  logic     [W-1:0][W-1:0] pending_older_q;
  logic     [W-1:0]        promotable;
  logic     [W-1:0]        promote_oldest;
  logic     [S-1:0]        slot_open;
  logic     [S-1:0]        slot_flushing;
  logic     [S-1:0]        slot_vacant;
  logic                    promote_any;
  warp_id_t                promote_warp;
  slot_id_t                promote_slot;

  assign promotable = live & ~warp_bound_q & ~simt_sched_wait_long & ~sb_sched_wait_long
                    & ~launch_hit;

  always_comb begin
    for (int s = 0; s < S; s++) begin
      slot_open[s] = slot_state_q[s] == SlotFree && slot_settle_q[s] == '0
                   && rfc_sched_slot_clean[s];
      slot_flushing[s] = slot_state_q[s] == SlotFlush;
      slot_vacant[s] = slot_state_q[s] == SlotFree;
    end

    for (int i = 0; i < W; i++) begin
      logic older;
      older = 1'b0;
      for (int j = 0; j < W; j++) begin
        older |= promotable[j] & pending_older_q[j][i];
      end
      promote_oldest[i] = promotable[i] & ~older;
    end

    promote_any  = |promotable && |slot_open;
    promote_warp = '0;
    for (int w = W - 1; w >= 0; w--) begin
      if (promote_oldest[w]) begin
        promote_warp = warp_id_t'(w);
      end
    end
    promote_slot = '0;
    for (int s = S - 1; s >= 0; s--) begin
      if (slot_open[s]) begin
        promote_slot = slot_id_t'(s);
      end
    end
  end

  // quantum, counted while a promotable warp finds every slot busy
  logic [QuantumWidth-1:0] quantum_count_q;
  logic                    quantum_wait;
  logic                    quantum_over;

  assign quantum_wait = |promotable && !(|slot_vacant) && !(|slot_flushing);
  assign quantum_over = quantum_wait && quantum_count_q >= ctrl.quantum;

  // demotion choice, urgent before quantum
  logic     [W-1:0] demotable;
  logic     [W-1:0] demote_urgent;
  logic     [S-1:0] slot_demotable;
  logic     [S-1:0] slot_longest;
  logic             demote_any;
  warp_id_t         demote_warp;
  logic             demote_quantum;
  logic             demote_run;
  logic             demote_barred;
  logic             demote_ended;
  logic             demote_killed;

  always_comb begin
    for (int w = 0; w < W; w++) begin
      demotable[w] = warp_run_q[w];
      demote_urgent[w] = demotable[w] & (warp_kill[w] | ended[w] | sb_sched_wait_long[w]
                       | simt_sched_wait_long[w]);
    end

    for (int s = 0; s < S; s++) begin
      slot_demotable[s] = slot_state_q[s] == SlotRun
                        && (slot_warp_q[s] <= LastWarp ? demotable[slot_warp_q[s]] : 1'b0);
    end
    for (int i = 0; i < S; i++) begin
      logic older;
      older = 1'b0;
      for (int j = 0; j < S; j++) begin
        older |= slot_demotable[j] & slot_older_q[j][i];
      end
      slot_longest[i] = slot_demotable[i] & ~older;
    end

    demote_any = 1'b0;
    demote_quantum = 1'b0;
    demote_warp = '0;
    for (int w = W - 1; w >= 0; w--) begin
      if (demote_urgent[w]) begin
        demote_any  = 1'b1;
        demote_warp = warp_id_t'(w);
      end
    end
    if (!demote_any && quantum_over) begin
      for (int s = S - 1; s >= 0; s--) begin
        if (slot_longest[s]) begin
          demote_any = 1'b1;
          demote_quantum = 1'b1;
          demote_warp = slot_warp_q[s];
        end
      end
    end
  end

  // state of the chosen warp, zero past the last warp
  always_comb begin
    demote_run = 1'b0;
    demote_barred = 1'b0;
    demote_ended = 1'b0;
    demote_killed = 1'b0;
    demote_slot = '0;
    if (demote_warp_q <= LastWarp) begin
      demote_run = warp_run_q[demote_warp_q];
      demote_barred = barred[demote_warp_q];
      demote_ended = ended[demote_warp_q];
      demote_killed = warp_kill[demote_warp_q];
      demote_slot = warp_slot_q[demote_warp_q];
    end
  end

  assign demote_commit = demote_req_q & demote_run & ~demote_barred;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      demote_req_q <= 1'b0;
      demote_warp_q <= '0;
      demote_quantum_q <= 1'b0;
      quantum_count_q <= '0;
    end else begin
      // a chosen warp is held, and not picked, until it leaves the stages and commits
      if (!(demote_req_q && !demote_commit && demote_run)) begin
        demote_req_q <= demote_any & ~(demote_commit & demote_warp == demote_warp_q);
        demote_warp_q <= demote_warp;
        demote_quantum_q <= demote_quantum;
      end

      if (!quantum_wait || (demote_commit && demote_quantum_q)) begin
        quantum_count_q <= '0;
      end else if (quantum_count_q != '1) begin
        quantum_count_q <= quantum_count_q + 1'b1;
      end
    end
  end

  // slot and warp binding
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_state_q <= '{default: SlotFree};
      slot_warp_q <= '0;
      slot_settle_q <= '0;
      slot_older_q <= '0;
      warp_bound_q <= '0;
      warp_run_q <= '0;
      warp_slot_q <= '0;
      sched_rfc_bind_valid <= 1'b0;
      sched_rfc_bind_slot <= '0;
      sched_rfc_bind_warp <= '0;
      sched_rfc_flush_valid <= 1'b0;
      sched_rfc_flush_slot <= '0;
      sched_rfc_flush_drop <= 1'b0;
    end else begin
      sched_rfc_bind_valid  <= promote_any;
      sched_rfc_flush_valid <= demote_commit;

      for (int s = 0; s < S; s++) begin
        if (slot_settle_q[s] != '0) begin
          slot_settle_q[s] <= slot_settle_q[s] - 1'b1;
        end
        if (slot_state_q[s] == SlotFlush && slot_settle_q[s] == '0 && rfc_sched_slot_clean[s]) begin
          slot_state_q[s] <= SlotFree;
          warp_bound_q[slot_warp_q[s]] <= 1'b0;
        end
      end

      if (demote_commit) begin
        slot_state_q[demote_slot] <= SlotFlush;
        slot_settle_q[demote_slot] <= SettleWidth'(FlushSettle);
        warp_run_q[demote_warp_q] <= 1'b0;
        sched_rfc_flush_slot <= demote_slot;
        // a warp whose lanes have all exited has dead registers, a trapped one keeps them
        sched_rfc_flush_drop <= demote_ended & ~demote_killed;
      end

      if (promote_any) begin
        slot_state_q[promote_slot] <= SlotRun;
        slot_warp_q[promote_slot] <= promote_warp;
        warp_bound_q[promote_warp] <= 1'b1;
        warp_run_q[promote_warp] <= 1'b1;
        warp_slot_q[promote_warp] <= promote_slot;
        sched_rfc_bind_slot <= promote_slot;
        sched_rfc_bind_warp <= promote_warp;
        for (int j = 0; j < S; j++) begin
          slot_older_q[promote_slot][j] <= 1'b0;
          if (slot_id_t'(j) != promote_slot) begin
            slot_older_q[j][promote_slot] <= 1'b1;
          end
        end
      end
    end
  end

  // pending order: a launched or demoted warp goes to the back
  logic [W-1:0] demoted;

  always_comb begin
    demoted = '0;
    demoted[demote_warp_q] = demote_commit;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_older_q <= '0;
    end else begin
      for (int i = 0; i < W; i++) begin
        for (int j = 0; j < W; j++) begin
          if (launch_hit[i]) begin
            pending_older_q[i][j] <= 1'b0;
          end else if (launch_hit[j]) begin
            pending_older_q[i][j] <= 1'b1;
          end else if (demoted[i]) begin
            pending_older_q[i][j] <= 1'b0;
          end else if (demoted[j]) begin
            pending_older_q[i][j] <= 1'b1;
          end
        end
      end
    end
  end

  // outputs
  always_comb begin
    for (int s = 0; s < S; s++) begin
      sched_slot_valid[s] = slot_state_q[s] != SlotFree;
    end
  end

  assign sched_slot_warp = slot_warp_q;
  assign sched_warp_active = warp_bound_q;
  assign sched_warp_slot = warp_slot_q;
  assign sched_fetch_eligible = warp_run_q & ~sb_sched_wait_long & ~warp_kill;

endmodule
