module orw_scoreboard_retire_chk
  import orw_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic [WarpsPerPartition-1:0] launch_hit,
    input logic [WarpsPerPartition-1:0] retire_grant,
    input logic [WarpsPerPartition-1:0] trap_grant,
    input logic                         sb_trace_retire_valid,
    input logic                         sb_trap_event_valid
);

  localparam int W = WarpsPerPartition;

  // the retire request does not look at the launch, which only finds a drained warp
  for (genvar w = 0; w < W; w++) begin : g_retire
    retire_not_at_launch_a :
    assert property (@(posedge clk) disable iff (!rst_n) launch_hit[w] |-> !retire_grant[w]);
  end

  // one retire and one trap per cycle, one trap per warp per launch
  retire_onehot_a :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(retire_grant));

  trap_onehot_a :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(trap_grant));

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

endmodule

bind orw_scoreboard_retire orw_scoreboard_retire_chk u_orw_scoreboard_retire_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .launch_hit           (launch_hit),
    .retire_grant         (retire_grant),
    .trap_grant           (trap_grant),
    .sb_trace_retire_valid(sb_trace_retire_valid),
    .sb_trap_event_valid  (sb_trap_event_valid)
);
