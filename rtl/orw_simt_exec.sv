module orw_simt_exec
  import orw_pkg::*;
  import orw_simt_pkg::*;
#(
    parameter  int Lanes        = NumLanes,
    parameter  int Barriers     = NumConvergenceBarriers,
    localparam int BarrierIndex = Barriers > 1 ? $clog2(Barriers) : 1
) (
    // execute-stage registers
    input logic                                                 x_valid_q,
    input logic                                                 x_kill,
    input simt_op_t                                             x_op_q,
    input pc_t                                                  x_pc_next_q,
    input logic                                                 x_backward_q,
    input logic       [YieldQuantumWidth-1:0]                   x_count_q,
    input logic                                                 x_count_full_q,
    input logic                                                 x_count_fills_q,
    input lane_mask_t                                           x_running_q,
    input lane_mask_t                                           x_runnable_q,
    input lane_mask_t                                           x_waiting_q,
    input lane_mask_t                                           x_exited_q,
    input lane_mask_t [         Barriers-1:0]                   x_barrier_q,
    input logic       [            Lanes-1:0][BarrierIndex-1:0] x_wait_barrier_q,

    // thread state
    output logic                               x_state_we,
    output lane_mask_t                         x_running_d,
    output lane_mask_t                         x_runnable_d,
    output lane_mask_t                         x_waiting_d,
    output lane_mask_t                         x_exited_d,
    output lane_mask_t [         Barriers-1:0] x_barrier_d,
    output lane_mask_t                         x_arrive,
    output logic       [     BarrierIndex-1:0] x_arrive_barrier,
    output logic       [YieldQuantumWidth-1:0] x_count_d,
    output logic                               x_pc_we,
    output lane_mask_t                         x_pc_lanes,
    output lane_mask_t                         x_pc_target_lanes,

    // outcome
    output logic       x_done,
    output logic       x_bar_wait,
    output logic       x_complete,
    output cause_e     x_cause,
    output logic       x_redirect,
    output pc_t        x_redirect_pc,
    output logic       x_bar_arrive,
    output logic       x_switch,
    output logic       x_switch_yield,
    output lane_mask_t x_switch_parked,
    output logic       x_switch_waiting,

    // step applied
    output logic                      execute_valid,
    output lane_mask_t                execute_release,
    output logic       [Barriers-1:0] execute_released
);

  localparam lane_mask_t LaneMask = lane_mask_t'((64'(1) << Lanes) - 1);

  typedef logic [YieldQuantumWidth-1:0] count_t;

  lane_mask_t                lanes;
  lane_mask_t                live;
  logic       [Barriers-1:0] op_barrier;
  lane_mask_t [Barriers-1:0] waiting_at;

  // bsync
  lane_mask_t                sync_mask;
  lane_mask_t                sync_waiting;
  lane_mask_t                sync_arrive;
  lane_mask_t                sync_pass;
  logic                      sync_release;

  // exit
  lane_mask_t                exit_exited;
  lane_mask_t                exit_running;
  logic       [Barriers-1:0] exit_released;
  lane_mask_t                exit_release;

  // bra and brx
  lane_mask_t                branch_group;
  lane_mask_t                branch_runnable;
  logic                      branch_quantum;

  // fields the step does not use
  logic                      unused_fields;

  assign unused_fields = ^{x_op_q.entry, x_op_q.wait_targets, x_op_q.wait_barrier};

  // lane mask, live lanes and the lanes waiting at each barrier
  always_comb begin
    lanes = x_op_q.mask & x_running_q;
    live  = ~x_exited_q & LaneMask;
    for (int b = 0; b < Barriers; b++) begin
      op_barrier[b] = x_op_q.barrier == ConvergenceBarrierWidth'(b);
      for (int l = 0; l < NumLanes; l++) begin
        waiting_at[b][l] = 1'b0;
        if (l < Lanes) begin
          waiting_at[b][l] = x_waiting_q[l] && x_wait_barrier_q[l] == BarrierIndex'(b);
        end
      end
    end
  end

  // bsync
  always_comb begin
    sync_mask    = '0;
    sync_waiting = '0;
    for (int b = 0; b < Barriers; b++) begin
      sync_mask |= x_barrier_q[b] & {NumLanes{op_barrier[b]}};
      sync_waiting |= waiting_at[b] & {NumLanes{op_barrier[b]}};
    end
    sync_arrive  = lanes & sync_mask;
    sync_pass    = x_running_q & ~sync_arrive;
    sync_release = (sync_mask & ~x_exited_q & ~sync_waiting & ~sync_arrive) == '0;
  end

  // exit, with every barrier checked at once
  always_comb begin
    exit_exited  = x_exited_q | lanes;
    exit_running = x_running_q & ~lanes;
    exit_release = '0;
    for (int b = 0; b < Barriers; b++) begin
      exit_released[b] = waiting_at[b] != '0 &&
                         (x_barrier_q[b] & ~exit_exited & ~waiting_at[b]) == '0;
      exit_release |= waiting_at[b] & {NumLanes{exit_released[b]}};
    end
  end

  // The group that continues at the target, and the runnable lanes after the branch. A BRX
  // lane outside the shared target already holds its own target.
  always_comb begin
    if (x_op_q.step == StepBrx) begin
      branch_group    = x_op_q.brx_same & lanes;
      branch_runnable = x_runnable_q | (x_running_q & ~branch_group);
    end else begin
      branch_group    = lanes;
      branch_runnable = x_runnable_q | (x_running_q & ~lanes);
    end
    branch_quantum = x_backward_q && (x_count_full_q || x_count_fills_q) && branch_runnable != '0;
  end

  // outcome of the step
  always_comb begin
    x_state_we        = 1'b0;
    x_running_d       = x_running_q;
    x_runnable_d      = x_runnable_q;
    x_waiting_d       = x_waiting_q;
    x_exited_d        = x_exited_q;
    x_barrier_d       = x_barrier_q;
    x_arrive          = '0;
    x_arrive_barrier  = x_op_q.barrier[BarrierIndex-1:0];
    x_count_d         = x_count_q;
    x_pc_we           = 1'b0;
    x_pc_lanes        = '0;
    x_pc_target_lanes = '0;
    x_done            = 1'b0;
    x_bar_wait        = 1'b0;
    x_complete        = 1'b0;
    x_cause           = CauseNone;
    x_redirect        = 1'b0;
    x_redirect_pc     = x_pc_next_q;
    x_bar_arrive      = 1'b0;
    x_switch          = 1'b0;
    x_switch_yield    = 1'b0;
    x_switch_parked   = '0;
    execute_valid     = 1'b0;
    execute_release   = '0;
    execute_released  = '0;

    if (x_valid_q) begin
      if (x_op_q.step == StepLaunch) begin
        execute_valid = 1'b1;
        x_done        = 1'b1;
        x_redirect    = 1'b1;
        x_redirect_pc = x_op_q.pc;
      end else if (x_kill) begin
        x_done     = 1'b1;
        x_complete = 1'b1;
      end else begin
        execute_valid = 1'b1;
        x_done        = 1'b1;
        x_complete    = 1'b1;
        unique case (x_op_q.step)
          // lanes still waiting at the barrier stay in it, so a release frees them with the rest
          StepBssy: begin
            x_state_we = 1'b1;
            for (int b = 0; b < Barriers; b++) begin
              if (op_barrier[b]) begin
                x_barrier_d[b] = lanes | waiting_at[b];
              end
            end
          end

          StepBsync: begin
            x_state_we = 1'b1;
            if (sync_release) begin
              x_running_d      = x_running_q | sync_waiting;
              x_waiting_d      = x_waiting_q & ~sync_waiting;
              x_redirect       = 1'b1;
              execute_release  = sync_waiting | sync_arrive;
              execute_released = op_barrier;
              for (int b = 0; b < Barriers; b++) begin
                if (op_barrier[b]) begin
                  x_barrier_d[b] = '0;
                end
              end
            end else begin
              x_running_d = sync_pass;
              x_waiting_d = x_waiting_q | sync_arrive;
              x_arrive    = sync_arrive;
              x_pc_we     = 1'b1;
              x_pc_lanes  = sync_arrive;
              if (sync_pass != '0) begin
                x_redirect = 1'b1;
              end else begin
                x_complete = 1'b0;
                x_switch   = 1'b1;
              end
            end
          end

          StepBra, StepBrx: begin
            if (lanes != '0) begin
              x_state_we   = 1'b1;
              x_runnable_d = branch_runnable;
              x_pc_we      = 1'b1;
              x_pc_lanes   = x_running_q & ~lanes;
              if (x_backward_q && !x_count_full_q) begin
                x_count_d = x_count_q + count_t'(1);
              end
              if (branch_quantum) begin
                x_running_d       = '0;
                x_runnable_d      = branch_runnable | branch_group;
                x_pc_lanes        = x_running_q & ~lanes | branch_group;
                x_pc_target_lanes = branch_group;
                x_complete        = 1'b0;
                x_switch          = 1'b1;
                x_switch_yield    = 1'b1;
                x_switch_parked   = branch_group;
              end else begin
                x_running_d   = branch_group;
                x_redirect    = 1'b1;
                x_redirect_pc = x_op_q.target;
              end
            end else begin
              x_redirect = 1'b1;
            end
          end

          StepExit: begin
            x_state_we       = 1'b1;
            x_exited_d       = exit_exited;
            x_running_d      = exit_running;
            x_runnable_d     = x_runnable_q | exit_release;
            x_waiting_d      = x_waiting_q & ~exit_release;
            execute_release  = exit_release;
            execute_released = exit_released;
            for (int b = 0; b < Barriers; b++) begin
              if (exit_released[b]) begin
                x_barrier_d[b] = '0;
              end
            end
            if (exit_running != '0) begin
              x_redirect = 1'b1;
            end else begin
              x_complete = 1'b0;
              x_switch   = 1'b1;
            end
          end

          StepYield: begin
            if (lanes != '0) begin
              x_state_we      = 1'b1;
              x_running_d     = '0;
              x_runnable_d    = x_runnable_q | x_running_q;
              x_pc_we         = 1'b1;
              x_pc_lanes      = x_running_q;
              x_complete      = 1'b0;
              x_switch        = 1'b1;
              x_switch_yield  = 1'b1;
              x_switch_parked = x_running_q;
            end else begin
              x_redirect = 1'b1;
            end
          end

          StepBar: begin
            if (lanes != live) begin
              x_cause = CauseBarrierPartial;
            end else begin
              x_done       = 1'b0;
              x_complete   = 1'b0;
              x_bar_wait   = 1'b1;
              x_bar_arrive = 1'b1;
            end
          end

          StepBarDone: begin
            x_redirect = 1'b1;
          end

          StepBarTimeout: begin
            x_cause = CauseBarrierTimeout;
          end

          default: ;
        endcase
      end
    end
  end

  assign x_switch_waiting = x_waiting_d != '0;

endmodule
