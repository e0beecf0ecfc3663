module orw_sched_pick
  import orw_pkg::*;
  import orw_sched_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [WarpsPerPartition-1:0] launch_hit,
    input logic [WarpsPerPartition-1:0] warp_run_q,
    input logic [WarpsPerPartition-1:0] barred,

    // obstacles of each warp's next instruction
    input logic [WarpsPerPartition-1:0]                     inst_valid,
    input logic [WarpsPerPartition-1:0]                     inst_ready,
    input logic [WarpsPerPartition-1:0]                     control_wait_q,
    input logic [WarpsPerPartition-1:0]                     held_q,
    input logic [WarpsPerPartition-1:0]                     control_barred,
    input logic [WarpsPerPartition-1:0]                     control_flight,
    input logic [WarpsPerPartition-1:0]                     demote_block,
    input logic [WarpsPerPartition-1:0]                     warp_flushing,
    input logic [WarpsPerPartition-1:0]                     need_collector,
    input logic [WarpsPerPartition-1:0][NumSharedPorts-1:0] need_port,
    input logic                                             collector_free,
    input logic [   NumSharedPorts-1:0]                     credit_free,

    output logic          [WarpsPerPartition-1:0] pick,
    output logic                                  pick_any,
    output warp_id_t                              pick_warp,
    output stall_reason_e                         pick_stall
);

  localparam int W = WarpsPerPartition;
  localparam warp_id_t LastWarp = warp_id_t'(W - 1);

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

  // candidates
  logic     [W-1:0]                     eligible;
  logic     [W-1:0]                     candidate;
  logic     [W-1:0]                     starved;
  logic     [W-1:0][IssueWaitWidth-1:0] issue_wait_q;
  logic                                 greedy_valid_q;
  warp_id_t                             greedy_q;
  logic     [W-1:0]                     oldest_all;
  logic     [W-1:0]                     first_starved;
  logic     [W-1:0]                     first_starved_above;
  logic     [W-1:0]                     starve_above_q;

  assign eligible = inst_valid & inst_ready & ~control_wait_q & ~held_q & ~control_barred
                  & warp_run_q & ~demote_block & ~warp_flushing;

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

  // the greedy warp's state, zero past the last warp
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
  orw_pick_rotate #(
      .Width(W)
  ) u_starved_pick (
      .request    (starved),
      .above      (starve_above_q),
      .grant      (first_starved),
      .grant_above(first_starved_above)
  );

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

  // stall reason of a pick that finds no candidate, the furthest warp's obstacle
  logic [W-1:0] stall_other;
  logic [W-1:0] stall_control;
  logic [W-1:0] stall_buffer;
  logic [W-1:0] stall_scoreboard;
  logic [W-1:0] stall_credit;
  logic [W-1:0] reach_control;
  logic [W-1:0] reach_buffer;
  logic [W-1:0] reach_scoreboard;
  logic [W-1:0] reach_credit;
  logic [W-1:0] reach_collector;

  always_comb begin
    for (int w = 0; w < W; w++) begin
      stall_other[w] = held_q[w] | demote_block[w] | warp_flushing[w];
      stall_control[w] = control_wait_q[w] | control_barred[w] | control_flight[w];
      stall_buffer[w] = ~inst_valid[w];
      stall_scoreboard[w] = ~inst_ready[w];
      stall_credit[w] = |(need_port[w] & ~credit_free);
    end

    reach_control = warp_run_q & ~stall_other;
    reach_buffer = reach_control & ~stall_control;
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
    end else if (|reach_control) begin
      pick_stall = StallControl;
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
        starve_above_q <= first_starved_above;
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

endmodule
