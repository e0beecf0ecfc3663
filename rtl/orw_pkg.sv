package orw_pkg;

  // machine sizes
  localparam int NumPartitions = 2;
  localparam int WarpsPerPartition = 24;
  localparam int NumWarps = NumPartitions * WarpsPerPartition;
  localparam int ActiveSlots = 8;
  localparam int NumLanes = 32;
  localparam int DataWidth = 32;
  localparam int RowWidth = NumLanes * DataWidth;
  localparam int NumCollectors = 8;
  localparam int PendingEntries = 8;
  localparam int RfcEntries = 6;
  localparam int NumBanks = 4;
  localparam int BankRows = 256;
  localparam int PartitionRows = NumBanks * BankRows;
  localparam int MaxRegsPerThread = 256;
  localparam int NumPredicates = 8;
  localparam int NumBarriers = 16;
  localparam int NumConvergenceBarriers = 16;
  localparam int ErrorQueueDepth = 32;
  localparam int ResultBuses = 4;
  localparam int ResultPorts = 5;
  localparam int NumSources = 3;

  // widths
  localparam int WarpIdWidth = $clog2(WarpsPerPartition);
  localparam int GlobalWarpWidth = $clog2(NumWarps);
  localparam int SlotWidth = $clog2(ActiveSlots);
  localparam int EntryWidth = $clog2(PendingEntries);
  localparam int CollectorWidth = $clog2(NumCollectors);
  localparam int RegWidth = 8;
  localparam int RegCountWidth = RegWidth + 1;
  localparam int RowAddrWidth = $clog2(PartitionRows);
  localparam int BankWidth = $clog2(NumBanks);
  localparam int BankRowWidth = $clog2(BankRows);
  localparam int PredWidth = $clog2(NumPredicates);
  localparam int BarrierWidth = $clog2(NumBarriers);
  localparam int ConvergenceBarrierWidth = $clog2(NumConvergenceBarriers);
  localparam int YieldQuantumWidth = 8;
  localparam int SeqWidth = 16;
  localparam int PcWidth = 32;
  localparam int AddrWidth = 32;
  localparam int HintWidth = 3;
  localparam int ImmWidth = 16;
  localparam int CtaIdWidth = 16;
  localparam int CtaWarpsWidth = $clog2(NumWarps + 1);
  localparam int OpcodeWidth = 8;
  localparam int FuncWidth = 3;
  localparam int InstWidth = 64;

  // instruction fetch bus
  localparam int AxiDataWidth = 128;
  localparam int AxiIdWidth = 1;
  localparam int AxiLenWidth = 8;
  localparam int AxiSizeWidth = 3;
  localparam int AxiBurstWidth = 2;
  localparam int AxiRespWidth = 2;
  localparam int LineBytes = 64;
  localparam int LineBeats = LineBytes * 8 / AxiDataWidth;
  localparam int ICacheBytes = 4096;
  localparam int ICacheWays = 2;
  localparam int ICacheSets = ICacheBytes / (LineBytes * ICacheWays);
  localparam int MissRegisters = 2;

  // register block
  localparam int ApbAddrWidth = 12;
  localparam int ApbDataWidth = 32;
  localparam int CounterWidth = 32;

  // next-use hints
  localparam logic [HintWidth-1:0] HintDead = 3'd0;
  localparam logic [HintWidth-1:0] HintFar = 3'd7;

  // the always-true predicate
  localparam logic [PredWidth-1:0] PredTrue = 3'd7;

  // variants
  typedef enum logic {
    VariantFull = 1'b0,
    VariantHalf = 1'b1
  } variant_e;

  function automatic int port_lanes(bit half_rate);
    return half_rate ? NumLanes / 2 : NumLanes;
  endfunction

  function automatic int issue_cycles(bit half_rate);
    return half_rate ? 2 : 1;
  endfunction

  function automatic int sfu_occupancy(bit half_rate);
    return half_rate ? 8 : 4;
  endfunction

  localparam int MaxPortLanes = NumLanes;
  localparam int PortDataWidth = MaxPortLanes * DataWidth;
  localparam int SharedPortBound = 8;
  localparam int StarvationBound = 4;

  // instruction word fields
  localparam int FieldOpcodeLsb = 0;
  localparam int FieldGuardLsb = 8;
  localparam int FieldGuardNegBit = 11;
  localparam int FieldDstLsb = 12;
  localparam int FieldBarrierLsb = 12;
  localparam int FieldSrcALsb = 20;
  localparam int FieldSrcBLsb = 28;
  localparam int FieldSrcCLsb = 36;
  localparam int FieldImmLsb = 28;
  localparam int FieldHintDLsb = 44;
  localparam int FieldHintALsb = 47;
  localparam int FieldHintBLsb = 50;
  localparam int FieldHintCLsb = 53;
  localparam int FieldReservedLsb = 56;

  typedef enum logic [OpcodeWidth-1:0] {
    OpNop     = 8'h00,
    OpBssy    = 8'h01,
    OpBra     = 8'h02,
    OpBrx     = 8'h03,
    OpBsync   = 8'h04,
    OpBar     = 8'h05,
    OpExit    = 8'h06,
    OpYield   = 8'h07,
    OpIadd    = 8'h10,
    OpIsub    = 8'h11,
    OpAnd     = 8'h12,
    OpOr      = 8'h13,
    OpXor     = 8'h14,
    OpShl     = 8'h15,
    OpShr     = 8'h16,
    OpSra     = 8'h17,
    OpImin    = 8'h18,
    OpImax    = 8'h19,
    OpMov     = 8'h1a,
    OpSel     = 8'h1b,
    OpIsetp   = 8'h1c,
    OpIabs    = 8'h1d,
    OpMovhi   = 8'h1e,
    OpS2r     = 8'h1f,
    OpIaddi   = 8'h20,
    OpAndi    = 8'h22,
    OpOri     = 8'h23,
    OpXori    = 8'h24,
    OpShli    = 8'h25,
    OpShri    = 8'h26,
    OpSrai    = 8'h27,
    OpImini   = 8'h28,
    OpImaxi   = 8'h29,
    OpMovi    = 8'h2a,
    OpIsetpi  = 8'h2c,
    OpImul    = 8'h30,
    OpImad    = 8'h31,
    OpImulhi  = 8'h32,
    OpFadd    = 8'h33,
    OpFmul    = 8'h34,
    OpFfma    = 8'h35,
    OpFsetp   = 8'h36,
    OpF2i     = 8'h37,
    OpI2f     = 8'h38,
    OpImuli   = 8'h39,
    OpRcp     = 8'h40,
    OpSqrt    = 8'h41,
    OpSin     = 8'h42,
    OpCos     = 8'h43,
    OpEx2     = 8'h44,
    OpLg2     = 8'h45,
    OpVadd8   = 8'h50,
    OpVsub8   = 8'h51,
    OpVadd16  = 8'h52,
    OpVsub16  = 8'h53,
    OpVadds16 = 8'h54,
    OpVsubs16 = 8'h55,
    OpVabsd8  = 8'h56,
    OpVmin8   = 8'h57,
    OpVmax8   = 8'h58,
    OpVavg8   = 8'h59,
    OpVmul16  = 8'h5a,
    OpLd      = 8'h60,
    OpSt      = 8'h61
  } opcode_e;

  typedef enum logic [2:0] {
    PortAlu   = 3'd0,
    PortFma   = 3'd1,
    PortSfu   = 3'd2,
    PortLsu   = 3'd3,
    PortMedia = 3'd4,
    PortCtrl  = 3'd5
  } port_e;

  localparam int NumSharedPorts = 3;

  typedef enum logic [1:0] {
    SharedSfu   = 2'd0,
    SharedLsu   = 2'd1,
    SharedMedia = 2'd2
  } shared_port_e;

  // compare codes of isetp and fsetp
  typedef enum logic [FuncWidth-1:0] {
    CmpEq  = 3'd0,
    CmpNe  = 3'd1,
    CmpLt  = 3'd2,
    CmpLe  = 3'd3,
    CmpGt  = 3'd4,
    CmpGe  = 3'd5,
    CmpLtu = 3'd6,
    CmpGeu = 3'd7
  } cmp_e;

  // special registers of s2r
  typedef enum logic [FuncWidth-1:0] {
    SrLaneId = 3'd0,
    SrWarpId = 3'd1
  } special_reg_e;

  typedef enum logic [3:0] {
    CauseNone           = 4'd0,
    CauseIllegal        = 4'd1,
    CauseRegRange       = 4'd2,
    CausePcWindow       = 4'd3,
    CausePcMisaligned   = 4'd4,
    CauseFetchError     = 4'd5,
    CauseBarrierPartial = 4'd9,
    CauseBarrierTimeout = 4'd10,
    CausePoison         = 4'd11,
    CauseWatchdog       = 4'd12,
    CauseLaunchError    = 4'd13,
    CauseDeadlock       = 4'd14
  } cause_e;

  typedef logic [NumLanes-1:0] lane_mask_t;
  typedef logic [PcWidth-1:0] pc_t;
  typedef logic [RegWidth-1:0] reg_idx_t;
  typedef logic [WarpIdWidth-1:0] warp_id_t;
  typedef logic [GlobalWarpWidth-1:0] global_warp_t;
  typedef logic [SlotWidth-1:0] slot_id_t;
  typedef logic [EntryWidth-1:0] entry_id_t;
  typedef logic [SeqWidth-1:0] seq_t;
  typedef logic [HintWidth-1:0] hint_t;
  typedef logic [RowWidth-1:0] row_data_t;
  typedef logic [RowAddrWidth-1:0] row_addr_t;
  typedef logic [BankRowWidth-1:0] bank_row_t;

  // dispatch and result tag
  typedef struct packed {
    logic partition;
    warp_id_t warp;
    entry_id_t entry;
    logic half;
  } tag_t;

  // decoded instruction, one instruction-buffer entry
  typedef struct packed {
    logic fault;
    cause_e cause;
    pc_t pc;
    opcode_e opcode;
    port_e port;
    logic [FuncWidth-1:0] func;
    logic [PredWidth-1:0] guard;
    logic guard_negate;
    logic dst_valid;
    logic dst_predicate;
    reg_idx_t dst;
    hint_t dst_hint;
    logic [NumSources-1:0] src_valid;
    reg_idx_t [NumSources-1:0] src;
    hint_t [NumSources-1:0] src_hint;
    logic pred_src_valid;
    logic [PredWidth-1:0] pred_src;
    logic imm_valid;
    logic [ImmWidth-1:0] imm;
    logic [ConvergenceBarrierWidth-1:0] barrier;
    logic is_load;
    logic is_store;
    logic is_control;
  } inst_t;

  // what the scheduler hands to scoreboard, collectors and simt
  typedef struct packed {
    warp_id_t warp;
    slot_id_t slot;
    logic slot_valid;
    entry_id_t entry;
    seq_t seq;
    lane_mask_t mask;
    lane_mask_t pred_value;
    inst_t inst;
  } issue_t;

  // execution-port dispatch
  typedef struct packed {
    tag_t tag;
    opcode_e opcode;
    logic [FuncWidth-1:0] func;
    lane_mask_t mask;
    lane_mask_t pred_value;
    logic imm_valid;
    logic [ImmWidth-1:0] imm;
    logic [NumSources-1:0][PortDataWidth-1:0] operand;
  } dispatch_t;

  // execution-port result
  typedef struct packed {
    tag_t tag;
    lane_mask_t mask;
    logic [PortDataWidth-1:0] data;
    lane_mask_t pred_value;
    logic poison;
  } result_t;

  // warp launch from the CTA dispatcher
  typedef struct packed {
    global_warp_t warp;
    logic [CtaIdWidth-1:0] cta;
    logic [BarrierWidth-1:0] barrier;
    logic [CtaWarpsWidth-1:0] cta_warps;
    pc_t start_pc;
    lane_mask_t mask;
    row_addr_t reg_base;
    logic [RegCountWidth-1:0] reg_count;
  } launch_t;

  // warp exit notification
  typedef struct packed {
    global_warp_t warp;
    logic [CtaIdWidth-1:0] cta;
    logic trapped;
    cause_e cause;
  } exit_t;

  // per-warp state kept by warp control
  typedef struct packed {
    logic [CtaIdWidth-1:0] cta;
    logic [BarrierWidth-1:0] barrier;
    row_addr_t reg_base;
    logic [RegCountWidth-1:0] reg_count;
  } warp_info_t;

  // trace records
  typedef struct packed {
    global_warp_t warp;
    entry_id_t entry;
    seq_t seq;
    pc_t pc;
    lane_mask_t mask;
    opcode_e opcode;
  } trace_issue_t;

  typedef struct packed {
    global_warp_t warp;
    seq_t seq;
    logic squashed;
  } trace_retire_t;

  // why a scheduler cycle issued nothing
  typedef enum logic [2:0] {
    StallNoWarp     = 3'd0,
    StallControl    = 3'd1,
    StallBuffer     = 3'd2,
    StallScoreboard = 3'd3,
    StallCredit     = 3'd4,
    StallCollector  = 3'd5,
    StallCancel     = 3'd6,
    StallOther      = 3'd7
  } stall_reason_e;

  // trap taken, from a partition to the trap unit
  typedef struct packed {
    warp_id_t warp;
    pc_t pc;
    cause_e cause;
    lane_mask_t mask;
  } trap_event_t;

  // error-queue record
  typedef struct packed {
    global_warp_t warp;
    logic [CtaIdWidth-1:0] cta;
    pc_t pc;
    cause_e cause;
    lane_mask_t mask;
  } error_record_t;

  // control registers seen by the units
  typedef struct packed {
    logic rfc_enable;
    logic icache_invalidate;
    logic [15:0] quantum;
    logic [YieldQuantumWidth-1:0] yield_quantum;
    pc_t code_base;
    pc_t code_limit;
    logic [23:0] barrier_timeout;
    logic [23:0] watchdog_limit;
  } ctrl_t;

  // event pulses counted by the register block
  typedef struct packed {
    logic issued;
    logic [2:0] bank_reads;
    logic [2:0] bank_writes;
    logic [1:0] rfc_read_hits;
    logic [2:0] rfc_allocations;
    logic [2:0] rfc_evictions;
    logic bank_conflict;
    logic switched;
    logic yielded;
    logic icache_miss;
  } part_events_t;

  function automatic logic [BankWidth-1:0] row_bank(row_addr_t row);
    return row[BankWidth-1:0];
  endfunction

  function automatic bank_row_t row_in_bank(row_addr_t row);
    return row[RowAddrWidth-1:BankWidth];
  endfunction

  function automatic port_e opcode_port(opcode_e opcode);
    case (opcode[7:4])
      4'h0: return PortCtrl;
      4'h1, 4'h2: return PortAlu;
      4'h3: return PortFma;
      4'h4: return PortSfu;
      4'h5: return PortMedia;
      default: return PortLsu;
    endcase
  endfunction

endpackage
