module orw_simt_props
  import orw_pkg::*;
  import orw_simt_pkg::*;
#(
    parameter  bit PartitionId       = 1'b0,
    parameter  int Warps             = WarpsPerPartition,
    parameter  int Lanes             = NumLanes,
    parameter  int Barriers          = NumConvergenceBarriers,
    localparam int LaneWidth         = Lanes > 1 ? $clog2(Lanes) : 1,
    localparam int WaitWidth         = $clog2(Lanes + 1),
    localparam int BarrierIndexWidth = Barriers > 1 ? $clog2(Barriers) : 1
) (
    input logic clk,
    input logic rst_n,

    // warps
    input logic                                 launch_valid,
    input global_warp_t                         launch_warp,
    input pc_t                                  launch_start_pc,
    input lane_mask_t                           launch_mask,
    input logic         [YieldQuantumWidth-1:0] launch_yield_quantum,
    input logic         [            Warps-1:0] warp_kill,
    input logic         [            Warps-1:0] sb_simt_stopped,

    // control instructions
    input logic      sched_issue_valid,
    // verilator lint_off UNUSEDSIGNAL
    // a control instruction is read for its warp, entry, lane mask, PC, immediate and barrier
    input issue_t    sched_issue,
    // verilator lint_on UNUSEDSIGNAL
    input logic      collect_simt_brx_valid,
    input warp_id_t  collect_simt_brx_warp,
    input entry_id_t collect_simt_brx_entry,
    input row_data_t collect_simt_brx_target,

    // barriers, exit, fetch and scoreboard
    input logic       [Warps-1:0] warpctl_simt_bar_release,
    input logic       [Warps-1:0] warpctl_simt_bar_timeout,
    input logic                   simt_warpctl_bar_arrive_valid,
    input warp_id_t               simt_warpctl_bar_arrive_warp,
    input logic                   simt_warpctl_exit_valid,
    input warp_id_t               simt_warpctl_exit_warp,
    input logic                   simt_fetch_redirect_valid,
    input warp_id_t               simt_fetch_redirect_warp,
    input pc_t                    simt_fetch_redirect_pc,
    input lane_mask_t [Warps-1:0] simt_sched_active,
    input logic                   simt_sb_complete_valid,
    input warp_id_t               simt_sb_complete_warp,
    input entry_id_t              simt_sb_complete_entry,
    input logic                   simt_sb_complete_fault,
    input cause_e                 simt_sb_complete_cause,
    input logic                   simt_event_switch,
    input logic                   simt_event_yield,

    // thread state
    input lane_mask_t [Warps-1:0]               running_q,
    input lane_mask_t [Warps-1:0]               runnable_q,
    input lane_mask_t [Warps-1:0]               waiting_q,
    input lane_mask_t [Warps-1:0]               exited_q,
    input lane_mask_t [Warps-1:0][Barriers-1:0] barrier_q,
    input logic       [Warps-1:0]               switching_q,

    // execute and commit
    input logic                      execute_valid,
    input warp_id_t                  execute_warp,
    input step_e                     execute_step,
    input lane_mask_t                execute_release,
    input logic       [Barriers-1:0] execute_released,
    input logic                      commit_valid,
    input warp_id_t                  commit_warp,
    input lane_mask_t                commit_group,
    input pc_t                       commit_pc,

    // the unit's own state, which k-induction needs
    input logic     [Warps-1:0]                                               slot_valid_q,
    input simt_op_t [Warps-1:0]                                               slot_q,
    input logic     [Warps-1:0][        LaneWidth-1:0]                        unit_pointer_q,
    input logic     [Warps-1:0][YieldQuantumWidth-1:0]                        unit_count_q,
    input logic     [Warps-1:0][YieldQuantumWidth-1:0]                        unit_quantum_q,
    input logic     [Warps-1:0][            Lanes-1:0][BarrierIndexWidth-1:0] unit_wait_barrier_q,
    input pc_t      [Lanes-1:0][            Warps-1:0]                        unit_pc_q,
    input logic                                                               unit_target_valid_q,
    input warp_id_t                                                           unit_target_warp_q,
    input pc_t                                                                unit_target_sum
);

  // Lead, Select, Compare and Commit
  localparam int SelectCycles = 4;
  // a row of BRX targets reaches the slot within this many cycles
  localparam int RowCycles = 3;
  localparam lane_mask_t LaneMask = lane_mask_t'((64'(1) << Lanes) - 1);
  typedef logic [ConvergenceBarrierWidth-1:0] barrier_id_t;
  typedef pc_t [Lanes-1:0] lane_pcs_t;
  typedef barrier_id_t [Lanes-1:0] lane_barriers_t;
  typedef lane_mask_t [Barriers-1:0] barrier_masks_t;

  // the control instruction a warp has pending
  typedef struct packed {
    opcode_e     opcode;
    entry_id_t   entry;
    pc_t         pc;
    pc_t         target;
    lane_mask_t  mask;
    barrier_id_t barrier;
  } op_t;

  // what a step does to the thread state of its warp
  typedef struct packed {
    lane_mask_t                   running;
    lane_mask_t                   runnable;
    lane_mask_t                   waiting;
    lane_mask_t                   exited;
    lane_mask_t                   released;
    logic [Barriers-1:0]          released_barriers;
    lane_mask_t                   group;
    logic                         self_parked;
    logic                         switches;
    logic                         redirect;
    pc_t                          redirect_pc;
    logic                         fault;
    cause_e                       cause;
    logic                         decided;
    logic [YieldQuantumWidth-1:0] count;
  } outcome_t;

  // record of each warp, kept from the ports and the step events
  logic           [Warps-1:0]                                       launched_q;
  logic           [Warps-1:0]                                       trapped_q;
  logic           [Warps-1:0]                                       ended_q;
  logic           [Warps-1:0]                                       alive_q;
  logic           [Warps-1:0]                                       start_due_q;
  pc_t            [Warps-1:0]                                       start_pc_q;
  logic           [Warps-1:0]                                       op_valid_q;
  op_t            [Warps-1:0]                                       op_q;
  logic           [Warps-1:0]                                       op_squashed_q;
  logic           [Warps-1:0]                                       op_decided_q;
  logic           [Warps-1:0]                                       op_arrived_q;
  logic           [Warps-1:0]                                       op_reported_q;
  logic           [Warps-1:0]                                       op_released_q;
  logic           [Warps-1:0]                                       op_timed_out_q;
  logic           [Warps-1:0]                                       expect_fault_q;
  cause_e         [Warps-1:0]                                       expect_cause_q;
  logic           [Warps-1:0]                                       expect_redirect_q;
  pc_t            [Warps-1:0]                                       expect_pc_q;
  logic           [Warps-1:0]                                       row_wait_q;
  logic           [Warps-1:0][        RowCycles-1:0]                row_flight_q;
  lane_pcs_t      [Warps-1:0]                                       row_q;
  lane_pcs_t      [Warps-1:0]                                       pc_q;
  lane_barriers_t [Warps-1:0]                                       wait_barrier_q;
  barrier_masks_t [Warps-1:0]                                       bssy_q;
  lane_mask_t     [Warps-1:0]                                       exited_ref_q;
  logic           [Warps-1:0][        LaneWidth-1:0]                pointer_q;
  logic           [Warps-1:0][YieldQuantumWidth-1:0]                count_q;
  logic           [Warps-1:0][YieldQuantumWidth-1:0]                quantum_q;
  logic           [Warps-1:0]                                       switch_due_q;
  logic           [Warps-1:0][                  2:0]                switch_age_q;
  lane_mask_t     [Warps-1:0]                                       group_q;
  logic           [Warps-1:0]                                       self_parked_q;
  lane_mask_t     [Warps-1:0]                                       ran_q;
  logic           [Warps-1:0][            Lanes-1:0][WaitWidth-1:0] passed_q;

  // the step checked in the cycle after its execute stage
  typedef struct packed {
    lane_mask_t running;
    lane_mask_t runnable;
    lane_mask_t waiting;
    lane_mask_t exited;
    logic       switches;
  } masks_t;

  logic       step_check_q;
  warp_id_t   step_warp_q;
  masks_t     step_outcome_q;
  logic       drop_check_q;
  warp_id_t   drop_warp_q;
  lane_mask_t drop_group_q;
  logic       select_check_q;
  warp_id_t   select_warp_q;
  lane_mask_t select_group_q;
  lane_mask_t select_runnable_q;
  logic       launch_check_q;
  warp_id_t   launch_warp_q;
  lane_mask_t launch_mask_q;

  function automatic lane_mask_t lowest(lane_mask_t lanes);
    return lanes & (~lanes + 1'b1);
  endfunction

  function automatic logic [LaneWidth-1:0] lane_index(lane_mask_t one_hot);
    logic [LaneWidth-1:0] index;
    index = '0;
    for (int lane = 0; lane < Lanes; lane++) begin
      if (one_hot[lane]) begin
        index = LaneWidth'(lane);
      end
    end
    return index;
  endfunction

  // first lane at or after the pointer, wrapping
  function automatic lane_mask_t rotate_pick(lane_mask_t lanes, logic [LaneWidth-1:0] pointer);
    lane_mask_t at_or_above;
    at_or_above = '0;
    for (int lane = 0; lane < Lanes; lane++) begin
      at_or_above[lane] = lane >= int'(pointer);
    end
    at_or_above = at_or_above & lanes & LaneMask;
    return at_or_above != '0 ? lowest(at_or_above) : lowest(lanes & LaneMask);
  endfunction

  // lanes from the pointer up to a lane, which the pointer reaches after that many leaders
  function automatic int unsigned distance(logic [LaneWidth-1:0] pointer, int lane);
    return lane >= int'(pointer) ? lane - int'(pointer) : lane + Lanes - int'(pointer);
  endfunction

  function automatic logic slot_step_ok(step_e step, opcode_e opcode);
    unique case (opcode)
      OpNop:   return step == StepNop;
      OpBssy:  return step == StepBssy;
      OpBra:   return step == StepBra;
      OpBrx:   return step == StepBrx;
      OpBsync: return step == StepBsync;
      OpExit:  return step == StepExit;
      OpYield: return step == StepYield;
      OpBar:   return step inside {StepBar, StepBarDone, StepBarTimeout};
      default: return 1'b0;
    endcase
  endfunction

  // a BAR step that follows the warp controller's answer
  function automatic logic slot_bar_ok(step_e step, logic released, logic timed_out);
    unique case (step)
      StepBar: return !released && !timed_out;
      StepBarDone: return released;
      StepBarTimeout: return timed_out;
      default: return 1'b1;
    endcase
  endfunction

  function automatic logic warp_ok(warp_id_t warp);
    return int'(warp) < Warps;
  endfunction

  // the Control flow rules of one step on the state before it
  // verilator lint_off UNUSEDSIGNAL
  // the entry of the operation plays no part in its step
  function automatic outcome_t step_rules(
      step_e step, op_t op, lane_mask_t running, lane_mask_t runnable, lane_mask_t waiting,
      lane_mask_t exited, barrier_masks_t bssy, lane_barriers_t wait_barrier, lane_pcs_t row,
      logic [YieldQuantumWidth-1:0] count, logic [YieldQuantumWidth-1:0] quantum);
    outcome_t   out;
    lane_mask_t lanes;
    lane_mask_t arriving;
    lane_mask_t waiting_here;
    lane_mask_t shared;
    lane_mask_t parked;
    lane_mask_t live;
    pc_t        next_pc;
    pc_t        target;
    logic       taken;
    logic       backward;

    out          = '0;
    waiting_here = '0;
    arriving     = '0;
    parked       = '0;
    live         = '0;
    lanes        = op.mask & running;
    next_pc      = op.pc + pc_t'(8);
    out.running  = running;
    out.runnable = runnable;
    out.waiting  = waiting;
    out.exited   = exited;
    out.group    = running;
    out.decided  = 1'b1;
    out.count    = count;
    taken        = 1'b0;
    backward     = 1'b0;
    target       = next_pc;
    shared       = running;

    unique case (step)
      StepBssy, StepNop: ;

      StepBra, StepBrx: begin
        out.redirect = 1'b1;
        if (lanes != '0) begin
          taken = 1'b1;
          if (step == StepBra) begin
            target = op.target;
            shared = lanes;
          end else begin
            target = row[lane_index(lowest(lanes))];
            for (int lane = 0; lane < Lanes; lane++) begin
              shared[lane] = lanes[lane] && row[lane] == target;
            end
          end
        end
        parked          = running & ~shared;
        out.running     = shared;
        out.runnable    = runnable | parked;
        out.group       = shared;
        out.redirect_pc = target;
        backward        = taken && target <= op.pc;
        if (backward && count != quantum) begin
          out.count = count + 1'b1;
        end
        if (backward && out.count == quantum && (out.runnable & LaneMask) != '0) begin
          out.switches    = 1'b1;
          out.self_parked = 1'b1;
          out.running     = '0;
          out.runnable    = runnable | running;
        end
      end

      StepBsync: begin
        out.redirect = 1'b1;
        out.redirect_pc = next_pc;
        arriving = lanes & bssy[op.barrier];
        for (int lane = 0; lane < Lanes; lane++) begin
          waiting_here[lane] = waiting[lane] && wait_barrier[lane] == op.barrier;
        end
        if ((bssy[op.barrier] & ~exited & ~waiting_here & ~arriving & LaneMask) == '0) begin
          out.running = running | waiting_here;
          out.waiting = waiting & ~waiting_here;
          out.released = waiting_here | arriving;
          out.released_barriers[op.barrier] = 1'b1;
        end else begin
          out.running  = running & ~arriving;
          out.waiting  = waiting | arriving;
          out.switches = out.running == '0;
        end
      end

      StepExit: begin
        out.redirect = 1'b1;
        out.redirect_pc = next_pc;
        out.exited = exited | lanes;
        out.running = running & ~lanes;
        live = LaneMask & ~out.exited;
        for (int barrier = 0; barrier < Barriers; barrier++) begin
          for (int lane = 0; lane < Lanes; lane++) begin
            waiting_here[lane] = waiting[lane] && int'(wait_barrier[lane]) == barrier;
          end
          if (waiting_here != '0 && (bssy[barrier] & live & ~waiting_here) == '0) begin
            out.released_barriers[barrier] = 1'b1;
            out.released = out.released | waiting_here;
          end
        end
        out.waiting  = waiting & ~out.released;
        out.runnable = runnable | out.released;
        out.switches = out.running == '0;
      end

      StepYield: begin
        out.redirect = 1'b1;
        out.redirect_pc = next_pc;
        if (lanes != '0) begin
          out.switches = 1'b1;
          out.self_parked = 1'b1;
          out.running = '0;
          out.runnable = runnable | running;
        end
      end

      StepBar: begin
        live = LaneMask & ~exited;
        if (lanes != live || op.mask != live) begin
          out.fault = 1'b1;
          out.cause = CauseBarrierPartial;
        end else begin
          out.decided = 1'b0;
        end
      end

      StepBarDone: begin
        out.redirect = 1'b1;
        out.redirect_pc = next_pc;
      end

      StepBarTimeout: begin
        out.fault = 1'b1;
        out.cause = CauseBarrierTimeout;
      end

      default: out.decided = 1'b0;
    endcase
    return out;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // step and selection of this cycle
  logic       execute_here;
  logic       execute_squashed;
  op_t        execute_op;
  outcome_t   execute_outcome;
  warp_id_t   select_warp;
  logic       select_end;
  logic       select_dropped;
  logic       commit_deadlocks;
  lane_mask_t commit_candidates;
  lane_mask_t commit_leader;
  pc_t        commit_leader_pc;
  lane_mask_t commit_expected;
  logic       commit_selects;
  logic       commit_ends;
  logic       complete_here;
  logic       issue_here;
  logic       row_here;
  logic       redirect_here;
  logic       exit_here;
  logic       arrive_here;
  logic       launch_here;
  warp_id_t   launch_slot;
  lane_mask_t execute_waiting_here;

  always_comb begin
    execute_here = execute_valid && warp_ok(execute_warp);
    execute_squashed = execute_here && (warp_kill[execute_warp] || sb_simt_stopped[execute_warp]);
    execute_op = execute_here ? op_q[execute_warp] : '0;
    execute_outcome = '0;
    execute_waiting_here = '0;
    for (int lane = 0; lane < Lanes; lane++) begin
      execute_waiting_here[lane] = waiting_q[execute_warp][lane] &&
          wait_barrier_q[execute_warp][lane] == execute_op.barrier;
    end
    if (execute_here) begin
      execute_outcome = step_rules(
        execute_step,
        execute_op,
        running_q[execute_warp],
        runnable_q[execute_warp],
        waiting_q[execute_warp],
        exited_ref_q[execute_warp],
        bssy_q[execute_warp],
        wait_barrier_q[execute_warp],
        row_q[execute_warp],
        count_q[execute_warp],
        quantum_q[execute_warp]
      );
    end

    complete_here = simt_sb_complete_valid && warp_ok(simt_sb_complete_warp);
    select_warp = simt_sb_complete_warp;
    select_end = complete_here && switch_due_q[select_warp];
    select_dropped = select_end && (warp_kill[select_warp] || sb_simt_stopped[select_warp]);
    commit_candidates = '0;
    commit_leader = '0;
    commit_leader_pc = '0;
    commit_expected = '0;
    if (select_end) begin
      commit_candidates = runnable_q[select_warp] & LaneMask;
      if (self_parked_q[select_warp] && (commit_candidates & ~group_q[select_warp]) != '0) begin
        commit_candidates = commit_candidates & ~group_q[select_warp];
      end
      commit_leader = rotate_pick(commit_candidates, pointer_q[select_warp]);
      commit_leader_pc = pc_q[select_warp][lane_index(commit_leader)];
      for (int lane = 0; lane < Lanes; lane++) begin
        commit_expected[lane] = runnable_q[select_warp][lane] &&
            pc_q[select_warp][lane] == commit_leader_pc;
      end
    end
    commit_selects = select_end && !select_dropped && commit_candidates != '0;
    commit_ends = select_end && !select_dropped && commit_candidates == '0 &&
        (waiting_q[select_warp] & LaneMask) == '0;
    commit_deadlocks = select_end && !select_dropped && commit_candidates == '0 &&
        (waiting_q[select_warp] & LaneMask) != '0;

    issue_here = sched_issue_valid && sched_issue.inst.is_control && !sched_issue.inst.fault &&
        warp_ok(sched_issue.warp);
    row_here = collect_simt_brx_valid && warp_ok(collect_simt_brx_warp) &&
        row_wait_q[collect_simt_brx_warp] && op_valid_q[collect_simt_brx_warp] &&
        op_q[collect_simt_brx_warp].entry == collect_simt_brx_entry;
    redirect_here = simt_fetch_redirect_valid && warp_ok(simt_fetch_redirect_warp);
    exit_here = simt_warpctl_exit_valid && warp_ok(simt_warpctl_exit_warp);
    arrive_here = simt_warpctl_bar_arrive_valid && warp_ok(simt_warpctl_bar_arrive_warp);
    launch_slot = warp_id_t'(launch_warp - (PartitionId ? global_warp_t'(WarpsPerPartition) : '0));
    launch_here = launch_valid &&
        (launch_warp >= global_warp_t'(WarpsPerPartition)) == PartitionId && warp_ok(launch_slot);
  end

  // record updates
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      launched_q        <= '0;
      trapped_q         <= '0;
      ended_q           <= '0;
      alive_q           <= '0;
      start_due_q       <= '0;
      start_pc_q        <= '0;
      op_valid_q        <= '0;
      op_q              <= '0;
      op_squashed_q     <= '0;
      op_decided_q      <= '0;
      op_arrived_q      <= '0;
      op_reported_q     <= '0;
      op_released_q     <= '0;
      op_timed_out_q    <= '0;
      expect_fault_q    <= '0;
      expect_cause_q    <= '0;
      expect_redirect_q <= '0;
      expect_pc_q       <= '0;
      row_wait_q        <= '0;
      row_flight_q      <= '0;
      wait_barrier_q    <= '0;
      exited_ref_q      <= '0;
      pointer_q         <= '0;
      count_q           <= '0;
      quantum_q         <= '0;
      switch_due_q      <= '0;
      switch_age_q      <= '0;
      group_q           <= '0;
      ran_q             <= '0;
      self_parked_q     <= '0;
      passed_q          <= '0;
      for (int w = 0; w < Warps; w++) begin
        row_q[w]  <= '0;
        pc_q[w]   <= '0;
        bssy_q[w] <= '0;
      end
    end else begin
      for (int w = 0; w < Warps; w++) begin
        if (arrive_here && simt_warpctl_bar_arrive_warp == warp_id_t'(w)) begin
          op_reported_q[w] <= 1'b1;
        end

        // the answer of the warp controller to a BAR, where the release wins
        if (op_valid_q[w] && op_arrived_q[w] && !op_released_q[w] && !op_timed_out_q[w]) begin
          op_released_q[w]  <= warpctl_simt_bar_release[w];
          op_timed_out_q[w] <= warpctl_simt_bar_timeout[w] && !warpctl_simt_bar_release[w];
        end
        if (op_valid_q[w] && (warp_kill[w] || sb_simt_stopped[w])) begin
          op_squashed_q[w] <= 1'b1;
        end
        if (redirect_here && simt_fetch_redirect_warp == warp_id_t'(w) && start_due_q[w]) begin
          start_due_q[w] <= 1'b0;
          alive_q[w]     <= 1'b1;
        end
        if (exit_here && simt_warpctl_exit_warp == warp_id_t'(w)) begin
          alive_q[w] <= 1'b0;
          ended_q[w] <= 1'b1;
        end
        for (int lane = 0; lane < Lanes; lane++) begin
          if (!runnable_q[w][lane]) begin
            passed_q[w][lane] <= '0;
          end
        end
        if (switch_due_q[w] && switch_age_q[w] != '1) begin
          switch_age_q[w] <= switch_age_q[w] + 1'b1;
        end
      end

      if (launch_here) begin
        launched_q[launch_slot] <= 1'b1;
        trapped_q[launch_slot] <= 1'b0;
        ended_q[launch_slot] <= 1'b0;
        alive_q[launch_slot] <= 1'b0;
        start_due_q[launch_slot] <= 1'b1;
        start_pc_q[launch_slot] <= launch_start_pc;
        op_valid_q[launch_slot] <= 1'b0;
        row_wait_q[launch_slot] <= 1'b0;
        bssy_q[launch_slot] <= '0;
        exited_ref_q[launch_slot] <= LaneMask & ~launch_mask;
        pointer_q[launch_slot] <= '0;
        count_q[launch_slot] <= '0;
        quantum_q[launch_slot]      <= launch_yield_quantum == '0 ?
            YieldQuantumWidth'(1) : launch_yield_quantum;
        switch_due_q[launch_slot] <= 1'b0;
        passed_q[launch_slot] <= '0;
      end

      // issue
      if (issue_here) begin
        op_valid_q[sched_issue.warp] <= 1'b1;
        op_squashed_q[sched_issue.warp] <= 1'b0;
        op_decided_q[sched_issue.warp] <= 1'b0;
        op_arrived_q[sched_issue.warp] <= 1'b0;
        op_reported_q[sched_issue.warp] <= 1'b0;
        op_released_q[sched_issue.warp] <= 1'b0;
        op_timed_out_q[sched_issue.warp] <= 1'b0;
        op_q[sched_issue.warp].opcode <= sched_issue.inst.opcode;
        op_q[sched_issue.warp].entry <= sched_issue.entry;
        op_q[sched_issue.warp].pc <= sched_issue.inst.pc;
        op_q[sched_issue.warp].target        <= sched_issue.inst.pc + pc_t'(8) +
            pc_t'({{(PcWidth - ImmWidth - 3) {sched_issue.inst.imm[ImmWidth-1]}},
                   sched_issue.inst.imm, 3'b000});
        op_q[sched_issue.warp].mask <= sched_issue.mask;
        op_q[sched_issue.warp].barrier <= sched_issue.inst.barrier;
        row_wait_q[sched_issue.warp] <= sched_issue.inst.opcode == OpBrx;
      end

      // branch targets
      for (int w = 0; w < Warps; w++) begin
        row_flight_q[w] <= {
          row_flight_q[w][RowCycles-2:0], row_here && collect_simt_brx_warp == warp_id_t'(w)
        };
      end
      // a row still in flight at a launch is for the warp before it and is not taken
      if (launch_here) begin
        row_flight_q[launch_slot] <= '0;
      end
      if (row_here) begin
        row_wait_q[collect_simt_brx_warp] <= 1'b0;
        for (int lane = 0; lane < Lanes; lane++) begin
          row_q[collect_simt_brx_warp][lane] <= collect_simt_brx_target[32*lane+:32];
        end
      end

      // execute
      if (execute_here && !execute_squashed && execute_outcome.decided) begin
        op_decided_q[execute_warp]      <= 1'b1;
        expect_fault_q[execute_warp]    <= execute_outcome.fault;
        expect_cause_q[execute_warp]    <= execute_outcome.cause;
        expect_redirect_q[execute_warp] <= execute_outcome.redirect;
        expect_pc_q[execute_warp]       <= execute_outcome.redirect_pc;
      end
      if (execute_here && !execute_squashed) begin
        if (execute_step == StepBar && !execute_outcome.decided) begin
          op_arrived_q[execute_warp] <= 1'b1;
        end
        if (execute_step == StepBssy) begin
          bssy_q[execute_warp][execute_op.barrier] <= (execute_op.mask | execute_waiting_here) &
              LaneMask;
        end
        for (int barrier = 0; barrier < Barriers; barrier++) begin
          if (execute_outcome.released_barriers[barrier]) begin
            bssy_q[execute_warp][barrier] <= '0;
          end
        end
        exited_ref_q[execute_warp] <= execute_outcome.exited;
        for (int lane = 0; lane < Lanes; lane++) begin
          if (running_q[execute_warp][lane] && execute_step inside {StepBra, StepBrx, StepBsync,
                                                                    StepYield}) begin
            pc_q[execute_warp][lane] <= execute_op.pc + pc_t'(8);
            if (execute_op.mask[lane] && execute_step == StepBra) begin
              pc_q[execute_warp][lane] <= execute_op.target;
            end
            if (execute_op.mask[lane] && execute_step == StepBrx) begin
              pc_q[execute_warp][lane] <= row_q[execute_warp][lane];
            end
          end
          if (execute_step == StepBsync && execute_op.mask[lane] && running_q[execute_warp][lane]) begin
            wait_barrier_q[execute_warp][lane] <= execute_op.barrier;
          end
        end
        count_q[execute_warp]       <= execute_outcome.count;
        switch_due_q[execute_warp]  <= execute_outcome.switches;
        switch_age_q[execute_warp]  <= '0;
        group_q[execute_warp]       <= execute_outcome.group;
        ran_q[execute_warp]         <= running_q[execute_warp];
        self_parked_q[execute_warp] <= execute_outcome.self_parked;
      end

      // commit
      if (select_end) begin
        switch_due_q[select_warp] <= 1'b0;
        if (commit_deadlocks || select_dropped) begin
          exited_ref_q[select_warp] <= exited_ref_q[select_warp] & ~ran_q[select_warp];
        end
      end
      if (commit_selects) begin
        pointer_q[select_warp] <= lane_index(
            commit_leader
        ) == LaneWidth'(Lanes - 1) ? '0 : lane_index(
            commit_leader
        ) + 1'b1;
        count_q[select_warp] <= '0;
        for (int lane = 0; lane < Lanes; lane++) begin
          if (runnable_q[select_warp][lane] && !commit_group[lane] && commit_candidates[lane]) begin
            passed_q[select_warp][lane] <= passed_q[select_warp][lane] + 1'b1;
          end
          if (commit_group[lane]) begin
            passed_q[select_warp][lane] <= '0;
          end
        end
      end

      // completion
      if (complete_here && simt_sb_complete_fault) begin
        trapped_q[simt_sb_complete_warp] <= 1'b1;
      end
      if (complete_here) begin
        op_valid_q[simt_sb_complete_warp] <= 1'b0;
        op_arrived_q[simt_sb_complete_warp] <= 1'b0;
        op_reported_q[simt_sb_complete_warp] <= 1'b0;
        op_released_q[simt_sb_complete_warp] <= 1'b0;
        op_timed_out_q[simt_sb_complete_warp] <= 1'b0;
        row_wait_q[simt_sb_complete_warp] <= 1'b0;
      end
    end
  end

  // state to compare in the next cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_check_q      <= 1'b0;
      step_warp_q       <= '0;
      step_outcome_q    <= '0;
      drop_check_q      <= 1'b0;
      drop_warp_q       <= '0;
      drop_group_q      <= '0;
      select_check_q    <= 1'b0;
      select_warp_q     <= '0;
      select_group_q    <= '0;
      select_runnable_q <= '0;
      launch_check_q    <= 1'b0;
      launch_warp_q     <= '0;
      launch_mask_q     <= '0;
    end else begin
      step_check_q <= execute_here;
      step_warp_q <= execute_warp;
      step_outcome_q <= '{
          running: execute_outcome.running,
          runnable: execute_outcome.runnable,
          waiting: execute_outcome.waiting,
          exited: execute_outcome.exited,
          switches: execute_outcome.switches
      };
      if (execute_squashed) begin
        step_outcome_q <= '{
            running: running_q[execute_warp],
            runnable: runnable_q[execute_warp],
            waiting: waiting_q[execute_warp],
            exited: exited_ref_q[execute_warp],
            switches: 1'b0
        };
      end
      drop_check_q      <= commit_deadlocks || select_dropped;
      drop_warp_q       <= select_warp;
      drop_group_q      <= select_end ? ran_q[select_warp] : '0;
      select_check_q    <= commit_selects || commit_ends;
      select_warp_q     <= select_warp;
      select_group_q    <= commit_selects ? commit_expected : '0;
      select_runnable_q <= select_end ? runnable_q[select_warp] : '0;
      launch_check_q    <= launch_here;
      launch_warp_q     <= launch_slot;
      launch_mask_q     <= launch_mask & LaneMask;
    end
  end

  // The unit's pointer, counts, thread PCs and pending operations agree with the record. The
  // lane state is left to the checks below. A warp that has ended, trapped or is stopped takes no
  // further step, and its pointer and count are then not specified.
  logic unit_ok;
  logic [Warps-1:0] unit_warp_ok;
  logic [Warps-1:0] row_due;
  pc_t [Warps-1:0] row_target;
  lane_mask_t [Warps-1:0] row_same;

  // The simulator evaluates these checks once a cycle, at the falling edge, where every input
  // has settled. The assertions sample them at the next rising edge.
`ifdef FORMAL
  `define ORW_SIMT_CHECK_EVENT *
`else
  `define ORW_SIMT_CHECK_EVENT negedge clk
`endif

  // verilator lint_off BLKSEQ
  always @(`ORW_SIMT_CHECK_EVENT) begin
    for (int w = 0; w < Warps; w++) begin
      unit_warp_ok[w] = 1'b1;
      row_due[w] = row_wait_q[w] || row_flight_q[w] != '0;
      row_target[w] = row_q[w][lane_index(lowest(op_q[w].mask&LaneMask))];
      row_same[w] = '0;
      for (int lane = 0; lane < Lanes; lane++) begin
        row_same[w][lane] = op_q[w].mask[lane] && row_q[w][lane] == row_target[w];
      end
      if (launched_q[w] && !ended_q[w] && !trapped_q[w] && !warp_kill[w] && !sb_simt_stopped[w])
      begin
        unit_warp_ok[w] &= unit_pointer_q[w] == pointer_q[w] && unit_count_q[w] == count_q[w] &&
            unit_quantum_q[w] == quantum_q[w];
        for (int lane = 0; lane < Lanes; lane++) begin
          unit_warp_ok[w] &= !(runnable_q[w][lane] || waiting_q[w][lane]) ||
              unit_pc_q[lane][w] == pc_q[w][lane];
          // the targets of a BRX are written into the PCs of its lanes when its row is taken
          unit_warp_ok[w] &= !(op_valid_q[w] && !op_decided_q[w] && op_q[w].opcode == OpBrx &&
                               !row_due[w] && op_q[w].mask[lane] && running_q[w][lane]) ||
              unit_pc_q[lane][w] == row_q[w][lane];
          unit_warp_ok[w] &= !waiting_q[w][lane] ||
              int'(unit_wait_barrier_q[w][lane]) == int'(wait_barrier_q[w][lane]);
        end
      end
      // the branch target is added in the cycle after the issue
      if (unit_target_valid_q && unit_target_warp_q == warp_id_t'(w)) begin
        unit_warp_ok[w] &= op_valid_q[w] && !op_decided_q[w] && slot_valid_q[w] &&
            unit_target_sum == op_q[w].target;
      end else if (slot_valid_q[w] && slot_q[w].step != StepLaunch && op_q[w].opcode != OpBrx) begin
        unit_warp_ok[w] &= slot_q[w].target == op_q[w].target;
      end
      unit_warp_ok[w] &= !op_valid_q[w] || slot_valid_q[w] || switch_due_q[w] ||
          complete_here && simt_sb_complete_warp == warp_id_t'(w);
      if (slot_valid_q[w]) begin
        unit_warp_ok[w] &= slot_bar_ok(
            slot_q[w].step, op_released_q[w], op_timed_out_q[w]
        ) && (!slot_q[w].wait_targets || op_q[w].opcode == OpBrx && row_due[w]) &&
            (!row_wait_q[w] || slot_q[w].wait_targets) &&
            slot_q[w].wait_barrier == (slot_q[w].step == StepBar && op_arrived_q[w]);
        // a BRX with its targets holds the lowest lane's target and the lanes that share it
        if (op_valid_q[w] && op_q[w].opcode == OpBrx && !slot_q[w].wait_targets &&
            (op_q[w].mask & LaneMask) != '0) begin
          unit_warp_ok[w] &= slot_q[w].target == row_target[w] && slot_q[w].brx_same == row_same[w];
        end
        unit_warp_ok[w] &= start_due_q[w] && slot_q[w].step == StepLaunch &&
            slot_q[w].pc == start_pc_q[w] ||
            op_valid_q[w] && !op_decided_q[w] && slot_q[w].entry == op_q[w].entry &&
            slot_q[w].mask == op_q[w].mask && slot_q[w].pc == op_q[w].pc &&
            slot_q[w].barrier == op_q[w].barrier && slot_step_ok(
            slot_q[w].step, op_q[w].opcode
        );
      end
    end
    unit_ok = &unit_warp_ok;
  end

  // checks of each cycle
  logic       state_onehot_ok;
  logic       running_ok;
  logic       active_ok;
  logic       select_pc_ok;
  logic       select_group_ok;
  logic       release_mask_ok;
  logic       select_bound_ok;
  logic       select_distance_ok;
  logic       complete_once_ok;
  logic       outcome_ok;
  logic       redirect_ok;
  logic       arrive_ok;
  logic       exit_ok;
  logic       launch_ok;
  logic       step_ok;
  logic       commit_ok;
  logic       barrier_ok;
  logic       switch_due_ok;
  logic       op_ok;
  logic       range_ok;
  lane_mask_t release_expected;
  logic       complete_redirect;
  logic       complete_exit;
  logic       brx4;

  always @(`ORW_SIMT_CHECK_EVENT) begin
    state_onehot_ok = 1'b1;
    running_ok = 1'b1;
    active_ok = 1'b1;
    select_bound_ok = 1'b1;
    select_distance_ok = 1'b1;
    barrier_ok = 1'b1;
    switch_due_ok = 1'b1;
    op_ok = 1'b1;
    for (int w = 0; w < Warps; w++) begin
      // every lane of a launched warp in exactly one state, and the exits those of the ports
      if (launched_q[w]) begin
        state_onehot_ok &= (running_q[w] & runnable_q[w]) == '0 &&
            (running_q[w] & waiting_q[w]) == '0 && (runnable_q[w] & waiting_q[w]) == '0 &&
            (exited_q[w] & (running_q[w] | runnable_q[w] | waiting_q[w])) == '0 &&
            (running_q[w] | runnable_q[w] | waiting_q[w] | exited_q[w]) == LaneMask &&
            exited_q[w] == exited_ref_q[w];
      end else begin
        state_onehot_ok &= (running_q[w] | runnable_q[w] | waiting_q[w]) == '0;
      end

      // a group unless the warp switches or has ended
      running_ok &= !(alive_q[w] && !switching_q[w]) || running_q[w] != '0;
      active_ok &= simt_sched_active[w] == running_q[w];

      // the pointer passes a waiting candidate at most Lanes - 1 times
      for (int lane = 0; lane < Lanes; lane++) begin
        select_bound_ok &= int'(passed_q[w][lane]) < Lanes;
        select_distance_ok &= !runnable_q[w][lane] || int'(passed_q[w][lane]) + int'(distance(
            pointer_q[w], lane
        )) <= Lanes - 1;
        select_distance_ok &= !(switch_due_q[w] && self_parked_q[w] && group_q[w][lane]) ||
            passed_q[w][lane] == '0;
        select_distance_ok &= runnable_q[w][lane] || passed_q[w][lane] == '0;
      end

      // barrier masks as the BSSYs set them, each holding the lanes that wait at it
      barrier_ok &= barrier_q[w] == bssy_q[w];
      for (int barrier = 0; barrier < Barriers; barrier++) begin
        barrier_ok &= (bssy_q[w][barrier] & ~LaneMask) == '0;
      end
      for (int lane = 0; lane < Lanes; lane++) begin
        barrier_ok &= !waiting_q[w][lane] || int'(wait_barrier_q[w][lane]) < Barriers &&
            bssy_q[w][wait_barrier_q[w][lane]][lane];
      end

      op_ok &= !op_valid_q[w] || alive_q[w] && launched_q[w] && !ended_q[w];
      op_ok &= !(row_wait_q[w] || row_flight_q[w] != '0 && op_valid_q[w]) ||
          op_valid_q[w] && op_q[w].opcode == OpBrx && !op_decided_q[w];
      op_ok &= !(op_arrived_q[w] || op_released_q[w] || op_timed_out_q[w]) ||
          op_valid_q[w] && op_q[w].opcode == OpBar;
      op_ok &= !op_reported_q[w] || op_arrived_q[w];
      op_ok &= alive_q[w] == (launched_q[w] && !ended_q[w] && !start_due_q[w]);
      op_ok &= !(start_due_q[w] && ended_q[w]);
      op_ok &= !start_due_q[w] ||
          (launched_q[w] && running_q[w] != '0 && !op_valid_q[w] && !switch_due_q[w]);
      op_ok &= !(op_valid_q[w] && !op_decided_q[w]) ||
          ((op_q[w].mask & ~running_q[w]) == '0 && int'(op_q[w].barrier) < Barriers);
      switch_due_ok &= switching_q[w] == switch_due_q[w] &&
          (!switch_due_q[w] || op_valid_q[w] && op_decided_q[w]);
    end

    // a selected group runs at one PC that each of its lanes had
    select_pc_ok = 1'b1;
    if (commit_valid && simt_event_switch && warp_ok(commit_warp)) begin
      select_pc_ok = commit_group != '0 && (commit_group & ~runnable_q[commit_warp]) == '0;
      for (int lane = 0; lane < Lanes; lane++) begin
        select_pc_ok &= !commit_group[lane] || pc_q[commit_warp][lane] == commit_pc;
      end
    end

    complete_redirect = redirect_here && complete_here &&
        simt_fetch_redirect_warp == simt_sb_complete_warp;
    complete_exit = exit_here && complete_here && simt_warpctl_exit_warp == simt_sb_complete_warp;

    // the leader from the pointer and every runnable lane at its PC, or the end, deadlock or drop
    select_group_ok = 1'b1;
    if (commit_selects) begin
      select_group_ok = simt_event_switch && simt_event_yield == self_parked_q[select_warp] &&
          commit_group == commit_expected && commit_pc == commit_leader_pc &&
          complete_redirect && simt_fetch_redirect_pc == commit_pc && !complete_exit &&
          !simt_sb_complete_fault;
    end else if (commit_ends) begin
      select_group_ok = !simt_event_switch && !complete_redirect && complete_exit &&
          !simt_sb_complete_fault;
    end else if (commit_deadlocks) begin
      select_group_ok = !simt_event_switch && !complete_redirect && !complete_exit &&
          simt_sb_complete_fault && simt_sb_complete_cause == CauseDeadlock;
    end else if (select_dropped) begin
      select_group_ok = !simt_event_switch && !complete_redirect && !complete_exit;
    end
    select_group_ok &= !simt_event_yield || simt_event_switch;
    select_group_ok &= !simt_event_switch || commit_selects;
    select_group_ok &= commit_valid == (select_end && !select_dropped) &&
        (!commit_valid || commit_warp == select_warp);

    // the lanes released at a barrier are those of its BSSY that have not exited
    release_expected = '0;
    for (int barrier = 0; barrier < Barriers; barrier++) begin
      if (execute_outcome.released_barriers[barrier]) begin
        release_expected |= bssy_q[execute_warp][barrier] & ~execute_outcome.exited & LaneMask;
      end
    end
    release_mask_ok = 1'b1;
    if (execute_here && !execute_squashed && execute_step inside {StepBsync, StepExit}) begin
      release_mask_ok = execute_released == execute_outcome.released_barriers &&
          (execute_release & LaneMask) == release_expected &&
          execute_outcome.released == release_expected;
    end

    // one completion for each operation, at its commit when it switches
    complete_once_ok = 1'b1;
    if (complete_here) begin
      complete_once_ok = op_valid_q[simt_sb_complete_warp] &&
          op_q[simt_sb_complete_warp].entry == simt_sb_complete_entry &&
          (!switch_due_q[simt_sb_complete_warp] ||
           int'(switch_age_q[simt_sb_complete_warp]) == SelectCycles - 1);
    end
    for (int w = 0; w < Warps; w++) begin
      complete_once_ok &= !switch_due_q[w] || int'(switch_age_q[w]) < SelectCycles;
      complete_once_ok &= !(op_valid_q[w] && op_decided_q[w] && !switch_due_q[w]) ||
          complete_here && simt_sb_complete_warp == warp_id_t'(w);
    end
    complete_once_ok &= !issue_here || !op_valid_q[sched_issue.warp];
    complete_once_ok &= !launch_here || !op_valid_q[launch_slot];

    // a step that does not switch completes with the outcome of its rules
    outcome_ok = 1'b1;
    if (complete_here && !switch_due_q[simt_sb_complete_warp]) begin
      if (!op_squashed_q[simt_sb_complete_warp] && !warp_kill[simt_sb_complete_warp] &&
          !sb_simt_stopped[simt_sb_complete_warp]) begin
        outcome_ok = op_decided_q[simt_sb_complete_warp] &&
            simt_sb_complete_fault == expect_fault_q[simt_sb_complete_warp] &&
            (!simt_sb_complete_fault ||
             simt_sb_complete_cause == expect_cause_q[simt_sb_complete_warp]) &&
            complete_redirect == expect_redirect_q[simt_sb_complete_warp] &&
            (!complete_redirect || simt_fetch_redirect_pc == expect_pc_q[simt_sb_complete_warp]) &&
            !complete_exit;
      end else begin
        outcome_ok = !complete_exit;
      end
    end

    // a redirect belongs to a completion or starts a launched warp
    redirect_ok = 1'b1;
    if (redirect_here && !complete_redirect) begin
      redirect_ok = start_due_q[simt_fetch_redirect_warp] &&
          simt_fetch_redirect_pc == start_pc_q[simt_fetch_redirect_warp];
    end

    arrive_ok = !arrive_here ||
        (op_valid_q[simt_warpctl_bar_arrive_warp] && op_arrived_q[simt_warpctl_bar_arrive_warp] &&
         !op_reported_q[simt_warpctl_bar_arrive_warp] &&
         !complete_here);
    exit_ok = !exit_here || commit_ends && select_warp == simt_warpctl_exit_warp;

    launch_ok = 1'b1;
    if (launch_check_q) begin
      launch_ok = running_q[launch_warp_q] == launch_mask_q && runnable_q[launch_warp_q] == '0 &&
          waiting_q[launch_warp_q] == '0 && exited_q[launch_warp_q] == (LaneMask & ~launch_mask_q) &&
          barrier_q[launch_warp_q] == '0;
    end

    // the masks after a step, and after a commit
    step_ok = 1'b1;
    if (step_check_q) begin
      step_ok = running_q[step_warp_q] == (step_outcome_q.running & LaneMask) &&
          runnable_q[step_warp_q] == (step_outcome_q.runnable & LaneMask) &&
          waiting_q[step_warp_q] == (step_outcome_q.waiting & LaneMask) &&
          exited_q[step_warp_q] == (step_outcome_q.exited & LaneMask) &&
          switching_q[step_warp_q] == step_outcome_q.switches;
    end
    commit_ok = 1'b1;
    if (select_check_q) begin
      commit_ok = running_q[select_warp_q] == select_group_q &&
          runnable_q[select_warp_q] == (select_runnable_q & ~select_group_q);
    end
    if (drop_check_q) begin
      commit_ok = running_q[drop_warp_q] == drop_group_q &&
          ((runnable_q[drop_warp_q] | waiting_q[drop_warp_q] | exited_q[drop_warp_q]) &
           drop_group_q) == '0;
    end

    range_ok = !execute_valid || warp_ok(execute_warp) &&
        (execute_step == StepLaunch ? start_due_q[execute_warp] : op_valid_q[execute_warp] &&
         slot_bar_ok(execute_step, op_released_q[execute_warp], op_timed_out_q[execute_warp]));
    range_ok &= (!commit_valid || warp_ok(
        commit_warp
    )) && (!simt_sb_complete_valid || warp_ok(
        simt_sb_complete_warp
    )) && (!simt_fetch_redirect_valid || warp_ok(
        simt_fetch_redirect_warp
    )) && (!simt_warpctl_exit_valid || warp_ok(
        simt_warpctl_exit_warp
    )) && (!simt_warpctl_bar_arrive_valid || warp_ok(
        simt_warpctl_bar_arrive_warp
    ));

    brx4 = execute_here && !execute_squashed && execute_step == StepBrx && Lanes >= 4 &&
        execute_op.mask[3:0] == 4'hf;
    for (int lane = 0; lane < 4 && lane < Lanes; lane++) begin
      for (int other = lane + 1; other < 4 && other < Lanes; other++) begin
        brx4 &= row_q[execute_warp][lane] != row_q[execute_warp][other];
      end
    end
  end
  // verilator lint_on BLKSEQ
  `undef ORW_SIMT_CHECK_EVENT

`ifdef FORMAL
  always_comb begin
    if (rst_n) begin
      simt_state_onehot_a : assert (state_onehot_ok);
      simt_running_a : assert (running_ok);
      simt_select_pc_a : assert (select_pc_ok);
      simt_release_mask_a : assert (release_mask_ok);
      simt_select_bound_a : assert (select_bound_ok);
      simt_complete_once_a : assert (complete_once_ok);
      simt_active_a : assert (active_ok);
      simt_select_group_a : assert (select_group_ok);
      simt_select_distance_a : assert (select_distance_ok);
      simt_outcome_a : assert (outcome_ok);
      simt_redirect_a : assert (redirect_ok);
      simt_arrive_a : assert (arrive_ok);
      simt_exit_a : assert (exit_ok);
      simt_launch_a : assert (launch_ok);
      simt_step_a : assert (step_ok);
      simt_commit_a : assert (commit_ok);
      simt_barrier_a : assert (barrier_ok);
      simt_switch_due_a : assert (switch_due_ok);
      simt_op_a : assert (op_ok);
      simt_unit_a : assert (unit_ok);
      simt_range_a : assert (range_ok);

      simt_release_c :
      cover (execute_here && execute_step == StepBsync && !execute_squashed &&
                              execute_released != '0 &&
                              (execute_release & waiting_q[execute_warp]) != '0);
      simt_quantum_switch_c :
      cover (commit_selects && self_parked_q[select_warp] &&
                                     op_q[select_warp].opcode inside {OpBra, OpBrx});
      simt_deadlock_c :
      cover (complete_here && simt_sb_complete_fault && simt_sb_complete_cause == CauseDeadlock);
      simt_brx4_c : cover (brx4);
    end
  end
`else
  simt_state_onehot_a :
  assert property (@(posedge clk) disable iff (!rst_n) state_onehot_ok);
  simt_running_a :
  assert property (@(posedge clk) disable iff (!rst_n) running_ok);
  simt_select_pc_a :
  assert property (@(posedge clk) disable iff (!rst_n) select_pc_ok);
  simt_release_mask_a :
  assert property (@(posedge clk) disable iff (!rst_n) release_mask_ok);
  simt_select_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n) select_bound_ok);
  simt_complete_once_a :
  assert property (@(posedge clk) disable iff (!rst_n) complete_once_ok);
  simt_active_a :
  assert property (@(posedge clk) disable iff (!rst_n) active_ok);
  simt_select_group_a :
  assert property (@(posedge clk) disable iff (!rst_n) select_group_ok);
  simt_select_distance_a :
  assert property (@(posedge clk) disable iff (!rst_n) select_distance_ok);
  simt_outcome_a :
  assert property (@(posedge clk) disable iff (!rst_n) outcome_ok);
  simt_redirect_a :
  assert property (@(posedge clk) disable iff (!rst_n) redirect_ok);
  simt_arrive_a :
  assert property (@(posedge clk) disable iff (!rst_n) arrive_ok);
  simt_exit_a :
  assert property (@(posedge clk) disable iff (!rst_n) exit_ok);
  simt_launch_a :
  assert property (@(posedge clk) disable iff (!rst_n) launch_ok);
  simt_step_a :
  assert property (@(posedge clk) disable iff (!rst_n) step_ok);
  simt_commit_a :
  assert property (@(posedge clk) disable iff (!rst_n) commit_ok);
  simt_barrier_a :
  assert property (@(posedge clk) disable iff (!rst_n) barrier_ok);
  simt_switch_due_a :
  assert property (@(posedge clk) disable iff (!rst_n) switch_due_ok);
  simt_op_a :
  assert property (@(posedge clk) disable iff (!rst_n) op_ok);
  simt_unit_a :
  assert property (@(posedge clk) disable iff (!rst_n) unit_ok);
  simt_range_a :
  assert property (@(posedge clk) disable iff (!rst_n) range_ok);

  simt_release_c :
  cover property (@(posedge clk) disable iff (!rst_n)
      execute_step == StepBsync && !execute_squashed && execute_released != '0 &&
      (execute_release & waiting_q[execute_warp]) != '0);
  simt_quantum_switch_c :
  cover property (@(posedge clk) disable iff (!rst_n)
      commit_selects && self_parked_q[select_warp] &&
      op_q[select_warp].opcode inside {OpBra, OpBrx});
  simt_deadlock_c :
  cover property (@(posedge clk) disable iff (!rst_n)
      complete_here && simt_sb_complete_fault && simt_sb_complete_cause == CauseDeadlock);
  simt_brx4_c :
  cover property (@(posedge clk) disable iff (!rst_n) brx4);
`endif

endmodule

bind orw_simt orw_simt_props #(
    .PartitionId(PartitionId),
    .Warps      (Warps),
    .Lanes      (Lanes),
    .Barriers   (Barriers)
) u_orw_simt_props (
    .clk                          (clk),
    .rst_n                        (rst_n),
    .launch_valid                 (launch_valid),
    .launch_warp                  (launch.warp),
    .launch_start_pc              (launch.start_pc),
    .launch_mask                  (launch.mask),
    .launch_yield_quantum         (launch_yield_quantum),
    .warp_kill                    (warp_kill),
    .sb_simt_stopped              (sb_simt_stopped),
    .sched_issue_valid            (sched_issue_valid),
    .sched_issue                  (sched_issue),
    .collect_simt_brx_valid       (collect_simt_brx_valid),
    .collect_simt_brx_warp        (collect_simt_brx_warp),
    .collect_simt_brx_entry       (collect_simt_brx_entry),
    .collect_simt_brx_target      (collect_simt_brx_target),
    .warpctl_simt_bar_release     (warpctl_simt_bar_release),
    .warpctl_simt_bar_timeout     (warpctl_simt_bar_timeout),
    .simt_warpctl_bar_arrive_valid(simt_warpctl_bar_arrive_valid),
    .simt_warpctl_bar_arrive_warp (simt_warpctl_bar_arrive_warp),
    .simt_warpctl_exit_valid      (simt_warpctl_exit_valid),
    .simt_warpctl_exit_warp       (simt_warpctl_exit_warp),
    .simt_fetch_redirect_valid    (simt_fetch_redirect_valid),
    .simt_fetch_redirect_warp     (simt_fetch_redirect_warp),
    .simt_fetch_redirect_pc       (simt_fetch_redirect_pc),
    .simt_sched_active            (simt_sched_active),
    .simt_sb_complete_valid       (simt_sb_complete_valid),
    .simt_sb_complete_warp        (simt_sb_complete_warp),
    .simt_sb_complete_entry       (simt_sb_complete_entry),
    .simt_sb_complete_fault       (simt_sb_complete_fault),
    .simt_sb_complete_cause       (simt_sb_complete_cause),
    .simt_event_switch            (simt_event_switch),
    .simt_event_yield             (simt_event_yield),
    .running_q                    (running_q),
    .runnable_q                   (runnable_q),
    .waiting_q                    (waiting_q),
    .exited_q                     (exited_q),
    .barrier_q                    (barrier_q),
    .switching_q                  (switching_q),
    .execute_valid                (execute_valid),
    .execute_warp                 (execute_warp),
    .execute_step                 (execute_step),
    .execute_release              (execute_release),
    .execute_released             (execute_released),
    .commit_valid                 (commit_valid),
    .commit_warp                  (commit_warp),
    .commit_group                 (commit_group),
    .commit_pc                    (commit_pc),
    .slot_valid_q                 (slot_valid_q),
    .slot_q                       (slot_q),
    .unit_pointer_q               (u_state.pointer_q),
    .unit_count_q                 (u_state.count_q),
    .unit_quantum_q               (u_state.quantum_q),
    .unit_wait_barrier_q          (u_state.wait_barrier_q),
    .unit_pc_q                    (u_pcs.pc_q),
    .unit_target_valid_q          (u_slot.target_valid_q),
    .unit_target_warp_q           (u_slot.target_warp_q),
    .unit_target_sum              (u_slot.target_sum)
);
