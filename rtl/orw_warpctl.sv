module orw_warpctl
  import orw_pkg::*;
(
    input logic  clk,
    input logic  rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // only the barrier timeout and the yield quantum are read here
    input ctrl_t ctrl,
    /* verilator lint_on UNUSEDSIGNAL */

    // cta dispatcher
    input  logic                      launch_valid,
    output logic                      launch_ready,
    input  launch_t                   launch,
    output logic                      exit_valid,
    input  logic                      exit_ready,
    output exit_t                     exit,
    output logic    [   NumWarps-1:0] warp_free,
    output logic    [NumBarriers-1:0] barrier_free,

    // load-store unit
    output logic     [NumPartitions-1:0] lsu_warp_done_valid,
    output warp_id_t [NumPartitions-1:0] lsu_warp_done,

    // accepted launch and per-warp state
    output logic                               warpctl_launch_valid,
    output launch_t                            warpctl_launch,
    output logic       [YieldQuantumWidth-1:0] warpctl_launch_quantum,
    output warp_info_t [         NumWarps-1:0] warp_info,
    output logic       [         NumWarps-1:0] warpctl_part_ended,

    // partitions
    input  logic     [NumPartitions-1:0] simt_warpctl_bar_arrive_valid,
    input  warp_id_t [NumPartitions-1:0] simt_warpctl_bar_arrive_warp,
    input  logic     [NumPartitions-1:0] simt_warpctl_exit_valid,
    input  warp_id_t [NumPartitions-1:0] simt_warpctl_exit_warp,
    input  logic     [     NumWarps-1:0] part_warpctl_drained,
    output logic     [     NumWarps-1:0] warpctl_simt_bar_release,
    output logic     [     NumWarps-1:0] warpctl_simt_bar_timeout,

    // trap unit
    input  logic          [NumWarps-1:0] trap_warpctl_kill,
    input  cause_e        [NumWarps-1:0] trap_warpctl_cause,
    output logic                         warpctl_trap_error_valid,
    output error_record_t                warpctl_trap_error,
    output logic          [NumWarps-1:0] warpctl_trap_resident,
    output logic          [NumWarps-1:0] warpctl_trap_bar_wait,
    output logic          [NumWarps-1:0] warpctl_trap_draining
);

  localparam int DrainConfirm = 4;
  localparam int TimerWidth = 24;
  localparam int CountWidth = CtaWarpsWidth;

  logic ready_q;

  logic launch_valid_c1_q;
  launch_t launch_c1_q;
  logic [YieldQuantumWidth-1:0] launch_quantum_c1_q;

  logic [NumWarps-1:0] resident_q;
  logic [NumWarps-1:0] ended_q;
  logic [NumWarps-1:0] arrived_q;
  warp_info_t [NumWarps-1:0] info_q;
  logic [NumWarps-1:0][DrainConfirm-1:0] drained_q;

  logic [NumBarriers-1:0] bar_busy_q;
  logic [NumBarriers-1:0][CtaIdWidth-1:0] bar_cta_q;
  logic [NumBarriers-1:0][CountWidth-1:0] bar_warps_q;
  logic [NumBarriers-1:0][CountWidth-1:0] bar_launched_q;
  logic [NumBarriers-1:0][CountWidth-1:0] bar_arrived_q;
  logic [NumBarriers-1:0][CountWidth-1:0] bar_ended_q;
  logic [NumBarriers-1:0][TimerWidth-1:0] bar_timer_q;

  logic exit_valid_q;
  exit_t exit_q;
  logic [NumWarps-1:0] exit_sent_q;

  // ready only once out of reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  assign launch_ready = ready_q;

  // launch capture
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      launch_valid_c1_q <= 1'b0;
    end else begin
      launch_valid_c1_q <= launch_valid && launch_ready;
    end
  end

  // the quantum is sampled at acceptance, so a later write does not reach this warp
  always_ff @(posedge clk) begin
    if (launch_valid && launch_ready) begin
      launch_c1_q <= launch;
      launch_quantum_c1_q <= ctrl.yield_quantum;
    end
  end

  // launch checks
  logic [BarrierWidth-1:0] launch_bar_c1;
  logic launch_bar_busy_c1;
  logic launch_bar_same_cta_c1;
  logic [RowAddrWidth:0] launch_reg_end_c1;
  logic launch_bad_c1;
  logic launch_good_c1;

  assign launch_bar_c1 = launch_c1_q.barrier;
  assign launch_bar_busy_c1 = bar_busy_q[launch_bar_c1];
  assign launch_bar_same_cta_c1 = bar_cta_q[launch_bar_c1] == launch_c1_q.cta;
  assign launch_reg_end_c1 = {1'b0, launch_c1_q.reg_base} + (RowAddrWidth + 1)'(launch_c1_q.reg_count);

  always_comb begin
    launch_bad_c1 = 1'b0;
    if (launch_c1_q.warp >= GlobalWarpWidth'(NumWarps)) launch_bad_c1 = 1'b1;
    else if (resident_q[launch_c1_q.warp]) launch_bad_c1 = 1'b1;
    if (launch_c1_q.reg_count == '0) launch_bad_c1 = 1'b1;
    if (launch_c1_q.reg_count > RegCountWidth'(MaxRegsPerThread)) launch_bad_c1 = 1'b1;
    if (launch_reg_end_c1 > (RowAddrWidth + 1)'(PartitionRows)) launch_bad_c1 = 1'b1;
    if (launch_c1_q.cta_warps == '0) launch_bad_c1 = 1'b1;
    if (launch_c1_q.cta_warps > CtaWarpsWidth'(NumWarps)) launch_bad_c1 = 1'b1;
    if (launch_c1_q.mask == '0) launch_bad_c1 = 1'b1;
    if (launch_bar_busy_c1 && !launch_bar_same_cta_c1) launch_bad_c1 = 1'b1;
    if (launch_bar_busy_c1 && launch_bar_same_cta_c1 &&
        (launch_c1_q.cta_warps != bar_warps_q[launch_bar_c1] ||
         bar_launched_q[launch_bar_c1] >= bar_warps_q[launch_bar_c1])) begin
      launch_bad_c1 = 1'b1;
    end
  end

  assign launch_good_c1 = launch_valid_c1_q && !launch_bad_c1;

  // accepted launch broadcast
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      warpctl_launch_valid <= 1'b0;
      warpctl_trap_error_valid <= 1'b0;
    end else begin
      warpctl_launch_valid <= launch_good_c1;
      warpctl_trap_error_valid <= launch_valid_c1_q && launch_bad_c1;
    end
  end

  always_ff @(posedge clk) begin
    if (launch_valid_c1_q) begin
      warpctl_launch <= launch_c1_q;
      warpctl_launch_quantum <= launch_quantum_c1_q;
      warpctl_trap_error.warp <= launch_c1_q.warp;
      warpctl_trap_error.cta <= launch_c1_q.cta;
      warpctl_trap_error.pc <= launch_c1_q.start_pc;
      warpctl_trap_error.cause <= CauseLaunchError;
      warpctl_trap_error.mask <= launch_c1_q.mask;
    end
  end

  // warp end events
  logic [NumWarps-1:0] exit_event;
  logic [NumWarps-1:0] end_event;
  logic [NumWarps-1:0] arrive_event;

  always_comb begin
    exit_event   = '0;
    arrive_event = '0;
    for (int p = 0; p < NumPartitions; p++) begin
      if (simt_warpctl_exit_valid[p]) begin
        exit_event[p*WarpsPerPartition+int'(simt_warpctl_exit_warp[p])] = 1'b1;
      end
      if (simt_warpctl_bar_arrive_valid[p]) begin
        arrive_event[p*WarpsPerPartition+int'(simt_warpctl_bar_arrive_warp[p])] = 1'b1;
      end
    end
  end

  assign end_event = resident_q & ~ended_q & (exit_event | trap_warpctl_kill);

  // A killed warp counts as ended at its barrier only when its exit record is loaded, because a
  // store it presented before a watchdog trap is still performed until the drain.
  logic [NumWarps-1:0] end_counted_q;
  logic [NumWarps-1:0] exit_load_warp;
  logic [NumWarps-1:0] bar_end_event;

  assign bar_end_event = (end_event & ~trap_warpctl_kill) | (exit_load_warp & ~end_counted_q);

  // barrier bookkeeping
  logic [NumBarriers-1:0][NumWarps-1:0] member_q;
  logic [NumBarriers-1:0][CountWidth-1:0] bar_arrive_add_q;
  logic [NumBarriers-1:0][CountWidth-1:0] bar_arrive_sub_q;
  logic [NumBarriers-1:0][CountWidth-1:0] bar_end_add_q;
  logic [NumBarriers-1:0] bar_release;
  logic [NumBarriers-1:0] bar_timeout;
  logic [NumBarriers-1:0] bar_all_ended;

  // events are counted per barrier one cycle after they happen, so the counters lag the warp flags
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bar_arrive_add_q <= '0;
      bar_arrive_sub_q <= '0;
      bar_end_add_q <= '0;
    end else begin
      for (int b = 0; b < NumBarriers; b++) begin
        bar_arrive_add_q[b] <= CountWidth'($countones(arrive_event & resident_q & member_q[b]));
        bar_arrive_sub_q[b] <= CountWidth'($countones(end_event & arrived_q & member_q[b]));
        bar_end_add_q[b] <= CountWidth'($countones(bar_end_event & member_q[b]));
      end
    end
  end

  always_comb begin
    for (int b = 0; b < NumBarriers; b++) begin
      bar_release[b] = bar_busy_q[b] && bar_arrived_q[b] != '0 &&
          bar_arrived_q[b] + bar_ended_q[b] == bar_warps_q[b];
      bar_timeout[b] = bar_busy_q[b] && bar_arrived_q[b] != '0 && !bar_release[b] &&
          bar_timer_q[b] >= ctrl.barrier_timeout;
      bar_all_ended[b] = bar_busy_q[b] && bar_ended_q[b] == bar_warps_q[b];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bar_busy_q <= '0;
      bar_cta_q <= '0;
      bar_warps_q <= '0;
      bar_launched_q <= '0;
      bar_arrived_q <= '0;
      bar_ended_q <= '0;
      bar_timer_q <= '0;
    end else begin
      for (int b = 0; b < NumBarriers; b++) begin
        // arrivals of the previous cycle already hold their flags and are released or timed out too
        if (bar_release[b] || bar_timeout[b]) begin
          bar_arrived_q[b] <= '0;
          bar_timer_q[b]   <= '0;
        end else begin
          bar_arrived_q[b] <= bar_arrived_q[b] + bar_arrive_add_q[b] - bar_arrive_sub_q[b];
          if (bar_arrived_q[b] != '0) begin
            bar_timer_q[b] <= bar_timer_q[b] + 1'b1;
          end
        end

        if (bar_all_ended[b]) begin
          bar_busy_q[b] <= 1'b0;
          bar_ended_q[b] <= '0;
          bar_launched_q[b] <= '0;
        end else begin
          bar_ended_q[b] <= bar_ended_q[b] + bar_end_add_q[b];
        end
      end

      if (launch_good_c1) begin
        bar_busy_q[launch_bar_c1] <= 1'b1;
        bar_cta_q[launch_bar_c1] <= launch_c1_q.cta;
        bar_warps_q[launch_bar_c1] <= launch_c1_q.cta_warps;
        bar_launched_q[launch_bar_c1] <= (launch_bar_busy_c1 ? bar_launched_q[launch_bar_c1] : '0) + 1'b1;
      end
    end
  end

  assign barrier_free = ~bar_busy_q;

  // release and timeout per waiting warp
  always_comb begin
    for (int w = 0; w < NumWarps; w++) begin
      warpctl_simt_bar_release[w] = arrived_q[w] && bar_release[info_q[w].barrier];
      warpctl_simt_bar_timeout[w] = arrived_q[w] && bar_timeout[info_q[w].barrier];
    end
  end

  // exit selection
  logic [NumWarps-1:0] exit_ready_warp;
  logic [NumWarps-1:0] exit_pick_onehot;
  global_warp_t exit_pick;
  logic exit_load;

  // The exit and barrier logic reads the drain report only through drained_q, to keep the path from
  // a write-back release in the partition out of the exit record and the barrier counts. This costs
  // one cycle of exit latency.
  always_comb begin
    for (int w = 0; w < NumWarps; w++) begin
      exit_ready_warp[w] = resident_q[w] && ended_q[w] && !exit_sent_q[w] && (&drained_q[w]);
    end
  end

  // lowest ready slot
  assign exit_pick_onehot = exit_ready_warp & (~exit_ready_warp + NumWarps'(1));

  always_comb begin
    exit_pick = '0;
    for (int w = 0; w < NumWarps; w++) begin
      exit_pick = exit_pick | (exit_pick_onehot[w] ? GlobalWarpWidth'(w) : '0);
    end
  end

  assign exit_load = |exit_ready_warp && (!exit_valid_q || exit_ready);
  assign exit_load_warp = {NumWarps{exit_load}} & exit_pick_onehot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exit_valid_q <= 1'b0;
    end else if (exit_load) begin
      exit_valid_q <= 1'b1;
    end else if (exit_ready) begin
      exit_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (exit_load) begin
      exit_q.warp <= exit_pick;
      if (32'(exit_pick) < NumWarps) begin
        exit_q.cta <= info_q[exit_pick].cta;
        exit_q.trapped <= trap_warpctl_kill[exit_pick];
        exit_q.cause <= trap_warpctl_kill[exit_pick] ? trap_warpctl_cause[exit_pick] : CauseNone;
      end
    end
  end

  assign exit_valid = exit_valid_q;
  assign exit = exit_q;

  // warp done pulse to the lsu, in the cycle after the record is accepted
  logic exit_partition;
  logic [NumPartitions-1:0] done_valid_q;
  warp_id_t [NumPartitions-1:0] done_warp_q;

  assign exit_partition = exit_q.warp >= GlobalWarpWidth'(WarpsPerPartition);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_valid_q <= '0;
    end else begin
      done_valid_q <= '0;
      done_valid_q[exit_partition] <= exit_valid_q && exit_ready;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_warp_q <= '0;
    end else if (exit_valid_q && exit_ready) begin
      done_warp_q[exit_partition] <= warp_id_t'(exit_q.warp - (exit_partition ?
          GlobalWarpWidth'(WarpsPerPartition) : '0));
    end
  end

  assign lsu_warp_done_valid = done_valid_q;
  assign lsu_warp_done = done_warp_q;

  // per-warp state
  logic [NumWarps-1:0] exit_leave;

  always_comb begin
    exit_leave = '0;
    if (exit_valid_q && exit_ready) begin
      exit_leave[exit_q.warp] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resident_q <= '0;
      ended_q <= '0;
      arrived_q <= '0;
      drained_q <= '0;
      exit_sent_q <= '0;
      end_counted_q <= '0;
    end else begin
      for (int w = 0; w < NumWarps; w++) begin
        drained_q[w] <= {drained_q[w][DrainConfirm-2:0], part_warpctl_drained[w] && ended_q[w]};

        if (exit_leave[w]) begin
          resident_q[w] <= 1'b0;
          ended_q[w] <= 1'b0;
          arrived_q[w] <= 1'b0;
          drained_q[w] <= '0;
          exit_sent_q[w] <= 1'b0;
          end_counted_q[w] <= 1'b0;
        end else begin
          if (exit_load_warp[w]) begin
            exit_sent_q[w] <= 1'b1;
          end
          if (end_event[w]) begin
            ended_q[w] <= 1'b1;
          end
          if (bar_end_event[w]) begin
            end_counted_q[w] <= 1'b1;
          end
          if (warpctl_simt_bar_release[w] || warpctl_simt_bar_timeout[w] || end_event[w]) begin
            arrived_q[w] <= 1'b0;
          end else if (arrive_event[w] && resident_q[w]) begin
            arrived_q[w] <= 1'b1;
          end
        end

        if (launch_good_c1 && int'(launch_c1_q.warp) == w) begin
          resident_q[w] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      member_q <= '0;
    end else begin
      for (int b = 0; b < NumBarriers; b++) begin
        for (int w = 0; w < NumWarps; w++) begin
          if (exit_leave[w]) begin
            member_q[b][w] <= 1'b0;
          end else if (launch_good_c1 && int'(launch_c1_q.warp) == w) begin
            member_q[b][w] <= int'(launch_c1_q.barrier) == b;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (launch_good_c1) begin
      info_q[launch_c1_q.warp].cta <= launch_c1_q.cta;
      info_q[launch_c1_q.warp].barrier <= launch_c1_q.barrier;
      info_q[launch_c1_q.warp].reg_base <= launch_c1_q.reg_base;
      info_q[launch_c1_q.warp].reg_count <= launch_c1_q.reg_count;
    end
  end

  assign warp_free = ~resident_q;
  assign warp_info = info_q;
  assign warpctl_part_ended = ended_q;
  assign warpctl_trap_resident = resident_q;
  assign warpctl_trap_bar_wait = arrived_q;
  assign warpctl_trap_draining = ended_q;

endmodule
