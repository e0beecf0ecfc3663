module orw_warpctl_chk
  import orw_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // launches and exit records
    input logic                             warpctl_launch_valid,
    input global_warp_t                     launch_warp,
    input logic         [ BarrierWidth-1:0] launch_barrier,
    input logic         [CtaWarpsWidth-1:0] launch_cta_warps,
    input logic                             exit_valid,
    input logic                             exit_ready,
    input global_warp_t                     exit_warp,
    input logic         [NumPartitions-1:0] lsu_warp_done_valid,
    input warp_id_t     [NumPartitions-1:0] lsu_warp_done,
    input logic         [  NumBarriers-1:0] barrier_free,

    // partitions and trap unit
    input logic     [NumPartitions-1:0] simt_warpctl_bar_arrive_valid,
    input warp_id_t [NumPartitions-1:0] simt_warpctl_bar_arrive_warp,
    input logic     [NumPartitions-1:0] simt_warpctl_exit_valid,
    input warp_id_t [NumPartitions-1:0] simt_warpctl_exit_warp,
    input logic     [     NumWarps-1:0] part_warpctl_drained,
    input logic     [     NumWarps-1:0] warpctl_simt_bar_release,
    input logic     [     NumWarps-1:0] warpctl_simt_bar_timeout,
    input logic     [     NumWarps-1:0] trap_warpctl_kill,

    // barrier counters
    input logic [NumBarriers-1:0]                    bar_busy_q,
    input logic [NumBarriers-1:0][CtaWarpsWidth-1:0] bar_warps_q,
    input logic [NumBarriers-1:0][CtaWarpsWidth-1:0] bar_arrived_q,
    input logic [NumBarriers-1:0][CtaWarpsWidth-1:0] bar_ended_q
);

  localparam int W = WarpsPerPartition;
  localparam int DrainCycles = 4;
  localparam int RunWidth = $clog2(DrainCycles + 1);
  localparam int CountWidth = CtaWarpsWidth + 1;

  // the lint tool counts the reset in disable iff as a synchronous use of the async reset
  /* verilator lint_off SYNCASYNCNET */

  // port events
  logic [NumWarps-1:0] launch_hit;
  logic [NumWarps-1:0] arrive_hit;
  logic [NumWarps-1:0] exit_hit;
  logic [NumWarps-1:0] record_hit;
  logic [NumWarps-1:0] leave_hit;
  logic                exit_valid_prev_q;
  logic                exit_taken_prev_q;
  logic                record_new;

  assign record_new = exit_valid && (!exit_valid_prev_q || exit_taken_prev_q);

  always_comb begin
    launch_hit = '0;
    arrive_hit = '0;
    exit_hit   = '0;
    record_hit = '0;
    leave_hit  = '0;
    if (warpctl_launch_valid && 32'(launch_warp) < NumWarps) begin
      launch_hit[launch_warp] = 1'b1;
    end
    for (int p = 0; p < NumPartitions; p++) begin
      if (simt_warpctl_bar_arrive_valid[p] && 32'(simt_warpctl_bar_arrive_warp[p]) < W) begin
        arrive_hit[p*W+int'(simt_warpctl_bar_arrive_warp[p])] = 1'b1;
      end
      if (simt_warpctl_exit_valid[p] && 32'(simt_warpctl_exit_warp[p]) < W) begin
        exit_hit[p*W+int'(simt_warpctl_exit_warp[p])] = 1'b1;
      end
    end
    if (exit_valid && 32'(exit_warp) < NumWarps) begin
      record_hit[exit_warp] = record_new;
      leave_hit[exit_warp]  = exit_ready;
    end
  end

  // warp state seen at the ports
  logic [NumWarps-1:0]                   resident_q;
  logic [NumWarps-1:0][BarrierWidth-1:0] barrier_q;
  logic [NumWarps-1:0]                   member_q;
  logic [NumWarps-1:0]                   ended_q;
  logic [NumWarps-1:0]                   exited_q;
  logic [NumWarps-1:0]                   counted_q;
  logic [NumWarps-1:0]                   arrived_q;
  logic [NumWarps-1:0]                   arrived_prev_q;
  logic [NumWarps-1:0]                   record_seen_q;
  logic [NumWarps-1:0][    RunWidth-1:0] drained_run_q;
  logic [NumWarps-1:0][    RunWidth-1:0] drained_run_prev_q;
  logic [NumWarps-1:0]                   resident_now;
  logic [NumWarps-1:0]                   end_now;
  logic [NumWarps-1:0]                   count_now;
  logic [NumWarps-1:0]                   pulse_now;

  // A warp that ends on its exit event counts at once, and a killed warp when its exit record
  // appears, in the cycle after the load.
  assign resident_now = resident_q | launch_hit;
  assign end_now = resident_now & ~ended_q & (exit_hit | trap_warpctl_kill);
  assign count_now = resident_now & ~counted_q &
      ((end_now & ~trap_warpctl_kill) | (record_hit & ended_q));
  assign pulse_now = warpctl_simt_bar_release | warpctl_simt_bar_timeout;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exit_valid_prev_q <= 1'b0;
      exit_taken_prev_q <= 1'b0;
      resident_q <= '0;
      barrier_q <= '0;
      member_q <= '0;
      ended_q <= '0;
      exited_q <= '0;
      counted_q <= '0;
      arrived_q <= '0;
      arrived_prev_q <= '0;
      record_seen_q <= '0;
      drained_run_q <= '0;
      drained_run_prev_q <= '0;
    end else begin
      exit_valid_prev_q <= exit_valid;
      exit_taken_prev_q <= exit_valid && exit_ready;
      arrived_prev_q <= arrived_q;
      drained_run_prev_q <= drained_run_q;
      for (int w = 0; w < NumWarps; w++) begin
        if (leave_hit[w]) begin
          resident_q[w] <= 1'b0;
          member_q[w] <= 1'b0;
          ended_q[w] <= 1'b0;
          exited_q[w] <= 1'b0;
          counted_q[w] <= 1'b0;
          arrived_q[w] <= 1'b0;
          record_seen_q[w] <= 1'b0;
          drained_run_q[w] <= '0;
        end else begin
          if (launch_hit[w]) begin
            resident_q[w] <= 1'b1;
            barrier_q[w]  <= launch_barrier;
            member_q[w]   <= 1'b1;
          end else if (barrier_free[barrier_q[w]]) begin
            member_q[w] <= 1'b0;
          end
          if (end_now[w]) begin
            ended_q[w]  <= 1'b1;
            exited_q[w] <= !trap_warpctl_kill[w];
          end
          if (count_now[w]) begin
            counted_q[w] <= 1'b1;
          end
          if (pulse_now[w] || end_now[w] || ended_q[w]) begin
            arrived_q[w] <= 1'b0;
          end else if (arrive_hit[w] && resident_now[w]) begin
            arrived_q[w] <= 1'b1;
          end
          if (record_hit[w]) begin
            record_seen_q[w] <= 1'b1;
          end

          // consecutive drained cycles after the end
          if (ended_q[w] && part_warpctl_drained[w]) begin
            if (int'(drained_run_q[w]) < DrainCycles) begin
              drained_run_q[w] <= drained_run_q[w] + 1'b1;
            end
          end else begin
            drained_run_q[w] <= '0;
          end
        end
      end
    end
  end

  // per barrier: warp count of the CTA and the ends counted in this phase
  logic [NumBarriers-1:0][CtaWarpsWidth-1:0] cta_warps_q;
  logic [NumBarriers-1:0][   CountWidth-1:0] ended_count_q;
  logic [NumBarriers-1:0][   CountWidth-1:0] ended_count_add;
  logic [NumBarriers-1:0][   CountWidth-1:0] seen_count;
  logic [NumBarriers-1:0]                    release_any;
  logic [   NumWarps-1:0]                    waiting;
  logic [NumBarriers-1:0]                    free_prev_q;

  // The barrier acts on events two cycles old, so an arrival is still counted in the cycle after
  // the checker clears it.
  assign waiting = (arrived_q | arrived_prev_q) & ~counted_q;

  always_comb begin
    ended_count_add = '0;
    seen_count = ended_count_q;
    release_any = '0;
    for (int w = 0; w < NumWarps; w++) begin
      if (member_q[w]) begin
        ended_count_add[barrier_q[w]] += CountWidth'(count_now[w]);
        seen_count[barrier_q[w]] += CountWidth'(waiting[w]);
        release_any[barrier_q[w]] |= warpctl_simt_bar_release[w];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cta_warps_q   <= '0;
      ended_count_q <= '0;
      free_prev_q   <= '1;
    end else begin
      free_prev_q <= barrier_free;
      for (int b = 0; b < NumBarriers; b++) begin
        if (barrier_free[b]) begin
          ended_count_q[b] <= '0;
        end else begin
          ended_count_q[b] <= ended_count_q[b] + ended_count_add[b];
        end
      end
      if (warpctl_launch_valid) begin
        cta_warps_q[launch_barrier] <= launch_cta_warps;
      end
    end
  end

  // counts that the barrier acts on are backed by distinct warps
  for (genvar b = 0; b < NumBarriers; b++) begin : g_barrier
    warpctl_release_counted_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        release_any[b] |-> seen_count[b] >= CountWidth'(cta_warps_q[b]));

    warpctl_end_counted_once_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        barrier_free[b] && !free_prev_q[b] |-> ended_count_q[b] >= CountWidth'(cta_warps_q[b]));
  end

  logic [NumBarriers-1:0] bar_over_count;

  always_comb begin
    for (int b = 0; b < NumBarriers; b++) begin
      bar_over_count[b] = bar_busy_q[b] &&
          CountWidth'(bar_arrived_q[b]) + CountWidth'(bar_ended_q[b]) > CountWidth'(bar_warps_q[b]);
    end
  end

  warpctl_bar_count_a :
  assert property (@(posedge clk) disable iff (!rst_n) bar_over_count == '0);

  // a record follows four drained cycles after the end, the load cycle not among them
  for (genvar w = 0; w < NumWarps; w++) begin : g_warp
    warpctl_exit_drained_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        record_hit[w] |-> ended_q[w] && !record_seen_q[w] &&
        int'(drained_run_prev_q[w]) >= DrainCycles);
  end

  // warp numbers leaving warp control
  warpctl_launch_warp_range_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      warpctl_launch_valid |-> 32'(launch_warp) < NumWarps);

  warpctl_exit_warp_range_a :
  assert property (@(posedge clk) disable iff (!rst_n) exit_valid |-> 32'(exit_warp) < NumWarps);

  for (genvar p = 0; p < NumPartitions; p++) begin : g_partition
    warpctl_done_warp_range_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        lsu_warp_done_valid[p] |-> 32'(lsu_warp_done[p]) < W);
  end

  // kill of a warp already counted on its exit event
  warpctl_kill_after_exit_c :
  cover property (@(posedge clk) disable iff (!rst_n)
      |(trap_warpctl_kill & exited_q & ~record_seen_q & resident_q));

endmodule

bind orw_warpctl orw_warpctl_chk u_orw_warpctl_chk (
    .clk                          (clk),
    .rst_n                        (rst_n),
    .warpctl_launch_valid         (warpctl_launch_valid),
    .launch_warp                  (warpctl_launch.warp),
    .launch_barrier               (warpctl_launch.barrier),
    .launch_cta_warps             (warpctl_launch.cta_warps),
    .exit_valid                   (exit_valid),
    .exit_ready                   (exit_ready),
    .exit_warp                    (exit.warp),
    .lsu_warp_done_valid          (lsu_warp_done_valid),
    .lsu_warp_done                (lsu_warp_done),
    .barrier_free                 (barrier_free),
    .simt_warpctl_bar_arrive_valid(simt_warpctl_bar_arrive_valid),
    .simt_warpctl_bar_arrive_warp (simt_warpctl_bar_arrive_warp),
    .simt_warpctl_exit_valid      (simt_warpctl_exit_valid),
    .simt_warpctl_exit_warp       (simt_warpctl_exit_warp),
    .part_warpctl_drained         (part_warpctl_drained),
    .warpctl_simt_bar_release     (warpctl_simt_bar_release),
    .warpctl_simt_bar_timeout     (warpctl_simt_bar_timeout),
    .trap_warpctl_kill            (trap_warpctl_kill),
    .bar_busy_q                   (bar_busy_q),
    .bar_warps_q                  (bar_warps_q),
    .bar_arrived_q                (bar_arrived_q),
    .bar_ended_q                  (bar_ended_q)
);
