module orw_simt
  import orw_pkg::*;
  import orw_simt_pkg::*;
#(
    parameter  bit PartitionId  = 1'b0,
    parameter  int Warps        = WarpsPerPartition,
    parameter  int Lanes        = NumLanes,
    parameter  int Barriers     = NumConvergenceBarriers,
    localparam int PredRegs     = NumPredicates - 1,
    localparam int PredChannels = 2
) (
    input logic clk,
    input logic rst_n,

    // warps
    input logic                            launch_valid,
    input launch_t                         launch,
    input logic    [YieldQuantumWidth-1:0] launch_yield_quantum,
    input logic    [            Warps-1:0] warp_kill,
    input logic    [            Warps-1:0] sb_simt_stopped,

    // control instructions
    input logic       sched_issue_valid,
    input issue_t     sched_issue,
    input logic       collect_simt_brx_valid,
    input warp_id_t   collect_simt_brx_warp,
    input entry_id_t  collect_simt_brx_entry,
    input lane_mask_t collect_simt_brx_mask,
    input row_data_t  collect_simt_brx_target,

    // predicate writes
    input logic       [PredChannels-1:0]                wb_simt_pred_valid,
    input warp_id_t   [PredChannels-1:0]                wb_simt_pred_warp,
    input logic       [PredChannels-1:0][PredWidth-1:0] wb_simt_pred_index,
    input lane_mask_t [PredChannels-1:0]                wb_simt_pred_mask,
    input lane_mask_t [PredChannels-1:0]                wb_simt_pred_value,

    // barriers and exit
    input  logic     [Warps-1:0] warpctl_simt_bar_release,
    input  logic     [Warps-1:0] warpctl_simt_bar_timeout,
    output logic                 simt_warpctl_bar_arrive_valid,
    output warp_id_t             simt_warpctl_bar_arrive_warp,
    output logic                 simt_warpctl_exit_valid,
    output warp_id_t             simt_warpctl_exit_warp,

    // fetch, scheduler and scoreboard
    output logic                                 simt_fetch_redirect_valid,
    output warp_id_t                             simt_fetch_redirect_warp,
    output pc_t                                  simt_fetch_redirect_pc,
    output lane_mask_t [Warps-1:0]               simt_sched_active,
    output lane_mask_t [Warps-1:0][PredRegs-1:0] simt_sched_pred,
    output logic       [Warps-1:0]               simt_sched_wait,
    output logic       [Warps-1:0]               simt_sched_wait_long,
    output logic                                 simt_sb_complete_valid,
    output warp_id_t                             simt_sb_complete_warp,
    output entry_id_t                            simt_sb_complete_entry,
    output logic                                 simt_sb_complete_fault,
    output cause_e                               simt_sb_complete_cause,

    // status and events
    output logic [Warps-1:0] simt_part_idle,
    output logic             simt_event_switch,
    output logic             simt_event_yield
);

  localparam int WarpIndexWidth = $clog2(Warps);
  localparam int BarrierIndex = Barriers > 1 ? $clog2(Barriers) : 1;
  localparam int LaneIndex = Lanes > 1 ? $clog2(Lanes) : 1;
  localparam warp_id_t LastWarp = warp_id_t'(Warps - 1);
  localparam int GlobalBase = int'(PartitionId) * WarpsPerPartition;

  typedef logic [YieldQuantumWidth-1:0] count_t;

  // thread state
  lane_mask_t [         Warps-1:0]                   running_q;
  lane_mask_t [         Warps-1:0]                   runnable_q;
  lane_mask_t [         Warps-1:0]                   waiting_q;
  lane_mask_t [         Warps-1:0]                   exited_q;
  lane_mask_t [         Warps-1:0][    Barriers-1:0] barrier_q;
  logic       [         Warps-1:0]                   switching_q;
  logic       [         Warps-1:0]                   warp_halted;

  // pending operations
  simt_op_t   [         Warps-1:0]                   slot_q;
  logic       [         Warps-1:0]                   slot_valid_q;
  logic                                              launch_here;
  warp_id_t                                          launch_warp;
  logic                                              issue_control;
  logic       [         Warps-1:0]                   brx_write;
  lane_mask_t                                        brx_write_mask;
  row_data_t                                         brx_write_row;

  // pick stage
  logic       [         Warps-1:0]                   pickable;
  logic                                              pick_valid;
  logic       [WarpIndexWidth-1:0]                   pick_index;
  logic       [         Warps-1:0]                   pick_grant;

  // read stage
  logic                                              r_valid_q;
  logic       [         Warps-1:0]                   r_grant_q;
  warp_id_t                                          r_warp_q;
  simt_op_t                                          r_op;
  lane_mask_t                                        r_running;
  lane_mask_t                                        r_runnable;
  lane_mask_t                                        r_waiting;
  lane_mask_t                                        r_exited;
  lane_mask_t [      Barriers-1:0]                   r_barrier;
  logic       [         Lanes-1:0][BarrierIndex-1:0] r_wait_barrier;
  logic       [     LaneIndex-1:0]                   r_pointer;
  count_t                                            r_count;
  count_t                                            r_quantum;

  // execute stage
  logic                                              x_valid_q;
  logic       [         Warps-1:0]                   x_grant_q;
  warp_id_t                                          x_warp_q;
  simt_op_t                                          x_op_q;
  pc_t                                               x_pc_next_q;
  logic                                              x_backward_q;
  count_t                                            x_count_q;
  logic                                              x_count_full_q;
  logic                                              x_count_fills_q;
  lane_mask_t                                        x_running_q;
  lane_mask_t                                        x_runnable_q;
  lane_mask_t                                        x_waiting_q;
  lane_mask_t                                        x_exited_q;
  lane_mask_t [      Barriers-1:0]                   x_barrier_q;
  logic       [         Lanes-1:0][BarrierIndex-1:0] x_wait_barrier_q;
  logic       [     LaneIndex-1:0]                   x_pointer_q;
  logic                                              x_kill;

  // execute results
  logic                                              x_state_we;
  lane_mask_t                                        x_running_d;
  lane_mask_t                                        x_runnable_d;
  lane_mask_t                                        x_waiting_d;
  lane_mask_t                                        x_exited_d;
  lane_mask_t [      Barriers-1:0]                   x_barrier_d;
  lane_mask_t                                        x_arrive;
  logic       [  BarrierIndex-1:0]                   x_arrive_barrier;
  count_t                                            x_count_d;
  logic                                              x_pc_we;
  lane_mask_t                                        x_pc_lanes;
  lane_mask_t                                        x_pc_target_lanes;
  logic                                              x_done;
  logic                                              x_bar_wait;
  logic                                              x_complete;
  cause_e                                            x_cause;
  logic                                              x_redirect;
  pc_t                                               x_redirect_pc;
  logic                                              x_bar_arrive;
  logic                                              x_switch;
  logic                                              x_switch_yield;
  lane_mask_t                                        x_switch_parked;
  logic                                              x_switch_waiting;

  // step applied by the execute stage
  logic                                              execute_valid;
  warp_id_t                                          execute_warp;
  step_e                                             execute_step;
  lane_mask_t                                        execute_release;
  logic       [      Barriers-1:0]                   execute_released;

  // group selection
  logic                                              lead_valid_q;
  warp_id_t                                          lead_warp_q;
  pc_t        [         Lanes-1:0]                   lead_pcs;
  logic                                              select_redirect;
  pc_t                                               select_redirect_pc;
  logic                                              select_complete;
  cause_e                                            select_cause;
  logic                                              select_exit;
  logic                                              select_switch;
  logic                                              select_yield;
  warp_id_t                                          select_warp;
  entry_id_t                                         select_entry;
  logic                                              commit_valid;
  warp_id_t                                          commit_warp;
  lane_mask_t                                        commit_group;
  pc_t                                               commit_pc;
  logic       [     LaneIndex-1:0]                   commit_pointer;
  logic                                              commit_halted;
  logic                                              commit_restore_valid;
  lane_mask_t                                        commit_restore;

  // registered outputs, withdrawn in a commit cycle of a halted warp
  logic                                              redirect_valid_q;
  logic                                              complete_fault_q;
  cause_e                                            complete_cause_q;
  logic                                              exit_valid_q;
  logic                                              switch_valid_q;
  logic                                              yield_valid_q;

  // fields the unit does not use
  logic                                              unused_inputs;

  assign unused_inputs = ^{launch.cta, launch.barrier, launch.cta_warps, launch.reg_base,
                           launch.reg_count};

  // launch into this partition
  always_comb begin
    launch_here = launch_valid && int'(launch.warp) >= GlobalBase &&
                  int'(launch.warp) < GlobalBase + Warps;
    launch_warp = warp_id_t'(int'(launch.warp) - GlobalBase);
  end

  // pending control operation of each warp
  orw_simt_slot #(
      .Warps(Warps),
      .Lanes(Lanes)
  ) u_slot (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .launch_here             (launch_here),
      .launch_warp             (launch_warp),
      .launch_start_pc         (launch.start_pc),
      .sched_issue_valid       (sched_issue_valid),
      .sched_issue             (sched_issue),
      .collect_simt_brx_valid  (collect_simt_brx_valid),
      .collect_simt_brx_warp   (collect_simt_brx_warp),
      .collect_simt_brx_entry  (collect_simt_brx_entry),
      .collect_simt_brx_mask   (collect_simt_brx_mask),
      .collect_simt_brx_target (collect_simt_brx_target),
      .warpctl_simt_bar_release(warpctl_simt_bar_release),
      .warpctl_simt_bar_timeout(warpctl_simt_bar_timeout),
      .x_valid_q               (x_valid_q),
      .x_warp_q                (x_warp_q),
      .x_done                  (x_done),
      .x_bar_wait              (x_bar_wait),
      .issue_control           (issue_control),
      .slot_q                  (slot_q),
      .slot_valid_q            (slot_valid_q),
      .brx_write               (brx_write),
      .brx_write_mask          (brx_write_mask),
      .brx_write_row           (brx_write_row)
  );

  // An operation of a stopped warp is younger than the fault and is squashed. It is completed
  // without effect, as for a killed warp.
  assign warp_halted = warp_kill | sb_simt_stopped;

  // A halted warp is picked even while it waits for targets or a barrier, so that its
  // instruction still completes. The warps in the read and execute stages are kept out by
  // one-hot copies of their stage registers. No pick is made while a selection is in its lead
  // stage, because the output cycle of that operation would fall on the selection's commit.
  always_comb begin
    for (int w = 0; w < Warps; w++) begin
      pickable[w] = slot_valid_q[w] &&
                    (!slot_q[w].wait_targets && !slot_q[w].wait_barrier || warp_halted[w]) &&
                    !r_grant_q[w] && !x_grant_q[w] && !lead_valid_q;
    end
  end

  orw_simt_arb #(
      .Count(Warps)
  ) u_pick_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .arb_request(pickable),
      .arb_advance(pick_valid),
      .arb_valid  (pick_valid),
      .arb_index  (pick_index),
      .arb_grant  (pick_grant)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_valid_q <= 1'b0;
      r_warp_q  <= '0;
      r_grant_q <= '0;
      x_grant_q <= '0;
    end else begin
      r_valid_q <= pick_valid;
      r_grant_q <= pick_grant;
      x_grant_q <= r_grant_q;
      if (pick_valid) begin
        r_warp_q <= warp_id_t'(pick_index);
      end
    end
  end

  // thread state
  orw_simt_state #(
      .Warps   (Warps),
      .Lanes   (Lanes),
      .Barriers(Barriers)
  ) u_state (
      .clk                 (clk),
      .rst_n               (rst_n),
      .launch_here         (launch_here),
      .launch_warp         (launch_warp),
      .launch_mask         (launch.mask),
      .launch_quantum      (launch_yield_quantum),
      .x_state_we          (x_state_we),
      .x_warp_q            (x_warp_q),
      .x_running_d         (x_running_d),
      .x_runnable_d        (x_runnable_d),
      .x_waiting_d         (x_waiting_d),
      .x_exited_d          (x_exited_d),
      .x_barrier_d         (x_barrier_d),
      .x_arrive            (x_arrive),
      .x_arrive_barrier    (x_arrive_barrier),
      .x_count_d           (x_count_d),
      .commit_valid        (commit_valid),
      .commit_warp         (commit_warp),
      .commit_group        (commit_group),
      .commit_pointer      (commit_pointer),
      .commit_restore_valid(commit_restore_valid),
      .commit_restore      (commit_restore),
      .r_warp_q            (r_warp_q),
      .r_running           (r_running),
      .r_runnable          (r_runnable),
      .r_waiting           (r_waiting),
      .r_exited            (r_exited),
      .r_barrier           (r_barrier),
      .r_wait_barrier      (r_wait_barrier),
      .r_pointer           (r_pointer),
      .r_count             (r_count),
      .r_quantum           (r_quantum),
      .running_q           (running_q),
      .runnable_q          (runnable_q),
      .waiting_q           (waiting_q),
      .exited_q            (exited_q),
      .barrier_q           (barrier_q)
  );

  // read stage
  assign r_op = r_warp_q <= LastWarp ? slot_q[r_warp_q] : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      x_valid_q <= 1'b0;
      x_warp_q  <= '0;
    end else begin
      x_valid_q <= r_valid_q;
      if (r_valid_q) begin
        x_warp_q <= r_warp_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (r_valid_q) begin
      x_op_q           <= r_op;
      x_pc_next_q      <= r_op.pc + 32'd8;
      x_backward_q     <= r_op.target <= r_op.pc;
      x_count_q        <= r_count;
      x_count_full_q   <= r_count == r_quantum;
      x_count_fills_q  <= r_count + count_t'(1) == r_quantum;
      x_running_q      <= r_running;
      x_runnable_q     <= r_runnable;
      x_waiting_q      <= r_waiting;
      x_exited_q       <= r_exited;
      x_barrier_q      <= r_barrier;
      x_wait_barrier_q <= r_wait_barrier;
      x_pointer_q      <= r_pointer;
    end
  end

  // execute stage
  assign x_kill = x_warp_q <= LastWarp ? warp_halted[x_warp_q[WarpIndexWidth-1:0]] : 1'b0;

  orw_simt_exec #(
      .Lanes   (Lanes),
      .Barriers(Barriers)
  ) u_exec (
      .x_valid_q        (x_valid_q),
      .x_kill           (x_kill),
      .x_op_q           (x_op_q),
      .x_pc_next_q      (x_pc_next_q),
      .x_backward_q     (x_backward_q),
      .x_count_q        (x_count_q),
      .x_count_full_q   (x_count_full_q),
      .x_count_fills_q  (x_count_fills_q),
      .x_running_q      (x_running_q),
      .x_runnable_q     (x_runnable_q),
      .x_waiting_q      (x_waiting_q),
      .x_exited_q       (x_exited_q),
      .x_barrier_q      (x_barrier_q),
      .x_wait_barrier_q (x_wait_barrier_q),
      .x_state_we       (x_state_we),
      .x_running_d      (x_running_d),
      .x_runnable_d     (x_runnable_d),
      .x_waiting_d      (x_waiting_d),
      .x_exited_d       (x_exited_d),
      .x_barrier_d      (x_barrier_d),
      .x_arrive         (x_arrive),
      .x_arrive_barrier (x_arrive_barrier),
      .x_count_d        (x_count_d),
      .x_pc_we          (x_pc_we),
      .x_pc_lanes       (x_pc_lanes),
      .x_pc_target_lanes(x_pc_target_lanes),
      .x_done           (x_done),
      .x_bar_wait       (x_bar_wait),
      .x_complete       (x_complete),
      .x_cause          (x_cause),
      .x_redirect       (x_redirect),
      .x_redirect_pc    (x_redirect_pc),
      .x_bar_arrive     (x_bar_arrive),
      .x_switch         (x_switch),
      .x_switch_yield   (x_switch_yield),
      .x_switch_parked  (x_switch_parked),
      .x_switch_waiting (x_switch_waiting),
      .execute_valid    (execute_valid),
      .execute_release  (execute_release),
      .execute_released (execute_released)
  );

  assign execute_warp = x_warp_q;
  assign execute_step = x_op_q.step;

  // thread PCs
  orw_simt_pcs #(
      .Warps(Warps),
      .Lanes(Lanes)
  ) u_pcs (
      .clk              (clk),
      .x_pc_we          (x_pc_we),
      .x_warp_q         (x_warp_q),
      .x_pc_lanes       (x_pc_lanes),
      .x_pc_target_lanes(x_pc_target_lanes),
      .x_pc_target      (x_op_q.target),
      .x_pc_next        (x_pc_next_q),
      .brx_write        (brx_write),
      .brx_write_mask   (brx_write_mask),
      .brx_write_row    (brx_write_row),
      .lead_warp_q      (lead_warp_q),
      .lead_pcs         (lead_pcs)
  );

  // group selection
  orw_simt_select #(
      .Warps(Warps),
      .Lanes(Lanes)
  ) u_select (
      .clk                 (clk),
      .rst_n               (rst_n),
      .warp_halted         (warp_halted),
      .x_switch            (x_switch),
      .x_warp_q            (x_warp_q),
      .x_entry             (x_op_q.entry),
      .x_runnable_d        (x_runnable_d),
      .x_switch_parked     (x_switch_parked),
      .x_switch_yield      (x_switch_yield),
      .x_switch_waiting    (x_switch_waiting),
      .x_switch_group      (x_running_q),
      .x_pointer_q         (x_pointer_q),
      .lead_valid_q        (lead_valid_q),
      .lead_warp_q         (lead_warp_q),
      .lead_pcs            (lead_pcs),
      .select_redirect     (select_redirect),
      .select_redirect_pc  (select_redirect_pc),
      .select_complete     (select_complete),
      .select_cause        (select_cause),
      .select_exit         (select_exit),
      .select_switch       (select_switch),
      .select_yield        (select_yield),
      .select_warp         (select_warp),
      .select_entry        (select_entry),
      .switching_q         (switching_q),
      .commit_valid        (commit_valid),
      .commit_warp         (commit_warp),
      .commit_group        (commit_group),
      .commit_pc           (commit_pc),
      .commit_pointer      (commit_pointer),
      .commit_halted       (commit_halted),
      .commit_restore_valid(commit_restore_valid),
      .commit_restore      (commit_restore)
  );

  orw_simt_pred #(
      .Warps(Warps),
      .Lanes(Lanes)
  ) u_pred (
      .clk               (clk),
      .rst_n             (rst_n),
      .launch_here       (launch_here),
      .launch_warp       (launch_warp),
      .wb_simt_pred_valid(wb_simt_pred_valid),
      .wb_simt_pred_warp (wb_simt_pred_warp),
      .wb_simt_pred_index(wb_simt_pred_index),
      .wb_simt_pred_mask (wb_simt_pred_mask),
      .wb_simt_pred_value(wb_simt_pred_value),
      .simt_sched_pred   (simt_sched_pred)
  );

  // Registered outputs of the execute and compare stages. The pick rule keeps the two from
  // loading in one cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      redirect_valid_q              <= 1'b0;
      simt_sb_complete_valid        <= 1'b0;
      simt_warpctl_bar_arrive_valid <= 1'b0;
      exit_valid_q                  <= 1'b0;
      switch_valid_q                <= 1'b0;
      yield_valid_q                 <= 1'b0;
    end else begin
      redirect_valid_q              <= x_redirect || select_redirect;
      simt_sb_complete_valid        <= x_complete || select_complete;
      simt_warpctl_bar_arrive_valid <= x_bar_arrive;
      exit_valid_q                  <= select_exit;
      switch_valid_q                <= select_switch;
      yield_valid_q                 <= select_yield;
    end
  end

  always_ff @(posedge clk) begin
    if (select_redirect) begin
      simt_fetch_redirect_warp <= select_warp;
      simt_fetch_redirect_pc   <= select_redirect_pc;
    end else if (x_redirect) begin
      simt_fetch_redirect_warp <= x_warp_q;
      simt_fetch_redirect_pc   <= x_redirect_pc;
    end
    if (select_complete) begin
      simt_sb_complete_warp  <= select_warp;
      simt_sb_complete_entry <= select_entry;
      complete_fault_q       <= select_cause != CauseNone;
      complete_cause_q       <= select_cause;
    end else if (x_complete) begin
      simt_sb_complete_warp  <= x_warp_q;
      simt_sb_complete_entry <= x_op_q.entry;
      complete_fault_q       <= x_cause != CauseNone;
      complete_cause_q       <= x_cause;
    end
    if (x_bar_arrive) begin
      simt_warpctl_bar_arrive_warp <= x_warp_q;
    end
    if (select_exit) begin
      simt_warpctl_exit_warp <= select_warp;
    end
  end

  // A kill or stop that rises in the commit cycle still drops the selection. Its completion
  // stays, without a fault, so the operation completes exactly once.
  always_comb begin
    simt_fetch_redirect_valid = redirect_valid_q && !commit_halted;
    simt_sb_complete_fault    = complete_fault_q && !commit_halted;
    simt_sb_complete_cause    = commit_halted ? CauseNone : complete_cause_q;
    simt_warpctl_exit_valid   = exit_valid_q && !commit_halted;
    simt_event_switch         = switch_valid_q && !commit_halted;
    simt_event_yield          = yield_valid_q && !commit_halted;
  end

  assign simt_sched_active = running_q;
  assign simt_sched_wait   = slot_valid_q | switching_q;
  assign simt_part_idle    = ~(slot_valid_q | switching_q);

  // a barrier is a long wait, which demotes the warp
  always_comb begin
    for (int w = 0; w < Warps; w++) begin
      simt_sched_wait_long[w] = slot_valid_q[w] & slot_q[w].wait_barrier;
    end
  end

endmodule
