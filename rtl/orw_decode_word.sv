module orw_decode_word
  import orw_pkg::*;
  import orw_front_pkg::*;
(
    input  inst_word_t                     word,
    input  pc_t                            pc,
    input  logic       [RegCountWidth-1:0] reg_count,
    output inst_t                          inst
);

  // operand formats
  typedef enum logic [3:0] {
    FormatNone,
    FormatImm,
    FormatBarrier,
    FormatA,
    FormatR1,
    FormatR2,
    FormatR3,
    FormatRegImm,
    FormatDstImm,
    FormatPredReg,
    FormatPredImm,
    FormatSel,
    FormatS2r,
    FormatStore
  } format_e;

  logic [OpcodeWidth-1:0] opcode;
  logic [RegWidth-1:0] field_d;
  logic [RegWidth-1:0] field_a;
  logic [RegWidth-1:0] field_b;
  logic [RegWidth-1:0] field_c;
  hint_t hint_d;
  hint_t hint_a;
  hint_t hint_b;
  hint_t hint_c;
  logic [ImmWidth-1:0] imm;

  logic known;
  format_e format;

  // field use of the format
  logic use_d_reg;
  logic use_d_pred;
  logic use_d_src;
  logic use_d_barrier;
  logic use_a_reg;
  logic use_a_sel;
  logic use_b_reg;
  logic use_c_reg;
  logic use_c_pred;
  logic use_imm;

  logic illegal;
  logic out_of_range;
  logic [2:0] compare_code;
  logic [FuncWidth-1:0] s2r_select;

  assign opcode = word[FieldOpcodeLsb+:OpcodeWidth];
  assign field_d = word[FieldDstLsb+:RegWidth];
  assign field_a = word[FieldSrcALsb+:RegWidth];
  assign field_b = word[FieldSrcBLsb+:RegWidth];
  assign field_c = word[FieldSrcCLsb+:RegWidth];
  assign hint_d = word[FieldHintDLsb+:HintWidth];
  assign hint_a = word[FieldHintALsb+:HintWidth];
  assign hint_b = word[FieldHintBLsb+:HintWidth];
  assign hint_c = word[FieldHintCLsb+:HintWidth];
  assign imm = word[FieldImmLsb+:ImmWidth];
  assign compare_code = field_d[5:3];
  assign s2r_select = field_a[FuncWidth-1:0];

  // opcode table
  always_comb begin
    known  = 1'b1;
    format = FormatNone;
    unique case (opcode)
      OpNop, OpBar, OpExit, OpYield: format = FormatNone;
      OpBra: format = FormatImm;
      OpBssy, OpBsync: format = FormatBarrier;
      OpBrx: format = FormatA;
      OpIadd, OpIsub, OpAnd, OpOr, OpXor, OpShl, OpShr, OpSra, OpImin, OpImax: format = FormatR2;
      OpMov, OpIabs: format = FormatR1;
      OpSel: format = FormatSel;
      OpIsetp: format = FormatPredReg;
      OpMovhi, OpMovi: format = FormatDstImm;
      OpS2r: format = FormatS2r;
      OpIaddi, OpAndi, OpOri, OpXori, OpShli, OpShri, OpSrai, OpImini, OpImaxi, OpImuli, OpLd:
      format = FormatRegImm;
      OpIsetpi: format = FormatPredImm;
      OpImul, OpImulhi, OpFadd, OpFmul: format = FormatR2;
      OpImad, OpFfma: format = FormatR3;
      OpFsetp: format = FormatPredReg;
      OpF2i, OpI2f, OpRcp, OpSqrt, OpSin, OpCos, OpEx2, OpLg2: format = FormatR1;
      OpVadd8, OpVsub8, OpVadd16, OpVsub16, OpVadds16, OpVsubs16, OpVabsd8, OpVmin8, OpVmax8,
      OpVavg8, OpVmul16:
      format = FormatR2;
      OpSt: format = FormatStore;
      default: known = 1'b0;
    endcase
  end

  always_comb begin
    use_d_reg  = format inside {FormatR1, FormatR2, FormatR3, FormatRegImm, FormatDstImm,
                                FormatSel, FormatS2r};
    use_d_pred = format inside {FormatPredReg, FormatPredImm};
    use_d_src = format == FormatStore;
    use_d_barrier = format == FormatBarrier;
    use_a_reg  = format inside {FormatA, FormatR1, FormatR2, FormatR3, FormatRegImm, FormatPredReg,
                                FormatPredImm, FormatSel, FormatStore};
    use_a_sel = format == FormatS2r;
    use_b_reg = format inside {FormatR2, FormatR3, FormatPredReg, FormatSel};
    use_c_reg = format == FormatR3;
    use_c_pred = format == FormatSel;
    use_imm = format inside {FormatImm, FormatRegImm, FormatDstImm, FormatPredImm, FormatStore};
  end

  // encoding checks
  always_comb begin
    illegal = !known || word[InstWidth-1:FieldReservedLsb] != '0;

    if (use_d_pred) begin
      illegal |= field_d[7:6] != '0 || field_d[PredWidth-1:0] == PredTrue || hint_d != '0;
      if (opcode == OpFsetp) illegal |= compare_code inside {CmpLtu, CmpGeu};
    end else if (use_d_barrier) begin
      illegal |= field_d[RegWidth-1:ConvergenceBarrierWidth] != '0 || hint_d != '0;
    end else if (!(use_d_reg || use_d_src)) begin
      illegal |= field_d != '0 || hint_d != '0;
    end

    if (use_a_sel) begin
      illegal |= field_a[RegWidth-1:FuncWidth] != '0 || hint_a != '0 ||
                 !(s2r_select inside {SrLaneId, SrWarpId});
    end else if (!use_a_reg) begin
      illegal |= field_a != '0 || hint_a != '0;
    end

    if (!use_imm) begin
      if (!use_b_reg) illegal |= field_b != '0 || hint_b != '0;
      if (use_c_pred) illegal |= field_c[RegWidth-1:PredWidth] != '0 || hint_c != '0;
      else if (!use_c_reg) illegal |= field_c != '0 || hint_c != '0;
    end else begin
      illegal |= hint_b != '0 || hint_c != '0;
    end
  end

  // register range
  always_comb begin
    out_of_range = 1'b0;
    if ((use_d_reg || use_d_src) && {1'b0, field_d} >= reg_count) out_of_range = 1'b1;
    if (use_a_reg && {1'b0, field_a} >= reg_count) out_of_range = 1'b1;
    if (use_b_reg && !use_imm && {1'b0, field_b} >= reg_count) out_of_range = 1'b1;
    if (use_c_reg && !use_imm && {1'b0, field_c} >= reg_count) out_of_range = 1'b1;
  end

  // decoded entry
  always_comb begin
    inst        = '0;
    inst.pc     = pc;
    inst.opcode = opcode_e'(opcode);
    inst.guard  = PredTrue;
    inst.port   = PortCtrl;

    if (illegal || out_of_range) begin
      inst.fault = 1'b1;
      inst.cause = illegal ? CauseIllegal : CauseRegRange;
    end else begin
      inst.cause        = CauseNone;
      inst.port         = opcode_port(opcode_e'(opcode));
      inst.guard        = word[FieldGuardLsb+:PredWidth];
      inst.guard_negate = word[FieldGuardNegBit];
      inst.is_load      = opcode == OpLd;
      inst.is_store     = opcode == OpSt;
      inst.is_control   = opcode_port(opcode_e'(opcode)) == PortCtrl;

      if (use_d_pred) begin
        inst.func = compare_code;
      end else if (use_a_sel) begin
        inst.func = s2r_select;
      end

      if (use_d_reg) begin
        inst.dst_valid = 1'b1;
        inst.dst       = field_d;
        inst.dst_hint  = hint_d;
      end else if (use_d_pred) begin
        inst.dst_valid     = 1'b1;
        inst.dst_predicate = 1'b1;
        inst.dst           = RegWidth'(field_d[PredWidth-1:0]);
      end

      if (use_a_reg) begin
        inst.src_valid[0] = 1'b1;
        inst.src[0]       = field_a;
        inst.src_hint[0]  = hint_a;
      end

      if (use_d_src) begin
        inst.src_valid[1] = 1'b1;
        inst.src[1]       = field_d;
        inst.src_hint[1]  = hint_d;
      end else if (use_b_reg) begin
        inst.src_valid[1] = 1'b1;
        inst.src[1]       = field_b;
        inst.src_hint[1]  = hint_b;
      end

      if (use_c_reg) begin
        inst.src_valid[2] = 1'b1;
        inst.src[2]       = field_c;
        inst.src_hint[2]  = hint_c;
      end

      if (use_c_pred) begin
        inst.pred_src_valid = 1'b1;
        inst.pred_src       = field_c[PredWidth-1:0];
      end

      if (use_d_barrier) begin
        inst.barrier = word[FieldBarrierLsb+:ConvergenceBarrierWidth];
      end

      if (use_imm) begin
        inst.imm_valid = 1'b1;
        inst.imm       = imm;
      end
    end
  end

endmodule
