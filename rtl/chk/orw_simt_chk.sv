module orw_simt_chk
  import orw_pkg::*;
  import orw_simt_pkg::*;
#(
    parameter  int Warps        = WarpsPerPartition,
    parameter  int Lanes        = NumLanes,
    parameter  int Barriers     = NumConvergenceBarriers,
    localparam int WarpIndex    = $clog2(Warps),
    localparam int LaneIndex    = Lanes > 1 ? $clog2(Lanes) : 1,
    localparam int BarrierIndex = Barriers > 1 ? $clog2(Barriers) : 1
) (
    input logic clk,
    input logic rst_n,

    // warps and issue
    input logic                               launch_here,
    input warp_id_t                           launch_warp,
    input lane_mask_t                         launch_mask,
    input logic       [YieldQuantumWidth-1:0] launch_yield_quantum,
    input logic       [            Warps-1:0] warp_kill,
    input logic       [            Warps-1:0] sb_simt_stopped,
    input logic                               issue_control,
    input logic       [        WarpIndex-1:0] issue_warp,
    input logic       [            Warps-1:0] slot_valid_q,
    input simt_op_t   [            Warps-1:0] slot_q,
    input logic       [            Warps-1:0] brx_write,
    input logic                               brx_resolve_valid,
    input warp_id_t                           brx_resolve_warp,
    input entry_id_t                          brx_resolve_entry,

    // operation pipeline
    input logic                                                       pick_valid,
    input logic                                                       r_valid_q,
    input warp_id_t                                                   r_warp_q,
    input logic       [                  Warps-1:0]                   r_grant_q,
    input logic                                                       x_valid_q,
    input warp_id_t                                                   x_warp_q,
    input logic       [                  Warps-1:0]                   x_grant_q,
    input lane_mask_t                                                 x_op_mask,
    input lane_mask_t                                                 x_op_brx_same,
    input logic                                                       x_op_wait_targets,
    input logic       [ConvergenceBarrierWidth-1:0]                   x_op_barrier,
    input pc_t                                                        x_pc_next_q,
    input logic                                                       x_kill,
    input logic                                                       x_state_we,
    input logic                                                       x_pc_we,
    input logic                                                       x_complete,
    input cause_e                                                     x_cause,
    input logic                                                       x_redirect,
    input pc_t                                                        x_redirect_pc,
    input logic                                                       x_bar_arrive,
    input logic                                                       x_switch,
    input lane_mask_t                                                 x_switch_parked,
    input lane_mask_t                                                 x_running_q,
    input lane_mask_t                                                 x_running_d,
    input lane_mask_t                                                 x_waiting_q,
    input logic       [                  Lanes-1:0][BarrierIndex-1:0] x_wait_barrier_q,
    input lane_mask_t                                                 x_runnable_d,
    input lane_mask_t                                                 x_exited_q,
    input lane_mask_t                                                 x_exited_d,
    input lane_mask_t [               Barriers-1:0]                   x_barrier_q,
    input logic                                                       execute_valid,
    input warp_id_t                                                   execute_warp,
    input step_e                                                      execute_step,
    input lane_mask_t                                                 execute_release,
    input logic       [               Barriers-1:0]                   execute_released,

    // thread state
    input lane_mask_t [Warps-1:0]                                          running_q,
    input lane_mask_t [Warps-1:0]                                          runnable_q,
    input lane_mask_t [Warps-1:0]                                          waiting_q,
    input lane_mask_t [Warps-1:0]                                          exited_q,
    input lane_mask_t [Warps-1:0][         Barriers-1:0]                   barrier_q,
    input logic       [Warps-1:0][            Lanes-1:0][BarrierIndex-1:0] wait_barrier_q,
    input logic       [Warps-1:0][        LaneIndex-1:0]                   pointer_q,
    input logic       [Warps-1:0][YieldQuantumWidth-1:0]                   count_q,
    input logic       [Warps-1:0][YieldQuantumWidth-1:0]                   quantum_q,
    input logic       [Warps-1:0]                                          switching_q,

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
    input logic       commit_halted,
    input logic       commit_restore_valid,
    input lane_mask_t commit_restore,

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

  typedef logic [YieldQuantumWidth-1:0] count_t;

  // launched warps
  logic [Warps-1:0] launched_q;
  logic             commit_redirect_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      launched_q        <= '0;
      commit_redirect_q <= 1'b0;
    end else begin
      commit_redirect_q <= select_redirect;
      for (int w = 0; w < Warps; w++) begin
        if (launch_here && launch_warp == warp_id_t'(w)) begin
          launched_q[w] <= 1'b1;
        end
      end
    end
  end

  // halted state of the warp in the commit stage
  logic commit_warp_halted;

  assign commit_warp_halted = 32'(commit_warp) < Warps &&
                              (warp_kill[commit_warp[WarpIndex-1:0]] ||
                               sb_simt_stopped[commit_warp[WarpIndex-1:0]]);

  // lanes of a bsync, from the execute registers
  lane_mask_t sync_mask;
  lane_mask_t sync_waiting;
  lane_mask_t sync_arrive;
  logic       sync_release;

  always_comb begin
    sync_mask    = '0;
    sync_waiting = '0;
    if (32'(x_op_barrier) < Barriers) begin
      sync_mask = x_barrier_q[x_op_barrier[BarrierIndex-1:0]];
      for (int l = 0; l < Lanes; l++) begin
        sync_waiting[l] = x_waiting_q[l] && x_wait_barrier_q[l] == x_op_barrier[BarrierIndex-1:0];
      end
    end
    sync_arrive  = x_op_mask & x_running_q & sync_mask;
    sync_release = (sync_mask & ~x_exited_q & ~sync_waiting & ~sync_arrive) == '0;
  end

  // neighbours keep the one-operation rule and issue only to a running group
  control_issue_one_pending_a :
  assert property (issue_control |-> !slot_valid_q[issue_warp] && !switching_q[issue_warp]);

  control_issue_running_a :
  assert property (issue_control |-> running_q[issue_warp] != '0);

  // no pick beside a lead stage, so an output never falls in a commit cycle
  pick_not_beside_lead_a :
  assert property (pick_valid |-> !lead_valid_q);

  output_apart_from_commit_a :
  assert property (!(x_valid_q && compare_valid_q));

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

  // fetch does not stop after nop and bssy, so they send no redirect
  nop_bssy_no_redirect_a :
  assert property (execute_valid && execute_step inside {StepNop, StepBssy} |->
                   x_complete && !x_redirect && !x_switch);

  // a yield with no lane continues at pc + 8, and one with lanes parks the whole group
  yield_empty_continues_a :
  assert property (execute_valid && execute_step == StepYield && (x_op_mask & x_running_q) == '0
                   |-> x_complete && x_redirect && x_redirect_pc == x_pc_next_q && !x_switch &&
                   !x_state_we && !x_pc_we);

  yield_parks_group_a :
  assert property (execute_valid && execute_step == StepYield && (x_op_mask & x_running_q) != '0
                   |-> x_switch && x_switch_parked == x_running_q);

  // a quantum switch leaves out the group that runs after the branch
  quantum_parks_taken_a :
  assert property (x_switch && execute_step inside {StepBra, StepBrx} |->
                   x_switch_parked == (execute_step == StepBrx ?
                                           x_op_brx_same & x_op_mask & x_running_q :
                                           x_op_mask & x_running_q));

  // a bsync releases by the lanes that wait at its own barrier
  bsync_release_condition_a :
  assert property (execute_valid && execute_step == StepBsync && 32'(x_op_barrier) < Barriers |->
                   (execute_released != '0) == sync_release &&
                   execute_release == (sync_release ? sync_waiting | sync_arrive : '0));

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

  brx_shared_in_mask_a :
  assert property (execute_valid && execute_step == StepBrx |-> (x_op_brx_same & ~x_op_mask) == '0);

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

    // Outside a switch a warp has a running group, killed, stopped and trapped warps included,
    // unless it has ended with no lane running, runnable or waiting.
    running_outside_switch_a :
    assert property (launched_q[w] && !switching_q[w] |->
                     running_q[w] != '0 || runnable_q[w] == '0 && waiting_q[w] == '0);

    running_empty_in_switch_a :
    assert property (switching_q[w] |-> running_q[w] == '0);

    pointer_range_a :
    assert property (32'(pointer_q[w]) < Lanes);

    quantum_count_a :
    assert property (launched_q[w] |-> quantum_q[w] != '0 && count_q[w] <= quantum_q[w]);

    wait_long_slot_a :
    assert property (slot_q[w].wait_barrier || slot_q[w].wait_targets |-> slot_valid_q[w]);

    // a target row is taken only by a brx of its entry that waits for it
    brx_write_entry_a :
    assert property (brx_write[w] |-> brx_resolve_valid && brx_resolve_warp == warp_id_t'(w) &&
                     slot_valid_q[w] && slot_q[w].wait_targets &&
                     slot_q[w].entry == brx_resolve_entry);

    // a launch starts from clean state and latches its own quantum
    launch_state_a :
    assert property (launch_here && launch_warp == warp_id_t'(w) |=> running_q[w] == ($past(
        launch_mask
    ) & LaneMask) && exited_q[w] == (~$past(
        launch_mask
    ) & LaneMask) && runnable_q[w] == '0 && waiting_q[w] == '0 && barrier_q[w] == '0 &&
        wait_barrier_q[w] == '0 && pointer_q[w] == '0 && count_q[w] == '0 && quantum_q[w] == ($past(
        launch_yield_quantum
    ) == '0 ? count_t'(1) : $past(
        launch_yield_quantum
    )));

    // a dropped or deadlocking commit makes the switching group run again
    commit_restore_state_a :
    assert property (commit_restore_valid && commit_warp == warp_id_t'(w) |=> running_q[w] == $past(
        commit_restore
    ) && ((runnable_q[w] | waiting_q[w] | exited_q[w]) & $past(
        commit_restore
    )) == '0);

    commit_restore_group_a :
    assert property (commit_restore_valid && commit_warp == warp_id_t'(w) |->
                     commit_restore != '0 && running_q[w] == '0 &&
                     (commit_restore & ~(runnable_q[w] | waiting_q[w] | exited_q[w])) == '0);

    commit_restore_when_a :
    assert property (commit_valid_q && commit_warp == warp_id_t'(w) |->
                     commit_restore_valid ==
                     (!commit_valid || commit_group == '0 && waiting_q[w] != '0));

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

  // A kill or stop seen in the commit cycle drops the selection, and its operation completes
  // there without a fault.
  commit_halted_dropped_a :
  assert property (commit_halted |-> !simt_fetch_redirect_valid && !simt_event_switch &&
                   !simt_event_yield && !simt_warpctl_exit_valid && !simt_sb_complete_fault &&
                   !commit_valid && commit_restore_valid);

  commit_halted_known_a :
  assert property (commit_halted == (commit_valid_q && commit_warp_halted));

  commit_completes_a :
  assert property (commit_valid_q |-> simt_sb_complete_valid &&
                   simt_sb_complete_warp == commit_warp);

  complete_selection_at_commit_a :
  assert property (select_complete |=> commit_valid_q);

  // the end of a warp and a deadlock are decided at commit
  exit_at_commit_a :
  assert property (simt_warpctl_exit_valid |-> commit_valid && commit_group == '0 &&
                   commit_warp == simt_warpctl_exit_warp);

  deadlock_at_commit_a :
  assert property (simt_sb_complete_valid && simt_sb_complete_cause == CauseDeadlock |->
                   commit_valid && commit_group == '0 && commit_warp == simt_sb_complete_warp);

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

  commit_halted_first_c :
  cover property (commit_halted && !$past(commit_warp_halted));

  yield_empty_c :
  cover property (execute_valid && execute_step == StepYield && !x_switch);

  deadlock_restore_c :
  cover property (commit_restore_valid && commit_valid);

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
    .launch_mask                  (launch.mask),
    .launch_yield_quantum         (launch_yield_quantum),
    .warp_kill                    (warp_kill),
    .sb_simt_stopped              (sb_simt_stopped),
    .issue_control                (issue_control),
    .issue_warp                   (sched_issue.warp[WarpIndexWidth-1:0]),
    .slot_valid_q                 (slot_valid_q),
    .slot_q                       (slot_q),
    .brx_write                    (brx_write),
    .brx_resolve_valid            (u_slot.brx_resolve_valid),
    .brx_resolve_warp             (u_slot.brx_resolve_warp),
    .brx_resolve_entry            (u_slot.brx_resolve_entry),
    .pick_valid                   (pick_valid),
    .r_valid_q                    (r_valid_q),
    .r_warp_q                     (r_warp_q),
    .r_grant_q                    (r_grant_q),
    .x_valid_q                    (x_valid_q),
    .x_warp_q                     (x_warp_q),
    .x_grant_q                    (x_grant_q),
    .x_op_mask                    (x_op_q.mask),
    .x_op_brx_same                (x_op_q.brx_same),
    .x_op_wait_targets            (x_op_q.wait_targets),
    .x_op_barrier                 (x_op_q.barrier),
    .x_pc_next_q                  (x_pc_next_q),
    .x_kill                       (x_kill),
    .x_state_we                   (x_state_we),
    .x_pc_we                      (x_pc_we),
    .x_complete                   (x_complete),
    .x_cause                      (x_cause),
    .x_redirect                   (x_redirect),
    .x_redirect_pc                (x_redirect_pc),
    .x_bar_arrive                 (x_bar_arrive),
    .x_switch                     (x_switch),
    .x_switch_parked              (x_switch_parked),
    .x_running_q                  (x_running_q),
    .x_running_d                  (x_running_d),
    .x_waiting_q                  (x_waiting_q),
    .x_wait_barrier_q             (x_wait_barrier_q),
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
    .wait_barrier_q               (u_state.wait_barrier_q),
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
    .commit_halted                (commit_halted),
    .commit_restore_valid         (commit_restore_valid),
    .commit_restore               (commit_restore),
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
