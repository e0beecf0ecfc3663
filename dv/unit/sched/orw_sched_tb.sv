module orw_sched_tb;

  import orw_pkg::*;
  import orw_sched_pkg::*;

  localparam int W = WarpsPerPartition;
  localparam int E = PendingEntries;
  localparam int C = NumCollectors;
  localparam int MaxProgram = 96;
  localparam int RecordDepth = 1024;
  localparam int MaxResults = 256;
  localparam int TestCycleLimit = 400000;
  localparam int Quantum = 64;
  localparam int ActiveIssueGap = 96;
  localparam int PromotionBound = (W - ActiveSlots) * (Quantum + 32);
  localparam int ExitDelay = 4;
  localparam int TrappedWarps = 17;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // dut inputs
  ctrl_t                                                 ctrl;
  logic                                                  launch_valid;
  launch_t                                               launch;
  logic          [             W-1:0]                    warp_kill;
  logic          [             W-1:0]                    trap_sb_watchdog;
  logic          [             W-1:0]                    decode_sched_head_valid;
  inst_t         [             W-1:0]                    decode_sched_head;
  logic          [             W-1:0]                    decode_sched_next_valid;
  inst_t         [             W-1:0]                    decode_sched_next;
  pc_t           [             W-1:0]                    decode_sb_next_pc;
  logic          [             C-1:0]                    collect_sb_war_valid;
  warp_id_t      [             C-1:0]                    collect_sb_war_warp;
  reg_idx_t      [             C-1:0][   NumSources-1:0] collect_sb_war_reg;
  logic          [             C-1:0][   NumSources-1:0] collect_sb_war_pending;
  logic                                                  collect_sb_drop_valid;
  warp_id_t                                              collect_sb_drop_warp;
  entry_id_t                                             collect_sb_drop_entry;
  logic          [FreeCountWidth-1:0]                    collect_sched_free_count;
  tag_t          [   ResultPorts-1:0]                    wb_sb_lookup_tag;
  logic          [   ResultBuses-1:0]                    wb_sb_release_valid;
  tag_t          [   ResultBuses-1:0]                    wb_sb_release_tag;
  logic          [   ResultBuses-1:0]                    wb_sb_release_poison;
  logic          [   ResultBuses-1:0]                    wb_sb_wake_valid;
  tag_t          [   ResultBuses-1:0]                    wb_sb_wake_tag;
  logic          [   ResultBuses-1:0]                    wb_sb_stall_valid;
  tag_t          [   ResultBuses-1:0]                    wb_sb_stall_tag;
  logic                                                  simt_sb_complete_valid;
  warp_id_t                                              simt_sb_complete_warp;
  entry_id_t                                             simt_sb_complete_entry;
  logic                                                  simt_sb_complete_fault;
  cause_e                                                simt_sb_complete_cause;
  lane_mask_t    [             W-1:0]                    simt_sched_active;
  lane_mask_t    [             W-1:0][NumPredicates-2:0] simt_sched_pred;
  logic          [             W-1:0]                    simt_sched_wait;
  logic          [             W-1:0]                    simt_sched_wait_long;
  logic          [NumSharedPorts-1:0]                    arb_sched_grant;
  logic          [NumSharedPorts-1:0]                    arb_sched_last_grant;
  logic          [NumSharedPorts-1:0]                    collect_sched_credit_return;
  logic                                                  arb_sched_sfu_credit_turn;
  logic          [   ActiveSlots-1:0]                    rfc_sched_slot_clean;

  // dut outputs
  logic          [   ResultPorts-1:0]                    sb_wb_lookup_dst_valid;
  logic          [   ResultPorts-1:0]                    sb_wb_lookup_dst_predicate;
  reg_idx_t      [   ResultPorts-1:0]                    sb_wb_lookup_dst;
  hint_t         [   ResultPorts-1:0]                    sb_wb_lookup_hint;
  logic          [             W-1:0]                    sb_sched_ready;
  logic          [             W-1:0]                    sb_sched_next_ready;
  logic          [             W-1:0][            E-1:0] sb_sched_depend;
  logic          [             W-1:0][            E-1:0] sb_sched_next_depend;
  logic          [             W-1:0][            E-1:0] sb_sched_pending;
  logic          [             W-1:0]                    sb_sched_fault;
  logic          [             W-1:0]                    sb_sched_wait_long;
  entry_id_t     [             W-1:0]                    sb_sched_entry;
  seq_t          [             W-1:0]                    sb_sched_seq;
  logic          [             W-1:0]                    sb_sched_stopped;
  logic          [             W-1:0][            E-1:0] sb_squash;
  logic          [             W-1:0]                    sb_part_drained;
  logic                                                  sb_trace_retire_valid;
  trace_retire_t                                         sb_trace_retire;
  logic                                                  sb_trap_event_valid;
  trap_event_t                                           sb_trap_event;
  logic                                                  sched_issue_valid;
  issue_t                                                sched_issue;
  logic                                                  sched_collect_issue_valid;
  issue_t                                                sched_collect_issue;
  issue_t                                                sched_collect_lookup_issue;
  issue_t                                                sched_collect_read_issue;
  logic                                                  sched_simt_issue_valid;
  issue_t                                                sched_simt_issue;
  logic                                                  sched_rfc_issue_valid;
  issue_t                                                sched_rfc_issue;
  logic                                                  sched_decode_pop_valid;
  warp_id_t                                              sched_decode_pop_warp;
  logic          [             W-1:0]                    sched_fetch_eligible;
  logic                                                  sched_arb_sfu_take;
  logic                                                  sched_arb_sfu_cancel;
  logic          [   ActiveSlots-1:0]                    sched_slot_valid;
  warp_id_t      [   ActiveSlots-1:0]                    sched_slot_warp;
  logic          [             W-1:0]                    sched_warp_active;
  slot_id_t      [             W-1:0]                    sched_warp_slot;
  logic                                                  sched_rfc_bind_valid;
  slot_id_t                                              sched_rfc_bind_slot;
  warp_id_t                                              sched_rfc_bind_warp;
  logic                                                  sched_rfc_flush_valid;
  slot_id_t                                              sched_rfc_flush_slot;
  logic                                                  sched_rfc_flush_drop;
  logic                                                  sched_trace_issue_valid;
  trace_issue_t                                          sched_trace_issue;
  logic                                                  sched_trace_stall_valid;
  stall_reason_e                                         sched_trace_stall;
  logic                                                  sched_event_issued;

  orw_scoreboard #(
      .PartitionId(1'b0)
  ) u_scoreboard (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .launch_valid              (launch_valid),
      .launch                    (launch),
      .warp_kill                 (warp_kill),
      .trap_sb_watchdog          (trap_sb_watchdog),
      .decode_sched_head_valid   (decode_sched_head_valid),
      .decode_sched_head         (decode_sched_head),
      .decode_sched_next_valid   (decode_sched_next_valid),
      .decode_sched_next         (decode_sched_next),
      .decode_sb_next_pc         (decode_sb_next_pc),
      .sched_issue_valid         (sched_issue_valid),
      .sched_issue               (sched_issue),
      .collect_sb_war_valid      (collect_sb_war_valid),
      .collect_sb_war_warp       (collect_sb_war_warp),
      .collect_sb_war_reg        (collect_sb_war_reg),
      .collect_sb_war_pending    (collect_sb_war_pending),
      .collect_sb_drop_valid     (collect_sb_drop_valid),
      .collect_sb_drop_warp      (collect_sb_drop_warp),
      .collect_sb_drop_entry     (collect_sb_drop_entry),
      .wb_sb_lookup_tag          (wb_sb_lookup_tag),
      .sb_wb_lookup_dst_valid    (sb_wb_lookup_dst_valid),
      .sb_wb_lookup_dst_predicate(sb_wb_lookup_dst_predicate),
      .sb_wb_lookup_dst          (sb_wb_lookup_dst),
      .sb_wb_lookup_hint         (sb_wb_lookup_hint),
      .wb_sb_release_valid       (wb_sb_release_valid),
      .wb_sb_release_tag         (wb_sb_release_tag),
      .wb_sb_release_poison      (wb_sb_release_poison),
      .wb_sb_wake_valid          (wb_sb_wake_valid),
      .wb_sb_wake_tag            (wb_sb_wake_tag),
      .wb_sb_stall_valid         (wb_sb_stall_valid),
      .wb_sb_stall_tag           (wb_sb_stall_tag),
      .simt_sb_complete_valid    (simt_sb_complete_valid),
      .simt_sb_complete_warp     (simt_sb_complete_warp),
      .simt_sb_complete_entry    (simt_sb_complete_entry),
      .simt_sb_complete_fault    (simt_sb_complete_fault),
      .simt_sb_complete_cause    (simt_sb_complete_cause),
      .simt_sched_active         (simt_sched_active),
      .sb_sched_ready            (sb_sched_ready),
      .sb_sched_next_ready       (sb_sched_next_ready),
      .sb_sched_depend           (sb_sched_depend),
      .sb_sched_next_depend      (sb_sched_next_depend),
      .sb_sched_pending          (sb_sched_pending),
      .sb_sched_fault            (sb_sched_fault),
      .sb_sched_wait_long        (sb_sched_wait_long),
      .sb_sched_entry            (sb_sched_entry),
      .sb_sched_seq              (sb_sched_seq),
      .sb_sched_stopped          (sb_sched_stopped),
      .sb_squash                 (sb_squash),
      .sb_part_drained           (sb_part_drained),
      .sb_trace_retire_valid     (sb_trace_retire_valid),
      .sb_trace_retire           (sb_trace_retire),
      .sb_trap_event_valid       (sb_trap_event_valid),
      .sb_trap_event             (sb_trap_event)
  );

  orw_sched #(
      .HalfRate   (1'b0),
      .PartitionId(1'b0)
  ) u_sched (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .ctrl                       (ctrl),
      .launch_valid               (launch_valid),
      .launch                     (launch),
      .warp_kill                  (warp_kill),
      .decode_sched_head_valid    (decode_sched_head_valid),
      .decode_sched_head          (decode_sched_head),
      .decode_sched_next_valid    (decode_sched_next_valid),
      .decode_sched_next          (decode_sched_next),
      .sched_decode_pop_valid     (sched_decode_pop_valid),
      .sched_decode_pop_warp      (sched_decode_pop_warp),
      .sched_fetch_eligible       (sched_fetch_eligible),
      .sb_sched_ready             (sb_sched_ready),
      .sb_sched_next_ready        (sb_sched_next_ready),
      .sb_sched_depend            (sb_sched_depend),
      .sb_sched_next_depend       (sb_sched_next_depend),
      .sb_sched_pending           (sb_sched_pending),
      .sb_sched_fault             (sb_sched_fault),
      .sb_sched_wait_long         (sb_sched_wait_long),
      .sb_sched_entry             (sb_sched_entry),
      .sb_sched_seq               (sb_sched_seq),
      .sb_sched_stopped           (sb_sched_stopped),
      .simt_sched_active          (simt_sched_active),
      .simt_sched_pred            (simt_sched_pred),
      .simt_sched_wait            (simt_sched_wait),
      .simt_sched_wait_long       (simt_sched_wait_long),
      .wb_simt_pred_valid         ('0),
      .wb_simt_pred_warp          ('0),
      .wb_simt_pred_index         ('0),
      .wb_simt_pred_mask          ('0),
      .wb_simt_pred_value         ('0),
      .collect_sched_free_count   (collect_sched_free_count),
      .arb_sched_grant            (arb_sched_grant),
      .arb_sched_last_grant       (arb_sched_last_grant),
      .collect_sched_credit_return(collect_sched_credit_return),
      .arb_sched_sfu_credit_turn  (arb_sched_sfu_credit_turn),
      .sched_arb_sfu_take         (sched_arb_sfu_take),
      .sched_arb_sfu_cancel       (sched_arb_sfu_cancel),
      .rfc_sched_slot_clean       (rfc_sched_slot_clean),
      .rfc_sched_slot_flushing    ('0),
      .sched_slot_valid           (sched_slot_valid),
      .sched_slot_warp            (sched_slot_warp),
      .sched_warp_active          (sched_warp_active),
      .sched_warp_slot            (sched_warp_slot),
      .sched_rfc_bind_valid       (sched_rfc_bind_valid),
      .sched_rfc_bind_slot        (sched_rfc_bind_slot),
      .sched_rfc_bind_warp        (sched_rfc_bind_warp),
      .sched_rfc_flush_valid      (sched_rfc_flush_valid),
      .sched_rfc_flush_slot       (sched_rfc_flush_slot),
      .sched_rfc_flush_drop       (sched_rfc_flush_drop),
      .sched_issue_valid          (sched_issue_valid),
      .sched_issue                (sched_issue),
      .sched_collect_issue_valid  (sched_collect_issue_valid),
      .sched_collect_issue        (sched_collect_issue),
      .sched_collect_lookup_issue (sched_collect_lookup_issue),
      .sched_collect_read_issue   (sched_collect_read_issue),
      .sched_simt_issue_valid     (sched_simt_issue_valid),
      .sched_simt_issue           (sched_simt_issue),
      .sched_rfc_issue_valid      (sched_rfc_issue_valid),
      .sched_rfc_issue            (sched_rfc_issue),
      .sched_trace_issue_valid    (sched_trace_issue_valid),
      .sched_trace_issue          (sched_trace_issue),
      .sched_trace_stall_valid    (sched_trace_stall_valid),
      .sched_trace_stall          (sched_trace_stall),
      .sched_event_issued         (sched_event_issued)
  );

  // random numbers from a fixed seed
  logic [63:0] rnd_state;

  function automatic int unsigned rnd(int unsigned range);
    rnd_state = rnd_state ^ (rnd_state << 13);
    rnd_state = rnd_state ^ (rnd_state >> 7);
    rnd_state = rnd_state ^ (rnd_state << 17);
    return 32'(rnd_state[47:16] % 64'(range));
  endfunction

  // programs
  typedef enum int {
    KindRandom,
    KindLoop,
    KindChain,
    KindPoison,
    KindPoisonBehind,
    KindFaultControl,
    KindLoadBehind,
    KindStoreBehind,
    KindPredicateBehind,
    KindRegisterBehind,
    KindHeadPoison,
    KindWarWindow,
    KindLoadUse,
    KindIllegal
  } program_kind_e;

  inst_t         program_inst   [W] [MaxProgram];
  int            program_latency[W] [MaxProgram];
  bit            program_poison [W] [MaxProgram];
  int            program_length [W];
  bit            program_loops  [W];
  program_kind_e program_kind   [W];

  function automatic inst_t make_inst(pc_t pc, opcode_e opcode);
    inst_t inst;
    inst = '0;
    inst.cause = CauseNone;
    inst.pc = pc;
    inst.opcode = opcode;
    inst.port = opcode_port(opcode);
    inst.guard = PredTrue;
    inst.dst_hint = HintFar;
    inst.is_control = inst.port == PortCtrl;
    return inst;
  endfunction

  function automatic inst_t with_dst(inst_t inst, int dst);
    inst_t result;
    result = inst;
    result.dst_valid = 1'b1;
    result.dst = reg_idx_t'(dst);
    return result;
  endfunction

  function automatic inst_t with_src(inst_t inst, int index, int src);
    inst_t result;
    result = inst;
    result.src_valid[index] = 1'b1;
    result.src[index] = reg_idx_t'(src);
    return result;
  endfunction

  function automatic inst_t random_inst(pc_t pc, int registers);
    inst_t inst;
    int    pick;
    pick = int'(rnd(100));
    if (pick < 30) begin
      inst = make_inst(pc, OpIadd);
      inst = with_dst(inst, int'(rnd(registers)));
      inst = with_src(inst, 0, int'(rnd(registers)));
      inst = with_src(inst, 1, int'(rnd(registers)));
    end else if (pick < 42) begin
      inst = make_inst(pc, OpFfma);
      inst = with_dst(inst, int'(rnd(registers)));
      inst = with_src(inst, 0, int'(rnd(registers)));
      inst = with_src(inst, 1, int'(rnd(registers)));
      inst = with_src(inst, 2, int'(rnd(registers)));
    end else if (pick < 48) begin
      inst = make_inst(pc, OpRcp);
      inst = with_dst(inst, int'(rnd(registers)));
      inst = with_src(inst, 0, int'(rnd(registers)));
    end else if (pick < 54) begin
      inst = make_inst(pc, OpVadd8);
      inst = with_dst(inst, int'(rnd(registers)));
      inst = with_src(inst, 0, int'(rnd(registers)));
      inst = with_src(inst, 1, int'(rnd(registers)));
    end else if (pick < 64) begin
      inst = make_inst(pc, OpLd);
      inst = with_dst(inst, int'(rnd(registers)));
      inst = with_src(inst, 0, int'(rnd(registers)));
      inst.imm_valid = 1'b1;
      inst.is_load = 1'b1;
    end else if (pick < 70) begin
      inst = make_inst(pc, OpSt);
      inst = with_src(inst, 0, int'(rnd(registers)));
      inst = with_src(inst, 1, int'(rnd(registers)));
      inst.imm_valid = 1'b1;
      inst.is_store = 1'b1;
    end else if (pick < 76) begin
      inst = make_inst(pc, OpIsetp);
      inst = with_dst(inst, int'(rnd(NumPredicates - 1)));
      inst.dst_predicate = 1'b1;
      inst.dst_hint = '0;
      inst = with_src(inst, 0, int'(rnd(registers)));
      inst = with_src(inst, 1, int'(rnd(registers)));
    end else if (pick < 81) begin
      inst = make_inst(pc, OpSel);
      inst = with_dst(inst, int'(rnd(registers)));
      inst = with_src(inst, 0, int'(rnd(registers)));
      inst = with_src(inst, 1, int'(rnd(registers)));
      inst.pred_src_valid = 1'b1;
      inst.pred_src = PredWidth'(rnd(NumPredicates));
    end else if (pick < 85) begin
      inst = make_inst(pc, OpNop);
    end else if (pick < 87) begin
      inst = make_inst(pc, OpBar);
    end else begin
      inst = make_inst(pc, OpMovi);
      inst = with_dst(inst, int'(rnd(registers)));
      inst.imm_valid = 1'b1;
    end
    if (rnd(5) == 0) begin
      inst.guard = PredWidth'(rnd(NumPredicates - 1));
      inst.guard_negate = rnd(2) == 1;
    end
    return inst;
  endfunction

  function automatic pc_t program_pc(int warp, int index);
    return 32'h0001_0000 + 32'(warp) * 32'h400 + 32'(index) * 8;
  endfunction

  function automatic void make_program(int warp, program_kind_e kind);
    int length;
    program_kind[warp]  = kind;
    program_loops[warp] = kind == KindLoop;
    for (int i = 0; i < MaxProgram; i++) begin
      program_latency[warp][i] = 0;
      program_poison[warp][i]  = 1'b0;
    end
    case (kind)
      KindRandom: begin
        length = 40 + int'(rnd(40));
        for (int i = 0; i < length - 1; i++) begin
          program_inst[warp][i] = random_inst(program_pc(warp, i), 12);
        end
      end
      KindLoop: begin
        // independent alu work, always ready
        length = 16;
        for (int i = 0; i < length; i++) begin
          program_inst[warp][i] = with_dst(make_inst(program_pc(warp, i), OpMovi), i);
          program_inst[warp][i].imm_valid = 1'b1;
        end
      end
      KindChain: begin
        length = 24;
        for (int i = 0; i < length - 1; i++) begin
          program_inst[warp][i] = make_inst(program_pc(warp, i), OpIadd);
          program_inst[warp][i] = with_dst(program_inst[warp][i], (i + 1) % 4);
          program_inst[warp][i] = with_src(program_inst[warp][i], 0, i % 4);
          program_inst[warp][i] = with_src(program_inst[warp][i], 1, 5);
        end
      end
      KindPoisonBehind: begin
        // the oldest fault is not at the head when it is seen
        length = 7;
        program_inst[warp][0] = with_src(with_dst(make_inst(program_pc(warp, 0), OpLd), 20), 0, 2);
        program_latency[warp][0] = 320;
        program_inst[warp][1] = with_src(with_dst(make_inst(program_pc(warp, 1), OpLd), 21), 0, 2);
        program_latency[warp][1] = 200;
        program_poison[warp][1] = 1'b1;
        program_inst[warp][2] = with_src(with_dst(make_inst(program_pc(warp, 2), OpLd), 22), 0, 2);
        program_latency[warp][2] = 260;
        program_inst[warp][3] =
            with_src(with_dst(make_inst(program_pc(warp, 3), OpFfma), 23), 0, 2);
        program_latency[warp][3] = 6;
        program_poison[warp][3] = 1'b1;
        for (int i = 0; i < 3; i++) begin
          program_inst[warp][i].is_load   = 1'b1;
          program_inst[warp][i].imm_valid = 1'b1;
        end
        for (int i = 4; i < length - 1; i++) begin
          program_inst[warp][i] =
              with_src(with_dst(make_inst(program_pc(warp, i), OpIadd), 24 + i), 0, 2);
        end
      end
      KindLoadBehind: begin
        // a load behind a pending fma, and independent work behind a pending store
        length = 5;
        program_inst[warp][0] =
            with_src(with_dst(make_inst(program_pc(warp, 0), OpFfma), 20), 0, 2);
        program_latency[warp][0] = 60;
        program_inst[warp][1] = with_src(with_dst(make_inst(program_pc(warp, 1), OpLd), 21), 0, 2);
        program_inst[warp][1].is_load = 1'b1;
        program_inst[warp][1].imm_valid = 1'b1;
        program_latency[warp][1] = 10;
        program_inst[warp][2] =
            with_src(with_src(make_inst(program_pc(warp, 2), OpSt), 0, 2), 1, 3);
        program_inst[warp][2].is_store = 1'b1;
        program_inst[warp][2].imm_valid = 1'b1;
        program_latency[warp][2] = 60;
        program_inst[warp][3] = with_dst(make_inst(program_pc(warp, 3), OpMovi), 22);
        program_inst[warp][3].imm_valid = 1'b1;
      end
      KindStoreBehind: begin
        // loads and stores pass each other's results, a store waits for an older fma
        length = 7;
        program_inst[warp][0] = with_src(with_dst(make_inst(program_pc(warp, 0), OpLd), 20), 0, 2);
        program_latency[warp][0] = 200;
        program_inst[warp][1] =
            with_src(with_src(make_inst(program_pc(warp, 1), OpSt), 0, 2), 1, 3);
        program_latency[warp][1] = 120;
        program_inst[warp][2] = with_src(with_dst(make_inst(program_pc(warp, 2), OpLd), 21), 0, 2);
        program_latency[warp][2] = 10;
        program_inst[warp][3] =
            with_src(with_dst(make_inst(program_pc(warp, 3), OpFfma), 22), 0, 3);
        program_latency[warp][3] = 40;
        program_inst[warp][4] =
            with_src(with_src(make_inst(program_pc(warp, 4), OpSt), 0, 2), 1, 3);
        program_latency[warp][4] = 10;
        program_inst[warp][5] = with_dst(make_inst(program_pc(warp, 5), OpMovi), 23);
        program_inst[warp][5].imm_valid = 1'b1;
        program_latency[warp][5] = 4;
        for (int i = 0; i < 5; i++) begin
          program_inst[warp][i].imm_valid = 1'b1;
        end
        program_inst[warp][0].is_load   = 1'b1;
        program_inst[warp][1].is_store  = 1'b1;
        program_inst[warp][2].is_load   = 1'b1;
        program_inst[warp][3].imm_valid = 1'b0;
        program_inst[warp][4].is_store  = 1'b1;
      end
      KindPredicateBehind: begin
        // guards on a neighbour of a pending predicate write and on the written predicate
        length = 5;
        program_inst[warp][0] =
            with_src(with_src(with_dst(make_inst(program_pc(warp, 0), OpIsetp), 2), 0, 2), 1, 3);
        program_inst[warp][0].dst_predicate = 1'b1;
        program_inst[warp][0].dst_hint = '0;
        program_latency[warp][0] = 60;
        program_inst[warp][1] =
            with_src(with_src(with_dst(make_inst(program_pc(warp, 1), OpIadd), 4), 0, 2), 1, 3);
        program_latency[warp][1] = 4;
        program_inst[warp][2] =
            with_src(with_src(with_dst(make_inst(program_pc(warp, 2), OpIadd), 5), 0, 4), 1, 3);
        program_inst[warp][2].guard = PredWidth'(3);
        program_latency[warp][2] = 4;
        program_inst[warp][3] =
            with_src(with_src(with_dst(make_inst(program_pc(warp, 3), OpIadd), 6), 0, 2), 1, 3);
        program_inst[warp][3].guard = PredWidth'(2);
        program_latency[warp][3] = 4;
      end
      KindRegisterBehind: begin
        // sources on the neighbours of a pending register write and on the written register
        length = 5;
        program_inst[warp][0] =
            with_src(with_src(with_dst(make_inst(program_pc(warp, 0), OpFfma), 9), 0, 2), 1, 3);
        program_latency[warp][0] = 60;
        program_inst[warp][1] =
            with_src(with_src(with_dst(make_inst(program_pc(warp, 1), OpIadd), 4), 0, 2), 1, 3);
        program_latency[warp][1] = 4;
        program_inst[warp][2] = with_dst(make_inst(program_pc(warp, 2), OpFfma), 5);
        program_inst[warp][2] = with_src(with_src(program_inst[warp][2], 0, 4), 1, 8);
        program_inst[warp][2] = with_src(program_inst[warp][2], 2, 10);
        program_latency[warp][2] = 6;
        program_inst[warp][3] =
            with_src(with_src(with_dst(make_inst(program_pc(warp, 3), OpIadd), 6), 0, 9), 1, 3);
        program_latency[warp][3] = 4;
      end
      KindWarWindow: begin
        // a movi that overwrites a source of the older iadd
        length = 3;
        program_inst[warp][0] =
            with_src(with_src(with_dst(make_inst(program_pc(warp, 0), OpIadd), 4), 0, 2), 1, 3);
        program_inst[warp][1] = with_dst(make_inst(program_pc(warp, 1), OpMovi), 2);
        program_inst[warp][1].imm_valid = 1'b1;
      end
      KindLoadUse: begin
        // twelve loads, each followed by an add of the loaded value and a store of the sum
        length = 38;
        program_inst[warp][0] = with_dst(make_inst(program_pc(warp, 0), OpMovi), 1);
        program_inst[warp][0].imm_valid = 1'b1;
        program_latency[warp][0] = 4;
        for (int group = 0; group < 12; group++) begin
          int i;
          i = 1 + 3 * group;
          program_inst[warp][i] = with_src(with_dst(make_inst(program_pc(warp, i), OpLd), 2), 0, 1);
          program_inst[warp][i].is_load = 1'b1;
          program_inst[warp][i].imm_valid = 1'b1;
          program_latency[warp][i] = 100;
          program_inst[warp][i+1] = with_dst(make_inst(program_pc(warp, i + 1), OpIadd), 3);
          program_inst[warp][i+1] = with_src(with_src(program_inst[warp][i+1], 0, 2), 1, 1);
          program_latency[warp][i+1] = 4;
          program_inst[warp][i+2] =
              with_src(with_src(make_inst(program_pc(warp, i + 2), OpSt), 0, 1), 1, 3);
          program_inst[warp][i+2].is_store = 1'b1;
          program_inst[warp][i+2].imm_valid = 1'b1;
          program_latency[warp][i+2] = 20;
        end
      end
      KindIllegal: begin
        // an illegal first word, which decode hands over as a faulting control entry
        length = 2;
        program_inst[warp][0] = '0;
        program_inst[warp][0].pc = program_pc(warp, 0);
        program_inst[warp][0].guard = PredTrue;
        program_inst[warp][0].port = PortCtrl;
        program_inst[warp][0].fault = 1'b1;
        program_inst[warp][0].cause = CauseIllegal;
        program_poison[warp][0] = 1'b1;
      end
      KindFaultControl: begin
        // a poisoned load whose release meets control instructions in the pick and select stages
        length = 40;
        program_inst[warp][0] = with_src(with_dst(make_inst(program_pc(warp, 0), OpLd), 20), 0, 2);
        program_inst[warp][0].is_load = 1'b1;
        program_inst[warp][0].imm_valid = 1'b1;
        program_latency[warp][0] = 10 + int'(rnd(48));
        program_poison[warp][0] = 1'b1;
        for (int i = 1; i < length - 1; i++) begin
          case (i % 4)
            0: program_inst[warp][i] = make_inst(program_pc(warp, i), OpBssy);
            1: program_inst[warp][i] = make_inst(program_pc(warp, i), OpBra);
            2: program_inst[warp][i] = make_inst(program_pc(warp, i), OpBsync);
            default:
            program_inst[warp][i] =
                with_src(with_dst(make_inst(program_pc(warp, i), OpIadd), 4), 0, 5);
          endcase
        end
      end
      KindHeadPoison: begin
        // a poisoned first instruction whose result the testbench holds for the partner warp,
        // on the alu, fma, sfu or lsu bus by warp number
        length = 8;
        case (warp % 4)
          0: program_inst[warp][0] = with_src(make_inst(program_pc(warp, 0), OpIadd), 1, 3);
          1: program_inst[warp][0] = with_src(make_inst(program_pc(warp, 0), OpFfma), 1, 3);
          2: program_inst[warp][0] = make_inst(program_pc(warp, 0), OpRcp);
          default: begin
            program_inst[warp][0] = make_inst(program_pc(warp, 0), OpLd);
            program_inst[warp][0].is_load = 1'b1;
            program_inst[warp][0].imm_valid = 1'b1;
          end
        endcase
        program_inst[warp][0]   = with_src(with_dst(program_inst[warp][0], 1), 0, 2);
        program_poison[warp][0] = 1'b1;
        for (int i = 1; i < length - 1; i++) begin
          program_inst[warp][i] =
              with_src(with_dst(make_inst(program_pc(warp, i), OpIadd), 4 + i), 0, 2);
        end
      end
      default: begin
        // poisoned load at 0x100, independent fma poisoned first, then younger work
        length = 8;
        program_inst[warp][0] = with_src(with_dst(make_inst(32'h100, OpLd), 1), 0, 2);
        program_inst[warp][0].is_load = 1'b1;
        program_inst[warp][0].imm_valid = 1'b1;
        program_latency[warp][0] = 200;
        program_poison[warp][0] = 1'b1;
        program_inst[warp][1] =
            with_src(with_src(with_dst(make_inst(32'h108, OpFfma), 3), 0, 4), 1, 5);
        program_latency[warp][1] = 6;
        program_poison[warp][1] = 1'b1;
        for (int i = 2; i < length - 1; i++) begin
          program_inst[warp][i] =
              with_src(with_dst(make_inst(32'h100 + 32'(i) * 8, OpIadd), 6 + i), 0, 4);
        end
      end
    endcase
    if (kind != KindLoop) begin
      program_inst[warp][length-1] = make_inst(program_pc(warp, length - 1), OpExit);
      if (kind == KindPoison) begin
        program_inst[warp][length-1].pc = 32'h100 + 32'(length - 1) * 8;
      end
    end
    program_length[warp] = length;
  endfunction

  // per-warp model state
  int          issued             [          W];
  int          retired            [          W];
  int          popped             [          W];
  int          fetched            [          W];
  int          buffered           [          W];
  int          fault_seen         [          W];
  int          accept_cycle       [          W] [RecordDepth];
  int          latency_max;
  int          latency_min;
  int          back_to_back;
  int          control_hit_pick;
  int          control_hit_select;
  bit          wake_always;
  bit          wake_never;
  int          last_issue_warp;
  int          last_issue_cycle;
  int          behind_issue       [          5];
  int          store_issue        [          7];
  int          war_issue          [          3];
  int          war_read_delay;
  int          war_ready_cycle;
  bit          launched           [          W];
  bit          exited             [          W];
  int          exit_cycle         [          W];
  bit          kill_falls;
  int          exit_wait          [          W];
  bit          gone               [          W];
  int          gone_binds;
  int          trapped_flushes;
  int          relaunch_gap       [          W];
  int          relaunch_at        [          W];
  program_kind_e relaunch_kind    [          W];
  int          promote_wait       [          W];
  int          promote_wait_max   [          W];
  bit          stalled            [          W];
  int          refill_wait        [          W];
  int          launch_cycle       [          W];
  int          first_issue        [          W];
  int          idle_active        [          W];
  int          trap_events        [          W];
  int          fault_seq          [          W];
  int          fault_cycle        [          W];
  trap_event_t trap_seen          [          W];
  int          trap_cycle         [          W];
  bit          record_done        [          W] [RecordDepth];
  bit          record_poison      [          W] [RecordDepth];
  inst_t       record_inst        [          W] [RecordDepth];
  lane_mask_t  record_mask        [          W] [RecordDepth];
  int          errors;
  int          cycle;
  int          run_cycles;
  int          stall_count        [          8];

  // collectors
  bit          coll_valid         [          C];
  bit          coll_request       [          C];
  int          coll_warp          [          C];
  int          coll_seq           [          C];
  inst_t       coll_inst          [          C];
  bit          coll_pending       [          C] [ NumSources];
  int          coll_grant_at      [          C];
  int          drop_seq;

  // execution results
  bit          result_valid       [ MaxResults];
  int          result_warp        [ MaxResults];
  int          result_seq         [ MaxResults];
  int          result_due         [ MaxResults];
  int          result_bus         [ MaxResults];
  bit          result_poison      [ MaxResults];
  bit          result_held        [ MaxResults];
  bit          stage_valid        [ResultBuses];
  int          stage_warp         [ResultBuses];
  int          stage_seq          [ResultBuses];
  bit          stage_poison       [ResultBuses];
  bit          accept_valid       [ResultBuses];
  int          accept_warp        [ResultBuses];
  int          accept_seq         [ResultBuses];
  bit          accept_poison      [ResultBuses];
  int          release_seq        [ResultBuses];
  int          complete_seq;

  // warps whose trap requests are aimed at one cycle, partner = warp ^ 1
  int          pair_release_cycle [          W];
  int          pair_request_cycle [          W];

  // control instructions at the stack unit
  int          control_done_at    [          W];
  int          control_seq        [          W];
  bit          control_busy       [          W];

  function automatic int bus_of(inst_t inst);
    case (inst.port)
      PortAlu: return 0;
      PortFma: return 1;
      PortSfu, PortMedia: return 2;
      default: return 3;
    endcase
  endfunction

  function automatic int latency_of(inst_t inst);
    case (inst.port)
      PortAlu:   return 4;
      PortFma:   return 6;
      PortSfu:   return 12;
      PortMedia: return 4;
      default:   return 24 + int'(rnd(177));
    endcase
  endfunction

  function automatic int shared_of(inst_t inst);
    case (inst.port)
      PortSfu:   return int'(SharedSfu);
      PortLsu:   return int'(SharedLsu);
      PortMedia: return int'(SharedMedia);
      default:   return -1;
    endcase
  endfunction

  function automatic lane_mask_t guard_lanes(int warp, inst_t inst);
    lane_mask_t lanes;
    lanes = inst.guard == PredTrue ? '1 : simt_sched_pred[warp][inst.guard];
    return inst.guard_negate ? ~lanes : lanes;
  endfunction

  task automatic fail(string message);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, message);
    if (errors > 20) $fatal(1, "too many errors");
  endtask

  // an older instruction of the warp has not completed yet
  function automatic bit result_pending(int warp);
    for (int s = retired[warp]; s < issued[warp]; s++) begin
      if (!record_done[warp][s%RecordDepth]) return 1'b1;
    end
    return 1'b0;
  endfunction

  // hazard rules of the architecture, checked on every issue
  task automatic check_hazards(int warp, inst_t inst);
    for (int s = retired[warp]; s < issued[warp]; s++) begin
      inst_t older;
      older = record_inst[warp][s%RecordDepth];
      if (record_done[warp][s%RecordDepth]) continue;
      if (older.dst_valid && !older.dst_predicate) begin
        for (int i = 0; i < NumSources; i++) begin
          if (inst.src_valid[i] && inst.src[i] == older.dst)
            fail($sformatf("raw on r%0d warp %0d", older.dst, warp));
        end
        if (inst.dst_valid && !inst.dst_predicate && inst.dst == older.dst)
          fail($sformatf("waw on r%0d warp %0d", older.dst, warp));
      end
      if (older.dst_valid && older.dst_predicate) begin
        if (inst.guard != PredTrue && inst.guard == older.dst[PredWidth-1:0])
          fail($sformatf("guard raw warp %0d", warp));
        if (inst.pred_src_valid && inst.pred_src == older.dst[PredWidth-1:0])
          fail($sformatf("sel raw warp %0d", warp));
        if (inst.dst_valid && inst.dst_predicate
            && inst.dst[PredWidth-1:0] == older.dst[PredWidth-1:0])
          fail($sformatf("predicate waw warp %0d", warp));
      end
      if (inst.opcode == OpBar) fail($sformatf("bar over a pending entry warp %0d", warp));
      if (inst.is_store && older.port inside {PortAlu, PortFma, PortSfu, PortMedia})
        fail($sformatf("store over a pending alu, fma, sfu or media entry warp %0d", warp));
    end
    if (inst.dst_valid && !inst.dst_predicate) begin
      for (int c = 0; c < C; c++) begin
        if (coll_valid[c] && coll_warp[c] == warp) begin
          for (int i = 0; i < NumSources; i++) begin
            if (coll_pending[c][i] && coll_inst[c].src[i] == inst.dst)
              fail($sformatf("war on r%0d warp %0d", inst.dst, warp));
          end
        end
      end
    end
  endtask

  // launch one warp of this partition
  function automatic launch_t launch_of(int warp);
    launch_t record;
    record = '0;
    record.warp = global_warp_t'(warp);
    record.mask = '1;
    record.cta_warps = 1;
    record.reg_count = 16;
    return record;
  endfunction

  task automatic launch_warp(int warp);
    issued[warp] = 0;
    retired[warp] = 0;
    popped[warp] = 0;
    fetched[warp] = 0;
    buffered[warp] = 0;
    fault_seen[warp] = -1;
    launched[warp] = 1'b1;
    exited[warp] = 1'b0;
    exit_cycle[warp] = -1;
    exit_wait[warp] = 0;
    gone[warp] = 1'b0;
    promote_wait[warp] = 0;
    promote_wait_max[warp] = 0;
    stalled[warp] = 1'b0;
    refill_wait[warp] = 2;
    launch_cycle[warp] = cycle;
    first_issue[warp] = -1;
    idle_active[warp] = 0;
    trap_events[warp] = 0;
    trap_cycle[warp] = -1;
    pair_release_cycle[warp] = -1;
    pair_request_cycle[warp] = -1;
    fault_seq[warp] = -1;
    control_busy[warp] = 1'b0;
    for (int s = 0; s < RecordDepth; s++) begin
      record_done[warp][s]   = 1'b0;
      record_poison[warp][s] = 1'b0;
    end
  endtask

  // model state cleared by reset
  task automatic clear_models();
    for (int w = 0; w < W; w++) begin
      launched[w] = 1'b0;
      exited[w] = 1'b0;
      control_busy[w] = 1'b0;
      trap_events[w] = 0;
      exit_wait[w] = 0;
      gone[w] = 1'b0;
      relaunch_gap[w] = -1;
      relaunch_at[w] = -1;
    end
    gone_binds = 0;
    trapped_flushes = 0;
    for (int c = 0; c < C; c++) begin
      coll_valid[c]   = 1'b0;
      coll_request[c] = 1'b0;
    end
    for (int r = 0; r < MaxResults; r++) result_valid[r] = 1'b0;
    for (int b = 0; b < ResultBuses; b++) begin
      stage_valid[b]  = 1'b0;
      accept_valid[b] = 1'b0;
    end
  endtask

  task automatic drive_idle();
    launch_valid <= 1'b0;
    launch <= '0;
    warp_kill <= '0;
    trap_sb_watchdog <= '0;
    decode_sched_head_valid <= '0;
    decode_sched_head <= '0;
    decode_sb_next_pc <= '0;
    collect_sb_war_valid <= '0;
    collect_sb_war_warp <= '0;
    collect_sb_war_reg <= '0;
    collect_sb_war_pending <= '0;
    collect_sb_drop_valid <= '0;
    collect_sb_drop_warp <= '0;
    collect_sb_drop_entry <= '0;
    collect_sched_free_count <= FreeCountWidth'(C);
    wb_sb_lookup_tag <= '0;
    wb_sb_release_valid <= '0;
    wb_sb_release_tag <= '0;
    wb_sb_release_poison <= '0;
    wb_sb_wake_valid <= '0;
    wb_sb_wake_tag <= '0;
    wb_sb_stall_valid <= '0;
    wb_sb_stall_tag <= '0;
    decode_sched_next_valid <= '0;
    decode_sched_next <= '0;
    simt_sb_complete_valid <= 1'b0;
    simt_sb_complete_warp <= '0;
    simt_sb_complete_entry <= '0;
    simt_sb_complete_fault <= 1'b0;
    simt_sb_complete_cause <= CauseNone;
    simt_sched_active <= '0;
    simt_sched_pred <= '0;
    simt_sched_wait <= '0;
    simt_sched_wait_long <= '0;
    arb_sched_grant <= '0;
    arb_sched_last_grant <= '0;
    collect_sched_credit_return <= '0;
    arb_sched_sfu_credit_turn <= 1'b1;
    rfc_sched_slot_clean <= '1;
  endtask

  // one cycle of every model, sampled at the clock edge
  bit [W-1:0] kill_level;
  bit [W-1:0] watchdog_request;
  int         launch_queue     [$];

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      // the first queued launch is presented in the last reset cycle
      run_cycles = 0;
      drive_idle();
      if (launch_queue.size() > 0) begin
        launch_valid <= 1'b1;
        launch <= launch_of(launch_queue[0]);
      end
    end else begin
      logic [             C-1:0] drop_valid;
      logic [NumSharedPorts-1:0] credit_drop;
      logic [NumSharedPorts-1:0] grant;
      int                        free;
      logic [   ResultBuses-1:0] release_valid;
      logic [   ResultBuses-1:0] wake_valid;
      logic [   ResultBuses-1:0] stall_valid;

      // exactly one of the issue and stall records from the first edge after reset
      if (run_cycles > 0 && sched_trace_issue_valid == sched_trace_stall_valid)
        fail("issue and stall trace records");
      if (sched_trace_stall_valid) stall_count[int'(sched_trace_stall)]++;
      run_cycles++;

      // first ready of the overwriting head after the reader's issue
      if (program_kind[0] == KindWarWindow && issued[0] == 1 && war_ready_cycle < 0
          && cycle > war_issue[0] && sb_sched_ready[0])
        war_ready_cycle = cycle;

      // the kill of a drained warp falls when its exit record is accepted
      for (int w = 0; w < W; w++) begin
        if (kill_falls && kill_level[w] && sb_part_drained[w] && !sched_warp_active[w]) begin
          exit_wait[w]++;
        end else begin
          exit_wait[w] = 0;
        end
        if (exit_wait[w] == ExitDelay) begin
          kill_level[w] = 1'b0;
          gone[w] = 1'b1;
          launched[w] = 1'b0;
          exit_wait[w] = 0;
          if (relaunch_gap[w] >= 0) relaunch_at[w] = cycle + relaunch_gap[w];
        end
        if (relaunch_at[w] == cycle) begin
          make_program(w, relaunch_kind[w]);
          launch_queue.push_back(w);
          relaunch_at[w] = -1;
          relaunch_gap[w] = -1;
        end
      end

      // launches, one per cycle
      if (launch_valid) begin
        int w;
        w = int'(launch.warp);
        void'(launch_queue.pop_front());
        launch_warp(w);
        simt_sched_active[w] <= '1;
        for (int p = 0; p < NumPredicates - 1; p++) simt_sched_pred[w][p] <= rnd(32'hffff_ffff);
      end
      launch_valid <= launch_queue.size() > 0;
      if (launch_queue.size() > 0) launch <= launch_of(launch_queue[0]);

      // a warp whose kill has fallen is never bound again, and a trapped warp keeps its registers
      if (sched_rfc_bind_valid && gone[sched_rfc_bind_warp]) gone_binds++;
      if (sched_rfc_flush_valid && kill_level[sched_slot_warp[sched_rfc_flush_slot]]) begin
        trapped_flushes++;
        if (sched_rfc_flush_drop)
          fail($sformatf("trapped warp %0d dropped its cache entries",
                         sched_slot_warp[sched_rfc_flush_slot]));
      end

      // longest wait of each warp for a slot while nothing else holds it back
      for (int w = 0; w < W; w++) begin
        if (launched[w] && !exited[w] && !kill_level[w] && !sched_warp_active[w]
            && !sb_sched_wait_long[w] && !simt_sched_wait_long[w] && cycle - launch_cycle[w] > 1)
        begin
          promote_wait[w]++;
          if (promote_wait[w] > promote_wait_max[w]) promote_wait_max[w] = promote_wait[w];
        end else begin
          promote_wait[w] = 0;
        end
      end
      trap_sb_watchdog <= watchdog_request;
      watchdog_request = '0;

      // completions seen by the scoreboard in the cycle that ends now
      for (int b = 0; b < ResultBuses; b++) begin
        if (wb_sb_release_valid[b]) begin
          int w;
          w = int'(wb_sb_release_tag[b].warp);
          record_done[w][release_seq[b]%RecordDepth] = 1'b1;
          if (wb_sb_release_poison[b] && fault_seen[w] < 0) begin
            fault_seen[w] = cycle;
            if (u_sched.pick_any && u_sched.need_control[u_sched.pick_warp]
                && int'(u_sched.pick_warp) == w)
              control_hit_pick++;
            if (u_sched.pick_valid_q && u_sched.pick_control_q && int'(u_sched.pick_warp_q) == w)
              control_hit_select++;
          end
          if (wb_sb_release_poison[b] && program_kind[w] == KindHeadPoison && release_seq[b] == 0)
            pair_release_cycle[w] = cycle;
          if (wb_sb_release_poison[b] && (fault_seq[w] < 0 || release_seq[b] < fault_seq[w])) begin
            fault_seq[w]   = release_seq[b];
            fault_cycle[w] = cycle;
          end
        end
      end

      // entries younger than the oldest fault seen are squashed within two cycles
      for (int w = 0; w < W; w++) begin
        if (launched[w] && fault_seq[w] >= 0 && cycle - fault_cycle[w] >= 3) begin
          for (int q = retired[w]; q < issued[w]; q++) begin
            if (q > fault_seq[w] && !sb_squash[w][q%E])
              fail($sformatf("warp %0d seq %0d not squashed", w, q));
          end
        end
      end
      if (simt_sb_complete_valid) begin
        record_done[simt_sb_complete_warp][complete_seq%RecordDepth] = 1'b1;
      end
      if (collect_sb_drop_valid) record_done[collect_sb_drop_warp][drop_seq%RecordDepth] = 1'b1;

      // issue checks
      if (sched_issue_valid) begin
        int    w;
        inst_t expected;
        w = int'(sched_issue.warp);
        expected = program_inst[w][issued[w]%program_length[w]];
        if (sched_issue.inst !== expected)
          fail($sformatf("warp %0d issued pc %h, expected %h", w, sched_issue.inst.pc, expected.pc
               ));
        if (sched_issue.seq != seq_t'(issued[w]))
          fail($sformatf("warp %0d seq %0d, expected %0d", w, sched_issue.seq, issued[w]));
        if (sched_issue.entry != entry_id_t'(issued[w]))
          fail($sformatf("warp %0d entry %0d", w, sched_issue.entry));
        if (sched_issue.mask != (simt_sched_active[w] & guard_lanes(w, expected)))
          fail($sformatf("warp %0d lane mask %h", w, sched_issue.mask));
        if (!sched_trace_issue_valid || sched_trace_issue.pc != expected.pc
            || sched_trace_issue.seq != sched_issue.seq)
          fail("issue trace record");
        if (exited[w] || kill_level[w]) fail($sformatf("warp %0d issued after it ended", w));
        if (fault_seen[w] >= 0 && cycle > fault_seen[w])
          fail($sformatf("warp %0d issued after its fault was seen", w));
        if (program_kind[w] == KindLoadBehind) behind_issue[issued[w]%program_length[w]] = cycle;
        if (program_kind[w] == KindStoreBehind) store_issue[issued[w]%program_length[w]] = cycle;
        if (program_kind[w] == KindWarWindow) war_issue[issued[w]%program_length[w]] = cycle;
        if (w == last_issue_warp && cycle == last_issue_cycle + 1) back_to_back++;
        last_issue_warp  = w;
        last_issue_cycle = cycle;
        if (program_kind[w] == KindChain && issued[w] > 0 && expected.port != PortCtrl) begin
          int delay;
          delay = cycle - accept_cycle[w][(issued[w]-1)%RecordDepth];
          if (delay > latency_max) latency_max = delay;
          if (delay < latency_min) latency_min = delay;
        end
        check_hazards(w, expected);
        record_inst[w][issued[w]%RecordDepth]   = expected;
        record_mask[w][issued[w]%RecordDepth]   = sched_issue.mask;
        record_poison[w][issued[w]%RecordDepth] = program_poison[w][issued[w]%program_length[w]];
        record_done[w][issued[w]%RecordDepth]   = expected.fault;
        if (first_issue[w] < 0) first_issue[w] = cycle;
        idle_active[w] = 0;

        if (inst_needs_collector(expected)) begin
          int slot;
          slot = -1;
          for (int c = C - 1; c >= 0; c--) if (!coll_valid[c]) slot = c;
          if (slot < 0) begin
            fail("issue with no free collector");
          end else begin
            coll_valid[slot] = 1'b1;
            coll_request[slot] = 1'b0;
            coll_warp[slot] = w;
            coll_seq[slot] = issued[w];
            coll_inst[slot] = expected;
            for (int i = 0; i < NumSources; i++) coll_pending[slot][i] = expected.src_valid[i];
          end
        end else if (expected.port == PortCtrl && !expected.fault) begin
          if (control_busy[w])
            fail($sformatf("warp %0d control issued while one is in progress", w));
          control_busy[w] = 1'b1;
          control_seq[w] = issued[w];
          control_done_at[w] = cycle +
              (expected.opcode == OpBar ? 10 + int'(rnd(30)) : 1 + int'(rnd(4)));
        end
        issued[w]++;
      end

      // retire records in program order
      if (sb_trace_retire_valid) begin
        int w;
        int s;
        bit expect_squash;
        w = int'(sb_trace_retire.warp);
        s = retired[w];
        if (sb_trace_retire.seq != seq_t'(s))
          fail($sformatf("warp %0d retired seq %0d, expected %0d", w, sb_trace_retire.seq, s));
        if (s >= issued[w]) fail($sformatf("warp %0d retired an unissued instruction", w));
        if (!record_done[w][s%RecordDepth])
          fail($sformatf("warp %0d retired seq %0d before completion", w, s));
        expect_squash = 1'b0;
        for (int o = 0; o <= s; o++) if (record_poison[w][o%RecordDepth]) expect_squash = 1'b1;
        if (program_kind[w] != KindLoop && sb_trace_retire.squashed != expect_squash)
          fail($sformatf("warp %0d seq %0d squashed %0b", w, s, sb_trace_retire.squashed));
        retired[w]++;
      end

      // two warps of a pair that request a trap grant in the same cycle, as the checker counts them
      for (int w = 0; w < W; w += 2) begin
        if (u_scoreboard.u_retire.u_orw_scoreboard_retire_chk.trap_request[w]
            && u_scoreboard.u_retire.u_orw_scoreboard_retire_chk.trap_request[w+1]
            && pair_request_cycle[w] < 0) begin
          pair_request_cycle[w]   = cycle;
          pair_request_cycle[w+1] = cycle;
        end
      end

      // trap events
      if (sb_trap_event_valid) begin
        int w;
        w = int'(sb_trap_event.warp);
        trap_events[w]++;
        trap_seen[w]  = sb_trap_event;
        trap_cycle[w] = cycle;
        kill_level[w] = 1'b1;
      end

      // decode: a two-entry buffer per warp, popped at select and refilled one entry at a time
      if (sched_decode_pop_valid) begin
        int w;
        w = int'(sched_decode_pop_warp);
        if (buffered[w] > 0 && !kill_level[w]) begin
          popped[w]++;
          buffered[w]--;
        end
      end
      for (int w = 0; w < W; w++) begin
        bit more;
        more = launched[w] && !kill_level[w] && (program_loops[w] || fetched[w] < program_length[w]);
        if (kill_level[w]) begin
          buffered[w] = 0;
          fetched[w]  = popped[w];
        end else if (buffered[w] < 2 && more && !stalled[w] && sched_fetch_eligible[w]) begin
          if (refill_wait[w] > 0) begin
            refill_wait[w]--;
          end else begin
            inst_t fetched_inst;
            fetched_inst = program_inst[w][fetched[w]%program_length[w]];
            fetched[w]++;
            buffered[w]++;
            refill_wait[w] = int'(rnd(3));
            // fetch stops behind a redirecting instruction until it completes
            if (fetched_inst.opcode inside {OpBra, OpBsync, OpBar, OpExit}) stalled[w] = 1'b1;
          end
        end
        decode_sched_head_valid[w] <= buffered[w] > 0;
        decode_sched_head[w] <= program_inst[w][popped[w]%program_length[w]];
        decode_sched_next_valid[w] <= buffered[w] > 1;
        decode_sched_next[w] <= program_inst[w][(popped[w]+1)%program_length[w]];
        decode_sb_next_pc[w] <= program_pc(w, popped[w] % program_length[w]);
        warp_kill[w] <= kill_level[w];
      end

      // stack unit: control completions, one per cycle
      simt_sb_complete_valid <= 1'b0;
      begin
        bit done;
        done = 1'b0;
        for (int w = 0; w < W; w++) begin
          if (!done && control_busy[w] && cycle >= control_done_at[w]) begin
            inst_t inst;
            done = 1'b1;
            inst = record_inst[w][control_seq[w]%RecordDepth];
            control_busy[w] = 1'b0;
            simt_sb_complete_valid <= 1'b1;
            simt_sb_complete_warp  <= warp_id_t'(w);
            simt_sb_complete_entry <= entry_id_t'(control_seq[w]);
            simt_sb_complete_fault <= 1'b0;
            complete_seq = control_seq[w];
            stalled[w]   = 1'b0;
            if (inst.opcode == OpExit) begin
              exited[w] = 1'b1;
              exit_cycle[w] = cycle;
              simt_sched_active[w] <= '0;
            end
          end
        end
      end
      for (int w = 0; w < W; w++) begin
        simt_sched_wait[w] <= control_busy[w] || (sched_issue_valid && int'(sched_issue.warp) == w
                                                  && sched_issue.inst.port == PortCtrl);
        simt_sched_wait_long[w] <= control_busy[w]
            && record_inst[w][control_seq[w]%RecordDepth].opcode == OpBar;
      end

      // collectors: source reads, squash drops, dispatch and grants
      drop_valid = '0;
      credit_drop = '0;
      grant = '0;
      for (int c = 0; c < C; c++) begin
        if (coll_valid[c]) begin
          int port;
          port = shared_of(coll_inst[c]);
          // one squashed instruction is dropped per cycle, lowest collector first
          if (sb_squash[coll_warp[c]][entry_id_t'(coll_seq[c])] && drop_valid == '0 && rnd(
                  2
              ) == 0) begin
            drop_valid[c] = 1'b1;
            drop_seq = coll_seq[c];
            collect_sb_drop_warp  <= warp_id_t'(coll_warp[c]);
            collect_sb_drop_entry <= entry_id_t'(coll_seq[c]);
            if (port >= 0) credit_drop[port] = 1'b1;
          end else begin
            bit all_read;
            all_read = 1'b1;
            for (int i = 0; i < NumSources; i++) begin
              if (program_kind[coll_warp[c]] == KindWarWindow) begin
                // the report of cycle I + war_read_delay is the first to show the sources read
                if (cycle >= war_issue[0] + war_read_delay - 1) coll_pending[c][i] = 1'b0;
              end else if (coll_pending[c][i] && rnd(2) == 0) begin
                coll_pending[c][i] = 1'b0;
              end
              all_read &= !coll_pending[c][i];
            end
            if (all_read && !coll_request[c]) begin
              coll_request[c]  = 1'b1;
              coll_grant_at[c] = cycle + (port >= 0 ? int'(rnd(8)) : (rnd(4) == 0 ? 1 : 0));
              // bursts of port backpressure fill the collectors
              if (port < 0 && cycle % 512 < 64) coll_grant_at[c] = cycle + 64 - cycle % 512;
            end
            // a shared port grants one instruction of the partition per cycle
            if (coll_request[c] && cycle >= coll_grant_at[c] && !(port >= 0 && grant[port])) begin
              int slot;
              int s;
              slot = -1;
              for (int r = MaxResults - 1; r >= 0; r--) if (!result_valid[r]) slot = r;
              s = coll_seq[c];
              if (slot >= 0) begin
                result_valid[slot] = 1'b1;
                result_warp[slot] = coll_warp[c];
                result_seq[slot] = s;
                result_bus[slot] = bus_of(coll_inst[c]);
                result_poison[slot] = record_poison[coll_warp[c]][s%RecordDepth];
                result_held[slot] = program_kind[coll_warp[c]] == KindHeadPoison && s == 0;
                if (program_kind[coll_warp[c]] inside {
                        KindPoison,
                        KindPoisonBehind,
                        KindStoreBehind,
                        KindPredicateBehind,
                        KindRegisterBehind,
                        KindLoadUse
                    })
                  result_due[slot] = cycle
                    + program_latency[coll_warp[c]][s % program_length[coll_warp[c]]];
                else result_due[slot] = cycle + latency_of(coll_inst[c]);
                if (result_held[slot]) result_due[slot] = cycle + TestCycleLimit;
                if (port >= 0) grant[port] = 1'b1;
                coll_valid[c] = 1'b0;
              end
            end
          end
        end
      end
      for (int p = 0; p < NumSharedPorts; p++) begin
        int waiting;
        waiting = 0;
        for (int c = 0; c < C; c++) if (coll_valid[c] && shared_of(coll_inst[c]) == p) waiting++;
        if (waiting > int'(port_credits(p)))
          fail($sformatf("more ungranted instructions than credits on shared port %0d", p));
      end
      collect_sb_drop_valid <= |drop_valid;
      // the arbiter returns a dropped instruction's credit with its grants
      arb_sched_grant <= grant | credit_drop;
      arb_sched_last_grant <= grant;
      collect_sched_credit_return <= credit_drop;
      free = 0;
      for (int c = 0; c < C; c++) begin
        collect_sb_war_valid[c] <= coll_valid[c] && !drop_valid[c];
        collect_sb_war_warp[c]  <= warp_id_t'(coll_warp[c]);
        for (int i = 0; i < NumSources; i++) begin
          collect_sb_war_reg[c][i] <= coll_inst[c].src[i];
          collect_sb_war_pending[c][i] <= coll_valid[c] && coll_pending[c][i];
        end
        if (!coll_valid[c] || drop_valid[c]) free++;
      end
      collect_sched_free_count <= FreeCountWidth'(free);
      for (int c = 0; c < C; c++) if (drop_valid[c]) coll_valid[c] = 1'b0;

      // held results of a pair are accepted together, one pair a cycle, and ahead of others on their bus
      begin
        bit paired;
        paired = 1'b0;
        for (int first = 0; first < MaxResults && !paired; first++) begin
          if (!result_valid[first] || !result_held[first] || result_due[first] <= cycle + 1)
            continue;
          for (int second = 0; second < MaxResults; second++) begin
            if (result_valid[second] && result_held[second] && result_due[second] > cycle + 1
                && result_warp[second] == (result_warp[first] ^ 1)) begin
              result_due[first] = cycle + 1;
              result_due[second] = cycle + 1;
              paired = 1'b1;
              break;
            end
          end
        end
      end

      // write-back: acceptance with an early wake-up, stage 1 lookup that may wait, then release
      release_valid = '0;
      wake_valid = '0;
      stall_valid = '0;
      for (int b = 0; b < ResultBuses; b++) begin
        if (stage_valid[b] && !wake_always && rnd(16) == 0) begin
          stall_valid[b] = 1'b1;
          wb_sb_stall_tag[b] <= wb_sb_lookup_tag[b];
        end else if (stage_valid[b]) begin
          inst_t inst;
          inst = record_inst[stage_warp[b]][stage_seq[b]%RecordDepth];
          if (sb_wb_lookup_dst_valid[b] != (inst.dst_valid && !inst.fault)
              || (inst.dst_valid && sb_wb_lookup_dst[b] != inst.dst)
              || sb_wb_lookup_dst_predicate[b] != inst.dst_predicate)
            fail($sformatf("lookup of warp %0d seq %0d", stage_warp[b], stage_seq[b]));
          release_valid[b] = 1'b1;
          release_seq[b]   = stage_seq[b];
          wb_sb_release_tag[b] <= wb_sb_lookup_tag[b];
          wb_sb_release_poison[b] <= stage_poison[b] &&
              !sb_squash[wb_sb_lookup_tag[b].warp][wb_sb_lookup_tag[b].entry];
          stage_valid[b] = 1'b0;
        end
        if (accept_valid[b] && !stage_valid[b]) begin
          tag_t tag;
          tag = '0;
          tag.warp = warp_id_t'(accept_warp[b]);
          tag.entry = entry_id_t'(accept_seq[b]);
          wb_sb_lookup_tag[b] <= tag;
          stage_valid[b] = 1'b1;
          stage_warp[b] = accept_warp[b];
          stage_seq[b] = accept_seq[b];
          stage_poison[b] = accept_poison[b];
          accept_valid[b] = 1'b0;
        end
        if (!accept_valid[b]) begin
          int pick;
          pick = -1;
          for (int r = 0; r < MaxResults; r++) begin
            if (result_valid[r] && result_bus[r] == b && cycle >= result_due[r]
                && (pick < 0 || (result_held[r] && !result_held[pick])
                    || (result_held[r] == result_held[pick] && result_due[r] < result_due[pick])))
              pick = r;
          end
          if (pick >= 0) begin
            tag_t tag;
            tag = '0;
            tag.warp = warp_id_t'(result_warp[pick]);
            tag.entry = entry_id_t'(result_seq[pick]);
            accept_valid[b] = 1'b1;
            accept_warp[b] = result_warp[pick];
            accept_seq[b] = result_seq[pick];
            accept_poison[b] = result_poison[pick];
            accept_cycle[result_warp[pick]][result_seq[pick]%RecordDepth] = cycle + 1;
            result_valid[pick] = 1'b0;
            if (!wake_never && (wake_always || rnd(4) != 0)) begin
              wake_valid[b] = 1'b1;
              wb_sb_wake_tag[b] <= tag;
            end
          end
        end
      end
      wb_sb_release_valid <= release_valid;
      wb_sb_wake_valid <= wake_valid;
      wb_sb_stall_valid <= stall_valid;

      // every chain warp issues within the promotion bound of its launch
      for (int w = 0; w < W; w++) begin
        if (program_kind[w] == KindChain && launched[w] && first_issue[w] < 0
            && cycle - launch_cycle[w] == PromotionBound + 1)
          fail($sformatf("warp %0d not issued %0d cycles after launch", w, PromotionBound));
      end

      // warps that stay active but wait too long for an issue
      for (int w = 0; w < W; w++) begin
        // a wait for the chain's own result does not count
        if (program_kind[w] == KindChain && launched[w] && !exited[w] && sched_fetch_eligible[w]
            && !control_busy[w] && !(sched_issue_valid && int'(sched_issue.warp) == w)
            && !result_pending(
                w
            )) begin
          idle_active[w]++;
          if (idle_active[w] == ActiveIssueGap)
            fail($sformatf("active warp %0d waited %0d cycles for issue", w, ActiveIssueGap));
        end else begin
          idle_active[w] = 0;
        end
      end
    end
  end

  // pending entries of every warp, kept from the scoreboard's port events
  localparam int RegisterCount = 2 ** RegWidth;
  localparam int IssueReadWindow = 2;

  bit                        shadow_used            [W] [                E];
  inst_t                     shadow_inst            [W] [                E];
  int                        shadow_seq             [W] [                E];
  bit                        shadow_done            [W] [                E];
  bit                        shadow_woken           [W] [                E];
  int                        shadow_complete_cycle  [W] [                E];
  int                        shadow_issued          [W];
  int                        shadow_retired         [W];
  bit                        shadow_launched        [W];
  int                        shadow_launch_cycle    [W];
  bit                        shadow_open            [W];
  logic  [RegisterCount-1:0] shadow_unread          [W];
  logic  [RegisterCount-1:0] shadow_issue_sources   [W] [IssueReadWindow+1];
  int                        shadow_cycle;
  bit                        expect_live            [W];
  bit                        expect_known           [W];
  bit                        expect_keep            [W];
  bit                        expect_drop            [W];
  int                        event_issue            [W] [       MaxProgram];
  int                        event_wake             [W] [       MaxProgram];
  int                        event_release          [W] [       MaxProgram];
  int                        head_ready_checks;
  int                        head_blocked_checks;
  int                        head_open_checks;
  int                        open_retire_checks;
  int                        open_completion_checks;
  int                        seed_compared;
  int                        seed_open;
  int                        guard_other_free;
  int                        source_neighbour_free;

  // an older instruction that has not completed blocks the head
  function automatic bit entry_blocks(inst_t head, inst_t older, bit woken);
    bit blocks;
    bit writes;
    blocks = 1'b0;
    writes = older.dst_valid && !older.fault;
    if (writes && !older.dst_predicate) begin
      for (int i = 0; i < NumSources; i++) begin
        if (!woken && head.src_valid[i] && head.src[i] == older.dst) blocks = 1'b1;
      end
      if (head.dst_valid && !head.dst_predicate && head.dst == older.dst) blocks = 1'b1;
    end
    if (writes && older.dst_predicate) begin
      if (!woken && head.guard != PredTrue && head.guard == older.dst[PredWidth-1:0]) blocks = 1'b1;
      if (!woken && head.pred_src_valid && head.pred_src == older.dst[PredWidth-1:0]) blocks = 1'b1;
      if (head.dst_valid && head.dst_predicate && head.dst == older.dst) blocks = 1'b1;
    end
    if (older.port == PortCtrl) blocks = 1'b1;
    if (head.is_store && older.port inside {PortAlu, PortFma, PortSfu, PortMedia}) blocks = 1'b1;
    return blocks;
  endfunction

  // Ready of the head under the scoreboard rules. The variants retire the oldest entry or not, and
  // count a completion by the stack unit or a drop in this cycle or not. The sources of the
  // instructions issued in the last IssueReadWindow cycles are unread whatever the collectors
  // report.
  function automatic bit head_ready(int warp, bit drop_oldest, bit count_completions);
    inst_t                     head;
    int                        valid_count;
    bit                        blocked;
    logic  [RegisterCount-1:0] unread;
    head = decode_sched_head[warp];
    valid_count = 0;
    blocked = 1'b0;
    for (int e = 0; e < E; e++) begin
      bit pending;
      if (!shadow_used[warp][e]) continue;
      if (drop_oldest && e == shadow_retired[warp] % E) continue;
      valid_count++;
      pending = !shadow_done[warp][e]
          || (!count_completions && shadow_complete_cycle[warp][e] == shadow_cycle);
      if (pending && entry_blocks(head, shadow_inst[warp][e], shadow_woken[warp][e]))
        blocked = 1'b1;
    end
    if (sched_issue_valid && int'(sched_issue.warp) == warp) begin
      valid_count++;
      if (entry_blocks(head, sched_issue.inst, 1'b0)) blocked = 1'b1;
    end
    unread = shadow_unread[warp];
    for (int d = 0; d <= IssueReadWindow; d++) unread |= shadow_issue_sources[warp][d];
    if (head.dst_valid && !head.dst_predicate && unread[head.dst]) blocked = 1'b1;
    if (head.fault) return valid_count < E;
    if (head.opcode == OpBar) return valid_count == 0;
    return valid_count < E && !blocked;
  endfunction

  function automatic bit neighbours(reg_idx_t first, reg_idx_t second);
    return first + 1'b1 == second || second + 1'b1 == first;
  endfunction

  // free heads behind a pending write of another predicate or of a neighbouring register
  function automatic void count_neighbours(int warp);
    inst_t head;
    head = decode_sched_head[warp];
    for (int e = 0; e < E; e++) begin
      inst_t older;
      older = shadow_inst[warp][e];
      if (!shadow_used[warp][e] || shadow_done[warp][e] || shadow_woken[warp][e]) continue;
      if (!older.dst_valid || older.fault) continue;
      if (older.dst_predicate && head.guard != PredTrue && head.guard != older.dst[PredWidth-1:0])
        guard_other_free++;
      if (!older.dst_predicate) begin
        for (int i = 0; i < NumSources; i++) begin
          if (head.src_valid[i] && neighbours(head.src[i], older.dst)) source_neighbour_free++;
        end
      end
    end
  endfunction

  function automatic void clear_shadow(int warp);
    for (int e = 0; e < E; e++) begin
      shadow_used[warp][e]  = 1'b0;
      shadow_done[warp][e]  = 1'b0;
      shadow_woken[warp][e] = 1'b0;
    end
    for (int s = 0; s < MaxProgram; s++) begin
      event_issue[warp][s]   = -1;
      event_wake[warp][s]    = -1;
      event_release[warp][s] = -1;
    end
    shadow_issued[warp]  = 0;
    shadow_retired[warp] = 0;
    shadow_open[warp]    = 1'b0;
  endfunction

  // The ready registered at the end of a cycle reflects that cycle's check, which already counts
  // its releases, wake-ups and stall reports. A check whose outcome depends on a timing that the
  // scoreboard rules leave open is not compared: a retire counted in the cycle before its record,
  // and a stack-unit completion or drop counted in its own cycle.
  always @(posedge clk) begin
    shadow_cycle++;
    if (!rst_n) begin
      for (int w = 0; w < W; w++) begin
        clear_shadow(w);
        shadow_launched[w] = 1'b0;
        expect_live[w] = 1'b0;
        expect_known[w] = 1'b0;
        shadow_unread[w] = '0;
        for (int d = 0; d <= IssueReadWindow; d++) shadow_issue_sources[w][d] = '0;
      end
    end else begin
      int retire_warp;

      // compare the check of the cycle before
      retire_warp = sb_trace_retire_valid ? int'(sb_trace_retire.warp) : -1;
      for (int w = 0; w < W; w++) begin
        bit expected;
        bit settled;
        expected = expect_keep[w];
        settled  = expect_known[w] && (w != retire_warp || expect_keep[w] == expect_drop[w]);
        if (!expect_live[w]) begin
          continue;
        end else if (!settled) begin
          head_open_checks++;
          if (!expect_known[w]) open_completion_checks++;
          else open_retire_checks++;
        end else if (sb_sched_ready[w] != expected) begin
          fail($sformatf(
               "warp %0d head pc %h reported %s",
               w,
               decode_sched_head[w].pc,
               expected ? "waiting with no hazard" : "ready over a hazard"
               ));
        end else if (expected) begin
          head_ready_checks++;
        end else begin
          head_blocked_checks++;
        end
      end

      // retire, completions, wake-ups and stall reports
      if (retire_warp >= 0) begin
        int e;
        e = shadow_retired[retire_warp] % E;
        if (!shadow_used[retire_warp][e]
            || sb_trace_retire.seq != seq_t'(shadow_seq[retire_warp][e]))
          fail($sformatf("warp %0d retire out of order", retire_warp));
        shadow_used[retire_warp][e] = 1'b0;
        shadow_retired[retire_warp]++;
      end
      for (int b = 0; b < ResultBuses; b++) begin
        int w;
        int e;
        w = int'(wb_sb_release_tag[b].warp);
        e = int'(wb_sb_release_tag[b].entry);
        if (wb_sb_release_valid[b]) begin
          shadow_done[w][e] = 1'b1;
          shadow_complete_cycle[w][e] = -1;
          if (shadow_seq[w][e] < MaxProgram) event_release[w][shadow_seq[w][e]] = shadow_cycle;
          if (wb_sb_release_poison[b]) shadow_open[w] = 1'b1;
        end
        w = int'(wb_sb_wake_tag[b].warp);
        e = int'(wb_sb_wake_tag[b].entry);
        if (wb_sb_wake_valid[b] && !shadow_done[w][e]) begin
          shadow_woken[w][e] = 1'b1;
          if (shadow_seq[w][e] < MaxProgram) event_wake[w][shadow_seq[w][e]] = shadow_cycle;
        end
        if (wb_sb_stall_valid[b])
          shadow_woken[wb_sb_stall_tag[b].warp][wb_sb_stall_tag[b].entry] = 1'b0;
      end
      if (simt_sb_complete_valid) begin
        shadow_done[simt_sb_complete_warp][simt_sb_complete_entry] = 1'b1;
        shadow_complete_cycle[simt_sb_complete_warp][simt_sb_complete_entry] = shadow_cycle;
        if (simt_sb_complete_fault) shadow_open[simt_sb_complete_warp] = 1'b1;
      end
      if (collect_sb_drop_valid) begin
        shadow_done[collect_sb_drop_warp][collect_sb_drop_entry] = 1'b1;
        shadow_complete_cycle[collect_sb_drop_warp][collect_sb_drop_entry] = shadow_cycle;
      end

      // unread sources of the issuing instruction and of the collectors
      for (int w = 0; w < W; w++) begin
        for (int d = IssueReadWindow; d > 0; d--) begin
          shadow_issue_sources[w][d] = shadow_issue_sources[w][d-1];
        end
        shadow_issue_sources[w][0] = '0;
        shadow_unread[w] = '0;
      end
      if (sched_issue_valid) begin
        for (int i = 0; i < NumSources; i++) begin
          if (sched_issue.inst.src_valid[i])
            shadow_issue_sources[sched_issue.warp][0][sched_issue.inst.src[i]] = 1'b1;
        end
      end
      for (int c = 0; c < C; c++) begin
        for (int i = 0; i < NumSources; i++) begin
          if (collect_sb_war_valid[c] && collect_sb_war_pending[c][i])
            shadow_unread[collect_sb_war_warp[c]][collect_sb_war_reg[c][i]] = 1'b1;
        end
      end

      // launches, and warps whose fault, kill or watchdog leaves their ready open
      if (launch_valid && warp_in_partition(launch.warp, 1'b0)) begin
        int w;
        w = int'(local_warp(launch.warp, 1'b0));
        clear_shadow(w);
        shadow_launched[w] = 1'b1;
        shadow_launch_cycle[w] = shadow_cycle;
      end
      for (int w = 0; w < W; w++) begin
        if (warp_kill[w] || trap_sb_watchdog[w] || sb_sched_fault[w] || sb_sched_stopped[w])
          shadow_open[w] = 1'b1;
      end

      // check of this cycle
      for (int w = 0; w < W; w++) begin
        bit settled;
        expect_keep[w] = head_ready(w, 1'b0, 1'b1);
        expect_drop[w] = head_ready(w, 1'b1, 1'b1);
        settled = head_ready(w, 1'b0, 1'b0) == expect_keep[w] &&
            head_ready(w, 1'b1, 1'b0) == expect_drop[w];
        expect_live[w] = shadow_launched[w] && !shadow_open[w] && decode_sched_head_valid[w]
            && shadow_cycle - shadow_launch_cycle[w] > 1
            && !(sched_issue_valid && int'(sched_issue.warp) == w && sched_issue.inst.fault);
        expect_known[w] = expect_live[w] && settled;
        if (expect_known[w] && expect_keep[w]) count_neighbours(w);
      end

      // the issuing instruction takes the tail entry
      if (sched_issue_valid) begin
        int w;
        int e;
        w = int'(sched_issue.warp);
        e = int'(sched_issue.entry);
        if (shadow_used[w][e]) fail($sformatf("warp %0d issued onto entry %0d in use", w, e));
        shadow_used[w][e] = 1'b1;
        shadow_inst[w][e] = sched_issue.inst;
        shadow_seq[w][e] = shadow_issued[w];
        shadow_done[w][e] = sched_issue.inst.fault;
        shadow_woken[w][e] = 1'b0;
        shadow_complete_cycle[w][e] = -1;
        if (shadow_issued[w] < MaxProgram) event_issue[w][shadow_issued[w]] = shadow_cycle;
        shadow_issued[w]++;
      end
    end
  end

  // test sequences
  // launches queued during reset start in the first cycle after it
  task automatic reset_and_start(int cycles, program_kind_e kinds[W], int count);
    rst_n <= 1'b0;
    @(posedge clk);
    kill_level = '0;
    clear_models();
    launch_queue.delete();
    for (int w = 0; w < count; w++) begin
      make_program(w, kinds[w]);
      launch_queue.push_back(w);
    end
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  function automatic bit all_finished(int count);
    for (int w = 0; w < count; w++) begin
      if (program_kind[w] == KindLoop) continue;
      if (!exited[w] && !kill_level[w] && !gone[w]) return 1'b0;
      if (retired[w] != issued[w]) return 1'b0;
      if (!sb_part_drained[w]) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic wait_finished(string name, int count);
    int start;
    start = cycle;
    while (!all_finished(
        count
    )) begin
      @(posedge clk);
      if (cycle - start > TestCycleLimit) begin
        fail($sformatf("%s: cycle limit reached", name));
        for (int w = 0; w < count; w++)
        $display(
            "  warp %0d kind %0d issued %0d retired %0d exited %0b",
            w,
            program_kind[w],
            issued[w],
            retired[w],
            exited[w]
        );
        return;
      end
    end
    repeat (4) @(posedge clk);
    $display("%s: done in %0d cycles", name, cycle - start);
    $display("  stall cycles: none %0d stack %0d buffer %0d scoreboard %0d credit %0d",
             stall_count[0], stall_count[1], stall_count[2], stall_count[3], stall_count[4]);
    $display("  stall cycles: collector %0d cancel %0d other %0d", stall_count[5], stall_count[6],
             stall_count[7]);
    for (int r = 0; r < 8; r++) stall_count[r] = 0;
    $display("  head checks: ready %0d, waiting %0d, open %0d", head_ready_checks,
             head_blocked_checks, head_open_checks);
    $display("  free heads behind a write of another predicate %0d, of a neighbouring register %0d",
             guard_other_free, source_neighbour_free);
    seed_compared += head_ready_checks + head_blocked_checks;
    seed_open += head_open_checks;
    head_ready_checks = 0;
    head_blocked_checks = 0;
    head_open_checks = 0;
    guard_other_free = 0;
    source_neighbour_free = 0;
  endtask

  // first cycle in which the scoreboard counts the entry as woken or done
  function automatic int ready_event(int seq);
    return event_wake[0][seq] >= 0 ? event_wake[0][seq] : event_release[0][seq];
  endfunction

  // instruction 2 waits only for instruction 1, instruction 3 for instruction 0
  task automatic check_behind(string name);
    int producer;
    int free_at;
    int blocked_at;
    producer = ready_event(0);
    free_at = ready_event(1) + 3;
    blocked_at = producer + 3;
    $display("  free instruction issued at %0d, aimed %0d, waiting one at %0d, aimed %0d",
             event_issue[0][2], free_at, event_issue[0][3], blocked_at);
    if (producer < 0 || ready_event(1) < 0) fail($sformatf("%s: a producer was not seen", name));
    if (event_issue[0][2] != free_at || event_issue[0][2] >= producer)
      fail($sformatf("%s: the free instruction missed its cycle", name));
    if (event_issue[0][3] != blocked_at)
      fail($sformatf("%s: the waiting instruction missed its cycle", name));
  endtask

  // each pair of warps below count requested its trap in one cycle and got its own record, the
  // lower warp first as the trap grant takes the lowest requester
  task automatic check_pairs(string name, int count, cause_e cause);
    int met;
    met = 0;
    for (int w = 0; w < count; w++) begin
      if (trap_events[w] != 1 || trap_seen[w].cause != cause)
        fail($sformatf(
             "%s: warp %0d has %0d trap events, cause %0d",
             name,
             w,
             trap_events[w],
             trap_seen[w].cause
             ));
      if (cause == CausePoison && (trap_seen[w].pc != program_pc(
              w, 0
          ) || trap_seen[w].mask != record_mask[w][0]))
        fail($sformatf(
             "%s: warp %0d record pc %h mask %h", name, w, trap_seen[w].pc, trap_seen[w].mask));
      if (retired[w] != issued[w] || !sb_part_drained[w])
        fail($sformatf("%s: warp %0d not drained", name, w));
    end
    for (int w = 0; w < count; w += 2) begin
      if (cause == CausePoison && pair_release_cycle[w] != pair_release_cycle[w+1])
        fail($sformatf(
             "%s: warps %0d and %0d released in cycles %0d and %0d",
             name,
             w,
             w + 1,
             pair_release_cycle[w],
             pair_release_cycle[w+1]
             ));
      if (pair_request_cycle[w] < 0)
        fail($sformatf(
             "%s: warps %0d and %0d never requested a trap in the same cycle", name, w, w + 1));
      else met++;
      if (trap_cycle[w] < 0 || trap_cycle[w] >= trap_cycle[w+1])
        fail($sformatf(
             "%s: trap events of warps %0d and %0d in cycles %0d and %0d",
             name,
             w,
             w + 1,
             trap_cycle[w],
             trap_cycle[w+1]
             ));
    end
    $display("  %0d of %0d pairs requested their traps in one cycle", met, count / 2);
  endtask

  // The movi is free in the first check that sees the iadd's sources neither in the read window
  // of its issue nor in the collector's report, and it issues three cycles later.
  task automatic check_war_window(string name);
    int free_at;
    free_at = war_issue[0] + (war_read_delay > IssueReadWindow + 1 ?
                              war_read_delay : IssueReadWindow + 1);
    $display("  reader issued at %0d, writer ready at %0d, aimed %0d, issued at %0d, aimed %0d",
             war_issue[0], war_ready_cycle, free_at + 1, war_issue[1], free_at + 3);
    if (war_ready_cycle != free_at + 1)
      fail($sformatf("%s: the writer's ready missed its cycle", name));
    if (war_issue[1] != free_at + 3) fail($sformatf("%s: the writer missed its issue cycle", name));
  endtask

  // launch one warp after reset and wait until the testbench has taken the launch
  task automatic launch_now(int warp, program_kind_e kind);
    make_program(warp, kind);
    launch_queue.push_back(warp);
    while (launch_queue.size() > 0) @(posedge clk);
  endtask

  task automatic wait_exit(string name, int warp);
    int start;
    start = cycle;
    while (!(exited[warp] && retired[warp] == issued[warp] && sb_part_drained[warp])) begin
      @(posedge clk);
      if (cycle - start > TestCycleLimit) begin
        fail($sformatf("%s: warp %0d did not exit", name, warp));
        return;
      end
    end
  endtask

  task automatic wait_gone(string name, int warp);
    int start;
    start = cycle;
    while (!gone[warp]) begin
      @(posedge clk);
      if (cycle - start > TestCycleLimit) begin
        fail($sformatf("%s: the kill of warp %0d never fell", name, warp));
        return;
      end
    end
    if (trap_events[warp] != 1 || trap_seen[warp].cause != CauseIllegal)
      fail($sformatf("%s: warp %0d has %0d trap events, cause %0d", name, warp, trap_events[warp],
                     trap_seen[warp].cause));
  endtask

  program_kind_e kinds[W];

  int unsigned   seed;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rnd_state = 64'h0123_4567_89ab_cdef ^ (64'(seed - 1) * 64'h9e37_79b9_7f4a_7c15);
    if (rnd_state == '0) $fatal(1, "seed %0d gives an empty random state", seed);
    errors = 0;
    for (int r = 0; r < 8; r++) stall_count[r] = 0;
    head_ready_checks = 0;
    head_blocked_checks = 0;
    head_open_checks = 0;
    open_retire_checks = 0;
    open_completion_checks = 0;
    seed_compared = 0;
    seed_open = 0;
    guard_other_free = 0;
    source_neighbour_free = 0;
    shadow_cycle = 0;
    wake_never = 1'b0;
    back_to_back = 0;
    control_hit_pick = 0;
    control_hit_select = 0;
    wake_always = 1'b0;
    last_issue_warp = -1;
    last_issue_cycle = 0;
    cycle = 0;
    watchdog_request = '0;
    kill_falls = 1'b0;
    ctrl = '0;
    ctrl.rfc_enable = 1'b1;
    ctrl.quantum = 16'(Quantum);
    ctrl.watchdog_limit = '1;
    rst_n = 1'b0;

    // random traffic on every warp, hazards checked on every issue
    for (int w = 0; w < W; w++) kinds[w] = KindRandom;
    reset_and_start(3, kinds, W);
    wait_finished("random", W);

    // reset in mid-traffic, then traffic again from the first cycle after reset
    reset_and_start(2, kinds, W);
    repeat (400) @(posedge clk);
    reset_and_start(2, kinds, W);
    wait_finished("reset in traffic", W);

    // poisoned fma returns before the poisoned older load
    kinds[0] = KindPoison;
    kinds[1] = KindPoisonBehind;
    for (int w = 2; w < W; w++) kinds[w] = KindRandom;
    reset_and_start(2, kinds, 4);
    wait_finished("poison", 4);
    if (trap_events[0] != 1) fail($sformatf("poison: %0d trap events", trap_events[0]));
    if (trap_seen[0].pc != 32'h100 || trap_seen[0].cause != CausePoison
        || trap_seen[0].mask != record_mask[0][0])
      fail($sformatf("poison: record pc %h cause %0d", trap_seen[0].pc, trap_seen[0].cause));
    if (trap_events[1] != 1 || trap_seen[1].pc != program_pc(1, 1))
      fail("poison: record of the fault behind the head");
    for (int w = 2; w < 4; w++) if (trap_events[w] != 0) fail("poison: trap on a healthy warp");

    // eight endless loops ahead of sixteen chains
    for (int w = 0; w < W; w++) kinds[w] = w < ActiveSlots ? KindLoop : KindChain;
    reset_and_start(2, kinds, W);
    wait_finished("endless loops", W);
    for (int w = ActiveSlots; w < W; w++) begin
      if (first_issue[w] < 0 || first_issue[w] - launch_cycle[w] > PromotionBound)
        fail($sformatf(
             "loops: warp %0d first issue after %0d cycles", w, first_issue[w] - launch_cycle[w]));
      if (trap_events[w] != 0) fail("loops: trap on a healthy warp");
    end

    if (back_to_back == 0) fail("loops: no warp issued in consecutive cycles");
    $display("  back-to-back issues: %0d", back_to_back);

    // the watchdog ends the loops with one record each
    for (int w = 0; w < ActiveSlots; w++) begin
      watchdog_request[w] = 1'b1;
      repeat (2) @(posedge clk);
    end
    repeat (2000) @(posedge clk);
    for (int w = 0; w < ActiveSlots; w++) begin
      if (trap_events[w] != 1 || trap_seen[w].cause != CauseWatchdog)
        fail($sformatf("watchdog: warp %0d events %0d", w, trap_events[w]));
      if (retired[w] != issued[w] || !sb_part_drained[w])
        fail($sformatf("watchdog: warp %0d not drained", w));
    end

    // a fault seen while control instructions of the warp are in the pick and select stages
    for (int w = 0; w < W; w++) kinds[w] = KindFaultControl;
    for (int round = 0; round < 8; round++) begin
      reset_and_start(2, kinds, W);
      wait_finished("fault at control", W);
      for (int w = 0; w < W; w++) begin
        if (trap_events[w] != 1 || trap_seen[w].pc != program_pc(w, 0))
          fail($sformatf("fault at control: warp %0d events %0d", w, trap_events[w]));
      end
    end
    $display("  fault seen with a control instruction in pick %0d, in select %0d",
             control_hit_pick, control_hit_select);
    if (control_hit_pick == 0 || control_hit_select == 0)
      fail("fault at control: a control instruction was never in the pick or select stage");

    // two warps request a trap in one cycle: poisoned first instructions released together on the
    // alu and fma buses, or the sfu and lsu buses, beside random traffic
    wake_always = 1'b1;
    for (int w = 0; w < W; w++) kinds[w] = w < 8 ? KindHeadPoison : KindRandom;
    for (int round = 0; round < 4; round++) begin
      reset_and_start(2, kinds, 16);
      wait_finished("two poisoned heads in one cycle", 16);
      check_pairs("two poisoned heads in one cycle", 8, CausePoison);
      for (int w = 8; w < 16; w++)
      if (trap_events[w] != 0) fail("two poisoned heads in one cycle: trap on a healthy warp");
    end
    wake_always = 1'b0;

    // watchdog pulses of two warps in one cycle
    for (int w = 0; w < W; w++) kinds[w] = w < ActiveSlots ? KindLoop : KindChain;
    reset_and_start(2, kinds, W);
    wait_finished("loops before paired watchdogs", W);
    for (int w = 0; w < ActiveSlots; w += 2) begin
      watchdog_request[w]   = 1'b1;
      watchdog_request[w+1] = 1'b1;
      repeat (4) @(posedge clk);
    end
    repeat (2000) @(posedge clk);
    check_pairs("two watchdog pulses in one cycle", ActiveSlots, CauseWatchdog);
    for (int w = ActiveSlots; w < W; w++)
    if (trap_events[w] != 0) fail("two watchdog pulses in one cycle: trap on a healthy warp");

    // a lone chain with every result woken at acceptance issues its dependents 3 cycles later
    kinds[0] = KindChain;
    wake_always = 1'b1;
    latency_max = 0;
    latency_min = TestCycleLimit;
    reset_and_start(2, kinds, 1);
    wait_finished("wake-up latency", 1);
    wake_always = 1'b0;
    $display("  result acceptance to dependent issue: %0d to %0d cycles", latency_min, latency_max);
    if (latency_min != 3 || latency_max != 3)
      fail("wake-up latency: dependent not issued 3 cycles after its producer's acceptance");

    // a load waits for neither an older fma nor an older store, nor does independent work
    kinds[0] = KindLoadBehind;
    reset_and_start(2, kinds, 1);
    wait_finished("load behind a pending result", 1);
    $display("  load %0d cycles after the fma, independent work %0d cycles after the store",
             behind_issue[1] - behind_issue[0], behind_issue[3] - behind_issue[2]);
    if (behind_issue[1] - behind_issue[0] > 3)
      fail("load behind a pending result: the load waited for an fma result it does not read");
    if (behind_issue[3] - behind_issue[2] > 3)
      fail("load behind a pending result: independent work waited for an older store");

    // a store passes an older load and a load an older store, and a store waits for an fma
    kinds[0] = KindStoreBehind;
    reset_and_start(2, kinds, 1);
    wait_finished("store behind a pending load", 1);
    $display("  store %0d cycles after the load, load %0d after the store, store %0d after the fma",
             store_issue[1] - store_issue[0], store_issue[2] - store_issue[1],
             store_issue[4] - store_issue[3]);
    if (store_issue[1] - store_issue[0] >= 100)
      fail("store behind a pending load: the store waited for the load");
    if (store_issue[2] - store_issue[1] >= 60)
      fail("store behind a pending load: the load waited for the store");
    if (store_issue[4] - store_issue[3] < 40)
      fail("store behind a pending load: the store did not wait for the older fma");

    // heads behind a pending write of another predicate or register, and of their own
    for (int mode = 0; mode < 2; mode++) begin
      wake_always = mode == 0;
      wake_never = mode == 1;
      kinds[0] = KindPredicateBehind;
      reset_and_start(2, kinds, 1);
      wait_finished(
          mode == 0 ? "guard behind a woken predicate" : "guard behind a released predicate", 1);
      check_behind("guard behind a predicate");
      kinds[0] = KindRegisterBehind;
      reset_and_start(2, kinds, 1);
      wait_finished(
          mode == 0 ? "source behind a woken register" : "source behind a released register", 1);
      check_behind("source behind a register");
    end
    wake_always = 1'b0;
    wake_never  = 1'b0;

    // a writer behind a reader of its destination, with the reader's sources read from one to five
    // cycles after its issue, inside the read window, at its end and after it
    for (int delay = 1; delay <= 5; delay++) begin
      string name;
      name = $sformatf("writer behind sources read %0d cycles after issue", delay);
      war_read_delay = delay;
      war_ready_cycle = -1;
      for (int i = 0; i < 3; i++) war_issue[i] = -1;
      kinds[0] = KindWarWindow;
      reset_and_start(2, kinds, 1);
      wait_finished(name, 1);
      check_war_window(name);
    end

    // trapped warps whose kill falls with their mask still set, as after an exit record
    begin
      string name;
      int before_cycles;
      int before_wait;
      int after_cycles;
      int after_wait;
      int stray;
      name = "trapped warps after their exit";
      kill_falls = 1'b1;
      reset_and_start(2, kinds, 0);
      launch_now(0, KindLoadUse);
      wait_exit(name, 0);
      before_cycles = exit_cycle[0] - launch_cycle[0];
      before_wait = promote_wait_max[0];

      for (int w = 1; w <= TrappedWarps; w++) begin
        launch_now(w, KindIllegal);
        wait_gone(name, w);
      end
      if (trapped_flushes == 0) fail($sformatf("%s: no trapped warp was flushed", name));

      // nothing is resident, so no slot is held and every stall record says so
      repeat (8) @(posedge clk);
      stray = 0;
      for (int i = 0; i < 8 * Quantum; i++) begin
        @(posedge clk);
        if (sched_slot_valid != '0 || !sched_trace_stall_valid
            || sched_trace_stall != StallNoWarp)
          stray++;
      end
      if (stray != 0)
        fail($sformatf("%s: %0d cycles with a slot held or a stall other than none", name, stray));

      launch_now(0, KindLoadUse);
      wait_exit(name, 0);
      after_cycles = exit_cycle[0] - launch_cycle[0];
      after_wait = promote_wait_max[0];
      $display("%s: healthy warp %0d cycles before the traps, %0d after", name, before_cycles,
               after_cycles);
      $display("  longest wait for a slot: %0d cycles before, %0d after", before_wait, after_wait);
      if (after_wait > before_wait + 4 || after_cycles > before_cycles + before_cycles / 4)
        fail($sformatf("%s: the healthy warp was slowed by the trapped warps", name));

      // the slot of a trapped warp launched again in the first cycle of its fallen kill, and in
      // the cycle after
      for (int gap = 0; gap < 2; gap++) begin
        int w;
        w = TrappedWarps + 1 + gap;
        relaunch_gap[w]  = gap;
        relaunch_kind[w] = KindLoadUse;
        launch_now(w, KindIllegal);
        while (relaunch_gap[w] >= 0 || launch_queue.size() > 0) @(posedge clk);
        wait_exit(name, w);
      end

      if (gone_binds != 0)
        fail($sformatf("%s: %0d bindings of warps whose kill had fallen", name, gone_binds));
      kill_falls = 1'b0;
    end

    $display("seed %0d: head cycles compared %0d, not compared %0d (%.2f%%)", seed, seed_compared,
             seed_open, 100.0 * seed_open / (seed_compared + seed_open));
    $display("  not compared for a retire %0d, for a stack-unit completion or drop %0d",
             open_retire_checks, open_completion_checks);
    if (errors == 0) begin
      $display("PASS");
      $finish;
    end else begin
      $fatal(1, "FAIL: %0d errors", errors);
    end
  end

endmodule
