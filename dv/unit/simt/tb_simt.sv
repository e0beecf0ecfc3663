module tb_simt;

  import orw_pkg::*;
  import orw_simt_pkg::*;

  localparam int Warps = WarpsPerPartition;
  localparam int Lanes = NumLanes;
  localparam int Barriers = NumConvergenceBarriers;
  localparam bit PartitionId = 1'b1;
  localparam int GlobalBase = WarpsPerPartition;
  localparam int PredRegs = NumPredicates - 1;
  localparam int OpTimeout = 2000;
  localparam int LaunchTimeout = 64;
  localparam int DrainTimeout = 2000;
  localparam int PhaseCycles = 40000;
  localparam int ResetCycles = 3;
  localparam int unsigned WindowBytes = 32'h1000;

  typedef enum logic [1:0] {
    LaneRunning,
    LaneRunnable,
    LaneWaiting,
    LaneExited
  } lane_state_e;

  typedef enum {
    WarpFree,
    WarpLaunching,
    WarpRunning,
    WarpDead
  } warp_state_e;

  // how a kill or stop met the pending operation
  typedef enum {
    MetNone,
    MetBefore,
    MetSelection,
    MetAfter
  } met_e;

  // what one control instruction is expected to do at the ports
  typedef struct {
    bit          fault;
    cause_e      cause;
    bit          redirect;
    int unsigned redirect_pc;
    bit          selection;
    bit          switched;
    bit          yielded;
    bit          ended;
    bit          bar_wait;
    bit [31:0]   group;
  } outcome_t;

  // thread state of one warp, from the Control flow rules
  class WarpModel;
    lane_state_e        state       [   Lanes];
    int unsigned        pc          [   Lanes];
    int                 wait_barrier[   Lanes];
    bit          [31:0] bssy        [Barriers];
    int                 pointer;
    int                 count;
    int                 quantum;
    int unsigned        group_pc;
    bit                 hold;

    function void launch(bit [31:0] mask, int unsigned start_pc, int yield_quantum);
      for (int l = 0; l < Lanes; l++) begin
        state[l] = mask[l] ? LaneRunning : LaneExited;
        pc[l] = 0;
        wait_barrier[l] = 0;
      end
      for (int b = 0; b < Barriers; b++) begin
        bssy[b] = '0;
      end
      pointer  = 0;
      count    = 0;
      quantum  = yield_quantum == 0 ? 1 : yield_quantum;
      group_pc = start_pc;
    endfunction

    function WarpModel copy();
      WarpModel other;
      other = new();
      other.state = state;
      other.pc = pc;
      other.wait_barrier = wait_barrier;
      other.bssy = bssy;
      other.pointer = pointer;
      other.count = count;
      other.quantum = quantum;
      other.group_pc = group_pc;
      return other;
    endfunction

    function bit [31:0] lanes_in(lane_state_e which);
      bit [31:0] lanes;
      lanes = '0;
      for (int l = 0; l < Lanes; l++) begin
        lanes[l] = state[l] == which;
      end
      return lanes;
    endfunction

    function bit [31:0] running();
      return lanes_in(LaneRunning);
    endfunction

    function bit [31:0] live();
      return ~lanes_in(LaneExited);
    endfunction

    function bit [31:0] waiting_at(int barrier);
      bit [31:0] lanes;
      lanes = '0;
      for (int l = 0; l < Lanes; l++) begin
        lanes[l] = state[l] == LaneWaiting && wait_barrier[l] == barrier;
      end
      return lanes;
    endfunction

    function void park(bit [31:0] lanes, int unsigned at);
      for (int l = 0; l < Lanes; l++) begin
        if (lanes[l]) begin
          state[l] = LaneRunnable;
          pc[l] = at;
        end
      end
    endfunction

    // the next group from the runnable lanes, or the end or a deadlock
    function void select(bit self_parked, bit [31:0] group, ref outcome_t out);
      bit [31:0] runnable;
      bit [31:0] candidates;
      int leader;
      out.selection = 1'b1;
      out.group = group;
      if (hold) begin
        return;
      end
      runnable   = lanes_in(LaneRunnable);
      candidates = runnable;
      if (self_parked && (runnable & ~group) != '0) begin
        candidates = runnable & ~group;
      end
      if (candidates == '0) begin
        out.redirect = 1'b0;
        if (lanes_in(LaneWaiting) == '0) begin
          out.ended = 1'b1;
        end else begin
          out.fault = 1'b1;
          out.cause = CauseDeadlock;
        end
        return;
      end
      leader = -1;
      for (int i = 0; i < Lanes && leader < 0; i++) begin
        if (candidates[(pointer+i)%Lanes]) begin
          leader = (pointer + i) % Lanes;
        end
      end
      group_pc = pc[leader];
      for (int l = 0; l < Lanes; l++) begin
        if (runnable[l] && pc[l] == group_pc) begin
          state[l] = LaneRunning;
        end
      end
      pointer         = (leader + 1) % Lanes;
      count           = 0;
      out.redirect    = 1'b1;
      out.redirect_pc = group_pc;
      out.switched    = 1'b1;
      out.yielded     = self_parked;
    endfunction

    // A taken backward branch counts toward the quantum, and at the quantum with another lane
    // runnable the group that has just branched parks itself at the target.
    function void count_branch(int unsigned branch_pc, int unsigned target, bit [31:0] group,
                               ref outcome_t out);
      if (target > branch_pc) begin
        return;
      end
      if (count != quantum) begin
        count++;
      end
      if (count == quantum && lanes_in(LaneRunnable) != '0) begin
        park(group, target);
        select(1'b1, group, out);
      end
    endfunction

    function outcome_t step(opcode_e opcode, bit [31:0] lanes, int barrier, int unsigned target,
                            int unsigned lane_target[Lanes]);
      outcome_t out;
      bit [31:0] group;
      bit [31:0] arriving;
      bit [31:0] waiting_here;
      bit [31:0] shared;
      int unsigned next_pc;
      int lowest;

      out = '{cause: CauseNone, default: 0};
      group = running();
      lanes = lanes & group;
      next_pc = group_pc + 8;
      unique case (opcode)
        OpNop: group_pc = next_pc;

        OpBssy: begin
          bssy[barrier] = lanes;
          group_pc = next_pc;
        end

        OpBra: begin
          out.redirect = 1'b1;
          if (lanes == '0) begin
            group_pc = next_pc;
          end else begin
            park(group & ~lanes, next_pc);
            count_branch(group_pc, target, lanes, out);
            if (!out.selection) begin
              group_pc = target;
            end
          end
        end

        OpBrx: begin
          out.redirect = 1'b1;
          if (lanes == '0) begin
            group_pc = next_pc;
          end else begin
            lowest = 0;
            while (!lanes[lowest]) begin
              lowest++;
            end
            shared = '0;
            for (int l = 0; l < Lanes; l++) begin
              shared[l] = lanes[l] && lane_target[l] == lane_target[lowest];
              if (lanes[l] && !shared[l]) begin
                state[l] = LaneRunnable;
                pc[l] = lane_target[l];
              end
            end
            park(group & ~lanes, next_pc);
            count_branch(group_pc, lane_target[lowest], shared, out);
            if (!out.selection) begin
              group_pc = lane_target[lowest];
            end
          end
        end

        OpBsync: begin
          out.redirect = 1'b1;
          arriving = lanes & bssy[barrier];
          waiting_here = waiting_at(barrier);
          if ((bssy[barrier] & live() & ~waiting_here & ~arriving) == '0) begin
            for (int l = 0; l < Lanes; l++) begin
              if (waiting_here[l]) begin
                state[l] = LaneRunning;
              end
            end
            bssy[barrier] = '0;
            group_pc = next_pc;
          end else begin
            for (int l = 0; l < Lanes; l++) begin
              if (arriving[l]) begin
                state[l] = LaneWaiting;
                pc[l] = next_pc;
                wait_barrier[l] = barrier;
              end
            end
            if (running() == '0) begin
              select(1'b0, group, out);
            end else begin
              group_pc = next_pc;
            end
          end
        end

        OpExit: begin
          out.redirect = 1'b1;
          for (int l = 0; l < Lanes; l++) begin
            if (lanes[l]) begin
              state[l] = LaneExited;
            end
          end
          for (int b = 0; b < Barriers; b++) begin
            waiting_here = waiting_at(b);
            if (waiting_here != '0 && (bssy[b] & live() & ~waiting_here) == '0) begin
              for (int l = 0; l < Lanes; l++) begin
                if (waiting_here[l]) begin
                  state[l] = LaneRunnable;
                end
              end
              bssy[b] = '0;
            end
          end
          if (running() == '0) begin
            select(1'b0, group, out);
          end else begin
            group_pc = next_pc;
          end
        end

        OpYield: begin
          out.redirect = 1'b1;
          if (lanes == '0) begin
            group_pc = next_pc;
          end else begin
            park(group, next_pc);
            select(1'b1, group, out);
          end
        end

        OpBar: begin
          if (lanes != live()) begin
            out.fault = 1'b1;
            out.cause = CauseBarrierPartial;
          end else begin
            out.bar_wait = 1'b1;
          end
        end

        default: ;
      endcase
      if (!out.selection) begin
        out.redirect_pc = group_pc;
      end
      if (!out.redirect) begin
        out.redirect_pc = 0;
      end
      return out;
    endfunction
  endclass

  typedef struct {
    int        due;
    int        warp;
    int        entry;
    bit [31:0] mask;
    row_data_t targets;
  } brx_row_t;

  // unit ports
  logic                                              clk;
  logic                                              rst_n;
  logic                                              launch_valid;
  launch_t                                           launch;
  logic       [YieldQuantumWidth-1:0]                launch_yield_quantum;
  logic       [            Warps-1:0]                warp_kill;
  logic       [            Warps-1:0]                sb_simt_stopped;
  logic                                              sched_issue_valid;
  issue_t                                            sched_issue;
  logic                                              collect_simt_brx_valid;
  warp_id_t                                          collect_simt_brx_warp;
  entry_id_t                                         collect_simt_brx_entry;
  lane_mask_t                                        collect_simt_brx_mask;
  row_data_t                                         collect_simt_brx_target;
  logic       [                  1:0]                wb_simt_pred_valid;
  warp_id_t   [                  1:0]                wb_simt_pred_warp;
  logic       [                  1:0][PredWidth-1:0] wb_simt_pred_index;
  lane_mask_t [                  1:0]                wb_simt_pred_mask;
  lane_mask_t [                  1:0]                wb_simt_pred_value;
  logic       [            Warps-1:0]                warpctl_simt_bar_release;
  logic       [            Warps-1:0]                warpctl_simt_bar_timeout;
  logic                                              simt_warpctl_bar_arrive_valid;
  warp_id_t                                          simt_warpctl_bar_arrive_warp;
  logic                                              simt_warpctl_exit_valid;
  warp_id_t                                          simt_warpctl_exit_warp;
  logic                                              simt_fetch_redirect_valid;
  warp_id_t                                          simt_fetch_redirect_warp;
  pc_t                                               simt_fetch_redirect_pc;
  lane_mask_t [            Warps-1:0]                simt_sched_active;
  lane_mask_t [            Warps-1:0][ PredRegs-1:0] simt_sched_pred;
  logic       [            Warps-1:0]                simt_sched_wait;
  logic       [            Warps-1:0]                simt_sched_wait_long;
  logic                                              simt_sb_complete_valid;
  warp_id_t                                          simt_sb_complete_warp;
  entry_id_t                                         simt_sb_complete_entry;
  logic                                              simt_sb_complete_fault;
  cause_e                                            simt_sb_complete_cause;
  logic       [            Warps-1:0]                simt_part_idle;
  logic                                              simt_event_switch;
  logic                                              simt_event_yield;

  orw_simt #(
      .PartitionId(PartitionId)
  ) u_dut (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .launch_valid                 (launch_valid),
      .launch                       (launch),
      .launch_yield_quantum         (launch_yield_quantum),
      .warp_kill                    (warp_kill),
      .sb_simt_stopped              (sb_simt_stopped),
      .sched_issue_valid            (sched_issue_valid),
      .sched_issue                  (sched_issue),
      .collect_simt_brx_valid       (collect_simt_brx_valid),
      .collect_simt_brx_warp        (collect_simt_brx_warp),
      .collect_simt_brx_entry       (collect_simt_brx_entry),
      .collect_simt_brx_mask        (collect_simt_brx_mask),
      .collect_simt_brx_target      (collect_simt_brx_target),
      .wb_simt_pred_valid           (wb_simt_pred_valid),
      .wb_simt_pred_warp            (wb_simt_pred_warp),
      .wb_simt_pred_index           (wb_simt_pred_index),
      .wb_simt_pred_mask            (wb_simt_pred_mask),
      .wb_simt_pred_value           (wb_simt_pred_value),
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
      .simt_sched_pred              (simt_sched_pred),
      .simt_sched_wait              (simt_sched_wait),
      .simt_sched_wait_long         (simt_sched_wait_long),
      .simt_sb_complete_valid       (simt_sb_complete_valid),
      .simt_sb_complete_warp        (simt_sb_complete_warp),
      .simt_sb_complete_entry       (simt_sb_complete_entry),
      .simt_sb_complete_fault       (simt_sb_complete_fault),
      .simt_sb_complete_cause       (simt_sb_complete_cause),
      .simt_part_idle               (simt_part_idle),
      .simt_event_switch            (simt_event_switch),
      .simt_event_yield             (simt_event_yield)
  );

  // testbench state of each warp
  WarpModel           model            [Warps];
  WarpModel           before_op        [Warps];
  WarpModel           after_step       [Warps];
  warp_state_e        state            [Warps];
  bit                 pending          [Warps];
  int                 pending_entry    [Warps];
  opcode_e            pending_opcode   [Warps];
  outcome_t           expected         [Warps];
  bit                 executed         [Warps];
  bit                 arrived          [Warps];
  met_e               met              [Warps];
  int                 since            [Warps];
  int                 checked_from     [Warps];
  int                 next_entry       [Warps];
  int                 bar_due          [Warps];
  bit                 bar_times_out    [Warps];
  bit                 bar_both         [Warps];
  int                 kill_at          [Warps];
  int                 unkill_at        [Warps];
  int                 relaunch_at      [Warps];
  bit          [31:0] pred_model       [Warps] [PredRegs];
  brx_row_t           brx_queue        [    $];

  // stimulus of the current cycle
  bit                 want_issue;
  issue_t             want;
  int unsigned        want_targets     [Lanes];
  int unsigned        want_target;
  int                 want_brx_delay;
  bit                 want_launch;
  int                 want_launch_warp;
  bit          [31:0] want_launch_mask;
  int unsigned        want_launch_pc;
  int                 strike_at        [Warps];
  bit                 strike_kill      [Warps];
  int                 strike_stage     [Warps];
  int                 executed_at      [Warps];
  logic               stop_next        [Warps];
  logic               clear_stop       [Warps];
  logic               killed           [Warps];
  logic               mask_reported    [Warps];

  int                 cycle;
  int                 errors;
  bit                 traffic;
  bit                 directed;
  bit                 bar_ran          [Warps];
  bit                 check_masks;
  int unsigned        seed;

  // statistics
  int                 issued_ops;
  int                 completed_ops;
  int                 launches;
  int                 endings;
  int                 switches_seen;
  int                 yields_seen;
  int                 quantum_switches;
  int                 releases;
  int                 waits;
  int                 exit_releases;
  int                 brx_multi;
  int                 kills_met        [met_e];
  int                 stops_met        [met_e];
  int                 stale_rows;
  int                 cause_count      [   16];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  function automatic int unsigned rand_range(int unsigned low, int unsigned high);
    return low + ($urandom % (high - low + 1));
  endfunction

  function automatic bit chance(int percent);
    return ($urandom % 100) < percent;
  endfunction

  function automatic bit [31:0] random_subset(bit [31:0] lanes);
    bit [31:0] pick;
    pick = $urandom & lanes;
    if (chance(25)) begin
      pick = lanes & (lanes - 1);
    end
    return pick;
  endfunction

  function automatic int unsigned window_base(int w);
    return 32'h0010_0000 + 32'h0001_0000 * w;
  endfunction

  function automatic int unsigned random_pc(int w);
    return window_base(w) + 8 * ($urandom % (WindowBytes / 8));
  endfunction

  function automatic void fail(string text);
    errors++;
    $display("error at cycle %0d: %s", cycle, text);
    if (errors > 30) begin
      $fatal(1, "too many errors");
    end
  endfunction

  function automatic logic [ImmWidth-1:0] imm_for(int unsigned pc, int unsigned target);
    int offset;
    offset = (int'(target) - int'(pc) - 8) / 8;
    return ImmWidth'(offset);
  endfunction

  task automatic reset_testbench();
    brx_queue.delete();
    for (int w = 0; w < Warps; w++) begin
      if (model[w] == null) begin
        model[w] = new();
      end
      state[w]         = WarpFree;
      pending[w]       = 1'b0;
      arrived[w]       = 1'b0;
      met[w]           = MetNone;
      bar_due[w]       = -1;
      kill_at[w]       = -1;
      unkill_at[w]     = -1;
      relaunch_at[w]   = 0;
      next_entry[w]    = 0;
      stop_next[w]     = 1'b0;
      clear_stop[w]    = 1'b0;
      killed[w]        = 1'b0;
      mask_reported[w] = 1'b0;
      strike_at[w]     = -1;
      for (int p = 0; p < PredRegs; p++) begin
        pred_model[w][p] = '0;
      end
    end
  endtask

  task automatic drive_idle();
    launch_valid             = 1'b0;
    launch                   = '0;
    sched_issue_valid        = 1'b0;
    sched_issue              = '0;
    collect_simt_brx_valid   = 1'b0;
    collect_simt_brx_warp    = '0;
    collect_simt_brx_entry   = '0;
    collect_simt_brx_mask    = '0;
    collect_simt_brx_target  = '0;
    wb_simt_pred_valid       = '0;
    wb_simt_pred_warp        = '0;
    wb_simt_pred_index       = '0;
    wb_simt_pred_mask        = '0;
    wb_simt_pred_value       = '0;
    warpctl_simt_bar_release = '0;
    warpctl_simt_bar_timeout = '0;
  endtask

  task automatic do_launch(int w, bit [31:0] mask, int unsigned start_pc);
    launch_valid     = 1'b1;
    launch           = '0;
    launch.warp      = global_warp_t'(GlobalBase + w);
    launch.start_pc  = start_pc;
    launch.mask      = mask;
    launch.cta_warps = CtaWarpsWidth'(1);
    launch.reg_count = RegCountWidth'(8);
    model[w].launch(mask, start_pc, int'(launch_yield_quantum));
    state[w]         = WarpLaunching;
    pending[w]       = 1'b0;
    arrived[w]       = 1'b0;
    met[w]           = MetNone;
    bar_due[w]       = -1;
    since[w]         = cycle;
    checked_from[w]  = -1;
    stop_next[w]     = 1'b0;
    unkill_at[w]     = -1;
    kill_at[w]       = -1;
    killed[w]        = 1'b0;
    clear_stop[w]    = 1'b1;
    mask_reported[w] = 1'b0;
    launches++;
  endtask

  function automatic bit [31:0] random_launch_mask();
    bit [31:0] mask;
    mask = chance(40) ? '1 : $urandom;
    if (mask == '0) begin
      mask = 32'h1 << ($urandom % Lanes);
    end
    return mask;
  endfunction

  // Drive one control instruction and work out what it must do. The model moves to the state
  // after the instruction, and the state before it and after its step are kept for a kill.
  task automatic send_control(int w, opcode_e opcode, int unsigned pc, bit [31:0] lanes,
                              int barrier, int unsigned target, int unsigned lane_target[Lanes],
                              int brx_delay);
    brx_row_t row;

    lanes                       = lanes & model[w].running();
    sched_issue_valid           = 1'b1;
    sched_issue                 = '0;
    sched_issue.warp            = warp_id_t'(w);
    sched_issue.entry           = entry_id_t'(next_entry[w]);
    sched_issue.mask            = lanes;
    sched_issue.inst.pc         = pc;
    sched_issue.inst.opcode     = opcode;
    sched_issue.inst.port       = PortCtrl;
    sched_issue.inst.is_control = 1'b1;
    sched_issue.inst.guard      = PredTrue;
    sched_issue.inst.barrier    = ConvergenceBarrierWidth'(barrier);
    if (opcode == OpBra) begin
      sched_issue.inst.imm       = imm_for(pc, target);
      sched_issue.inst.imm_valid = 1'b1;
    end

    pending[w]        = 1'b1;
    pending_entry[w]  = next_entry[w];
    pending_opcode[w] = opcode;
    executed[w]       = 1'b0;
    bar_ran[w]        = 1'b0;
    arrived[w]        = 1'b0;
    met[w]            = sb_simt_stopped[w] || warp_kill[w] ? MetBefore : MetNone;
    since[w]          = cycle;
    next_entry[w]     = (next_entry[w] + 1) % PendingEntries;
    issued_ops++;

    if (opcode == OpBrx && brx_delay >= 0) begin
      row.due   = cycle + brx_delay;
      row.warp  = w;
      row.entry = pending_entry[w];
      row.mask  = lanes;
      for (int l = 0; l < Lanes; l++) begin
        row.targets[32*l+:32] = lane_target[l];
      end
      brx_queue.push_back(row);
    end

    before_op[w] = model[w].copy();
    model[w].group_pc = pc;
    expected[w] = model[w].step(opcode, lanes, barrier, target, lane_target);
    after_step[w] = model[w].copy();
    if (expected[w].selection) begin
      // the step alone, which a dropped selection keeps with its group running again
      after_step[w] = before_op[w].copy();
      after_step[w].group_pc = pc;
      after_step[w].hold = 1'b1;
      void'(after_step[w].step(opcode, lanes, barrier, target, lane_target));
      after_step[w].hold = 1'b0;
      for (int l = 0; l < Lanes; l++) begin
        if (before_op[w].state[l] == LaneRunning) begin
          after_step[w].state[l] = LaneRunning;
        end
      end
    end
    if (expected[w].fault && expected[w].cause == CauseDeadlock) begin
      model[w] = before_op[w].copy();
    end
  endtask

  // the lane masks of a warp against the model
  function automatic void compare_masks(int w, string what);
    bit [31:0] running;
    bit [31:0] runnable;
    bit [31:0] waiting;
    bit [31:0] exited;
    running  = model[w].lanes_in(LaneRunning);
    runnable = model[w].lanes_in(LaneRunnable);
    waiting  = model[w].lanes_in(LaneWaiting);
    exited   = model[w].lanes_in(LaneExited);
    if (simt_sched_active[w] != running || u_dut.running_q[w] != running ||
        u_dut.runnable_q[w] != runnable || u_dut.waiting_q[w] != waiting ||
        u_dut.exited_q[w] != exited) begin
      mask_reported[w] = 1'b1;
      fail($sformatf(
           "%s: warp %0d active %h running %h runnable %h waiting %h exited %h, expected %h %h %h %h",
           what,
           w,
           simt_sched_active[w],
           u_dut.running_q[w],
           u_dut.runnable_q[w],
           u_dut.waiting_q[w],
           u_dut.exited_q[w],
           running,
           runnable,
           waiting,
           exited
           ));
    end
  endfunction

  function automatic void dump_warp(int w);
    WarpModel m;
    m = before_op[w];
    $display("  warp %0d before its %s: pointer %0d count %0d quantum %0d group pc %h", w,
             pending_opcode[w].name(), m.pointer, m.count, m.quantum, m.group_pc);
    for (int l = 0; l < Lanes; l++) begin
      $display("    lane %0d %s pc %h barrier %0d", l, m.state[l].name(), m.pc[l],
               m.wait_barrier[l]);
    end
  endfunction

  // the events of a completion against the outcome expected of its instruction
  function automatic void check_completion(int w);
    outcome_t e;
    bit redirect;
    bit exit_event;
    string name;
    e = expected[w];
    name = $sformatf("warp %0d %s entry %0d", w, pending_opcode[w].name(), pending_entry[w]);
    redirect = simt_fetch_redirect_valid && int'(simt_fetch_redirect_warp) == w;
    exit_event = simt_warpctl_exit_valid && int'(simt_warpctl_exit_warp) == w;
    if (met[w] inside {MetBefore, MetSelection}) begin
      if (simt_sb_complete_fault || redirect || exit_event || simt_event_switch ||
          simt_event_yield) begin
        fail($sformatf(
             "%s squashed (%s) completed with fault %0d redirect %0d exit %0d switch %0d yield %0d",
             name,
             met[w].name(),
             simt_sb_complete_fault,
             redirect,
             exit_event,
             simt_event_switch,
             simt_event_yield
             ));
      end
      model[w] = met[w] == MetBefore ? before_op[w] : after_step[w];
      return;
    end
    if (met[w] == MetAfter) begin
      return;
    end
    if (simt_sb_complete_fault != e.fault ||
        simt_sb_complete_fault && simt_sb_complete_cause != e.cause) begin
      fail($sformatf(
           "%s completed with fault %0d cause %s, expected %0d %s",
           name,
           simt_sb_complete_fault,
           simt_sb_complete_cause.name(),
           e.fault,
           e.cause.name()
           ));
    end
    if (redirect != e.redirect || redirect && simt_fetch_redirect_pc != e.redirect_pc) begin
      dump_warp(w);
      fail($sformatf(
           "%s redirect %0d to %h, expected %0d to %h",
           name,
           redirect,
           simt_fetch_redirect_pc,
           e.redirect,
           e.redirect_pc
           ));
    end
    if (exit_event != e.ended) begin
      fail($sformatf("%s exit event %0d, expected %0d", name, exit_event, e.ended));
    end
    if (simt_event_switch != e.switched || simt_event_yield != e.yielded) begin
      fail($sformatf(
           "%s switch %0d yield %0d, expected %0d %0d",
           name,
           simt_event_switch,
           simt_event_yield,
           e.switched,
           e.yielded
           ));
    end
  endfunction

  task automatic end_warp(int w, bit faulted);
    state[w]       = WarpDead;
    since[w]       = cycle;
    relaunch_at[w] = cycle + rand_range(2, 30);
    if (faulted) begin
      stop_next[w] = 1'b1;
    end
    if (kill_at[w] < 0 && !warp_kill[w]) begin
      kill_at[w] = cycle + rand_range(1, 12);
    end
  endtask

  // outputs of the cycle, sampled after its inputs
  task automatic check_outputs();
    int w;

    if (u_dut.execute_valid) begin
      w = int'(u_dut.execute_warp);
      if (w < Warps && pending[w] && u_dut.execute_step == StepBar) begin
        bar_ran[w] = 1'b1;
      end
      if (w < Warps && pending[w] &&
          !(pending_opcode[w] == OpBar && u_dut.execute_step == StepBar && !expected[w].fault)) begin
        executed[w] = 1'b1;
        executed_at[w] = cycle;
      end
    end

    if (simt_sb_complete_valid) begin
      w = int'(simt_sb_complete_warp);
      completed_ops++;
      if (w >= Warps || !pending[w]) begin
        fail($sformatf(
             "warp %0d completed entry %0d with nothing pending", w, simt_sb_complete_entry));
      end else begin
        if (int'(simt_sb_complete_entry) != pending_entry[w]) begin
          fail($sformatf(
               "warp %0d completed entry %0d, expected %0d",
               w,
               simt_sb_complete_entry,
               pending_entry[w]
               ));
        end
        check_completion(w);
        pending[w] = 1'b0;
        checked_from[w] = cycle + 1;
        if (met[w] == MetNone) begin
          cause_count[int'(simt_sb_complete_cause)] += simt_sb_complete_fault;
          switches_seen += simt_event_switch;
          yields_seen += simt_event_yield;
          if (expected[w].yielded && pending_opcode[w] inside {OpBra, OpBrx}) begin
            quantum_switches++;
          end
          if (expected[w].fault) begin
            end_warp(w, 1'b1);
          end else if (expected[w].ended) begin
            endings++;
            end_warp(w, 1'b0);
          end
        end
      end
    end

    if (simt_fetch_redirect_valid) begin
      w = int'(simt_fetch_redirect_warp);
      if (!(simt_sb_complete_valid && int'(simt_sb_complete_warp) == w)) begin
        if (w < Warps && state[w] == WarpLaunching) begin
          if (simt_fetch_redirect_pc != model[w].group_pc) begin
            fail(
                $sformatf(
                "warp %0d launched at %h, expected %h", w, simt_fetch_redirect_pc, model[w].group_pc
                ));
          end
          state[w] = WarpRunning;
          checked_from[w] = cycle + 1;
        end else begin
          fail($sformatf("warp %0d redirected to %h without a completion", w, simt_fetch_redirect_pc
               ));
        end
      end
    end

    if (simt_warpctl_exit_valid && !(simt_sb_complete_valid &&
                                     simt_sb_complete_warp == simt_warpctl_exit_warp)) begin
      fail($sformatf("warp %0d exit event without a completion", simt_warpctl_exit_warp));
    end
    if ((simt_event_switch || simt_event_yield) && !simt_sb_complete_valid) begin
      fail("switch event without a completion");
    end

    if (simt_warpctl_bar_arrive_valid) begin
      w = int'(simt_warpctl_bar_arrive_warp);
      // A BAR that executed before a kill or stop still arrives, because the output stage is
      // not withdrawn. The directed scripts expect every BAR that waits to be released.
      if (w >= Warps || !pending[w] || pending_opcode[w] != OpBar || !expected[w].bar_wait ||
          arrived[w] || met[w] == MetBefore && !bar_ran[w]) begin
        fail($sformatf("warp %0d arrived at a barrier it did not reach", w));
      end else begin
        arrived[w]       = 1'b1;
        bar_due[w]       = cycle + rand_range(1, 30);
        bar_times_out[w] = !directed && chance(10);
        bar_both[w]      = chance(10);
      end
    end

    for (int v = 0; v < Warps; v++) begin
      if (check_masks && state[v] != WarpLaunching && state[v] != WarpFree && !pending[v] &&
          checked_from[v] >= 0 && cycle >= checked_from[v]) begin
        if (!mask_reported[v]) begin
          compare_masks(v, "state");
        end
        if (simt_sched_wait[v] || simt_sched_wait_long[v]) begin
          fail($sformatf("warp %0d waits with nothing pending", v));
        end
      end
      if (pending[v] && cycle > since[v] && !simt_sched_wait[v]) begin
        fail($sformatf("warp %0d %s pending without a wait", v, pending_opcode[v].name()));
      end
      if (pending[v] && met[v] == MetNone && pending_opcode[v] == OpBar && arrived[v] &&
          bar_due[v] >= 0 && !simt_sched_wait_long[v]) begin
        fail($sformatf("warp %0d long wait %0d at its BAR", v, simt_sched_wait_long[v]));
      end
      for (int p = 0; p < PredRegs; p++) begin
        if (simt_sched_pred[v][p] != pred_model[v][p]) begin
          fail($sformatf(
               "warp %0d P%0d is %h, expected %h", v, p, simt_sched_pred[v][p], pred_model[v][p]));
        end
      end
      if (pending[v] && cycle - since[v] > OpTimeout) begin
        fail($sformatf("warp %0d %s did not complete", v, pending_opcode[v].name()));
        pending[v] = 1'b0;
      end
      if (state[v] == WarpLaunching && cycle - since[v] > LaunchTimeout) begin
        fail($sformatf("warp %0d launch not redirected", v));
        state[v] = WarpDead;
      end
    end

    // predicate writes and launches of this cycle show in the next
    for (int c = 0; c < 2; c++) begin
      if (wb_simt_pred_valid[c] && int'(wb_simt_pred_index[c]) < PredRegs) begin
        w = int'(wb_simt_pred_warp[c]);
        pred_model[w][wb_simt_pred_index[c]] = pred_model[w][wb_simt_pred_index[c]] &
            ~wb_simt_pred_mask[c] | wb_simt_pred_value[c] & wb_simt_pred_mask[c];
      end
    end
    if (launch_valid && int'(launch.warp) >= GlobalBase) begin
      for (int p = 0; p < PredRegs; p++) begin
        pred_model[int'(launch.warp)-GlobalBase][p] = '0;
      end
    end
  endtask

  task automatic serve_brx();
    int index;
    index = -1;
    for (int i = 0; i < brx_queue.size(); i++) begin
      if (brx_queue[i].due <= cycle) begin
        index = i;
        break;
      end
    end
    if (index >= 0) begin
      collect_simt_brx_valid  = 1'b1;
      collect_simt_brx_warp   = warp_id_t'(brx_queue[index].warp);
      collect_simt_brx_entry  = entry_id_t'(brx_queue[index].entry);
      collect_simt_brx_mask   = brx_queue[index].mask;
      collect_simt_brx_target = brx_queue[index].targets;
      if (!pending[brx_queue[index].warp] || pending_entry[brx_queue[index].warp] !=
          brx_queue[index].entry || pending_opcode[brx_queue[index].warp] != OpBrx) begin
        stale_rows++;
      end
      brx_queue.delete(index);
    end
  endtask

  task automatic serve_barriers();
    for (int w = 0; w < Warps; w++) begin
      if (bar_due[w] >= 0 && bar_due[w] <= cycle) begin
        bar_due[w] = -1;
        if (pending[w] && arrived[w] && met[w] == MetNone && !warp_kill[w]) begin
          if (bar_times_out[w] && !bar_both[w]) begin
            warpctl_simt_bar_timeout[w] = 1'b1;
            expected[w].fault = 1'b1;
            expected[w].cause = CauseBarrierTimeout;
          end else begin
            warpctl_simt_bar_release[w] = 1'b1;
            warpctl_simt_bar_timeout[w] = bar_both[w];
            model[w].group_pc += 8;
            expected[w].redirect = 1'b1;
            expected[w].redirect_pc = model[w].group_pc;
          end
          expected[w].bar_wait = 1'b0;
          since[w] = cycle;
        end
      end
    end
  endtask

  // predicate writes from both channels, never the same register twice
  task automatic drive_predicates();
    for (int c = 0; c < 2; c++) begin
      if (chance(30)) begin
        int w;
        int p;
        bit [31:0] mask;
        bit [31:0] value;
        w = $urandom % Warps;
        p = $urandom % NumPredicates;
        if (c == 1 && wb_simt_pred_valid[0] && int'(wb_simt_pred_warp[0]) == w &&
            int'(wb_simt_pred_index[0]) == p) begin
          continue;
        end
        mask = $urandom;
        value = $urandom;
        wb_simt_pred_valid[c] = 1'b1;
        wb_simt_pred_warp[c] = warp_id_t'(w);
        wb_simt_pred_index[c] = PredWidth'(p);
        wb_simt_pred_mask[c] = mask;
        wb_simt_pred_value[c] = value;

      end
    end
  endtask

  // A kill or a stop of a warp, classed by where it meets the pending operation. A stop stands
  // for a fault elsewhere and is followed by the kill of the trap record.
  task automatic stop_warp(int w, bit kill);
    if (pending[w]) begin
      met[w] = !executed[w] ? MetBefore : expected[w].selection ? MetSelection : MetAfter;
      if (kill) begin
        kills_met[met[w]]++;
      end else begin
        stops_met[met[w]]++;
      end
    end
    if (kill) begin
      warp_kill[w] = 1'b1;
      killed[w] = 1'b1;
      stop_next[w] = 1'b1;
    end else begin
      sb_simt_stopped[w] = 1'b1;
      kill_at[w] = cycle + rand_range(2, 20);
    end
    state[w] = WarpDead;
    since[w] = cycle;
    relaunch_at[w] = cycle + rand_range(2, 30);
  endtask

  // kills held until the warp drains, then released before the next launch
  task automatic drive_kills();
    for (int w = 0; w < Warps; w++) begin
      if (clear_stop[w]) begin
        sb_simt_stopped[w] = 1'b0;
        clear_stop[w] = 1'b0;
      end
      if (stop_next[w]) begin
        sb_simt_stopped[w] = 1'b1;
        stop_next[w] = 1'b0;
      end
      if (kill_at[w] >= 0 && kill_at[w] <= cycle) begin
        kill_at[w] = -1;
        if (state[w] == WarpDead) begin
          warp_kill[w] = 1'b1;
          killed[w] = 1'b1;
          stop_next[w] = 1'b1;
        end
      end
      if (warp_kill[w] && state[w] == WarpDead && !pending[w] && simt_part_idle[w] &&
          unkill_at[w] < 0) begin
        unkill_at[w] = cycle + rand_range(0, 3);
      end
      if (unkill_at[w] >= 0 && unkill_at[w] <= cycle) begin
        warp_kill[w] = 1'b0;
        unkill_at[w] = -1;
      end
    end
  endtask

  function automatic bit may_launch(int w);
    return (state[w] == WarpFree || state[w] == WarpDead && killed[w] && !warp_kill[w] &&
            kill_at[w] < 0 && unkill_at[w] < 0 && !stop_next[w]) && !pending[w] &&
        simt_part_idle[w];
  endfunction

  // one random control instruction for a warp, from what its model holds
  task automatic issue_random(int w);
    WarpModel           m;
    opcode_e            opcode;
    int unsigned        pc;
    int unsigned        target;
    bit          [31:0] active;
    bit          [31:0] lanes;
    int                 barrier;
    int unsigned        lane_target  [Lanes];
    int unsigned        choices      [    8];
    int                 choice_count;
    int                 pick;

    m      = model[w];
    active = m.running();

    // a misaligned group traps when its first instruction is fetched
    if (m.group_pc[2:0] != 3'b000) begin
      stop_warp(w, 1'b0);
      return;
    end
    pc = m.group_pc + 8 * rand_range(0, 3);
    if (pc >= window_base(w) + WindowBytes - 64) begin
      pc = window_base(w) + 8 * rand_range(0, 16);
    end
    lanes   = chance(60) ? active : chance(80) ? random_subset(active) : '0;
    barrier = chance(90) ? rand_range(0, 3) : rand_range(0, Barriers - 1);
    target  = random_pc(w);
    if (chance(40)) begin
      target = pc - 8 * rand_range(0, 12);
      if (target < window_base(w)) begin
        target = pc;
      end
    end
    for (int l = 0; l < Lanes; l++) begin
      lane_target[l] = 0;
    end

    pick = $urandom % 100;
    if (pick < 4) begin
      opcode = OpNop;
    end else if (pick < 18) begin
      opcode = OpBssy;
    end else if (pick < 34) begin
      opcode = OpBsync;
      for (int i = 0; i < 4; i++) begin
        if (m.bssy[barrier] == '0) begin
          barrier = rand_range(0, 3);
        end
      end
    end else if (pick < 56) begin
      opcode = OpBra;
    end else if (pick < 68) begin
      opcode = OpBrx;
      choice_count = chance(30) ? 1 : rand_range(2, 8);
      for (int i = 0; i < 8; i++) begin
        choices[i] = chance(40) ? pc - 8 * rand_range(0, 8) : random_pc(w);
        if (chance(5)) begin
          choices[i] = choices[i] + rand_range(1, 7);
        end
      end
      for (int l = 0; l < Lanes; l++) begin
        lane_target[l] = choices[$urandom%choice_count];
      end
    end else if (pick < 76) begin
      opcode = OpExit;
      lanes  = chance(15) ? lanes : random_subset(random_subset(lanes));
    end else if (pick < 88) begin
      opcode = OpYield;
      lanes  = chance(85) ? active : '0;
    end else if (pick < 94) begin
      // BAR traps unless the group holds every live lane
      opcode = active == m.live() || chance(10) ? OpBar : OpNop;
      lanes  = chance(90) ? active : lanes;
    end else begin
      opcode = OpBra;
      target = pc;
    end
    send_control(w, opcode, pc, lanes, barrier, target, lane_target, rand_range(2, 10));
    if (opcode == OpBrx && choice_count > 1 && lanes != '0) begin
      brx_multi++;
    end
  endtask

  task automatic drive_random();
    int candidates[$];
    int w;

    // launches, with the quantum of the launch cycle
    for (int v = 0; v < Warps; v++) begin
      if (!launch_valid && may_launch(v) && relaunch_at[v] <= cycle && chance(30)) begin
        do_launch(v, random_launch_mask(), random_pc(v));
      end
    end
    if (!launch_valid && chance(3)) begin
      launch_valid = 1'b1;
      launch       = '0;
      launch.warp  = global_warp_t'($urandom % GlobalBase);
      launch.mask  = '1;
    end

    // stops and kills, some aimed at a selection in flight
    if (chance(1)) begin
      w = $urandom % Warps;
      if (state[w] == WarpRunning) begin
        stop_warp(w, chance(50));
      end
    end
    for (int v = 0; v < Warps; v++) begin
      if (state[v] == WarpRunning && pending[v] && executed[v] && expected[v].selection && chance(
              2
          )) begin
        stop_warp(v, chance(50));
      end
    end

    // one instruction a cycle, control or not
    if (chance(70)) begin
      for (int v = 0; v < Warps; v++) begin
        if (state[v] == WarpRunning && !pending[v] && !simt_sched_wait[v] &&
            !(launch_valid && int'(launch.warp) == GlobalBase + v)) begin
          candidates.push_back(v);
        end
      end
      if (candidates.size() > 0) begin
        issue_random(candidates[$urandom%candidates.size()]);
      end
    end
    if (!sched_issue_valid && chance(20)) begin
      w = $urandom % Warps;
      if (!pending[w] && !(launch_valid && int'(launch.warp) == GlobalBase + w)) begin
        sched_issue_valid       = 1'b1;
        sched_issue             = '0;
        sched_issue.warp        = warp_id_t'(w);
        sched_issue.inst.opcode = OpIadd;
        sched_issue.inst.port   = PortAlu;
        sched_issue.mask        = simt_sched_active[w];
      end
    end
  endtask

  // one cycle: inputs after the rising edge, outputs checked at the falling edge
  task automatic tick();
    @(posedge clk);
    #1;
    cycle++;
    drive_idle();
    drive_kills();
    if (traffic && chance(20)) begin
      launch_yield_quantum = chance(50) ? YieldQuantumWidth'(rand_range(0, 4)) :
          YieldQuantumWidth'($urandom);
    end
    for (int w = 0; w < Warps; w++) begin
      if (strike_at[w] == cycle) begin
        strike_at[w] = -1;
        strike_stage[w] = pending[w] && executed[w] ? cycle - executed_at[w] : 0;
        stop_warp(w, strike_kill[w]);
      end
    end
    if (want_launch) begin
      do_launch(want_launch_warp, want_launch_mask, want_launch_pc);
      want_launch = 1'b0;
    end
    serve_brx();
    serve_barriers();
    drive_predicates();
    if (traffic) begin
      drive_random();
    end
    if (want_issue) begin
      send_control(int'(want.warp), want.inst.opcode, want.inst.pc, want.mask,
                   int'(want.inst.barrier), want_target, want_targets, want_brx_delay);
      want_issue = 1'b0;
    end
    @(negedge clk);
    check_outputs();
  endtask

  task automatic apply_reset(bit with_traffic);
    rst_n = 1'b0;
    drive_idle();
    warp_kill = '0;
    sb_simt_stopped = '0;
    traffic = 1'b0;
    repeat (ResetCycles) begin
      @(negedge clk);
      cycle++;
      if (simt_sb_complete_valid || simt_fetch_redirect_valid || simt_sched_wait != '0 ||
          simt_warpctl_exit_valid || simt_warpctl_bar_arrive_valid) begin
        fail("outputs active in reset");
      end
    end
    reset_testbench();
    rst_n   = 1'b1;
    traffic = with_traffic;
  endtask

  task automatic run_random(int cycles);
    int stop;
    stop = cycle + cycles;
    traffic = 1'b1;
    while (cycle < stop) begin
      tick();
    end
    traffic = 1'b0;
  endtask

  // stop issuing and let every operation finish
  task automatic drain();
    int stop;
    bit busy;
    traffic = 1'b0;
    stop = cycle + DrainTimeout;
    do begin
      tick();
      busy = brx_queue.size() != 0;
      for (int w = 0; w < Warps; w++) begin
        busy |= pending[w] || !simt_part_idle[w];
      end
    end while (busy && cycle < stop);
    if (busy) begin
      fail("the unit did not drain");
    end
  endtask

  // Directed cases are scripts of commands that one loop runs, a cycle at a time, so that the
  // cycle task is expanded in a few places only.
  typedef enum {
    CmdLaunch,
    CmdOp,
    CmdIssue,
    CmdWaitReady,
    CmdWaitExecuted,
    CmdWaitDone,
    CmdWait,
    CmdStrike,
    CmdCheckStrike,
    CmdExpect,
    CmdCompare,
    CmdBarrier,
    CmdQuantum,
    CmdSaveRow,
    CmdPushRow,
    CmdNoKill,
    CmdDead
  } command_e;

  typedef struct {
    command_e    kind;
    int          warp;
    opcode_e     opcode;
    bit [31:0]   lanes;
    int          barrier;
    int unsigned target;
    int          brx_delay;
    int          skip;
    int unsigned first;
    int          count;
    int unsigned stride;
    bit [31:0]   runnable;
    bit [31:0]   waiting;
    int          value;
    string       what;
  } command_t;

  command_t script       [$];
  int       script_phase;
  int       script_since;
  brx_row_t saved_row;

  function automatic command_t command(command_e kind, int w);
    command_t c;
    c = '{
        kind: kind,
        warp: w,
        opcode: OpNop,
        lanes: '0,
        barrier: 0,
        target: 0,
        brx_delay: 2,
        skip: 0,
        first: 0,
        count: 1,
        stride: 0,
        runnable: '0,
        waiting: '0,
        value: 0,
        what: ""
    };
    return c;
  endfunction

  function automatic void run_op(int w, opcode_e opcode, bit [31:0] lanes, int barrier = 0,
                                 int unsigned target = 0, int brx_delay = 2, int skip = 0,
                                 bit wait_done = 1'b1);
    command_t c;
    c = command(wait_done ? CmdOp : CmdIssue, w);
    c.opcode = opcode;
    c.lanes = lanes;
    c.barrier = barrier;
    c.target = target;
    c.brx_delay = brx_delay;
    c.skip = skip;
    script.push_back(c);
  endfunction

  function automatic void run_brx(int w, bit [31:0] lanes, int unsigned first, int count,
                                  int unsigned stride, int brx_delay = 2, bit wait_done = 1'b1);
    command_t c;
    c = command(wait_done ? CmdOp : CmdIssue, w);
    c.opcode = OpBrx;
    c.lanes = lanes;
    c.first = first;
    c.count = count;
    c.stride = stride;
    c.brx_delay = brx_delay;
    script.push_back(c);
  endfunction

  function automatic void run_launch(int w, bit [31:0] mask, int unsigned pc, int quantum);
    command_t c;
    c = command(CmdLaunch, w);
    c.lanes = mask;
    c.target = pc;
    c.value = quantum;
    script.push_back(c);
  endfunction

  function automatic void run_expect(int w, bit [31:0] running, bit [31:0] runnable,
                                     bit [31:0] waiting, string what);
    command_t c;
    c = command(CmdExpect, w);
    c.lanes = running;
    c.runnable = runnable;
    c.waiting = waiting;
    c.what = what;
    script.push_back(c);
  endfunction

  function automatic void run_simple(command_e kind, int w, int value = 0, string what = "");
    command_t c;
    c = command(kind, w);
    c.value = value;
    c.what = what;
    script.push_back(c);
  endfunction

  function automatic bit ready(int w);
    return state[w] == WarpRunning && !pending[w] && !simt_sched_wait[w] &&
        !(launch_valid && int'(launch.warp) == GlobalBase + w);
  endfunction

  // Advance the command at the head of the script by one cycle's worth, and tell whether it is
  // done. Commands that need no cycle are done at once.
  function automatic bit advance(ref command_t c);
    int w;
    w = c.warp;
    unique case (c.kind)
      CmdLaunch: begin
        if (script_phase == 0) begin
          if (may_launch(w) && !launch_valid) begin
            launch_yield_quantum = YieldQuantumWidth'(c.value);
            want_launch = 1'b1;
            want_launch_warp = w;
            want_launch_mask = c.lanes;
            want_launch_pc = c.target;
            script_phase = 1;
          end
          return 1'b0;
        end
        return ready(w);
      end

      CmdOp, CmdIssue: begin
        if (script_phase == 0) begin
          if (ready(w)) begin
            want_issue        = 1'b1;
            want              = '0;
            want.warp         = warp_id_t'(w);
            want.inst.opcode  = c.opcode;
            want.inst.pc      = model[w].group_pc + 8 * c.skip;
            want.inst.barrier = ConvergenceBarrierWidth'(c.barrier);
            want.mask         = c.lanes;
            want_target       = c.target;
            want_brx_delay    = c.brx_delay;
            for (int l = 0; l < Lanes; l++) begin
              want_targets[l] = c.first + c.stride * (l % c.count);
            end
            if (c.opcode == OpBrx && c.count == 5) begin
              want_targets[3] = c.first + 4;
            end
            script_phase = 1;
          end
          return 1'b0;
        end
        if (c.kind == CmdIssue) begin
          return 1'b1;
        end
        if (script_phase == 1 && !pending[w]) begin
          script_phase = 2;
          return 1'b0;
        end
        return script_phase == 2;
      end

      CmdWaitReady: return ready(w);
      CmdWaitExecuted: return executed[w] || !pending[w];
      CmdWaitDone: return !pending[w];

      CmdWait: begin
        script_phase++;
        return script_phase > c.value;
      end

      CmdStrike: begin
        strike_at[w]   = cycle + c.value;
        strike_kill[w] = c.what == "kill";
        return 1'b1;
      end

      CmdCheckStrike: begin
        if (strike_stage[w] != c.value || met[w] != MetSelection) begin
          fail($sformatf("%s: struck at stage %0d (%s)", c.what, strike_stage[w], met[w].name()));
        end
        return 1'b1;
      end

      CmdExpect: begin
        if (model[w].running() != c.lanes || model[w].lanes_in(
                LaneRunnable
            ) != c.runnable || model[w].lanes_in(
                LaneWaiting
            ) != c.waiting) begin
          $fatal(1, "%s: the directed case reaches %h %h %h", c.what, model[w].running(),
                 model[w].lanes_in(LaneRunnable), model[w].lanes_in(LaneWaiting));
        end
        compare_masks(w, c.what);
        return 1'b1;
      end

      CmdCompare: begin
        compare_masks(w, c.what);
        return 1'b1;
      end

      CmdBarrier: begin
        if ((u_dut.barrier_q[w][c.barrier] != '0) != (c.value != 0)) begin
          fail(
              $sformatf(
              "warp %0d barrier B%0d is %h: %s", w, c.barrier, u_dut.barrier_q[w][c.barrier], c.what
              ));
        end
        return 1'b1;
      end

      CmdQuantum: begin
        launch_yield_quantum = YieldQuantumWidth'(c.value);
        return 1'b1;
      end

      CmdSaveRow: begin
        saved_row.warp  = w;
        saved_row.entry = pending_entry[w];
        saved_row.mask  = '1;
        for (int l = 0; l < Lanes; l++) begin
          saved_row.targets[32*l+:32] = window_base(w) + 32'hf00 + 8 * l;
        end
        return 1'b1;
      end

      CmdPushRow: begin
        saved_row.due = cycle + 1;
        brx_queue.push_back(saved_row);
        return 1'b1;
      end

      CmdNoKill: begin
        kill_at[w] = -1;
        killed[w]  = 1'b1;
        return 1'b1;
      end

      CmdDead: begin
        if (state[w] != WarpDead) begin
          fail($sformatf("warp %0d is still live: %s", w, c.what));
        end
        return 1'b1;
      end

      default: return 1'b1;
    endcase
  endfunction

  task automatic run_script();
    command_t c;
    while (script.size() != 0) begin
      c = script[0];
      if (advance(c)) begin
        void'(script.pop_front());
        script_phase = 0;
        script_since = cycle;
        continue;
      end
      tick();
      if (cycle - script_since > OpTimeout) begin
        fail($sformatf("command %s of warp %0d did not finish", c.kind.name(), c.warp));
        void'(script.pop_front());
        script_phase = 0;
        script_since = cycle;
      end
    end
  endtask

  function automatic void check_barrier(int w, int barrier, bit set, string what);
    command_t c;
    c = command(CmdBarrier, w);
    c.barrier = barrier;
    c.value = int'(set);
    c.what = what;
    script.push_back(c);
  endfunction

  // BSSY and BSYNC: a wait, the release of the waiting lanes, and a release at once
  function automatic void case_barriers(int w);
    int unsigned base;
    base = window_base(w);
    run_launch(w, '1, base, 4);
    run_op(w, OpBssy, '1, 0);
    run_op(w, OpBra, 32'h0000_ffff, 0, base + 32'h200);
    run_expect(w, 32'h0000_ffff, 32'hffff_0000, '0, "partial BRA");
    run_op(w, OpBsync, '1, 0);
    run_expect(w, 32'hffff_0000, '0, 32'h0000_ffff, "BSYNC wait");
    run_op(w, OpBsync, '1, 0, 0, 2, 1);
    run_expect(w, '1, '0, '0, "BSYNC release");
    check_barrier(w, 0, 1'b0, "released barrier");
    run_op(w, OpBssy, 32'h00ff_00ff, 1);
    run_op(w, OpBsync, '1, 1);
    run_expect(w, '1, '0, '0, "BSYNC of every lane");

    // lanes of B0 that wait at B1 do not count at B0, so the warp deadlocks
    run_op(w, OpBssy, '1, 0);
    run_op(w, OpBssy, '1, 1);
    run_op(w, OpBra, 32'h0000_00ff, 0, base + 32'h400);
    run_op(w, OpBsync, '1, 1);
    run_expect(w, 32'hffff_ff00, '0, 32'h0000_00ff, "wait at B1");
    run_op(w, OpBsync, '1, 0);
    run_expect(w, 32'hffff_ff00, '0, 32'h0000_00ff, "deadlock at B0");
    run_simple(CmdDead, w, 0, "deadlock");
  endfunction

  // BSYNC on a barrier that no BSSY set passes
  function automatic void case_unset_barrier(int w);
    run_launch(w, '1, window_base(w), 4);
    run_op(w, OpBsync, '1, 9);
    run_expect(w, '1, '0, '0, "BSYNC on an unset barrier");
  endfunction

  function automatic void case_branches(int w);
    int unsigned base;
    base = window_base(w);
    run_launch(w, '1, base, 200);
    run_op(w, OpBra, '1, 0, base + 32'h100);
    run_expect(w, '1, '0, '0, "uniform BRA");
    run_op(w, OpBra, '0, 0, base + 32'h300);
    run_expect(w, '1, '0, '0, "BRA taken by no lane");
    run_op(w, OpBra, 32'h5555_5555, 0, base + 32'h40);
    run_expect(w, 32'h5555_5555, 32'haaaa_aaaa, '0, "partial BRA");

    // one target, then two, and lanes outside the lane mask holding the first
    run_brx(w, 32'h5555_5555, base + 32'h500, 1, 0, 3);
    run_expect(w, 32'h5555_5555, 32'haaaa_aaaa, '0, "BRX of one target");
    run_brx(w, 32'h1111_1111, base + 32'h600, 2, 8, 1);
    run_expect(w, 32'h1111_1111, 32'heeee_eeee, '0, "BRX of two targets");
    run_brx(w, '0, base + 32'h680, 3, 8, 4);
    run_expect(w, 32'h1111_1111, 32'heeee_eeee, '0, "BRX with an empty lane mask");
  endfunction

  // four and five targets, one of them misaligned by four bytes
  function automatic void case_brx_wide(int w);
    int unsigned base;
    base = window_base(w);
    run_launch(w, '1, base, 200);
    run_brx(w, '1, base + 32'h700, 5, 8, 6);
    run_brx(w, 32'h0000_0101, base + 32'h800, 4, 16, 2);
  endfunction

  // an EXIT that leaves the live lanes of B0 all waiting releases B0 and no other barrier
  function automatic void case_exit_release(int w);
    int unsigned base;
    base = window_base(w);
    run_launch(w, 32'hff0f_0f0f, base, 4);
    run_op(w, OpBssy, 32'h0300_000f, 0);
    run_op(w, OpBssy, 32'h0c00_0f00, 1);
    run_op(w, OpBssy, 32'h300f_0000, 2);
    run_op(w, OpBra, 32'h0000_000f, 0, base + 32'h100);
    run_op(w, OpBsync, '1, 0);
    run_op(w, OpBra, 32'h0000_0f00, 0, base + 32'h200);
    run_op(w, OpBsync, '1, 1);
    run_op(w, OpBra, 32'h000f_0000, 0, base + 32'h300);
    run_op(w, OpBsync, '1, 2);
    run_expect(w, 32'hff00_0000, '0, 32'h000f_0f0f, "three barriers waiting");
    run_op(w, OpExit, 32'h0300_0000);
    run_expect(w, 32'hfc00_0000, 32'h0000_000f, 32'h000f_0f00, "EXIT releasing B0");
    check_barrier(w, 0, 1'b0, "B0 after its release");
    check_barrier(w, 1, 1'b1, "B1 not released");
    check_barrier(w, 2, 1'b1, "B2 not released");
    run_op(w, OpExit, 32'h0300_0000, 0, 0, 2, 1);
    run_expect(w, 32'hfc00_0000, 32'h0000_000f, 32'h000f_0f00, "EXIT of no barrier's last lane");
    run_op(w, OpExit, 32'hfc00_0000);
    run_expect(w, 32'h0000_000f, 32'h000f_0f00, '0, "EXIT releasing B1 and B2");
  endfunction

  function automatic void case_yield(int w);
    int unsigned base;
    base = window_base(w);
    run_launch(w, '1, base, 4);
    run_op(w, OpYield, '0);
    run_expect(w, '1, '0, '0, "YIELD with an empty lane mask");
    run_op(w, OpYield, '1);
    run_expect(w, '1, '0, '0, "YIELD of the only group");
    run_op(w, OpBra, 32'h0000_0003, 0, base + 32'h100);
    run_op(w, OpYield, 32'h0000_0001);
    run_expect(w, 32'hffff_fffc, 32'h0000_0003, '0, "YIELD to the other lanes");
    run_op(w, OpYield, 32'hffff_fffc);
    run_expect(w, 32'h0000_0003, 32'hffff_fffc, '0, "YIELD back");
  endfunction

  // quantum 1 switches at the first taken backward branch, 255 at the 255th
  function automatic void case_quantum(int w);
    int unsigned base;
    base = window_base(w);
    run_launch(w, '1, base + 32'h100, 1);
    run_op(w, OpBra, 32'h0000_ff00, 0, base + 32'h80);
    run_expect(w, 32'hffff_00ff, 32'h0000_ff00, '0, "quantum 1 on a partial branch");
    run_simple(CmdQuantum, w, 7);
    run_op(w, OpBra, 32'hffff_00ff, 0, base + 32'h90, 2, 2);
    run_expect(w, 32'h0000_ff00, 32'hffff_00ff, '0, "quantum 1 on a uniform branch");

    base = window_base(w + 1);
    run_launch(w + 1, '1, base + 32'h100, 255);
    run_simple(CmdQuantum, w, 3);
    run_op(w + 1, OpBra, 32'h0000_0001, 0, base + 32'h200);
    for (int i = 1; i < 255; i++) begin
      run_op(w + 1, OpBra, 32'h0000_0001, 0, base + 32'h200);
    end
    run_expect(w + 1, 32'h0000_0001, 32'hffff_fffe, '0, "254 backward branches");
    run_op(w + 1, OpBra, 32'h0000_0001, 0, base + 32'h200);
    run_expect(w + 1, 32'hffff_fffe, 32'h0000_0001, '0, "255 backward branches");

    base = window_base(w + 2);
    run_launch(w + 2, '1, base + 32'h100, 0);
    run_op(w + 2, OpBra, 32'h0000_00f0, 0, base + 32'h100);
    run_expect(w + 2, 32'hffff_ff0f, 32'h0000_00f0, '0, "quantum 0 acting as 1");
  endfunction

  // A kill or a stop of a warp in one stage of a YIELD's selection. The selection is dropped,
  // completes at its commit and leaves the yielding group running.
  function automatic void case_strike(int w, int stage, bit kill);
    int unsigned base;
    string what;
    base = window_base(w);
    what = $sformatf("%s in selection stage %0d", kill ? "kill" : "stop", stage);
    run_launch(w, '1, base, 4);
    run_op(w, OpBra, 32'h0000_ffff, 0, base + 32'h100);
    run_op(w, OpYield, 32'h0000_ffff, 0, 0, 2, 0, 1'b0);
    run_simple(CmdWaitExecuted, w);
    run_simple(CmdStrike, w, stage, kill ? "kill" : "stop");
    run_simple(CmdWaitDone, w);
    run_simple(CmdCheckStrike, w, stage, what);
    run_simple(CmdWait, w, 1);
    run_simple(CmdCompare, w, 0, what);
    run_simple(CmdWait, w, 4);
  endfunction

  // a stop from the issue cycle to the execute stage, which leaves no effect
  function automatic void case_stop_early(int w, int delay, opcode_e opcode);
    int unsigned base;
    base = window_base(w);
    run_launch(w, '1, base, 4);
    run_op(w, OpBra, 32'h0000_ffff, 0, base + 32'h100);
    run_simple(CmdWaitReady, w);
    run_simple(CmdStrike, w, 1 + delay, "stop");
    run_op(w, opcode, 32'h0000_00ff, 0, base + 32'h40, 2, 0, 1'b0);
    run_simple(CmdWaitDone, w);
    run_simple(CmdWait, w, 1);
    run_simple(CmdCompare, w, 0, $sformatf("stop %0d cycles after issue", delay));
  endfunction

  // Two warps issue so that the second is picked while the first's selection is in the Lead
  // stage. Every operation completes once.
  function automatic void case_overlap(int first, int second, int offset);
    run_launch(first, '1, window_base(first), 4);
    run_launch(second, '1, window_base(second), 4);
    run_op(first, OpBra, 32'h0000_00ff, 0, window_base(first) + 32'h100);
    run_simple(CmdWaitReady, second);
    run_op(first, OpYield, 32'h0000_00ff, 0, 0, 2, 0, 1'b0);
    run_simple(CmdWait, first, offset);
    run_op(second, offset % 2 == 0 ? OpNop : OpBra, '1, 0, window_base(second) + 32'h40, 2, 0,
           1'b0);
    run_simple(CmdWait, first, 20);
    run_op(first, OpExit, '1);
    run_op(second, OpExit, '1);
    run_op(first, OpExit, '1);
  endfunction

  // A launch as soon as the slot allows after the exit event of its last warp starts clean.
  function automatic void case_launch_after_end(int w);
    int unsigned base;
    base = window_base(w);
    run_launch(w, '1, base, 4);
    run_op(w, OpBssy, 32'h0000_000f, 3);
    run_op(w, OpBra, 32'h0000_00ff, 0, base + 32'h100);
    run_op(w, OpExit, 32'h0000_00ff);
    run_op(w, OpExit, 32'hffff_ff00, 0, 0, 2, 0, 1'b0);
    run_simple(CmdWaitDone, w);
    run_simple(CmdNoKill, w);
    run_simple(CmdDead, w, 0, "EXIT of every lane");
    run_launch(w, 32'h00ff_ff00, base + 32'h800, 4);
    check_barrier(w, 3, 1'b0, "barrier after a launch");
    run_op(w, OpYield, 32'h00ff_ff00);
    run_expect(w, 32'h00ff_ff00, '0, '0, "YIELD after a launch into an ended slot");
  endfunction

  // A warp that traps with runnable and waiting lanes, then a launch into its slot.
  function automatic void case_launch_after_trap(int w);
    int unsigned base;
    base = window_base(w);
    run_launch(w, '1, base, 4);
    run_op(w, OpBssy, '1, 2);
    run_op(w, OpBra, 32'h0000_00ff, 0, base + 32'h100);
    run_op(w, OpBsync, 32'h0000_00ff, 2);
    run_op(w, OpBra, 32'h000f_0000, 0, base + 32'h200);
    run_op(w, OpBar, 32'h000f_0000);
    run_simple(CmdDead, w, 0, "partial BAR");
    run_launch(w, '1, base + 32'h400, 4);
    run_op(w, OpYield, '1);
    run_expect(w, '1, '0, '0, "YIELD after a launch into a trapped slot");
    run_op(w, OpBsync, '1, 2);
    run_expect(w, '1, '0, '0, "BSYNC on a barrier cleared by the launch");
  endfunction

  // A row of BRX targets that comes after a kill completed its BRX writes nothing, in the old
  // warp or while the next warp in the slot waits for the targets of its own BRX.
  function automatic void case_late_targets(int w);
    int unsigned base;
    base = window_base(w);
    run_launch(w, '1, base, 4);
    run_op(w, OpBra, 32'h0000_ffff, 0, base + 32'h100);
    run_brx(w, 32'h0000_ffff, base + 32'h900, 3, 8, -1, 1'b0);
    run_simple(CmdSaveRow, w);
    run_simple(CmdWait, w, 6);
    run_simple(CmdStrike, w, 1, "kill");
    run_simple(CmdWaitDone, w);
    run_simple(CmdPushRow, w);
    run_simple(CmdWait, w, 4);
    run_simple(CmdCompare, w, 0, "late row after a kill");

    run_launch(w, '1, base + 32'h400, 4);
    run_op(w, OpBra, 32'hffff_0000, 0, base + 32'h500);
    run_brx(w, 32'hffff_0000, base + 32'ha00, 2, 8, 8, 1'b0);
    run_simple(CmdPushRow, w);
    run_simple(CmdWaitDone, w);
    run_op(w, OpYield, '1);
    run_op(w, OpYield, '1);
    run_op(w, OpYield, '1);
  endfunction

  // BAR with the live lanes waits for its release or timeout, and a partial mask traps
  function automatic void case_bar(int w);
    run_launch(w, 32'h7fff_fffe, window_base(w), 4);
    run_op(w, OpBar, 32'h7fff_fffe);
    run_op(w, OpBar, 32'h7fff_fffe);
    run_op(w, OpBar, 32'h7fff_fffc);
    run_simple(CmdDead, w, 0, "partial BAR");
  endfunction

  task automatic run_directed();
    directed = 1'b1;
    apply_reset(1'b0);
    case_barriers(0);
    case_unset_barrier(1);
    case_branches(2);
    case_brx_wide(3);
    case_exit_release(4);
    case_yield(5);
    case_quantum(6);
    for (int stage = 1; stage <= 4; stage++) begin
      case_strike(9 + stage, stage, 1'b1);
      case_strike(13 + stage, stage, 1'b0);
    end
    for (int delay = 0; delay < 4; delay++) begin
      case_stop_early(18, delay, delay % 2 == 0 ? OpYield : OpBra);
    end
    for (int offset = 0; offset < 8; offset++) begin
      case_overlap(20, 21, offset);
    end
    case_launch_after_end(22);
    case_launch_after_trap(23);
    case_late_targets(9);
    case_bar(19);
    run_script();
    drain();
    directed = 1'b0;
  endtask

  task automatic require(string what, int seen, int least);
    if (seen < least) begin
      fail($sformatf("%s seen %0d times, at least %0d needed", what, seen, least));
    end
  endtask

  initial begin
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    cycle = 0;
    errors = 0;
    traffic = 1'b0;
    directed = 1'b0;
    check_masks = 1'b1;
    want_issue = 1'b0;
    want_launch = 1'b0;
    launch_yield_quantum = 8'd2;
    for (int w = 0; w < Warps; w++) begin
      model[w] = new();
    end
    apply_reset(1'b0);

    run_directed();

    // traffic, a reset in the middle of it, and more traffic
    apply_reset(1'b1);
    run_random(PhaseCycles);
    apply_reset(1'b1);
    run_random(PhaseCycles);
    drain();

    $display("simt: %0d issued, %0d completed, %0d launches, %0d endings", issued_ops,
             completed_ops, launches, endings);
    $display("simt: %0d switches, %0d yields, %0d quantum switches, %0d multi-target brx",
             switches_seen, yields_seen, quantum_switches, brx_multi);
    $display("simt: kills before/selection/after %0d %0d %0d, stops %0d %0d %0d, %0d late rows",
             kills_met[MetBefore], kills_met[MetSelection], kills_met[MetAfter],
             stops_met[MetBefore], stops_met[MetSelection], stops_met[MetAfter], stale_rows);
    for (int c = 0; c < 16; c++) begin
      cause_e cause;
      cause = cause_e'(c);
      if (cause_count[c] != 0) begin
        $display("simt: cause %s %0d", cause.name(), cause_count[c]);
      end
    end
    require("switch", switches_seen, 200);
    require("yield", yields_seen, 50);
    require("quantum switch", quantum_switches, 20);
    require("multi-target brx", brx_multi, 50);
    require("kill in a selection", kills_met[MetSelection], 10);
    require("stop in a selection", stops_met[MetSelection], 10);
    require("kill before execute", kills_met[MetBefore], 10);
    require("late row", stale_rows, 1);
    require("deadlock", cause_count[CauseDeadlock], 5);
    require("barrier partial", cause_count[CauseBarrierPartial], 5);
    require("barrier timeout", cause_count[CauseBarrierTimeout], 2);
    require("ending", endings, 20);
    if (errors != 0) begin
      $fatal(1, "simt: %0d errors", errors);
    end
    $display("simt: pass");
    $finish;
  end

endmodule
