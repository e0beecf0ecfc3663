module orw_scoreboard_retire
  import orw_pkg::*;
  import orw_sched_pkg::*;
#(
    parameter bit PartitionId = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // head and trap state
    input logic      [WarpsPerPartition-1:0] launch_hit,
    input entry_id_t [WarpsPerPartition-1:0] head_q,
    input logic      [WarpsPerPartition-1:0] head_done_q,
    input logic      [WarpsPerPartition-1:0] head_fault_q,
    input logic      [WarpsPerPartition-1:0] trapped_q,
    input logic      [WarpsPerPartition-1:0] watchdog_q,
    input logic      [WarpsPerPartition-1:0] retire_grant_q,
    input seq_t      [WarpsPerPartition-1:0] retire_seq_q,

    // trap record
    input cause_e     [WarpsPerPartition-1:0][PendingEntries-1:0] cause_q,
    input pc_t        [WarpsPerPartition-1:0][PendingEntries-1:0] pc_q,
    input lane_mask_t [WarpsPerPartition-1:0][PendingEntries-1:0] mask_q,
    input pc_t        [WarpsPerPartition-1:0]                     decode_sb_next_pc,
    input lane_mask_t [WarpsPerPartition-1:0]                     simt_sched_active,

    output logic [WarpsPerPartition-1:0] retire_grant,
    output logic [WarpsPerPartition-1:0] trap_grant,

    output logic          sb_trace_retire_valid,
    output trace_retire_t sb_trace_retire,
    output logic          sb_trap_event_valid,
    output trap_event_t   sb_trap_event
);

  localparam int W = WarpsPerPartition;

  logic [W-1:0] retire_request;
  logic [W-1:0] trap_request;

  // Retire and trap requests at the head. A launch finds its warp drained, with no done head, so
  // the retire request leaves the launch out to keep its decode off the retire order.
  always_comb begin
    for (int w = 0; w < W; w++) begin
      retire_request[w] = head_done_q[w] & (~head_fault_q[w] | trapped_q[w]);
      trap_request[w]   = (watchdog_q[w] | (head_fault_q[w] & ~trapped_q[w])) & ~launch_hit[w];
    end
  end

  // retire, round robin over warps with a done head
  logic     [W-1:0] retire_above_q;
  logic     [W-1:0] retire_grant_above;
  logic             retire_any;
  warp_id_t         retire_pick;
  seq_t     [W-1:0] retire_seq_now;
  seq_t             retire_seq;
  logic             retire_squashed;

  orw_pick_rotate #(
      .Width(W)
  ) u_retire_pick (
      .request    (retire_request),
      .above      (retire_above_q),
      .grant      (retire_grant),
      .grant_above(retire_grant_above)
  );

  assign retire_any = |retire_request;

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
        retire_above_q <= retire_grant_above;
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
