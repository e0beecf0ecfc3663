module tb_simt;

  import orw_pkg::*;

  localparam int Warps = WarpsPerPartition;
  localparam bit PartitionId = 1'b1;
  localparam int GlobalBase = WarpsPerPartition;
  localparam int Depth = StackEntries;
  localparam int Block = SpillEntries;
  localparam int BlockBytes = 8 * SpillEntries;
  localparam int PredRegs = NumPredicates - 1;
  localparam int OpTimeout = 4000;
  localparam int LaunchTimeout = 64;
  localparam int DrainTimeout = 4000;
  localparam int PhaseCycles = 60000;
  localparam int ResetCycles = 3;
  localparam int unsigned PcLow = 32'h0001_0000;
  localparam int unsigned PcSpan = 8 * 30000;

  // a stack entry of the reference model
  typedef struct {
    bit          diverge;
    int unsigned pc;
    bit [31:0]   mask;
  } ref_entry_t;

  typedef enum {
    WarpFree,
    WarpLaunching,
    WarpRunning,
    WarpDead
  } warp_state_e;

  // reference model of one warp, written from the ISA rules of the stack
  class WarpModel;
    int unsigned pc;
    bit [31:0] active;
    bit [31:0] exited;
    bit [31:0] launch_mask;
    ref_entry_t stack[$];
    int on_chip;
    int blocks;
    longint unsigned base;
    longint unsigned limit;

    // expected block stores, in order
    int unsigned spill_addr[$];
    ref_entry_t spill_entry[$];

    // outcome of the last instruction
    bit fault;
    cause_e cause;
    bit ended;
    bit redirect;
    int unsigned redirect_pc;

    // statistics
    int merges;
    int spills;
    int fills;
    int discards;
    int max_depth;

    function void start(int unsigned start_pc, bit [31:0] mask, int unsigned stack_base,
                        int unsigned stack_limit);
      pc = start_pc;
      active = mask;
      exited = '0;
      launch_mask = mask;
      stack.delete();
      spill_addr.delete();
      spill_entry.delete();
      on_chip = 0;
      blocks = 0;
      base = longint'(stack_base);
      limit = longint'(stack_limit);
    endfunction

    function void clear_outcome();
      fault = 1'b0;
      cause = CauseNone;
      ended = 1'b0;
      redirect = 1'b0;
      redirect_pc = 0;
    endfunction

    function void trap(cause_e why);
      fault = 1'b1;
      cause = why;
    endfunction

    // a push onto a full on-chip stack spills the bottom block first
    function bit push(ref_entry_t entry);
      if (stack.size() > 0 && stack[stack.size()-1].diverge && entry.diverge &&
          stack[stack.size()-1].pc == entry.pc) begin
        int top;
        top = stack.size() - 1;
        stack[top].mask = stack[top].mask | entry.mask;
        merges++;
        return 1'b1;
      end
      if (on_chip == Depth) begin
        if (base + longint'(BlockBytes) * (longint'(blocks) + 1) > limit) begin
          trap(CauseSpillLimit);
          return 1'b0;
        end
        spill_addr.push_back(32'(base + longint'(BlockBytes) * longint'(blocks)));
        for (int i = 0; i < Block; i++) begin
          spill_entry.push_back(stack[blocks*Block+i]);
        end
        blocks++;
        on_chip -= Block;
        spills++;
      end
      stack.push_back(entry);
      on_chip++;
      if (stack.size() > max_depth) begin
        max_depth = stack.size();
      end
      return 1'b1;
    endfunction

    function ref_entry_t pop_one();
      ref_entry_t entry;
      entry = stack.pop_back();
      on_chip--;
      if (on_chip == 0 && blocks > 0) begin
        blocks--;
        on_chip = Block;
        fills++;
      end
      return entry;
    endfunction

    // pops that discard entries left without a live lane
    function void pop_repeat();
      ref_entry_t entry;
      bit [31:0] lanes;
      forever begin
        if (stack.size() == 0) begin
          ended  = 1'b1;
          active = '0;
          return;
        end
        entry = pop_one();
        lanes = entry.mask & ~exited;
        if (lanes != '0) begin
          active      = lanes;
          pc          = entry.pc;
          redirect    = 1'b1;
          redirect_pc = entry.pc;
          return;
        end
        discards++;
      end
    endfunction

    function void do_nop();
      clear_outcome();
      pc += 8;
    endfunction

    function void do_ssy(int unsigned label);
      ref_entry_t entry;
      clear_outcome();
      entry = '{diverge: 1'b0, pc: label, mask: active};
      if (push(entry)) begin
        pc += 8;
      end
    endfunction

    function void do_bra(bit [31:0] taken, int unsigned target);
      ref_entry_t entry;
      clear_outcome();
      if (taken == '0) begin
        pc += 8;
      end else if (taken == active) begin
        pc = target;
      end else begin
        entry = '{diverge: 1'b1, pc: pc + 8, mask: active & ~taken};
        if (!push(entry)) begin
          return;
        end
        active = taken;
        pc     = target;
      end
      redirect    = 1'b1;
      redirect_pc = pc;
    endfunction

    function void do_brx(bit [31:0] lanes, int unsigned lane_target[32]);
      ref_entry_t         entry;
      int unsigned        target;
      bit          [31:0] same;
      int                 lowest;
      clear_outcome();
      if (lanes == '0) begin
        pc += 8;
        redirect    = 1'b1;
        redirect_pc = pc;
        return;
      end
      if (lanes != active) begin
        entry = '{diverge: 1'b1, pc: pc + 8, mask: active & ~lanes};
        if (!push(entry)) begin
          return;
        end
        active = lanes;
      end
      lowest = 0;
      while (!lanes[lowest]) begin
        lowest++;
      end
      target = lane_target[lowest];
      same   = '0;
      for (int l = 0; l < 32; l++) begin
        same[l] = lanes[l] && lane_target[l] == target;
      end
      if (same != lanes) begin
        entry = '{diverge: 1'b1, pc: pc, mask: lanes & ~same};
        if (!push(entry)) begin
          return;
        end
      end
      active      = same;
      pc          = target;
      redirect    = 1'b1;
      redirect_pc = pc;
    endfunction

    function void do_sync(int unsigned label);
      ref_entry_t entry;
      bit [31:0] lanes;
      clear_outcome();
      if (stack.size() == 0) begin
        trap(CauseStackUnderflow);
        return;
      end
      if (!stack[$].diverge && stack[$].pc != label) begin
        trap(CauseReconvMismatch);
        return;
      end
      entry = pop_one();
      lanes = entry.mask & ~exited;
      if (lanes != '0) begin
        active      = lanes;
        pc          = entry.pc;
        redirect    = 1'b1;
        redirect_pc = pc;
      end else begin
        discards++;
        pop_repeat();
      end
    endfunction

    function void do_exit(bit [31:0] lanes);
      clear_outcome();
      exited |= lanes;
      active &= ~lanes;
      if (active != '0) begin
        pc += 8;
        redirect    = 1'b1;
        redirect_pc = pc;
      end else begin
        pop_repeat();
      end
    endfunction

    function bit bar_ok(bit [31:0] lanes);
      clear_outcome();
      if (lanes != (launch_mask & ~exited)) begin
        trap(CauseBarrierPartial);
        return 1'b0;
      end
      return 1'b1;
    endfunction

    function void bar_release();
      clear_outcome();
      pc += 8;
      redirect    = 1'b1;
      redirect_pc = pc;
    endfunction

    function void bar_timeout();
      clear_outcome();
      trap(CauseBarrierTimeout);
    endfunction
  endclass

  // response of the load-store model
  typedef struct {
    int             due;
    int             warp;
    bit             load;
    int unsigned    addr;
    bit [7:0][31:0] words;
  } lsu_response_t;

  typedef struct {
    int        due;
    int        warp;
    int        entry;
    bit [31:0] mask;
    row_data_t targets;
  } brx_delivery_t;

  // dut ports
  logic                                  clk;
  logic                                  rst_n;
  logic                                  launch_valid;
  launch_t                               launch;
  warp_info_t [Warps-1:0]                warp_info;
  logic       [Warps-1:0]                warp_kill;
  logic       [Warps-1:0]                sb_simt_stopped;
  logic                                  sched_issue_valid;
  issue_t                                sched_issue;
  logic                                  collect_simt_brx_valid;
  warp_id_t                              collect_simt_brx_warp;
  entry_id_t                             collect_simt_brx_entry;
  lane_mask_t                            collect_simt_brx_mask;
  row_data_t                             collect_simt_brx_target;
  logic       [      1:0]                wb_simt_pred_valid;
  warp_id_t   [      1:0]                wb_simt_pred_warp;
  logic       [      1:0][PredWidth-1:0] wb_simt_pred_index;
  lane_mask_t [      1:0]                wb_simt_pred_mask;
  lane_mask_t [      1:0]                wb_simt_pred_value;
  logic                                  simt_arb_req_valid;
  dispatch_t                             simt_arb_req;
  logic                                  arb_simt_grant;
  logic                                  wb_simt_fill_valid;
  result_t                               wb_simt_fill;
  logic       [Warps-1:0]                warpctl_simt_bar_release;
  logic       [Warps-1:0]                warpctl_simt_bar_timeout;
  logic                                  simt_warpctl_bar_arrive_valid;
  warp_id_t                              simt_warpctl_bar_arrive_warp;
  logic                                  simt_warpctl_exit_valid;
  warp_id_t                              simt_warpctl_exit_warp;
  logic                                  simt_fetch_redirect_valid;
  warp_id_t                              simt_fetch_redirect_warp;
  pc_t                                   simt_fetch_redirect_pc;
  lane_mask_t [Warps-1:0]                simt_sched_active;
  lane_mask_t [Warps-1:0][ PredRegs-1:0] simt_sched_pred;
  logic       [Warps-1:0]                simt_sched_wait;
  logic       [Warps-1:0]                simt_sched_wait_long;
  logic                                  simt_sb_complete_valid;
  warp_id_t                              simt_sb_complete_warp;
  entry_id_t                             simt_sb_complete_entry;
  logic                                  simt_sb_complete_fault;
  cause_e                                simt_sb_complete_cause;
  logic       [Warps-1:0]                simt_part_idle;
  logic                                  simt_event_spill;
  logic                                  simt_event_fill;

  orw_simt #(
      .PartitionId(PartitionId)
  ) u_dut (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .launch_valid                 (launch_valid),
      .launch                       (launch),
      .warp_info                    (warp_info),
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
      .simt_arb_req_valid           (simt_arb_req_valid),
      .simt_arb_req                 (simt_arb_req),
      .arb_simt_grant               (arb_simt_grant),
      .wb_simt_fill_valid           (wb_simt_fill_valid),
      .wb_simt_fill                 (wb_simt_fill),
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
      .simt_event_spill             (simt_event_spill),
      .simt_event_fill              (simt_event_fill)
  );

  // testbench state
  WarpModel             model           [Warps];
  warp_state_e          state           [Warps];
  bit                   pending         [Warps];
  bit                   pending_bar     [Warps];
  int                   pending_entry   [Warps];
  opcode_e              pending_opcode  [Warps];
  bit                   expect_fault    [Warps];
  cause_e               expect_cause    [Warps];
  bit                   expect_redirect [Warps];
  int unsigned          expect_pc       [Warps];
  bit                   expect_exit     [Warps];
  int                   since           [Warps];
  int                   relaunch_at     [Warps];
  int                   unkill_at       [Warps];
  int                   next_entry      [Warps];
  bit                   force_diverge   [Warps];
  int                   target_depth    [Warps];
  bit            [31:0] pred_model      [Warps]        [PredRegs];
  int                   bar_due         [Warps];
  bit                   bar_times_out   [Warps];

  lsu_response_t        lsu_queue       [    $];
  brx_delivery_t        brx_queue       [    $];
  bit            [31:0] memory          [int unsigned];
  int unsigned          store_pending   [int unsigned];

  int                   cycle;
  int                   errors;
  bit                   issuing;
  bit                   deep_mode;
  int                   stores_out      [Warps];
  int                   stores_out_max;
  bit                   lsu_hold;
  int unsigned          seed;

  // statistics
  int                   issued_ops;
  int                   completed_ops;
  int                   spills_seen;
  int                   fills_seen;
  int                   brx_multi;
  int                   kills_in_flight;
  int                   stops_in_flight;
  int                   squash_cases;
  int                   order_cases;
  int                   launches;
  int                   endings;
  int                   cause_count     [   16];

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

  function automatic int unsigned random_pc();
    return PcLow + 8 * ($urandom % (PcSpan / 8));
  endfunction

  function automatic bit [31:0] random_subset(bit [31:0] lanes);
    bit [31:0] pick;
    pick = $urandom & lanes;
    if (chance(30)) begin
      pick = lanes & ~(lanes & (~lanes + 1));
    end
    return pick;
  endfunction

  function automatic void fail(string text);
    errors++;
    $display("error at cycle %0d: %s", cycle, text);
    if (errors > 20) begin
      $fatal(1, "too many errors");
    end
  endfunction

  function automatic logic [ImmWidth-1:0] imm_for(int unsigned pc, int unsigned label);
    int offset;
    offset = (int'(label) - int'(pc) - 8) / 8;
    return ImmWidth'(offset);
  endfunction

  task automatic reset_testbench();
    lsu_queue.delete();
    brx_queue.delete();
    memory.delete();
    store_pending.delete();
    for (int w = 0; w < Warps; w++) begin
      if (model[w] == null) begin
        model[w] = new();
      end
      state[w]         = WarpFree;
      stores_out[w]    = 0;
      pending[w]       = 1'b0;
      pending_bar[w]   = 1'b0;
      bar_due[w]       = -1;
      relaunch_at[w]   = 0;
      unkill_at[w]     = -1;
      next_entry[w]    = 0;
      force_diverge[w] = 1'b0;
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
    arb_simt_grant           = 1'b0;
    wb_simt_fill_valid       = 1'b0;
    wb_simt_fill             = '0;
    warpctl_simt_bar_release = '0;
    warpctl_simt_bar_timeout = '0;
  endtask

  // launch with a random stack window, sometimes only a few blocks deep
  task automatic do_launch(int w);
    int unsigned base;
    int unsigned limit;
    bit [31:0] mask;
    int unsigned start_pc;
    base = 32'h0800_0000 + 32'h0001_0000 * w + 4 * ($urandom % 8);
    if (chance(25) && !deep_mode) begin
      limit = base + BlockBytes * ($urandom % 3);
    end else begin
      limit = base + BlockBytes * 1024;
    end
    mask = $urandom;
    if (chance(30)) begin
      mask = '1;
    end
    if (mask == '0) begin
      mask = 32'h1;
    end
    start_pc                 = random_pc();
    launch_valid             = 1'b1;
    launch                   = '0;
    launch.warp              = global_warp_t'(GlobalBase + w);
    launch.start_pc          = start_pc;
    launch.mask              = mask;
    launch.stack_base        = base;
    launch.stack_limit       = limit;
    launch.cta_warps         = CtaWarpsWidth'(1);
    launch.reg_count         = RegCountWidth'(8);
    warp_info[w]             = '0;
    warp_info[w].stack_base  = base;
    warp_info[w].stack_limit = limit;
    model[w].start(start_pc, mask, base, limit);
    for (int p = 0; p < PredRegs; p++) begin
      pred_model[w][p] = '0;
    end
    target_depth[w]  = deep_mode ? 64 : $urandom % 28;
    force_diverge[w] = 1'b0;
    for (int i = brx_queue.size() - 1; i >= 0; i--) begin
      if (brx_queue[i].warp == w) begin
        brx_queue.delete(i);
      end
    end
    state[w]     = WarpLaunching;
    since[w]     = cycle;
    unkill_at[w] = cycle + 1;
    launches++;
  endtask

  // one control instruction from the model of the warp
  task automatic issue_control(int w);
    WarpModel           m;
    opcode_e            opcode;
    int unsigned        label;
    int unsigned        target;
    bit          [31:0] lanes;
    int unsigned        lane_target  [32];
    int unsigned        choices      [ 4];
    int                 choice_count;
    int                 pick;
    int                 depth;

    m     = model[w];
    depth = m.stack.size();
    label = 0;
    lanes = m.active;
    pick  = $urandom % 100;
    if (m.pc > PcLow + PcSpan - 64) begin
      opcode = OpBra;
      target = random_pc();
      lanes  = m.active;
    end else if (force_diverge[w]) begin
      opcode = OpBra;
      target = random_pc();
      lanes = random_subset(m.active);
      force_diverge[w] = 1'b0;
    end else if (pick < 3) begin
      opcode = OpNop;
    end else if (pick < 5) begin
      opcode = OpSync;
      label  = random_pc();
    end else if (pick < 8) begin
      opcode = OpExit;
      lanes  = chance(40) ? m.active : random_subset(m.active);
    end else if (pick < 12) begin
      opcode = OpBar;
      lanes  = chance(85) ? m.active : random_subset(m.active);
    end else if (pick < 22) begin
      opcode = OpBrx;
      lanes = chance(70) ? m.active : random_subset(m.active);
      choice_count = 1 + $urandom % 4;
      for (int i = 0; i < 4; i++) begin
        choices[i] = random_pc();
      end
      for (int l = 0; l < 32; l++) begin
        lane_target[l] = choices[$urandom%choice_count];
      end
    end else if (pick < 27 && depth > 0 && m.stack[$].diverge) begin
      opcode = OpBra;
      target = m.stack[$].pc - 8;
      lanes = m.active;
      force_diverge[w] = 1'b1;
    end else if (depth < target_depth[w] ? pick < 75 || deep_mode : pick < 40) begin
      if (chance(50)) begin
        opcode = OpSsy;
        label  = random_pc();
      end else begin
        opcode = OpBra;
        target = random_pc();
        lanes  = chance(75) ? random_subset(m.active) : m.active;
      end
    end else if (depth > 0) begin
      opcode = OpSync;
      label  = m.stack[$].diverge ? random_pc() : m.stack[$].pc;
    end else begin
      opcode = chance(50) ? OpSync : OpNop;
      label  = random_pc();
    end
    if (opcode == OpBra) begin
      label = target;
    end
    send_control(w, opcode, lanes, label, lane_target, opcode == OpBrx ? rand_range(1, 12) : 0,
                 1'b0);
    if (opcode == OpBrx && choice_count > 1 && lanes != '0) begin
      brx_multi++;
    end
  endtask

  // Drive one control instruction. A squashed one leaves the model alone and is expected to
  // complete with no fault, redirect, exit or barrier arrival. A negative delay keeps the BRX
  // targets back.
  task automatic send_control(int w, opcode_e opcode, bit [31:0] lanes, int unsigned label,
                              int unsigned lane_target[32], int brx_delay, bit squashed);
    WarpModel      m;
    brx_delivery_t delivery;

    m                           = model[w];
    sched_issue_valid           = 1'b1;
    sched_issue                 = '0;
    sched_issue.warp            = warp_id_t'(w);
    sched_issue.entry           = entry_id_t'(next_entry[w]);
    sched_issue.mask            = lanes;
    sched_issue.inst.pc         = m.pc;
    sched_issue.inst.opcode     = opcode;
    sched_issue.inst.port       = PortCtrl;
    sched_issue.inst.is_control = 1'b1;
    sched_issue.inst.guard      = PredTrue;
    if (opcode inside {OpSsy, OpBra, OpSync}) begin
      sched_issue.inst.imm       = imm_for(m.pc, label);
      sched_issue.inst.imm_valid = 1'b1;
    end

    pending[w]        = 1'b1;
    pending_bar[w]    = 1'b0;
    pending_entry[w]  = next_entry[w];
    pending_opcode[w] = opcode;
    since[w]          = cycle;
    next_entry[w]     = (next_entry[w] + 1) % PendingEntries;
    issued_ops++;

    if (opcode == OpBrx && brx_delay >= 0) begin
      delivery.due   = cycle + brx_delay;
      delivery.warp  = w;
      delivery.entry = pending_entry[w];
      delivery.mask  = lanes;
      for (int l = 0; l < 32; l++) begin
        delivery.targets[32*l+:32] = lane_target[l];
      end
      brx_queue.push_back(delivery);
    end

    if (squashed) begin
      expect_fault[w]    = 1'b0;
      expect_cause[w]    = CauseNone;
      expect_redirect[w] = 1'b0;
      expect_pc[w]       = 0;
      expect_exit[w]     = 1'b0;
      return;
    end

    unique case (opcode)
      OpNop:   m.do_nop();
      OpSsy:   m.do_ssy(label);
      OpBra:   m.do_bra(lanes, label);
      OpSync:  m.do_sync(label);
      OpExit:  m.do_exit(lanes);
      OpBar: begin
        if (m.bar_ok(lanes)) begin
          pending_bar[w] = 1'b1;
        end
      end
      OpBrx:   m.do_brx(lanes, lane_target);
      default: ;
    endcase
    expect_fault[w]    = m.fault;
    expect_cause[w]    = m.cause;
    expect_redirect[w] = m.redirect;
    expect_pc[w]       = m.redirect_pc;
    expect_exit[w]     = m.ended;
  endtask

  // outputs of the dut, sampled between edges
  task automatic check_outputs();
    int w;

    if (simt_sb_complete_valid) begin
      w = int'(simt_sb_complete_warp);
      completed_ops++;
      if (!pending[w] || pending_bar[w] && state[w] != WarpDead) begin
        fail($sformatf("warp %0d completed with nothing pending", w));
      end else if (int'(simt_sb_complete_entry) != pending_entry[w]) begin
        fail($sformatf(
             "warp %0d completed entry %0d, expected %0d",
             w,
             simt_sb_complete_entry,
             pending_entry[w]
             ));
      end else if (state[w] != WarpDead) begin
        if (simt_sb_complete_fault != expect_fault[w] ||
            simt_sb_complete_fault && simt_sb_complete_cause != expect_cause[w]) begin
          fail($sformatf(
               "warp %0d %s completed with fault %0d cause %s, expected %0d %s",
               w,
               pending_opcode[w].name(),
               simt_sb_complete_fault,
               simt_sb_complete_cause.name(),
               expect_fault[w],
               expect_cause[w].name()
               ));
        end
        if (expect_redirect[w] != (simt_fetch_redirect_valid &&
                                   int'(simt_fetch_redirect_warp) == w)) begin
          fail($sformatf(
               "warp %0d %s redirect %0d, expected %0d",
               w,
               pending_opcode[w].name(),
               simt_fetch_redirect_valid,
               expect_redirect[w]
               ));
        end else if (expect_redirect[w] && simt_fetch_redirect_pc != expect_pc[w]) begin
          fail($sformatf(
               "warp %0d %s redirect to %h, expected %h",
               w,
               pending_opcode[w].name(),
               simt_fetch_redirect_pc,
               expect_pc[w]
               ));
        end
        if (expect_exit[w] != (simt_warpctl_exit_valid && int'(simt_warpctl_exit_warp) == w)) begin
          fail($sformatf(
               "warp %0d exit %0d, expected %0d", w, simt_warpctl_exit_valid, expect_exit[w]));
        end
        cause_count[int'(simt_sb_complete_cause)]++;
        if (expect_fault[w]) begin
          state[w]       = WarpDead;
          warp_kill[w]   = 1'b1;
          relaunch_at[w] = cycle + rand_range(2, 20);
        end else if (expect_exit[w]) begin
          state[w]       = WarpDead;
          relaunch_at[w] = cycle + rand_range(2, 20);
          endings++;
        end
      end
      pending[w]     = 1'b0;
      pending_bar[w] = 1'b0;
      since[w]       = cycle;
    end

    if (simt_fetch_redirect_valid) begin
      w = int'(simt_fetch_redirect_warp);
      if (state[w] == WarpLaunching) begin
        if (simt_fetch_redirect_pc != model[w].pc) begin
          fail($sformatf(
               "warp %0d launched at %h, expected %h", w, simt_fetch_redirect_pc, model[w].pc));
        end
        state[w] = WarpRunning;
      end else if (!(simt_sb_complete_valid && int'(simt_sb_complete_warp) == w) &&
                   state[w] != WarpDead) begin
        fail($sformatf("warp %0d redirected without a completion", w));
      end
    end

    if (simt_warpctl_exit_valid && !(simt_sb_complete_valid &&
                                     simt_sb_complete_warp == simt_warpctl_exit_warp)) begin
      fail("exit without a completion");
    end

    if (simt_warpctl_bar_arrive_valid) begin
      w = int'(simt_warpctl_bar_arrive_warp);
      if (!pending_bar[w] && state[w] != WarpDead) begin
        fail($sformatf("warp %0d arrived at a barrier it did not reach", w));
      end else if (state[w] != WarpDead) begin
        bar_due[w]       = cycle + rand_range(1, 40);
        bar_times_out[w] = chance(8);
      end
    end

    for (int v = 0; v < Warps; v++) begin
      if (state[v] == WarpRunning && !pending[v] && simt_sched_active[v] != model[v].active) begin
        fail($sformatf("warp %0d active %h, expected %h", v, simt_sched_active[v], model[v].active
             ));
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
      if (state[v] == WarpDead && cycle - since[v] > DrainTimeout) begin
        fail($sformatf("warp %0d does not drain", v));
        since[v] = cycle;
      end
    end
  endtask

  // load-store port: grant with backpressure, check blocks, answer late
  task automatic serve_lsu();
    lsu_response_t response;
    int w;
    int unsigned addr;
    int index;

    if (simt_arb_req_valid && !lsu_hold && chance(35)) begin
      arb_simt_grant = 1'b1;
      w = int'(simt_arb_req.tag.warp);
      addr = simt_arb_req.operand[0][31:0];
      if (!simt_arb_req.tag.simt || simt_arb_req.mask != lane_mask_t'(8'hff) ||
          simt_arb_req.tag.partition != PartitionId || simt_arb_req.tag.entry != '0) begin
        fail("stack request with a bad tag or mask");
      end
      for (int j = 0; j < 2 * Block; j++) begin
        if (simt_arb_req.operand[0][32*j+:32] != addr + 4 * j) begin
          fail($sformatf("warp %0d stack request lane %0d address", w, j));
        end
      end
      response.due  = cycle + rand_range(24, 200);
      response.warp = w;
      response.addr = addr;
      if (simt_arb_req.opcode == OpSt) begin
        spills_seen++;
        response.load = 1'b0;
        for (int j = 0; j < 2 * Block; j++) begin
          response.words[j] = simt_arb_req.operand[1][32*j+:32];
        end
        if (model[w].spill_addr.size() == 0) begin
          fail($sformatf("warp %0d spilled a block the model did not", w));
        end else begin
          if (model[w].spill_addr[0] != addr) begin
            fail($sformatf("warp %0d spilled to %h, expected %h", w, addr, model[w].spill_addr[0]));
          end
          for (int i = 0; i < Block; i++) begin
            ref_entry_t expected;
            expected = model[w].spill_entry[i];
            if (response.words[2*i] != expected.mask ||
                response.words[2*i+1] != {2'b00, expected.diverge, expected.pc[31:3]}) begin
              fail($sformatf("warp %0d spilled entry %0d wrong", w, i));
            end
          end
          void'(model[w].spill_addr.pop_front());
          for (int i = 0; i < Block; i++) begin
            void'(model[w].spill_entry.pop_front());
          end
        end
        store_pending[addr] = store_pending.exists(addr) ? store_pending[addr] + 1 : 1;
        stores_out[w]++;
        if (stores_out[w] > stores_out_max) begin
          stores_out_max = stores_out[w];
        end
      end else if (simt_arb_req.opcode == OpLd) begin
        fills_seen++;
        response.load = 1'b1;
        if (store_pending.exists(addr) && store_pending[addr] != 0) begin
          fail($sformatf("warp %0d fill of %h sent before its spill was answered", w, addr));
        end
        if (longint'(addr) < model[w].base ||
            (longint'(addr) - model[w].base) % longint'(BlockBytes) != 0) begin
          fail($sformatf("warp %0d fill from %h outside its stack", w, addr));
        end
      end else begin
        fail("stack request with a bad opcode");
      end
      lsu_queue.push_back(response);
    end

    index = -1;
    for (int i = 0; i < lsu_queue.size(); i++) begin
      if (lsu_queue[i].due <= cycle && (index < 0 || lsu_queue[i].due < lsu_queue[index].due)) begin
        index = i;
      end
    end
    if (index >= 0) begin
      response = lsu_queue[index];
      lsu_queue.delete(index);
      wb_simt_fill_valid         = 1'b1;
      wb_simt_fill               = '0;
      wb_simt_fill.tag.simt      = 1'b1;
      wb_simt_fill.tag.partition = PartitionId;
      wb_simt_fill.tag.warp      = warp_id_t'(response.warp);
      wb_simt_fill.mask          = lane_mask_t'(8'hff);
      for (int j = 0; j < 2 * Block; j++) begin
        if (response.load) begin
          wb_simt_fill.data[32*j+:32] = memory.exists(response.addr + 4 * j) ?
              memory[response.addr+4*j] : 32'hdead_beef;
        end else begin
          memory[response.addr+4*j] = response.words[j];
        end
      end
      if (!response.load) begin
        store_pending[response.addr]--;
        stores_out[response.warp]--;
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
      brx_queue.delete(index);
    end
  endtask

  task automatic serve_barriers();
    for (int w = 0; w < Warps; w++) begin
      if (bar_due[w] >= 0 && bar_due[w] <= cycle) begin
        bar_due[w] = -1;
        if (state[w] == WarpRunning && pending_bar[w]) begin
          if (bar_times_out[w]) begin
            warpctl_simt_bar_timeout[w] = 1'b1;
            model[w].bar_timeout();
          end else begin
            warpctl_simt_bar_release[w] = 1'b1;
            model[w].bar_release();
          end
          pending_bar[w]     = 1'b0;
          expect_fault[w]    = model[w].fault;
          expect_cause[w]    = model[w].cause;
          expect_redirect[w] = model[w].redirect;
          expect_pc[w]       = model[w].redirect_pc;
          expect_exit[w]     = 1'b0;
          since[w]           = cycle;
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
        if (p < PredRegs && !(launch_valid && int'(launch.warp) == GlobalBase + w)) begin
          pred_model[w][p] = pred_model[w][p] & ~mask | value & mask;
        end
      end
    end
  endtask

  task automatic drive_warps();
    int candidates[$];
    int w;

    // kills and relaunches
    for (int v = 0; v < Warps; v++) begin
      if (unkill_at[v] >= 0 && unkill_at[v] <= cycle) begin
        warp_kill[v]       = 1'b0;
        sb_simt_stopped[v] = 1'b0;
        unkill_at[v]       = -1;
      end
    end
    if (issuing && !deep_mode && chance(1)) begin
      w = $urandom % Warps;
      if (state[w] == WarpRunning) begin
        // a stop, as the scoreboard gives after a fault, or a kill
        state[w] = WarpDead;
        if (chance(50)) begin
          sb_simt_stopped[w] = 1'b1;
          if (pending[w]) begin
            stops_in_flight++;
          end
        end else begin
          warp_kill[w] = 1'b1;
          if (pending[w]) begin
            kills_in_flight++;
          end
        end
        relaunch_at[w] = cycle + rand_range(2, 20);
        since[w]       = cycle;
      end
    end
    for (int v = 0; v < Warps; v++) begin
      if (issuing && !launch_valid && (!deep_mode || v < 2) && (state[v] == WarpFree ||
          state[v] == WarpDead && relaunch_at[v] <= cycle && !pending[v] && simt_part_idle[v]))
      begin
        do_launch(v);
      end
    end
    if (!launch_valid && chance(5)) begin
      launch_valid = 1'b1;
      launch       = '0;
      launch.warp  = global_warp_t'($urandom % GlobalBase);
      launch.mask  = '1;
    end

    // one instruction a cycle, control or not
    if (issuing && chance(80)) begin
      for (int v = 0; v < Warps; v++) begin
        if (state[v] == WarpRunning && !pending[v] && !simt_sched_wait[v] &&
            !(launch_valid && int'(launch.warp) == GlobalBase + v)) begin
          candidates.push_back(v);
        end
      end
      if (candidates.size() > 0) begin
        issue_control(candidates[$urandom%candidates.size()]);
      end
    end
    if (!sched_issue_valid && chance(20)) begin
      sched_issue_valid       = 1'b1;
      sched_issue             = '0;
      sched_issue.warp        = warp_id_t'($urandom % Warps);
      sched_issue.inst.opcode = chance(50) ? OpIadd : OpBra;
      sched_issue.inst.port   = sched_issue.inst.opcode == OpIadd ? PortAlu : PortCtrl;
      sched_issue.inst.fault  = sched_issue.inst.opcode == OpBra;
      sched_issue.mask        = '1;
    end
  endtask

  task automatic run_phase(int cycles);
    int stop;
    stop    = cycle + cycles;
    issuing = 1'b1;
    while (cycle < stop) begin
      @(negedge clk);
      cycle++;
      check_outputs();
      drive_idle();
      serve_lsu();
      serve_brx();
      serve_barriers();
      drive_warps();
      drive_predicates();
    end
  endtask

  // stop issuing and let every instruction, spill and fill finish
  task automatic drain();
    int stop;
    bit busy;
    issuing = 1'b0;
    stop    = cycle + DrainTimeout;
    do begin
      @(negedge clk);
      cycle++;
      check_outputs();
      drive_idle();
      serve_lsu();
      serve_brx();
      serve_barriers();
      drive_warps();
      busy = lsu_queue.size() != 0 || brx_queue.size() != 0 || simt_arb_req_valid;
      for (int w = 0; w < Warps; w++) begin
        busy |= pending[w] || !simt_part_idle[w];
      end
    end while (busy && cycle < stop);
    if (busy) begin
      fail("the unit did not drain");
    end
  endtask

  task automatic apply_reset(bit traffic = 1'b1);
    rst_n = 1'b0;
    drive_idle();
    warp_kill = '0;
    sb_simt_stopped = '0;
    repeat (ResetCycles) begin
      @(negedge clk);
      cycle++;
      if (simt_sb_complete_valid || simt_fetch_redirect_valid || simt_arb_req_valid ||
          simt_sched_wait != '0) begin
        fail("outputs active in reset");
      end
    end
    reset_testbench();
    rst_n   = 1'b1;
    issuing = traffic;
    if (traffic) begin
      drive_warps();
    end
  endtask

  // one cycle of the squash cases, with the ports served and nothing issued at random
  task automatic directed_cycle();
    @(negedge clk);
    cycle++;
    check_outputs();
    drive_idle();
    serve_lsu();
    serve_brx();
    serve_barriers();
    for (int v = 0; v < Warps; v++) begin
      if (unkill_at[v] >= 0 && unkill_at[v] <= cycle) begin
        warp_kill[v]       = 1'b0;
        sb_simt_stopped[v] = 1'b0;
        unkill_at[v]       = -1;
      end
    end
  endtask

  task automatic wait_issue_ready(int w);
    int stop;
    stop = cycle + OpTimeout;
    do begin
      directed_cycle();
    end while ((pending[w] || simt_sched_wait[w] || state[w] != WarpRunning) && cycle < stop);
    if (cycle >= stop) begin
      fail($sformatf("warp %0d never became ready to issue", w));
    end
  endtask

  task automatic launch_fixed(int w, int blocks);
    int unsigned base;
    int unsigned limit;
    int unsigned start_pc;
    base                     = 32'h0800_0000 + 32'h0001_0000 * w;
    limit                    = base + BlockBytes * blocks;
    start_pc                 = PcLow + 32'h1000 * w;
    launch_valid             = 1'b1;
    launch                   = '0;
    launch.warp              = global_warp_t'(GlobalBase + w);
    launch.start_pc          = start_pc;
    launch.mask              = '1;
    launch.stack_base        = base;
    launch.stack_limit       = limit;
    launch.cta_warps         = CtaWarpsWidth'(1);
    launch.reg_count         = RegCountWidth'(8);
    warp_info[w]             = '0;
    warp_info[w].stack_base  = base;
    warp_info[w].stack_limit = limit;
    model[w].start(start_pc, '1, base, limit);
    state[w]     = WarpLaunching;
    since[w]     = cycle;
    unkill_at[w] = cycle + 1;
    launches++;
  endtask

  // the on-chip stack against the model: depth, top entry and exited lanes
  task automatic check_stack(int w, string what);
    WarpModel     m;
    stack_entry_t top;
    ref_entry_t   expected;
    m = model[w];
    if (int'(u_dut.count_q[w]) != m.on_chip) begin
      fail($sformatf(
           "%s: warp %0d holds %0d entries on chip, expected %0d",
           what,
           w,
           u_dut.count_q[w],
           m.on_chip
           ));
    end else if (m.on_chip > 0) begin
      top      = u_dut.top_q[w];
      expected = m.stack[$];
      if (top.kind != (expected.diverge ? StackDiverge : StackReconv) ||
          top.pc_word != expected.pc[31:3] || top.mask != expected.mask) begin
        fail($sformatf(
             "%s: warp %0d top entry %h, expected diverge %0d pc %h mask %h",
             what,
             w,
             top,
             expected.diverge,
             expected.pc,
             expected.mask
             ));
      end
    end
    if (u_dut.exited_q[w] != m.exited) begin
      fail($sformatf(
           "%s: warp %0d exited lanes %h, expected %h", what, w, u_dut.exited_q[w], m.exited));
    end
  endtask

  // A control instruction issued in the cycle in which its warp's fault is seen. The warp is
  // stopped from the next cycle, as the scoreboard does, and the instruction must complete
  // without a fault and change no stack, mask, fetch, barrier or backing-store state.
  task automatic run_squash_case(int w, opcode_e opcode, int pushes, int blocks, bit [31:0] lanes,
                                 int brx_delay, string what);
    int unsigned lane_target[32];
    int unsigned label;
    int stop;

    launch_fixed(w, blocks);
    wait_issue_ready(w);
    for (int k = 0; k < pushes; k++) begin
      send_control(w, OpSsy, model[w].active, model[w].pc + 8 * (64 + k), lane_target, 0, 1'b0);
      wait_issue_ready(w);
    end
    check_stack(w, {what, " before"});

    label = model[w].stack.size() > 0 ? model[w].stack[$].pc : model[w].pc + 8 * 64;
    for (int l = 0; l < 32; l++) begin
      lane_target[l] = PcLow + 32'h0200_0000 + 8 * (l % 3);
    end
    send_control(w, opcode, lanes, label, lane_target, brx_delay, 1'b1);
    directed_cycle();
    sb_simt_stopped[w] = 1'b1;

    stop = cycle + 100;
    while (cycle < stop) begin
      if (simt_arb_req_valid && int'(simt_arb_req.tag.warp) == w) begin
        fail($sformatf("%s: warp %0d asks the load-store port after its fault", what, w));
        stop = cycle;
      end
      directed_cycle();
    end
    if (pending[w]) begin
      fail($sformatf("%s: warp %0d did not complete", what, w));
      pending[w] = 1'b0;
    end
    check_stack(w, what);
    if (simt_sched_active[w] != model[w].active) begin
      fail($sformatf(
           "%s: warp %0d active %h, expected %h", what, w, simt_sched_active[w], model[w].active));
    end

    state[w]     = WarpDead;
    warp_kill[w] = 1'b1;
    squash_cases++;
  endtask

  task automatic run_squash_cases();
    apply_reset(1'b0);
    run_squash_case(0, OpSsy, 2, 8, '1, 0, "SSY");
    run_squash_case(1, OpBra, 2, 8, 32'h0000_ffff, 0, "divergent BRA");
    run_squash_case(2, OpBra, 1, 8, '1, 0, "uniform BRA");
    run_squash_case(3, OpBrx, 1, 8, '1, -1, "BRX without targets");
    run_squash_case(4, OpBrx, 1, 8, 32'h00ff_00ff, 1, "divergent BRX");
    run_squash_case(5, OpSync, 2, 8, '1, 0, "SYNC");
    run_squash_case(6, OpExit, 0, 8, '1, 0, "EXIT of every lane");
    run_squash_case(7, OpExit, 1, 8, 32'hffff_0000, 0, "EXIT of some lanes");
    run_squash_case(8, OpSsy, Depth, 8, '1, 0, "SSY at a full stack");
    run_squash_case(9, OpBra, Depth, 8, 32'h0000_0f0f, 0, "divergent BRA at a full stack");
    run_squash_case(10, OpBrx, Depth - 1, 0, 32'h0000_ffff, 1, "BRX at the spill limit");
    run_squash_case(11, OpBar, 0, 8, '1, 0, "BAR");
    run_squash_case(12, OpNop, 1, 8, '1, 0, "NOP");
    drain();
  endtask

  // A warp spills while the load-store port is held off, so that its block store waits in the
  // request register, and then pops until it asks for the fill of that block. The fill must
  // wait for the store's response. With a kill offset, the warp is killed that many cycles
  // after the response, and a fill may start only up to the kill cycle and must be answered
  // before the warp reads as idle.
  task automatic run_order_case(int w, int kill_offset, string what);
    int unsigned lane_target[32];
    int stop;
    int kill_cycle;
    bit load_before;
    bit load_now;

    launch_fixed(w, 8);
    wait_issue_ready(w);
    lsu_hold = 1'b1;
    for (int k = 0; k <= Depth; k++) begin
      send_control(w, OpSsy, model[w].active, model[w].pc + 8 * (64 + k), lane_target, 0, 1'b0);
      wait_issue_ready(w);
    end
    if (!simt_arb_req_valid || simt_arb_req.opcode != OpSt) begin
      fail($sformatf("%s: warp %0d block store not held in the request register", what, w));
    end

    for (int k = 0; k <= Depth - Block; k++) begin
      send_control(w, OpSync, model[w].active, model[w].stack[$].pc, lane_target, 0, 1'b0);
      if (k < Depth - Block) begin
        wait_issue_ready(w);
      end
    end
    repeat (20) begin
      directed_cycle();
    end
    if (!simt_sched_wait_long[w]) begin
      fail($sformatf("%s: warp %0d does not wait for its fill", what, w));
    end
    lsu_hold = 1'b0;

    if (kill_offset < 0) begin
      wait_issue_ready(w);
      check_stack(w, what);
    end else begin
      stop = cycle + OpTimeout;
      while ((simt_arb_req_valid && simt_arb_req.opcode == OpSt || stores_out[w] != 0) &&
             cycle < stop) begin
        directed_cycle();
      end
      repeat (kill_offset) begin
        directed_cycle();
      end
      state[w]     = WarpDead;
      warp_kill[w] = 1'b1;
      kill_cycle   = cycle;
      load_before  = 1'b0;
      stop         = cycle + OpTimeout;
      do begin
        directed_cycle();
        load_now = simt_arb_req_valid && simt_arb_req.opcode == OpLd &&
                   int'(simt_arb_req.tag.warp) == w;
        if (load_now && !load_before && cycle > kill_cycle + 1) begin
          fail($sformatf("%s: warp %0d fill started after its kill", what, w));
        end
        load_before = load_now;
        if (simt_part_idle[w] && !load_now) begin
          foreach (lsu_queue[i]) begin
            if (lsu_queue[i].warp == w) begin
              fail($sformatf("%s: warp %0d idle with a stack request unanswered", what, w));
            end
          end
        end
      end while (!(simt_part_idle[w] && !load_now) && cycle < stop);
      if (cycle >= stop) begin
        fail($sformatf("%s: warp %0d did not become idle", what, w));
      end
    end

    state[w]     = WarpDead;
    warp_kill[w] = 1'b1;
    order_cases++;
  endtask

  task automatic run_order_cases();
    apply_reset(1'b0);
    run_order_case(0, -1, "fill behind a held store");
    for (int offset = 0; offset < 5; offset++) begin
      run_order_case(1 + offset, offset, $sformatf(
                     "kill %0d cycles after the store response", offset));
    end
    drain();
  endtask

  task automatic require(string what, int seen, int least);
    if (seen < least) begin
      fail($sformatf("%s seen %0d times, at least %0d needed", what, seen, least));
    end
  endtask

  initial begin
    int merges;
    int discards;
    int max_depth;

    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    cycle = 0;
    errors = 0;
    issuing = 1'b0;
    deep_mode = 1'b0;
    stores_out_max = 0;
    lsu_hold = 1'b0;
    warp_info = '0;
    for (int w = 0; w < Warps; w++) begin
      model[w] = new();
    end
    apply_reset();

    // launch in the first cycle out of reset, then traffic, a reset in the
    // middle of it, and more traffic
    run_phase(PhaseCycles);
    apply_reset();
    run_phase(PhaseCycles);
    drain();

    // two warps alone, nesting deep and fast, so that their block stores
    // pile up behind the slow load-store port
    deep_mode = 1'b1;
    apply_reset();
    run_phase(PhaseCycles / 4);
    drain();

    // control instructions in the cycle of their warp's fault
    deep_mode = 1'b0;
    run_squash_cases();

    // fills behind a held block store, and kills around their start
    run_order_cases();

    merges    = 0;
    discards  = 0;
    max_depth = 0;
    for (int w = 0; w < Warps; w++) begin
      merges += model[w].merges;
      discards += model[w].discards;
      if (model[w].max_depth > max_depth) begin
        max_depth = model[w].max_depth;
      end
    end
    $display("simt: %0d issued, %0d completed, %0d launches, %0d endings", issued_ops,
             completed_ops, launches, endings);
    $display("simt: %0d spills, %0d fills, %0d merges, %0d discarded entries, depth %0d",
             spills_seen, fills_seen, merges, discards, max_depth);
    $display("simt: %0d multi-target brx, %0d kills in flight, %0d stores of a warp in flight",
             brx_multi, kills_in_flight, stores_out_max);
    $display("simt: %0d stops in flight, %0d squash cases, %0d ordering cases", stops_in_flight,
             squash_cases, order_cases);
    for (int c = 0; c < 16; c++) begin
      cause_e cause;
      cause = cause_e'(c);
      if (cause_count[c] != 0) begin
        $display("simt: cause %s %0d", cause.name(), cause_count[c]);
      end
    end
    require("spill", spills_seen, 20);
    require("fill", fills_seen, 20);
    require("merge", merges, 5);
    require("discarded entry", discards, 5);
    require("multi-target brx", brx_multi, 20);
    require("kill in flight", kills_in_flight, 3);
    require("stop in flight", stops_in_flight, 3);
    require("squash case", squash_cases, 13);
    require("ordering case", order_cases, 6);
    require("stack underflow", cause_count[CauseStackUnderflow], 1);
    require("mismatched reconvergence", cause_count[CauseReconvMismatch], 1);
    require("spill limit", cause_count[CauseSpillLimit], 1);
    require("barrier partial", cause_count[CauseBarrierPartial], 1);
    require("barrier timeout", cause_count[CauseBarrierTimeout], 1);
    require("depth past the on-chip stack", max_depth, 2 * Depth + 1);
    require("block stores of one warp in flight", stores_out_max, 3);
    if (errors != 0) begin
      $fatal(1, "simt: %0d errors", errors);
    end
    $display("simt: pass");
    $finish;
  end

endmodule
