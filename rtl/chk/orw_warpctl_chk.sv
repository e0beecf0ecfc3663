module orw_warpctl_chk
  import orw_pkg::*;
(
    input logic                                              clk,
    input logic                                              rst_n,
    input logic         [   NumWarps-1:0]                    part_warpctl_drained,
    input logic         [   NumWarps-1:0]                    ended_q,
    input logic                                              exit_load,
    input global_warp_t                                      exit_pick,
    input logic         [   NumWarps-1:0]                    exit_load_warp,
    input logic         [   NumWarps-1:0]                    trap_warpctl_kill,
    input logic         [   NumWarps-1:0]                    bar_end_event,
    input logic         [   NumWarps-1:0]                    end_counted_q,
    input logic         [   NumWarps-1:0]                    exit_sent_q,
    input logic         [NumBarriers-1:0]                    bar_busy_q,
    input logic         [NumBarriers-1:0][CtaWarpsWidth-1:0] bar_warps_q,
    input logic         [NumBarriers-1:0][CtaWarpsWidth-1:0] bar_arrived_q,
    input logic         [NumBarriers-1:0][CtaWarpsWidth-1:0] bar_ended_q
);

  localparam int Confirm = 4;

  logic [Confirm-1:0][NumWarps-1:0] drained_history_q;
  logic [NumWarps-1:0] drained_confirmed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drained_history_q <= '0;
    end else begin
      drained_history_q <= {drained_history_q[Confirm-2:0], part_warpctl_drained & ended_q};
    end
  end

  always_comb begin
    drained_confirmed = '1;
    for (int c = 0; c < Confirm; c++) begin
      drained_confirmed &= drained_history_q[c];
    end
  end

  logic [NumBarriers-1:0] bar_over_count;

  always_comb begin
    for (int b = 0; b < NumBarriers; b++) begin
      bar_over_count[b] = bar_busy_q[b] &&
          (CtaWarpsWidth + 1)'(bar_arrived_q[b]) + (CtaWarpsWidth + 1)'(bar_ended_q[b]) >
          (CtaWarpsWidth + 1)'(bar_warps_q[b]);
    end
  end

  // the load vector names the warp of the record
  warpctl_exit_load_warp_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      exit_load_warp == (exit_load ? NumWarps'(1) << exit_pick : '0));

  // a record is loaded only after four drained cycles of the ended warp
  warpctl_exit_drained_a :
  assert property (@(posedge clk) disable iff (!rst_n) (exit_load_warp & ~drained_confirmed) == '0);

  // a warp is counted at its barrier once, at its first end
  warpctl_end_counted_once_a :
  assert property (@(posedge clk) disable iff (!rst_n) (bar_end_event & end_counted_q) == '0);

  warpctl_bar_count_a :
  assert property (@(posedge clk) disable iff (!rst_n) bar_over_count == '0);

  // kill of a warp already counted on its exit event
  warpctl_kill_after_exit_c :
  cover property (@(posedge clk) disable iff (!rst_n) |(trap_warpctl_kill & end_counted_q & ~exit_sent_q));

endmodule

bind orw_warpctl orw_warpctl_chk u_orw_warpctl_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .part_warpctl_drained(part_warpctl_drained),
    .ended_q             (ended_q),
    .exit_load           (exit_load),
    .exit_pick           (exit_pick),
    .exit_load_warp      (exit_load_warp),
    .trap_warpctl_kill   (trap_warpctl_kill),
    .bar_end_event       (bar_end_event),
    .end_counted_q       (end_counted_q),
    .exit_sent_q         (exit_sent_q),
    .bar_busy_q          (bar_busy_q),
    .bar_warps_q         (bar_warps_q),
    .bar_arrived_q       (bar_arrived_q),
    .bar_ended_q         (bar_ended_q)
);
