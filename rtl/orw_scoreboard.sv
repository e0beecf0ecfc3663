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
  logic       [W-1:0]        retire_grant;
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
      if (wb_sb_release_valid[b]) begin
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
      if (wb_sb_wake_valid[b]) begin
        wake_hit[wb_sb_wake_tag[b].warp][wb_sb_wake_tag[b].entry] = 1'b1;
      end
      if (wb_sb_stall_valid[b]) begin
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

  // hazard checks and the registers to the scheduler
  orw_scoreboard_ready u_ready (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .warp_kill              (warp_kill),
      .decode_sched_head_valid(decode_sched_head_valid),
      .decode_sched_head      (decode_sched_head),
      .decode_sched_next_valid(decode_sched_next_valid),
      .decode_sched_next      (decode_sched_next),
      .sched_issue_valid      (sched_issue_valid),
      .sched_issue            (sched_issue),
      .collect_sb_war_valid   (collect_sb_war_valid),
      .collect_sb_war_warp    (collect_sb_war_warp),
      .collect_sb_war_reg     (collect_sb_war_reg),
      .collect_sb_war_pending (collect_sb_war_pending),
      .valid_q                (valid_q),
      .done_now               (done_now),
      .woken_now              (woken_now),
      .entry_q                (entry_q),
      .head_q                 (head_q),
      .tail_q                 (tail_q),
      .stopped_q              (stopped_q),
      .trapped_q              (trapped_q),
      .launch_hit             (launch_hit),
      .alloc_hit              (alloc_hit),
      .sb_sched_ready         (sb_sched_ready),
      .sb_sched_next_ready    (sb_sched_next_ready),
      .sb_sched_depend        (sb_sched_depend),
      .sb_sched_next_depend   (sb_sched_next_depend),
      .sb_sched_wait_long     (sb_sched_wait_long),
      .sb_part_drained        (sb_part_drained)
  );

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

  // retire and trap grants, trace and trap records
  orw_scoreboard_retire #(
      .PartitionId(PartitionId)
  ) u_retire (
      .clk                  (clk),
      .rst_n                (rst_n),
      .launch_hit           (launch_hit),
      .head_q               (head_q),
      .head_done_q          (head_done_q),
      .head_fault_q         (head_fault_q),
      .trapped_q            (trapped_q),
      .watchdog_q           (watchdog_q),
      .retire_grant_q       (retire_grant_q),
      .retire_seq_q         (retire_seq_q),
      .cause_q              (cause_q),
      .pc_q                 (pc_q),
      .mask_q               (mask_q),
      .decode_sb_next_pc    (decode_sb_next_pc),
      .simt_sched_active    (simt_sched_active),
      .retire_grant         (retire_grant),
      .trap_grant           (trap_grant),
      .sb_trace_retire_valid(sb_trace_retire_valid),
      .sb_trace_retire      (sb_trace_retire),
      .sb_trap_event_valid  (sb_trap_event_valid),
      .sb_trap_event        (sb_trap_event)
  );

endmodule
