module orw_scoreboard
  import orw_pkg::*;
  import orw_sched_pkg::*;
#(
    parameter bit PartitionId = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // warps
    input logic                            launch_valid,
    // verilator lint_off UNUSEDSIGNAL
    // only the warp number of a launch matters here
    input launch_t                         launch,
    // verilator lint_on UNUSEDSIGNAL
    input logic    [WarpsPerPartition-1:0] warp_kill,
    input logic    [WarpsPerPartition-1:0] trap_sb_watchdog,

    // instruction buffer heads
    input logic  [WarpsPerPartition-1:0] decode_sched_head_valid,
    input inst_t [WarpsPerPartition-1:0] decode_sched_head,
    input logic  [WarpsPerPartition-1:0] decode_sched_next_valid,
    input inst_t [WarpsPerPartition-1:0] decode_sched_next,
    input pc_t   [WarpsPerPartition-1:0] decode_sb_next_pc,

    // issue
    input logic   sched_issue_valid,
    input issue_t sched_issue,

    // collectors
    input logic      [NumCollectors-1:0]                 collect_sb_war_valid,
    input warp_id_t  [NumCollectors-1:0]                 collect_sb_war_warp,
    input reg_idx_t  [NumCollectors-1:0][NumSources-1:0] collect_sb_war_reg,
    input logic      [NumCollectors-1:0][NumSources-1:0] collect_sb_war_pending,
    input logic                                          collect_sb_drop_valid,
    input warp_id_t                                      collect_sb_drop_warp,
    input entry_id_t                                     collect_sb_drop_entry,

    // write-back
    input  tag_t     [ResultPorts-1:0] wb_sb_lookup_tag,
    output logic     [ResultPorts-1:0] sb_wb_lookup_dst_valid,
    output logic     [ResultPorts-1:0] sb_wb_lookup_dst_predicate,
    output reg_idx_t [ResultPorts-1:0] sb_wb_lookup_dst,
    output hint_t    [ResultPorts-1:0] sb_wb_lookup_hint,
    input  logic     [ResultBuses-1:0] wb_sb_release_valid,
    input  tag_t     [ResultBuses-1:0] wb_sb_release_tag,
    input  logic     [ResultBuses-1:0] wb_sb_release_poison,
    input  logic     [ResultBuses-1:0] wb_sb_wake_valid,
    input  tag_t     [ResultBuses-1:0] wb_sb_wake_tag,
    input  logic     [ResultBuses-1:0] wb_sb_stall_valid,
    input  tag_t     [ResultBuses-1:0] wb_sb_stall_tag,

    // control instructions
    input logic                               simt_sb_complete_valid,
    input warp_id_t                           simt_sb_complete_warp,
    input entry_id_t                          simt_sb_complete_entry,
    input logic                               simt_sb_complete_fault,
    input cause_e                             simt_sb_complete_cause,
    input lane_mask_t [WarpsPerPartition-1:0] simt_sched_active,

    // scheduler
    output logic      [WarpsPerPartition-1:0]                     sb_sched_ready,
    output logic      [WarpsPerPartition-1:0]                     sb_sched_next_ready,
    output logic      [WarpsPerPartition-1:0][PendingEntries-1:0] sb_sched_depend,
    output logic      [WarpsPerPartition-1:0][PendingEntries-1:0] sb_sched_next_depend,
    output logic      [WarpsPerPartition-1:0][PendingEntries-1:0] sb_sched_pending,
    output logic      [WarpsPerPartition-1:0]                     sb_sched_fault,
    output logic      [WarpsPerPartition-1:0]                     sb_sched_wait_long,
    output entry_id_t [WarpsPerPartition-1:0]                     sb_sched_entry,
    output seq_t      [WarpsPerPartition-1:0]                     sb_sched_seq,
    output logic      [WarpsPerPartition-1:0]                     sb_sched_stopped,
    output logic      [WarpsPerPartition-1:0][PendingEntries-1:0] sb_squash,
    output logic      [WarpsPerPartition-1:0]                     sb_part_drained,

    // trace and traps
    output logic          sb_trace_retire_valid,
    output trace_retire_t sb_trace_retire,
    output logic          sb_trap_event_valid,
    output trap_event_t   sb_trap_event
);

  localparam int W = WarpsPerPartition;
  localparam int E = PendingEntries;
  localparam int Readers = NumCollectors + WarShadows + 1;
  localparam int NextReaders = Readers + 1;

  // pending entries
  logic       [W-1:0][E-1:0] valid_q;
  logic       [W-1:0][E-1:0] done_q;
  logic       [W-1:0][E-1:0] woken_q;
  logic       [W-1:0][E-1:0] fault_q;
  cause_e     [W-1:0][E-1:0] cause_q;
  sb_entry_t  [W-1:0][E-1:0] entry_q;
  pc_t        [W-1:0][E-1:0] pc_q;
  lane_mask_t [W-1:0][E-1:0] mask_q;

  // per-warp state
  entry_id_t  [W-1:0]        head_q;
  entry_id_t  [W-1:0]        tail_q;
  seq_t       [W-1:0]        issue_seq_q;
  seq_t       [W-1:0]        retire_seq_q;
  logic       [W-1:0]        retire_grant_q;
  logic       [W-1:0]        stopped_q;
  logic       [W-1:0]        trapped_q;
  logic       [W-1:0]        watchdog_q;
  logic       [W-1:0][E-1:0] squash_q;
  logic       [W-1:0]        head_done_q;
  logic       [W-1:0]        head_fault_q;

  // events of this cycle
  logic       [W-1:0]        launch_hit;
  logic       [W-1:0]        alloc_hit;
  logic       [W-1:0][E-1:0] complete_hit;
  logic       [W-1:0][E-1:0] wake_hit;
  logic       [W-1:0][E-1:0] stall_hit;
  logic       [W-1:0][E-1:0] done_now;
  logic       [W-1:0][E-1:0] woken_now;
  logic       [W-1:0][E-1:0] fault_hit;
  cause_e     [W-1:0][E-1:0] fault_cause;
  logic       [W-1:0][E-1:0] squash_d;
  logic       [W-1:0]        retire_request;
  logic       [W-1:0]        retire_grant;
  logic       [W-1:0]        trap_request;
  logic       [W-1:0]        trap_grant;
  logic       [W-1:0]        head_done_d;
  logic       [W-1:0]        head_fault_d;

  // launch and allocation
  always_comb begin
    for (int w = 0; w < W; w++) begin
      launch_hit[w] = launch_valid && warp_in_partition(launch.warp, PartitionId) &&
          local_warp(launch.warp, PartitionId) == warp_id_t'(w);
      alloc_hit[w] = sched_issue_valid && sched_issue.warp == warp_id_t'(w);
    end
  end

  // completions, poison and drops
  always_comb begin
    complete_hit = '0;
    fault_hit = '0;
    for (int w = 0; w < W; w++) begin
      for (int e = 0; e < E; e++) begin
        fault_cause[w][e] = CausePoison;
      end
    end

    for (int b = 0; b < ResultBuses; b++) begin
      if (wb_sb_release_valid[b] && !wb_sb_release_tag[b].simt) begin
        complete_hit[wb_sb_release_tag[b].warp][wb_sb_release_tag[b].entry] = 1'b1;
        if (wb_sb_release_poison[b]) begin
          fault_hit[wb_sb_release_tag[b].warp][wb_sb_release_tag[b].entry] = 1'b1;
        end
      end
    end

    if (simt_sb_complete_valid) begin
      complete_hit[simt_sb_complete_warp][simt_sb_complete_entry] = 1'b1;
      if (simt_sb_complete_fault) begin
        fault_hit[simt_sb_complete_warp][simt_sb_complete_entry]   = 1'b1;
        fault_cause[simt_sb_complete_warp][simt_sb_complete_entry] = simt_sb_complete_cause;
      end
    end

    if (collect_sb_drop_valid) begin
      complete_hit[collect_sb_drop_warp][collect_sb_drop_entry] = 1'b1;
    end
  end

  // early wake-ups from write-back, withdrawn while the result waits in stage 1
  always_comb begin
    wake_hit  = '0;
    stall_hit = '0;
    for (int b = 0; b < ResultBuses; b++) begin
      if (wb_sb_wake_valid[b] && !wb_sb_wake_tag[b].simt) begin
        wake_hit[wb_sb_wake_tag[b].warp][wb_sb_wake_tag[b].entry] = 1'b1;
      end
      if (wb_sb_stall_valid[b] && !wb_sb_stall_tag[b].simt) begin
        stall_hit[wb_sb_stall_tag[b].warp][wb_sb_stall_tag[b].entry] = 1'b1;
      end
    end
    done_now  = done_q | complete_hit;
    woken_now = (woken_q & ~stall_hit) | wake_hit;
  end

  // oldest fault and the entries younger than it
  always_comb begin
    for (int w = 0; w < W; w++) begin
      logic      found;
      entry_id_t fault_age;

      found = 1'b0;
      fault_age = '0;
      for (int a = 0; a < E; a++) begin
        entry_id_t e;
        e = head_q[w] + entry_id_t'(a);
        if (!found && valid_q[w][e] && fault_q[w][e]) begin
          found = 1'b1;
          fault_age = entry_id_t'(a);
        end
      end

      for (int e = 0; e < E; e++) begin
        entry_id_t age;
        age = entry_id_t'(e) - head_q[w];
        squash_d[w][e] = valid_q[w][e] & (trapped_q[w] | (found & (age > fault_age)));
      end
    end
  end

  // Retire and trap requests at the head. A launch finds its warp drained, with no done head, so
  // the retire request leaves the launch out to keep its decode off the retire order.
  always_comb begin
    for (int w = 0; w < W; w++) begin
      retire_request[w] = head_done_q[w] & (~head_fault_q[w] | trapped_q[w]);
      trap_request[w]   = (watchdog_q[w] | (head_fault_q[w] & ~trapped_q[w])) & ~launch_hit[w];
    end
  end

  // head state for the next cycle, taken from the entry after the head when it retires
  always_comb begin
    for (int w = 0; w < W; w++) begin
      logic      [1:0] done_next;
      logic      [1:0] fault_next;
      entry_id_t       slot;

      for (int n = 0; n < 2; n++) begin
        slot = head_q[w] + entry_id_t'(n);
        if (alloc_hit[w] && tail_q[w] == slot) begin
          done_next[n]  = sched_issue.inst.fault;
          fault_next[n] = sched_issue.inst.fault;
        end else begin
          done_next[n]  = valid_q[w][slot] & (done_q[w][slot] | complete_hit[w][slot]);
          fault_next[n] = valid_q[w][slot] & (fault_q[w][slot] | fault_hit[w][slot]);
        end
      end

      head_done_d[w]  = !launch_hit[w] && done_next[retire_grant[w]];
      head_fault_d[w] = !launch_hit[w] && fault_next[retire_grant[w]];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_done_q  <= '0;
      head_fault_q <= '0;
    end else begin
      head_done_q  <= head_done_d;
      head_fault_q <= head_fault_d;
    end
  end

  // entry table
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      done_q  <= '0;
      woken_q <= '0;
      fault_q <= '0;
      for (int w = 0; w < W; w++) begin
        for (int e = 0; e < E; e++) begin
          cause_q[w][e] <= CauseNone;
        end
      end
      entry_q  <= '0;
      squash_q <= '0;
    end else begin
      squash_q <= squash_d;
      for (int w = 0; w < W; w++) begin
        // an entry allocated after its warp stopped is squashed from the start
        if (alloc_hit[w] && (stopped_q[w] || trapped_q[w])) begin
          squash_q[w][tail_q[w]] <= 1'b1;
        end
        for (int e = 0; e < E; e++) begin
          if (launch_hit[w]) begin
            valid_q[w][e] <= 1'b0;
            done_q[w][e]  <= 1'b0;
            woken_q[w][e] <= 1'b0;
            fault_q[w][e] <= 1'b0;
          end else if (alloc_hit[w] && tail_q[w] == entry_id_t'(e)) begin
            valid_q[w][e] <= 1'b1;
            done_q[w][e]  <= sched_issue.inst.fault;
            woken_q[w][e] <= 1'b0;
            fault_q[w][e] <= sched_issue.inst.fault;
            cause_q[w][e] <= sched_issue.inst.cause;
            entry_q[w][e] <= sb_entry_of(sched_issue.inst);
          end else begin
            if (retire_grant[w] && head_q[w] == entry_id_t'(e)) begin
              valid_q[w][e] <= 1'b0;
            end
            if (complete_hit[w][e]) begin
              done_q[w][e] <= 1'b1;
            end
            woken_q[w][e] <= woken_now[w][e];
            if (fault_hit[w][e]) begin
              fault_q[w][e] <= 1'b1;
              cause_q[w][e] <= fault_cause[w][e];
            end
          end
        end
      end
    end
  end

  // record data, read only by the trap event
  always_ff @(posedge clk) begin
    for (int w = 0; w < W; w++) begin
      for (int e = 0; e < E; e++) begin
        if (alloc_hit[w] && tail_q[w] == entry_id_t'(e)) begin
          pc_q[w][e]   <= sched_issue.inst.pc;
          mask_q[w][e] <= sched_issue.mask;
        end
      end
    end
  end

  // pointers, sequence numbers and trap state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q <= '0;
      tail_q <= '0;
      issue_seq_q <= '0;
      retire_seq_q <= '0;
      retire_grant_q <= '0;
      stopped_q <= '0;
      trapped_q <= '0;
      watchdog_q <= '0;
    end else begin
      for (int w = 0; w < W; w++) begin
        if (launch_hit[w]) begin
          head_q[w] <= '0;
          tail_q[w] <= '0;
          issue_seq_q[w] <= '0;
          retire_seq_q[w] <= '0;
          retire_grant_q[w] <= 1'b0;
          stopped_q[w] <= 1'b0;
          trapped_q[w] <= 1'b0;
          watchdog_q[w] <= 1'b0;
        end else begin
          if (alloc_hit[w]) begin
            tail_q[w] <= tail_q[w] + 1'b1;
            issue_seq_q[w] <= issue_seq_q[w] + 1'b1;
          end
          if (retire_grant[w]) begin
            head_q[w] <= head_q[w] + 1'b1;
          end

          // the count of retires follows one cycle behind the grant
          retire_grant_q[w] <= retire_grant[w];
          if (retire_grant_q[w]) begin
            retire_seq_q[w] <= retire_seq_q[w] + 1'b1;
          end

          if (|(fault_hit[w] & valid_q[w]) || (alloc_hit[w] && sched_issue.inst.fault)
              || trap_sb_watchdog[w] || warp_kill[w]) begin
            stopped_q[w] <= 1'b1;
          end

          if (trap_grant[w]) begin
            trapped_q[w]  <= 1'b1;
            watchdog_q[w] <= 1'b0;
          end else if (trap_sb_watchdog[w] && !trapped_q[w]) begin
            trapped_q[w]  <= 1'b1;
            watchdog_q[w] <= 1'b1;
          end else if (warp_kill[w]) begin
            trapped_q[w] <= 1'b1;
          end
        end
      end
    end
  end

  // hazard checks of each head and of the entry behind it
  logic   [         W-1:0]        ready_d;
  logic   [         W-1:0]        next_ready_d;
  logic   [         W-1:0][E-1:0] depend_d;
  logic   [         W-1:0][E-1:0] next_depend_d;
  logic   [         W-1:0]        wait_long_d;
  issue_t [WarShadows-1:0]        shadow_q;
  logic   [WarShadows-1:0]        shadow_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_valid_q <= '0;
      shadow_q <= '0;
    end else begin
      shadow_valid_q[0] <= sched_issue_valid && inst_needs_collector(sched_issue.inst);
      shadow_q[0] <= sched_issue;
      for (int s = 1; s < WarShadows; s++) begin
        shadow_valid_q[s] <= shadow_valid_q[s-1];
        shadow_q[s] <= shadow_q[s-1];
      end
    end
  end

  for (genvar w = 0; w < W; w++) begin : g_hazard
    logic      [            E:0]                 entry_valid;
    logic      [            E:0]                 entry_busy;
    logic      [            E:0]                 entry_woken;
    sb_entry_t [            E:0]                 entry;
    logic      [          E-1:0]                 in_use;
    logic      [          E-1:0]                 free_entries;
    logic                                        two_free;
    logic      [    Readers-1:0][NumSources-1:0] reader_pending;
    reg_idx_t  [    Readers-1:0][NumSources-1:0] reader_reg;
    logic      [NextReaders-1:0][NumSources-1:0] next_reader_pending;
    reg_idx_t  [NextReaders-1:0][NumSources-1:0] next_reader_reg;
    logic                                        issuing;
    logic                                        ready;
    logic                                        head_blocks_next;
    logic                                        next_valid;
    logic                                        next_ready;
    // verilator lint_off UNUSEDSIGNAL
    // the issuing instruction and the head never wake, and the head's long wait is reported
    logic      [            E:0]                 depend;
    logic      [          E+1:0]                 next_depend;
    logic                                        unused_long;
    // verilator lint_on UNUSEDSIGNAL

    // the issuing instruction stands in as a ninth entry until it is written
    assign issuing = alloc_hit[w];
    assign entry_valid = {issuing, valid_q[w]};
    assign entry_busy = {issuing & ~sched_issue.inst.fault, valid_q[w] & ~done_now[w]};
    assign entry_woken = {1'b0, woken_now[w]};
    assign entry = {sb_entry_of(sched_issue.inst), entry_q[w]};
    assign in_use = valid_q[w] | (issuing ? E'(1) << tail_q[w] : '0);

    // the entry behind the head needs the two entries from the tail on
    assign free_entries = ~in_use;
    assign two_free = |(free_entries & ~(free_entries & (~free_entries + 1'b1)));

    always_comb begin
      for (int c = 0; c < NumCollectors; c++) begin
        for (int s = 0; s < NumSources; s++) begin
          reader_pending[c][s] = collect_sb_war_valid[c] && collect_sb_war_warp[c] == warp_id_t'(w)
                               && collect_sb_war_pending[c][s];
          reader_reg[c][s] = collect_sb_war_reg[c][s];
        end
      end
      for (int r = 0; r < WarShadows; r++) begin
        for (int s = 0; s < NumSources; s++) begin
          reader_pending[NumCollectors+r][s] = shadow_valid_q[r]
              && shadow_q[r].warp == warp_id_t'(w) && shadow_q[r].inst.src_valid[s];
          reader_reg[NumCollectors+r][s] = shadow_q[r].inst.src[s];
        end
      end
      for (int s = 0; s < NumSources; s++) begin
        reader_pending[Readers-1][s] = issuing && inst_needs_collector(sched_issue.inst) &&
            sched_issue.inst.src_valid[s];
        reader_reg[Readers-1][s] = sched_issue.inst.src[s];
      end

      // the head's sources are unread when the entry behind it issues
      next_reader_pending[Readers-1:0] = reader_pending;
      next_reader_reg[Readers-1:0] = reader_reg;
      for (int s = 0; s < NumSources; s++) begin
        next_reader_pending[NextReaders-1][s] = inst_needs_collector(decode_sched_head[w]) &&
            decode_sched_head[w].src_valid[s];
        next_reader_reg[NextReaders-1][s] = decode_sched_head[w].src[s];
      end
    end

    orw_scoreboard_hazard #(
        .Entries(E + 1),
        .Readers(Readers)
    ) u_hazard (
        .head_valid    (decode_sched_head_valid[w]),
        .head          (decode_sched_head[w]),
        .entry_valid   (entry_valid),
        .entry_busy    (entry_busy),
        .entry_woken   (entry_woken),
        .entry         (entry),
        .entry_free    (~&in_use),
        .reader_pending(reader_pending),
        .reader_reg    (reader_reg),
        .ready         (ready),
        .wait_long     (wait_long_d[w]),
        .depend        (depend)
    );

    // the head counts as a pending entry that has not woken
    assign head_blocks_next = decode_sched_head[w].fault || decode_sched_head[w].port == PortCtrl;
    assign next_valid = decode_sched_head_valid[w] & decode_sched_next_valid[w] & ~head_blocks_next;

    orw_scoreboard_hazard #(
        .Entries(E + 2),
        .Readers(NextReaders)
    ) u_next_hazard (
        .head_valid    (next_valid),
        .head          (decode_sched_next[w]),
        .entry_valid   ({1'b1, entry_valid}),
        .entry_busy    ({1'b1, entry_busy}),
        .entry_woken   ({1'b0, entry_woken}),
        .entry         ({sb_entry_of(decode_sched_head[w]), entry}),
        .entry_free    (two_free),
        .reader_pending(next_reader_pending),
        .reader_reg    (next_reader_reg),
        .ready         (next_ready),
        .wait_long     (unused_long),
        .depend        (next_depend)
    );

    assign ready_d[w] = ready & ~stopped_q[w] & ~trapped_q[w] & ~warp_kill[w]
                      & ~(issuing & sched_issue.inst.fault) & ~launch_hit[w];
    assign next_ready_d[w] = next_ready & ~stopped_q[w] & ~trapped_q[w] & ~warp_kill[w]
                           & ~(issuing & sched_issue.inst.fault) & ~launch_hit[w];
    assign depend_d[w] = depend[E-1:0];
    assign next_depend_d[w] = next_depend[E-1:0];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sb_sched_ready <= '0;
      sb_sched_next_ready <= '0;
      sb_sched_depend <= '0;
      sb_sched_next_depend <= '0;
      sb_sched_wait_long <= '0;
      sb_part_drained <= '1;
    end else begin
      sb_sched_ready <= ready_d;
      sb_sched_next_ready <= next_ready_d;
      sb_sched_depend <= depend_d;
      sb_sched_next_depend <= next_depend_d;
      sb_sched_wait_long <= wait_long_d;
      for (int w = 0; w < W; w++) begin
        sb_part_drained[w] <= ~|valid_q[w];
      end
    end
  end

  // fault seen this cycle
  always_comb begin
    for (int w = 0; w < W; w++) begin
      sb_sched_fault[w] = |(fault_hit[w] & valid_q[w]) | (alloc_hit[w] & sched_issue.inst.fault)
                        | trap_sb_watchdog[w] | warp_kill[w];
    end
  end

  // entries whose write has not happened by the end of this cycle
  assign sb_sched_pending = valid_q & ~done_now;

  assign sb_sched_entry = tail_q;
  assign sb_sched_seq = issue_seq_q;
  assign sb_sched_stopped = stopped_q | trapped_q;
  assign sb_squash = squash_q;

  // write-back lookups
  always_comb begin
    for (int b = 0; b < ResultPorts; b++) begin
      warp_id_t  warp;
      entry_id_t entry;
      warp = wb_sb_lookup_tag[b].warp;
      entry = wb_sb_lookup_tag[b].entry;
      sb_wb_lookup_dst_valid[b] = 32'(warp) < W && entry_q[warp][entry].dst_valid;
      sb_wb_lookup_dst_predicate[b] = 32'(warp) < W && entry_q[warp][entry].dst_predicate;
      sb_wb_lookup_dst[b] = 32'(warp) < W ? entry_q[warp][entry].dst : '0;
      sb_wb_lookup_hint[b] = 32'(warp) < W ? entry_q[warp][entry].hint : '0;
    end
  end

  // retire, round robin over warps with a done head
  logic     [  W-1:0] retire_above_q;
  logic     [2*W-1:0] retire_ordered;
  logic     [2*W-1:0] retire_ordered_grant;
  logic               retire_any;
  warp_id_t           retire_pick;
  seq_t     [  W-1:0] retire_seq_now;
  seq_t               retire_seq;
  logic               retire_squashed;

  // or of the lower bits by a log-depth prefix
  function automatic logic [2*W-1:0] lower_or(logic [2*W-1:0] bits);
    logic [2*W-1:0] lower;
    lower = bits << 1;
    for (int step = 1; step < 2 * W; step = step * 2) begin
      lower = lower | (lower << step);
    end
    return lower;
  endfunction

  always_comb begin
    retire_ordered       = {retire_request, retire_request & retire_above_q};
    retire_ordered_grant = retire_ordered & ~lower_or(retire_ordered);
    retire_grant         = retire_ordered_grant[W+:W] | retire_ordered_grant[0+:W];
    retire_any           = |retire_request;
  end

  // the squashed bit is the warp's own trap or head fault, so one bit per warp is muxed
  always_comb begin
    retire_pick     = '0;
    retire_seq      = '0;
    retire_squashed = 1'b0;
    for (int w = 0; w < W; w++) begin
      retire_seq_now[w] = retire_seq_q[w] + seq_t'(retire_grant_q[w]);
      retire_pick       = retire_pick | (retire_grant[w] ? warp_id_t'(w) : '0);
      retire_seq        = retire_seq | (retire_grant[w] ? retire_seq_now[w] : '0);
      retire_squashed   = retire_squashed | (retire_grant[w] & (trapped_q[w] | head_fault_q[w]));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retire_above_q <= '0;
      sb_trace_retire_valid <= 1'b0;
      sb_trace_retire <= '0;
    end else begin
      sb_trace_retire_valid <= retire_any;
      if (retire_any) begin
        retire_above_q <= W'(lower_or((2 * W)'(retire_grant)));
        sb_trace_retire.warp <= global_warp(retire_pick, PartitionId);
        sb_trace_retire.seq <= retire_seq;
        sb_trace_retire.squashed <= retire_squashed;
      end
    end
  end

  // trap events, lowest warp first
  logic      trap_any;
  warp_id_t  trap_pick;
  logic      trap_stage_valid_q;
  warp_id_t  trap_stage_warp_q;
  entry_id_t trap_stage_entry_q;
  logic      trap_stage_watchdog_q;

  always_comb begin
    trap_any  = |trap_request;
    trap_pick = '0;
    for (int w = W - 1; w >= 0; w--) begin
      if (trap_request[w]) begin
        trap_pick = warp_id_t'(w);
      end
    end
    trap_grant = '0;
    trap_grant[trap_pick] = trap_any;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trap_stage_valid_q <= 1'b0;
      trap_stage_warp_q <= '0;
      trap_stage_entry_q <= '0;
      trap_stage_watchdog_q <= 1'b0;
      sb_trap_event_valid <= 1'b0;
      sb_trap_event <= '0;
    end else begin
      trap_stage_valid_q <= trap_any;
      if (trap_any) begin
        trap_stage_warp_q <= trap_pick;
        trap_stage_entry_q <= 32'(trap_pick) < W ? head_q[trap_pick] : '0;
        trap_stage_watchdog_q <= 32'(trap_pick) < W && watchdog_q[trap_pick];
      end

      sb_trap_event_valid <= trap_stage_valid_q;
      if (trap_stage_valid_q) begin
        sb_trap_event.warp <= trap_stage_warp_q;
        if (32'(trap_stage_warp_q) < W) begin
          if (trap_stage_watchdog_q) begin
            sb_trap_event.pc <= decode_sb_next_pc[trap_stage_warp_q];
            sb_trap_event.cause <= CauseWatchdog;
            sb_trap_event.mask <= simt_sched_active[trap_stage_warp_q];
          end else begin
            sb_trap_event.pc <= pc_q[trap_stage_warp_q][trap_stage_entry_q];
            sb_trap_event.cause <= cause_q[trap_stage_warp_q][trap_stage_entry_q];
            sb_trap_event.mask <= mask_q[trap_stage_warp_q][trap_stage_entry_q];
          end
        end
      end
    end
  end

endmodule
