module orw_scoreboard_retire_chk
  import orw_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    input logic     [WarpsPerPartition-1:0] launch_hit,
    input logic     [WarpsPerPartition-1:0] head_done_q,
    input logic     [WarpsPerPartition-1:0] head_fault_q,
    input logic     [WarpsPerPartition-1:0] trapped_q,
    input logic     [WarpsPerPartition-1:0] watchdog_q,
    input logic     [WarpsPerPartition-1:0] retire_grant,
    input logic     [WarpsPerPartition-1:0] trap_grant,
    input logic                             sb_trace_retire_valid,
    input logic                             sb_trap_event_valid,
    input warp_id_t                         trap_event_warp
);

  localparam int W = WarpsPerPartition;

  // A warp marked trapped by the watchdog waits for its event behind the grants of every lower
  // warp, one a cycle.
  localparam int OwedBound = W + 3;
  localparam int OwedWidth = $clog2(OwedBound + 2);

  // the retire request does not look at the launch, which only finds a drained warp
  for (genvar w = 0; w < W; w++) begin : g_retire
    retire_not_at_launch_a :
    assert property (@(posedge clk) disable iff (!rst_n) launch_hit[w] |-> !retire_grant[w]);
  end

  // one retire and one trap per cycle, one trap per warp per launch
  retire_onehot_a :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(retire_grant));

  // trap events seen since each launch
  logic [W-1:0]                event_hit;
  logic [W-1:0]                event_sent_q;
  logic [W-1:0][OwedWidth-1:0] owed_q;

  always_comb begin
    event_hit = '0;
    if (sb_trap_event_valid && 32'(trap_event_warp) < W) begin
      event_hit[trap_event_warp] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_sent_q <= '0;
      owed_q <= '0;
    end else begin
      for (int w = 0; w < W; w++) begin
        if (launch_hit[w]) begin
          event_sent_q[w] <= 1'b0;
          owed_q[w] <= '0;
        end else begin
          if (event_hit[w]) begin
            event_sent_q[w] <= 1'b1;
          end
          if (trapped_q[w] && !event_sent_q[w] && !event_hit[w]) begin
            if (int'(owed_q[w]) <= OwedBound) begin
              owed_q[w] <= owed_q[w] + 1'b1;
            end
          end else begin
            owed_q[w] <= '0;
          end
        end
      end
    end
  end

  // every trapped warp gets one trap event, and only a trapped warp
  trap_event_warp_range_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      sb_trap_event_valid |-> 32'(trap_event_warp) < W);

  trap_event_trapped_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (event_hit & ~(trapped_q & ~event_sent_q)) == '0);

  for (genvar w = 0; w < W; w++) begin : g_owed
    trap_event_owed_a :
    assert property (@(posedge clk) disable iff (!rst_n) int'(owed_q[w]) <= OwedBound);
  end

  logic [W-1:0] trapped_once_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trapped_once_q <= '0;
    end else begin
      trapped_once_q <= (trapped_once_q | trap_grant) & ~launch_hit;
    end
  end

  trap_once_a :
  assert property (@(posedge clk) disable iff (!rst_n) !(|(trap_grant & trapped_once_q)));

  retire_seen_c :
  cover property (@(posedge clk) disable iff (!rst_n) sb_trace_retire_valid);

  trap_seen_c :
  cover property (@(posedge clk) disable iff (!rst_n) sb_trap_event_valid);

  // warps owed a trap grant: a fault at the head of an untrapped warp, or a watchdog pulse
  logic [W-1:0] trap_request;

  assign trap_request = (head_done_q & head_fault_q & ~trapped_q) | watchdog_q;

  trap_request_pair_c :
  cover property (@(posedge clk) disable iff (!rst_n) $countones(trap_request) >= 2);

endmodule

bind orw_scoreboard_retire orw_scoreboard_retire_chk u_orw_scoreboard_retire_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .launch_hit           (launch_hit),
    .head_done_q          (head_done_q),
    .head_fault_q         (head_fault_q),
    .trapped_q            (trapped_q),
    .watchdog_q           (watchdog_q),
    .retire_grant         (retire_grant),
    .trap_grant           (trap_grant),
    .sb_trace_retire_valid(sb_trace_retire_valid),
    .sb_trap_event_valid  (sb_trap_event_valid),
    .trap_event_warp      (sb_trap_event.warp)
);
