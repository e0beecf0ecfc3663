package orw_front_pkg;

  import orw_pkg::*;

  // instruction cache geometry
  localparam int SetWidth = $clog2(ICacheSets);
  localparam int WayWidth = $clog2(ICacheWays);
  localparam int OffsetWidth = $clog2(LineBytes);
  localparam int BeatWidth = $clog2(LineBeats);
  localparam int TagWidth = PcWidth - SetWidth - OffsetWidth;
  localparam int LineAddrWidth = PcWidth - OffsetWidth;
  localparam int ICacheRamDepth = ICacheWays * ICacheSets * LineBeats;
  localparam int ICacheRamAddrWidth = $clog2(ICacheRamDepth);
  localparam int MissIdWidth = $clog2(MissRegisters);

  // instructions in one 16-byte fetch
  localparam int FetchSlots = AxiDataWidth / InstWidth;
  localparam int FetchCountWidth = $clog2(FetchSlots + 1);
  localparam int InstBytes = InstWidth / 8;

  // instruction buffer
  localparam int BufferEntries = 2;
  localparam int BufferCountWidth = $clog2(BufferEntries + 1);

  // axi constants of a line refill
  localparam logic [AxiLenWidth-1:0] RefillLen = AxiLenWidth'(LineBeats - 1);
  localparam logic [AxiSizeWidth-1:0] RefillSize = AxiSizeWidth'($clog2(AxiDataWidth / 8));
  localparam logic [AxiBurstWidth-1:0] BurstIncr = 2'b01;

  typedef logic [TagWidth-1:0] line_tag_t;
  typedef logic [SetWidth-1:0] set_idx_t;
  typedef logic [LineAddrWidth-1:0] line_addr_t;
  typedef logic [BeatWidth-1:0] beat_idx_t;
  typedef logic [ICacheRamAddrWidth-1:0] icache_addr_t;
  typedef logic [InstWidth-1:0] inst_word_t;

  // fetch to decode, up to two instructions of one warp in program order
  typedef struct packed {
    warp_id_t warp;
    logic [FetchCountWidth-1:0] count;
    logic fault;
    cause_e cause;
    pc_t pc;
    inst_word_t [FetchSlots-1:0] word;
  } fetch_packet_t;

  // each helper takes a whole pc and returns one field of it
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic line_tag_t pc_tag(pc_t pc);
    return pc[PcWidth-1-:TagWidth];
  endfunction

  function automatic set_idx_t pc_set(pc_t pc);
    return pc[OffsetWidth+:SetWidth];
  endfunction

  function automatic beat_idx_t pc_beat(pc_t pc);
    return pc[$clog2(AxiDataWidth/8)+:BeatWidth];
  endfunction

  function automatic line_addr_t pc_line(pc_t pc);
    return pc[PcWidth-1:OffsetWidth];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // opcodes after which fetch waits for the next pc from the SIMT unit
  function automatic logic opcode_redirects(logic [OpcodeWidth-1:0] opcode);
    return opcode inside {OpBra, OpBrx, OpBsync, OpBar, OpExit, OpYield};
  endfunction

endpackage
