module orw_simt_chk
  import orw_pkg::*;
  import orw_simt_pkg::*;
#(
    parameter  int Warps     = WarpsPerPartition,
    parameter  int Lanes     = NumLanes,
    parameter  int Barriers  = NumConvergenceBarriers,
    localparam int WarpIndex = $clog2(Warps),
    localparam int LaneIndex = Lanes > 1 ? $clog2(Lanes) : 1
) (
    input logic clk,
    input logic rst_n,

    // warps and issue
    input logic                     launch_here,
    input warp_id_t                 launch_warp,
    input logic     [    Warps-1:0] warp_kill,
    input logic     [    Warps-1:0] sb_simt_stopped,
    input logic                     issue_control,
    input logic     [WarpIndex-1:0] issue_warp,
    input logic     [    Warps-1:0] slot_valid_q,
    input simt_op_t [    Warps-1:0] slot_q,
    input logic     [    Warps-1:0] brx_write,

    // operation pipeline
    input logic                      r_valid_q,
    input warp_id_t                  r_warp_q,
    input logic       [   Warps-1:0] r_grant_q,
    input logic                      x_valid_q,
    input warp_id_t                  x_warp_q,
    input logic       [   Warps-1:0] x_grant_q,
    input lane_mask_t                x_op_mask,
    input lane_mask_t                x_op_brx_same,
    input logic                      x_op_wait_targets,
    input logic                      x_kill,
    input logic                      x_state_we,
    input logic                      x_pc_we,
    input logic                      x_complete,
    input cause_e                    x_cause,
    input logic                      x_redirect,
    input logic                      x_bar_arrive,
    input logic                      x_switch,
    input lane_mask_t                x_running_q,
    input lane_mask_t                x_running_d,
    input lane_mask_t                x_runnable_d,
    input lane_mask_t                x_exited_q,
    input lane_mask_t                x_exited_d,
    input lane_mask_t [Barriers-1:0] x_barrier_q,
    input logic                      execute_valid,
    input warp_id_t                  execute_warp,
    input step_e                     execute_step,
    input lane_mask_t                execute_release,
    input logic       [Barriers-1:0] execute_released,

    // thread state
    input lane_mask_t [Warps-1:0]                        running_q,
    input lane_mask_t [Warps-1:0]                        runnable_q,
    input lane_mask_t [Warps-1:0]                        waiting_q,
    input lane_mask_t [Warps-1:0]                        exited_q,
    input lane_mask_t [Warps-1:0][         Barriers-1:0] barrier_q,
    input logic       [Warps-1:0][        LaneIndex-1:0] pointer_q,
    input logic       [Warps-1:0][YieldQuantumWidth-1:0] count_q,
    input logic       [Warps-1:0][YieldQuantumWidth-1:0] quantum_q,
    input logic       [Warps-1:0]                        switching_q,

    // group selection
    input logic       lead_valid_q,
    input warp_id_t   lead_warp_q,
    input logic       select_valid_q,
    input warp_id_t   select_warp_q,
    input logic       compare_valid_q,
    input warp_id_t   compare_warp_q,
    input logic       commit_valid_q,
    input logic       select_redirect,
    input logic       select_complete,
    input logic       commit_valid,
    input warp_id_t   commit_warp,
    input lane_mask_t commit_group,
    input pc_t        commit_pc,

    // outputs
    input logic      simt_fetch_redirect_valid,
    input warp_id_t  simt_fetch_redirect_warp,
    input pc_t       simt_fetch_redirect_pc,
    input logic      simt_sb_complete_valid,
    input warp_id_t  simt_sb_complete_warp,
    input entry_id_t simt_sb_complete_entry,
    input logic      simt_sb_complete_fault,
    input cause_e    simt_sb_complete_cause,
    input logic      simt_warpctl_bar_arrive_valid,
    input warp_id_t  simt_warpctl_bar_arrive_warp,
    input logic      simt_warpctl_exit_valid,
    input warp_id_t  simt_warpctl_exit_warp,
    input logic      simt_event_switch,
    input logic      simt_event_yield
);

  localparam lane_mask_t LaneMask = lane_mask_t'((64'(1) << Lanes) - 1);

  default clocking cb @(posedge clk);
  endclocking

  // the checker samples the reset synchronously to mask its assertions
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  // Launched warps, and warps that can no longer select a group: halted, or trapped by a
  // deadlock, which the unit reports itself.
  logic [Warps-1:0] launched_q;
  logic [Warps-1:0] dead_q;
  logic             commit_redirect_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      launched_q        <= '0;
      dead_q            <= '0;
      commit_redirect_q <= 1'b0;
    end else begin
      commit_redirect_q <= select_redirect;
      for (int w = 0; w < Warps; w++) begin
        if (launch_here && launch_warp == warp_id_t'(w)) begin
          launched_q[w] <= 1'b1;
          dead_q[w]     <= 1'b0;
        end else if (warp_kill[w] || sb_simt_stopped[w] ||
                     simt_sb_complete_valid && simt_sb_complete_cause == CauseDeadlock &&
                     simt_sb_complete_warp == warp_id_t'(w)) begin
          dead_q[w] <= 1'b1;
        end
      end
    end
  end

  // neighbours keep the one-operation rule
  control_issue_one_pending_a :
  assert property (issue_control |-> !slot_valid_q[issue_warp] && !switching_q[issue_warp]);

  // one-hot copies of the stage registers
  read_grant_copy_a :
  assert property (r_grant_q == (r_valid_q ? Warps'(1) << r_warp_q : '0));

  execute_grant_copy_a :
  assert property (x_grant_q == (x_valid_q ? Warps'(1) << x_warp_q : '0));

  // a warp is in one stage at most
  pipeline_warp_distinct_a :
  assert property (r_valid_q && x_valid_q |-> r_warp_q != x_warp_q);

  // one selection per stage, each of its own warp
  selection_warps_distinct_a :
  assert property (
      (!lead_valid_q || !select_valid_q || lead_warp_q != select_warp_q) &&
      (!lead_valid_q || !compare_valid_q || lead_warp_q != compare_warp_q) &&
      (!lead_valid_q || !commit_valid_q || lead_warp_q != commit_warp) &&
      (!select_valid_q || !compare_valid_q || select_warp_q != compare_warp_q) &&
      (!select_valid_q || !commit_valid_q || select_warp_q != commit_warp) &&
      (!compare_valid_q || !commit_valid_q || compare_warp_q != commit_warp));

  switching_count_a :
  assert property ($countones(
      switching_q
  ) == 32'(lead_valid_q) + 32'(select_valid_q) + 32'(compare_valid_q) + 32'(commit_valid_q));

  // the output registers have one source per cycle
  redirect_one_source_a :
  assert property (!(x_redirect && select_redirect));

  complete_one_source_a :
  assert property (!(x_complete && select_complete));

  // an operation of a halted warp completes and changes nothing
  halted_op_no_effect_a :
  assert property (x_valid_q && execute_step != StepLaunch && x_kill |->
                   x_complete && x_cause == CauseNone && !x_state_we && !x_pc_we && !x_redirect &&
                   !x_bar_arrive && !x_switch && !execute_valid);

  switch_from_applied_step_a :
  assert property (x_switch |-> execute_valid && x_running_d == '0);

  // a group continues only with lanes
  continue_group_a :
  assert property (x_redirect && execute_step != StepLaunch |-> x_running_d != '0);

  // brx targets arrive only for a waiting operation outside the pipeline
  brx_write_onehot_a :
  assert property ($onehot0(brx_write));

  brx_write_waiting_a :
  assert property (brx_write != '0 |-> (brx_write & (x_grant_q | switching_q)) == '0);

  brx_shared_lowest_a :
  assert property (execute_valid && execute_step == StepBrx && (x_op_mask & x_running_q) != '0 |->
                   (x_op_brx_same & x_op_mask & x_running_q) != '0);

  brx_targets_before_execute_a :
  assert property (execute_valid && execute_step == StepBrx |-> !x_op_wait_targets);

  // released lanes join the running group of a BSYNC or become runnable after an EXIT
  execute_release_known_a :
  assert property (execute_valid |-> execute_warp == x_warp_q &&
                   (execute_release == '0 || execute_released != '0));

  bsync_release_running_a :
  assert property (execute_valid && execute_step == StepBsync |-> $onehot0(
      execute_released
  ) && (execute_release & ~x_running_d) == '0);

  exit_release_runnable_a :
  assert property (execute_valid && execute_step == StepExit |->
                   (execute_release & ~x_runnable_d) == '0 &&
                   (execute_release == '0) == (execute_released == '0));

  release_only_sync_exit_a :
  assert property (execute_valid && !(execute_step inside {StepBsync, StepExit}) |->
                   execute_release == '0 && execute_released == '0);

  // Every live lane of a released barrier runs again, at once after a BSYNC and through a
  // later selection after an EXIT.
  for (genvar b = 0; b < Barriers; b++) begin : g_release
    barrier_release_lanes_a :
    assert property (execute_valid && execute_released[b] |->
                     (execute_step == StepBsync ?
                          (x_barrier_q[b] & ~x_exited_q & ~x_running_d) == '0 :
                          (x_barrier_q[b] & ~x_exited_d & ~x_runnable_d) == '0));
  end

  // thread states
  for (genvar w = 0; w < Warps; w++) begin : g_warp
    lane_mask_t lanes;

    assign lanes = running_q[w] | runnable_q[w] | waiting_q[w] | exited_q[w];

    states_exclusive_a :
    assert property ((running_q[w] & (runnable_q[w] | waiting_q[w] | exited_q[w])) == '0 &&
                     (runnable_q[w] & (waiting_q[w] | exited_q[w])) == '0 &&
                     (waiting_q[w] & exited_q[w]) == '0);

    states_cover_lanes_a :
    assert property (launched_q[w] ? lanes == LaneMask : lanes == '0);

    for (genvar b = 0; b < Barriers; b++) begin : g_barrier
      barrier_lanes_a :
      assert property ((barrier_q[w][b] & ~LaneMask) == '0);
    end

    // A live warp always has a running group outside a switch. It has ended when no lane is
    // running, runnable or waiting.
    running_outside_switch_a :
    assert property (launched_q[w] && !dead_q[w] && !warp_kill[w] && !sb_simt_stopped[w] &&
                     !switching_q[w] |->
                     running_q[w] != '0 || runnable_q[w] == '0 && waiting_q[w] == '0);

    running_empty_in_switch_a :
    assert property (switching_q[w] |-> running_q[w] == '0);

    pointer_range_a :
    assert property (32'(pointer_q[w]) < Lanes);

    quantum_count_a :
    assert property (launched_q[w] |-> quantum_q[w] != '0 && count_q[w] <= quantum_q[w]);

    wait_long_slot_a :
    assert property (slot_q[w].wait_barrier || slot_q[w].wait_targets |-> slot_valid_q[w]);

    // a warp in a stage has no operation elsewhere
    read_not_switching_a :
    assert property (r_valid_q && r_warp_q == warp_id_t'(w) |-> !switching_q[w]);

    execute_not_switching_a :
    assert property (x_valid_q && x_warp_q == warp_id_t'(w) |-> !switching_q[w]);

    lead_switching_a :
    assert property (lead_valid_q && lead_warp_q == warp_id_t'(w) |->
                     switching_q[w] && !slot_valid_q[w]);

    select_switching_a :
    assert property (select_valid_q && select_warp_q == warp_id_t'(w) |-> switching_q[w]);

    compare_switching_a :
    assert property (compare_valid_q && compare_warp_q == warp_id_t'(w) |-> switching_q[w]);

    commit_switching_a :
    assert property (commit_valid_q && commit_warp == warp_id_t'(w) |-> switching_q[w]);

    // a committed group comes from the runnable lanes
    commit_group_runnable_a :
    assert property (commit_valid && commit_warp == warp_id_t'(w) |->
                     (commit_group & ~runnable_q[w]) == '0 && running_q[w] == '0);

    // every redirect outside a commit finds a running group
    redirect_mask_live_a :
    assert property (simt_fetch_redirect_valid && !commit_redirect_q &&
                     simt_fetch_redirect_warp == warp_id_t'(w) |-> running_q[w] != '0);

    // the end of a warp and a deadlock leave no runnable lane
    exit_no_lanes_a :
    assert property (simt_warpctl_exit_valid && simt_warpctl_exit_warp == warp_id_t'(w) |->
                     running_q[w] == '0 && runnable_q[w] == '0 && waiting_q[w] == '0);

    deadlock_waiting_a :
    assert property (simt_sb_complete_valid && simt_sb_complete_cause == CauseDeadlock &&
                     simt_sb_complete_warp == warp_id_t'(w) |->
                     runnable_q[w] == '0 && waiting_q[w] != '0);
  end

  redirect_commit_group_a :
  assert property (simt_fetch_redirect_valid && commit_redirect_q |->
                   commit_valid_q && commit_group != '0 && commit_warp == simt_fetch_redirect_warp &&
                   commit_pc == simt_fetch_redirect_pc);

  switch_event_redirect_a :
  assert property (simt_event_switch |-> simt_fetch_redirect_valid && commit_redirect_q);

  yield_event_switch_a :
  assert property (simt_event_yield |-> simt_event_switch);

  // completion fields known and consistent
  complete_known_a :
  assert property (simt_sb_complete_valid |-> !$isunknown(
      {simt_sb_complete_warp, simt_sb_complete_entry, simt_sb_complete_fault}
  ));

  complete_fault_cause_a :
  assert property (simt_sb_complete_valid |->
                   simt_sb_complete_fault == (simt_sb_complete_cause != CauseNone));

  // warp numbers to fetch, the scoreboard and warp control
  redirect_warp_range_a :
  assert property (simt_fetch_redirect_valid |-> 32'(simt_fetch_redirect_warp) < Warps);

  complete_warp_range_a :
  assert property (simt_sb_complete_valid |-> 32'(simt_sb_complete_warp) < Warps);

  arrive_warp_range_a :
  assert property (simt_warpctl_bar_arrive_valid |-> 32'(simt_warpctl_bar_arrive_warp) < Warps);

  exit_warp_range_a :
  assert property (simt_warpctl_exit_valid |-> 32'(simt_warpctl_exit_warp) < Warps);

  // interesting cases
  yield_switch_c :
  cover property (x_switch && execute_step inside {StepBra, StepBrx});

  deadlock_c :
  cover property (simt_sb_complete_valid && simt_sb_complete_cause == CauseDeadlock);

  warp_end_c :
  cover property (simt_warpctl_exit_valid);

  exit_release_c :
  cover property (execute_valid && execute_step == StepExit && execute_released != '0);

  bsync_wait_switch_c :
  cover property (x_switch && execute_step == StepBsync);

  selections_adjacent_c :
  cover property (lead_valid_q && select_valid_q);

  selection_dropped_c :
  cover property (commit_valid_q && !commit_valid);

  barrier_timeout_c :
  cover property (x_valid_q && x_cause == CauseBarrierTimeout);

  kill_in_flight_c :
  cover property (x_valid_q && x_kill);

endmodule

bind orw_simt orw_simt_chk #(
    .Warps   (Warps),
    .Lanes   (Lanes),
    .Barriers(Barriers)
) u_orw_simt_chk (
    .clk                          (clk),
    .rst_n                        (rst_n),
    .launch_here                  (launch_here),
    .launch_warp                  (launch_warp),
    .warp_kill                    (warp_kill),
    .sb_simt_stopped              (sb_simt_stopped),
    .issue_control                (issue_control),
    .issue_warp                   (sched_issue.warp[WarpIndexWidth-1:0]),
    .slot_valid_q                 (slot_valid_q),
    .slot_q                       (slot_q),
    .brx_write                    (brx_write),
    .r_valid_q                    (r_valid_q),
    .r_warp_q                     (r_warp_q),
    .r_grant_q                    (r_grant_q),
    .x_valid_q                    (x_valid_q),
    .x_warp_q                     (x_warp_q),
    .x_grant_q                    (x_grant_q),
    .x_op_mask                    (x_op_q.mask),
    .x_op_brx_same                (x_op_q.brx_same),
    .x_op_wait_targets            (x_op_q.wait_targets),
    .x_kill                       (x_kill),
    .x_state_we                   (x_state_we),
    .x_pc_we                      (x_pc_we),
    .x_complete                   (x_complete),
    .x_cause                      (x_cause),
    .x_redirect                   (x_redirect),
    .x_bar_arrive                 (x_bar_arrive),
    .x_switch                     (x_switch),
    .x_running_q                  (x_running_q),
    .x_running_d                  (x_running_d),
    .x_runnable_d                 (x_runnable_d),
    .x_exited_q                   (x_exited_q),
    .x_exited_d                   (x_exited_d),
    .x_barrier_q                  (x_barrier_q),
    .execute_valid                (execute_valid),
    .execute_warp                 (execute_warp),
    .execute_step                 (execute_step),
    .execute_release              (execute_release),
    .execute_released             (execute_released),
    .running_q                    (running_q),
    .runnable_q                   (runnable_q),
    .waiting_q                    (waiting_q),
    .exited_q                     (exited_q),
    .barrier_q                    (barrier_q),
    .pointer_q                    (u_state.pointer_q),
    .count_q                      (u_state.count_q),
    .quantum_q                    (u_state.quantum_q),
    .switching_q                  (switching_q),
    .lead_valid_q                 (lead_valid_q),
    .lead_warp_q                  (lead_warp_q),
    .select_valid_q               (u_select.select_valid_q),
    .select_warp_q                (u_select.select_warp_q),
    .compare_valid_q              (u_select.compare_valid_q),
    .compare_warp_q               (u_select.compare_warp_q),
    .commit_valid_q               (u_select.commit_valid_q),
    .select_redirect              (select_redirect),
    .select_complete              (select_complete),
    .commit_valid                 (commit_valid),
    .commit_warp                  (commit_warp),
    .commit_group                 (commit_group),
    .commit_pc                    (commit_pc),
    .simt_fetch_redirect_valid    (simt_fetch_redirect_valid),
    .simt_fetch_redirect_warp     (simt_fetch_redirect_warp),
    .simt_fetch_redirect_pc       (simt_fetch_redirect_pc),
    .simt_sb_complete_valid       (simt_sb_complete_valid),
    .simt_sb_complete_warp        (simt_sb_complete_warp),
    .simt_sb_complete_entry       (simt_sb_complete_entry),
    .simt_sb_complete_fault       (simt_sb_complete_fault),
    .simt_sb_complete_cause       (simt_sb_complete_cause),
    .simt_warpctl_bar_arrive_valid(simt_warpctl_bar_arrive_valid),
    .simt_warpctl_bar_arrive_warp (simt_warpctl_bar_arrive_warp),
    .simt_warpctl_exit_valid      (simt_warpctl_exit_valid),
    .simt_warpctl_exit_warp       (simt_warpctl_exit_warp),
    .simt_event_switch            (simt_event_switch),
    .simt_event_yield             (simt_event_yield)
);
