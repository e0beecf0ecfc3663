module orw_simt_spill
  import orw_pkg::*;
#(
    parameter  bit PartitionId   = 1'b0,
    parameter  int Warps         = WarpsPerPartition,
    parameter  int Depth         = StackEntries,
    parameter  int BlockEntries  = SpillEntries,
    parameter  int FillSlots     = 2,
    parameter  int StoresPerWarp = 3,
    localparam int LevelWidth    = $clog2(Depth),
    localparam int RamDepth      = 2 ** $clog2(Warps * Depth),
    localparam int RamAddrWidth  = $clog2(RamDepth),
    localparam int RamWidth      = 64
) (
    input logic             clk,
    input logic             rst_n,
    input logic [Warps-1:0] warp_kill,

    // requests from the stack pipeline
    input logic                                 stack_spill_valid,
    input warp_id_t                             stack_spill_warp,
    input logic                                 stack_fill_valid,
    input warp_id_t                             stack_fill_warp,
    input logic     [Warps-1:0][LevelWidth-1:0] stack_bottom,
    input logic     [Warps-1:0][ AddrWidth-1:0] stack_spill_addr,

    // stack ram port, claimed one cycle ahead
    output logic                    spill_ram_claim,
    output logic                    spill_ram_use,
    output logic                    spill_ram_wdata_use,
    output logic                    spill_ram_we,
    output logic [RamAddrWidth-1:0] spill_ram_addr,
    output logic [    RamWidth-1:0] spill_ram_wdata,
    input  logic [    RamWidth-1:0] ram_rdata,

    // warp state updates
    output logic                          spill_done_valid,
    output warp_id_t                      spill_done_warp,
    output logic         [LevelWidth-1:0] spill_done_bottom,
    output logic         [ AddrWidth-1:0] spill_done_addr,
    output logic                          fill_done_valid,
    output warp_id_t                      fill_done_warp,
    output stack_entry_t                  fill_done_top,
    output logic         [ AddrWidth-1:0] fill_done_addr,
    output logic         [     Warps-1:0] spill_poison,
    output logic         [     Warps-1:0] spill_busy,
    output logic         [     Warps-1:0] fill_busy,
    output logic         [     Warps-1:0] spill_idle,

    // load-store port
    output logic      simt_arb_req_valid,
    output dispatch_t simt_arb_req,
    input  logic      arb_simt_grant,
    input  logic      wb_simt_fill_valid,
    input  result_t   wb_simt_fill,
    output logic      simt_event_spill,
    output logic      simt_event_fill
);

  localparam int BlockWords = 2 * BlockEntries;
  localparam int BlockBytes = 4 * BlockWords;
  localparam int UseWidth = $clog2(BlockEntries + 1);
  localparam int StoreCountWidth = $clog2(StoresPerWarp + 1);
  localparam int FillCountWidth = $clog2(FillSlots + 1);
  localparam int FillIndexWidth = FillSlots > 1 ? $clog2(FillSlots) : 1;
  localparam int WarpIndexWidth = $clog2(Warps);
  localparam lane_mask_t BlockLanes = lane_mask_t'((64'(1) << BlockWords) - 1);

  typedef enum logic [1:0] {
    SeqIdle  = 2'd0,
    SeqSpill = 2'd1,
    SeqFill  = 2'd2
  } seq_e;

  typedef struct packed {
    warp_id_t warp;
    logic poison;
    stack_entry_t [BlockEntries-1:0] entry;
  } fill_block_t;

  function automatic logic [LevelWidth-1:0] level_add(logic [LevelWidth-1:0] base,
                                                      logic [LevelWidth:0] offset);
    logic [LevelWidth:0] sum;
    sum = (LevelWidth + 1)'(base) + offset;
    if (sum >= (LevelWidth + 1)'(Depth)) begin
      sum = sum - (LevelWidth + 1)'(Depth);
    end
    return sum[LevelWidth-1:0];
  endfunction

  function automatic logic [RamAddrWidth-1:0] ram_address(warp_id_t warp,
                                                          logic [LevelWidth-1:0] level);
    return RamAddrWidth'(int'(warp) * Depth) + RamAddrWidth'(level);
  endfunction

  // per-warp bookkeeping
  logic [Warps-1:0] spill_want_q;
  logic [Warps-1:0] fill_want_q;
  logic [Warps-1:0] fill_out_q;
  logic [Warps-1:0][StoreCountWidth-1:0] store_count_q;

  // request register towards the port arbiter
  logic req_valid_q;
  logic req_reserved_q;
  logic req_fill_q;
  warp_id_t req_warp_q;
  logic [AddrWidth-1:0] req_addr_q;
  logic [LevelWidth-1:0] req_bottom_q;
  logic [BlockWords-1:0][31:0] req_lane_addr_q;
  logic [BlockWords-1:0][31:0] req_word_q;
  logic req_free;
  logic req_free_d;
  logic req_free_copy_head_q;
  logic req_free_copy_addr_q;
  logic [BlockWords-1:0] req_free_copy_lane_q;
  logic [BlockWords-1:0] req_fill_copy_word_q;

  // ram sequencer
  seq_e seq_mode_q;
  warp_id_t seq_warp_q;
  logic [LevelWidth-1:0] seq_bottom_q;
  logic [AddrWidth-1:0] seq_addr_q;
  logic [UseWidth-1:0] seq_claims_q;
  logic [UseWidth-1:0] seq_length;
  logic use_valid_q;
  logic use_valid_copy_wdata_q;
  logic [UseWidth-1:0] use_index_q;
  logic use_last;
  logic capture_valid_q;
  logic [UseWidth-1:0] capture_index_q;
  logic capture_last;
  logic unused_fill_fields;

  // fill blocks waiting for their ram writes
  fill_block_t [FillSlots-1:0] fill_fifo_q;
  logic [FillIndexWidth-1:0] fill_head_q;
  logic [BlockEntries-1:0][FillIndexWidth-1:0] fill_head_copy_entry_q;
  logic [FillIndexWidth-1:0] fill_head_copy_top_q;
  stack_entry_t [BlockEntries-1:0] fill_head_entry;
  logic [FillIndexWidth-1:0] fill_tail_q;
  logic [FillCountWidth-1:0] fill_held_q;
  logic [FillCountWidth-1:0] fill_credit_q;
  warp_id_t fill_head_warp;
  logic [AddrWidth-1:0] fill_head_addr;
  logic fill_head_poison;
  logic [FillIndexWidth-1:0] fill_head_next;
  fill_block_t fill_incoming;

  // arbitration
  logic [Warps-1:0] warp_kill_q;
  logic [Warps-1:0] spill_ready;
  logic [Warps-1:0] fill_ready;
  logic spill_pick_live;
  logic fill_pick_live;
  logic spill_pick_valid;
  logic [WarpIndexWidth-1:0] spill_pick_index;
  logic [Warps-1:0] spill_pick_grant;
  logic fill_pick_valid;
  logic [WarpIndexWidth-1:0] fill_pick_index;
  logic [Warps-1:0] fill_pick_grant;
  warp_id_t spill_pick_warp;
  warp_id_t fill_pick_warp;
  logic [AddrWidth-1:0] spill_pick_addr;
  logic [LevelWidth-1:0] spill_pick_bottom;
  logic [AddrWidth-1:0] fill_pick_addr;
  logic fill_select;
  logic start_fill_request;
  logic start_fill_write;
  logic start_spill;
  logic fill_done;
  logic store_response;
  logic load_response;
  warp_id_t response_warp;
  logic [WarpIndexWidth-1:0] response_index;

  assign req_free = !req_valid_q && !req_reserved_q;

  // the kill is registered to keep it off the pick, and a start in the kill cycle itself
  // keeps the spill wanted until its store is captured
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      warp_kill_q <= '0;
    end else begin
      warp_kill_q <= warp_kill;
    end
  end

  always_comb begin
    for (int w = 0; w < Warps; w++) begin
      spill_ready[w] = spill_want_q[w] && !warp_kill_q[w] && int'(store_count_q[w]) < StoresPerWarp;
      fill_ready[w] = fill_want_q[w] && !warp_kill_q[w] && store_count_q[w] == '0;
    end
  end

  // registered picks, each started only if its warp still requests
  orw_simt_arb #(
      .Count     (Warps),
      .Registered(1'b1)
  ) u_spill_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .arb_request(spill_ready),
      .arb_advance(start_spill),
      .arb_valid  (spill_pick_valid),
      .arb_index  (spill_pick_index),
      .arb_grant  (spill_pick_grant)
  );

  orw_simt_arb #(
      .Count     (Warps),
      .Registered(1'b1)
  ) u_fill_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .arb_request(fill_ready),
      .arb_advance(start_fill_request),
      .arb_valid  (fill_pick_valid),
      .arb_index  (fill_pick_index),
      .arb_grant  (fill_pick_grant)
  );

  assign spill_pick_warp = warp_id_t'(spill_pick_index);
  assign fill_pick_warp  = warp_id_t'(fill_pick_index);
  assign spill_pick_live = |(spill_ready & spill_pick_grant);
  assign fill_pick_live  = |(fill_ready & fill_pick_grant);

  // warp state of each pick, selected by its one-hot grant
  always_comb begin
    spill_pick_addr   = '0;
    spill_pick_bottom = '0;
    fill_pick_addr    = '0;
    for (int w = 0; w < Warps; w++) begin
      spill_pick_addr   = spill_pick_addr | (spill_pick_grant[w] ? stack_spill_addr[w] : '0);
      spill_pick_bottom = spill_pick_bottom | (spill_pick_grant[w] ? stack_bottom[w] : '0);
      fill_pick_addr    = fill_pick_addr | (fill_pick_grant[w] ? stack_spill_addr[w] : '0);
    end
  end

  // starts: a fill load takes the request register ahead of a spill,
  // and a fill write takes the ram ahead of a spill read
  always_comb begin
    fill_select = fill_pick_live && int'(fill_credit_q) < FillSlots;
    start_fill_request = fill_select && req_free;
    start_fill_write = seq_mode_q == SeqIdle && fill_held_q != '0;
    start_spill        = seq_mode_q == SeqIdle && !start_fill_write && spill_pick_live &&
                         req_free && !start_fill_request;
  end

  // ram sequencer
  assign seq_length = seq_mode_q == SeqFill ? UseWidth'(BlockEntries - 1) : UseWidth'(BlockEntries);
  assign spill_ram_claim = seq_mode_q != SeqIdle && seq_claims_q < seq_length;
  assign use_last = use_valid_q && use_index_q == seq_length - UseWidth'(1);
  assign capture_last = capture_valid_q && capture_index_q == UseWidth'(BlockEntries - 1);
  assign fill_done = seq_mode_q == SeqFill && use_last;
  assign fill_head_warp = fill_fifo_q[fill_head_q].warp;
  assign fill_head_addr = 32'(fill_head_warp) < Warps ? stack_spill_addr[fill_head_warp] : '0;
  assign fill_head_poison = fill_fifo_q[fill_head_q].poison;

  // each entry of the head block is read through its own copy of the head pointer, and the top
  // entry once more for the state update
  always_comb begin
    for (int i = 0; i < BlockEntries; i++) begin
      fill_head_entry[i] = fill_fifo_q[fill_head_copy_entry_q[i]].entry[i];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_mode_q             <= SeqIdle;
      seq_claims_q           <= '0;
      use_valid_q            <= 1'b0;
      use_valid_copy_wdata_q <= 1'b0;
      use_index_q            <= '0;
      capture_valid_q        <= 1'b0;
      capture_index_q        <= '0;
    end else begin
      if (start_fill_write) begin
        seq_mode_q <= SeqFill;
      end else if (start_spill) begin
        seq_mode_q <= SeqSpill;
      end else if (use_last) begin
        seq_mode_q <= SeqIdle;
      end

      if (start_fill_write || start_spill) begin
        seq_claims_q <= '0;
      end else if (spill_ram_claim) begin
        seq_claims_q <= seq_claims_q + UseWidth'(1);
      end

      use_valid_q <= spill_ram_claim;
      use_valid_copy_wdata_q <= spill_ram_claim;
      if (spill_ram_claim) begin
        use_index_q <= seq_claims_q;
      end

      capture_valid_q <= use_valid_q && seq_mode_q == SeqSpill;
      if (use_valid_q) begin
        capture_index_q <= use_index_q;
      end
    end
  end

  // The sequencer registers follow the candidate on every idle cycle, so that the start itself
  // drives no enable. They are read only while the sequencer runs.
  always_ff @(posedge clk) begin
    if (seq_mode_q == SeqIdle) begin
      if (fill_held_q != '0) begin
        seq_warp_q   <= fill_head_warp;
        seq_bottom_q <= '0;
        seq_addr_q   <= fill_head_addr - AddrWidth'(BlockBytes);
      end else begin
        seq_warp_q   <= spill_pick_warp;
        seq_bottom_q <= spill_pick_bottom;
        seq_addr_q   <= spill_pick_addr;
      end
    end
  end

  // ram access: spill reads from the bottom, fill writes levels below the top
  always_comb begin
    spill_ram_use = use_valid_q;
    spill_ram_wdata_use = use_valid_copy_wdata_q;
    spill_ram_we = seq_mode_q == SeqFill;
    spill_ram_addr =
        ram_address(seq_warp_q, level_add(seq_bottom_q, (LevelWidth + 1)'(use_index_q)));
    spill_ram_wdata = 32'(use_index_q) < BlockEntries ?
        RamWidth'(fill_head_entry[use_index_q]) : '0;
  end

  // request register
  always_comb begin
    req_free_d = req_free;
    if (start_fill_request || start_spill || capture_last) begin
      req_free_d = 1'b0;
    end else if (arb_simt_grant && req_valid_q) begin
      req_free_d = !req_reserved_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_free_copy_head_q <= 1'b1;
      req_free_copy_addr_q <= 1'b1;
      req_free_copy_lane_q <= '1;
    end else begin
      req_free_copy_head_q <= req_free_d;
      req_free_copy_addr_q <= req_free_d;
      req_free_copy_lane_q <= {BlockWords{req_free_d}};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q          <= 1'b0;
      req_reserved_q       <= 1'b0;
      req_fill_q           <= 1'b0;
      req_fill_copy_word_q <= '0;
    end else begin
      if (start_fill_request) begin
        req_valid_q          <= 1'b1;
        req_fill_q           <= 1'b1;
        req_fill_copy_word_q <= '1;
      end else if (start_spill) begin
        req_reserved_q       <= 1'b1;
        req_fill_q           <= 1'b0;
        req_fill_copy_word_q <= '0;
      end else if (capture_last) begin
        req_reserved_q <= 1'b0;
        req_valid_q    <= 1'b1;
      end else if (arb_simt_grant && req_valid_q) begin
        req_valid_q <= 1'b0;
      end
    end
  end

  // The request fields follow the candidate while the register is free, for the same reason.
  // A fill is the candidate whenever it could start, since it goes first.
  always_ff @(posedge clk) begin
    if (req_free_copy_head_q) begin
      req_warp_q   <= fill_select ? fill_pick_warp : spill_pick_warp;
      req_bottom_q <= level_add(spill_pick_bottom, (LevelWidth + 1)'(BlockEntries));
    end
    if (req_free_copy_addr_q) begin
      req_addr_q <= spill_pick_addr;
    end
    for (int j = 0; j < BlockWords; j++) begin
      if (req_free_copy_lane_q[j]) begin
        req_lane_addr_q[j] <= fill_select ? fill_pick_addr + 32'(4 * j - BlockBytes) :
            spill_pick_addr + 32'(4 * j);
      end
    end
    if (capture_valid_q) begin
      req_word_q[2*capture_index_q]   <= ram_rdata[31:0];
      req_word_q[2*capture_index_q+1] <= ram_rdata[63:32];
    end
  end

  always_comb begin
    simt_arb_req               = '0;
    simt_arb_req.tag.simt      = 1'b1;
    simt_arb_req.tag.partition = PartitionId;
    simt_arb_req.tag.warp      = req_warp_q;
    simt_arb_req.opcode        = req_fill_q ? OpLd : OpSt;
    simt_arb_req.mask          = BlockLanes;
    for (int j = 0; j < BlockWords; j++) begin
      simt_arb_req.operand[0][32*j+:32] = req_lane_addr_q[j];
      simt_arb_req.operand[1][32*j+:32] = req_fill_copy_word_q[j] ? 32'd0 : req_word_q[j];
    end
  end

  assign simt_arb_req_valid = req_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      simt_event_spill <= 1'b0;
      simt_event_fill  <= 1'b0;
    end else begin
      simt_event_spill <= req_valid_q && arb_simt_grant && !req_fill_q;
      simt_event_fill  <= req_valid_q && arb_simt_grant && req_fill_q;
    end
  end

  // responses: a warp with a fill out has no store out, so the fill's load
  // response is told apart by the warp alone
  always_comb begin
    response_warp = wb_simt_fill.tag.warp;
    response_index = response_warp[WarpIndexWidth-1:0];
    load_response = wb_simt_fill_valid &&
        (32'(response_index) < Warps && fill_out_q[response_index]);
    store_response = wb_simt_fill_valid && (32'(response_index) < Warps &&
        (!fill_out_q[response_index] && store_count_q[response_index] != '0));
    fill_incoming.warp = response_warp;
    fill_incoming.poison = wb_simt_fill.poison;
    for (int i = 0; i < BlockEntries; i++) begin
      fill_incoming.entry[i] = {
        wb_simt_fill.data[64*i+32+:StackEntryWidth-32], wb_simt_fill.data[64*i+:32]
      };
    end
  end

  assign unused_fill_fields = ^{wb_simt_fill.tag, wb_simt_fill.mask, wb_simt_fill.pred_value,
                                wb_simt_fill.data};

  // fill queue
  assign fill_head_next = FillIndexWidth'(int'(fill_head_q) + 1 == FillSlots ? 0 :
                                          int'(fill_head_q) + 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_head_q <= '0;
      fill_head_copy_entry_q <= '0;
      fill_head_copy_top_q <= '0;
      fill_tail_q <= '0;
      fill_held_q <= '0;
      fill_credit_q <= '0;
    end else begin
      if (load_response) begin
        fill_tail_q <= FillIndexWidth'(int'(fill_tail_q) + 1 == FillSlots ? 0 :
                                       int'(fill_tail_q) + 1);
      end
      if (fill_done) begin
        fill_head_q            <= fill_head_next;
        fill_head_copy_entry_q <= {BlockEntries{fill_head_next}};
        fill_head_copy_top_q   <= fill_head_next;
      end
      fill_held_q <= fill_held_q + FillCountWidth'(load_response) - FillCountWidth'(fill_done);
      fill_credit_q <= fill_credit_q + FillCountWidth'(start_fill_request) -
                       FillCountWidth'(fill_done);
    end
  end

  always_ff @(posedge clk) begin
    if (load_response) begin
      fill_fifo_q[fill_tail_q] <= fill_incoming;
    end
  end

  // per-warp bookkeeping
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spill_want_q  <= '0;
      fill_want_q   <= '0;
      fill_out_q    <= '0;
      store_count_q <= '0;
    end else begin
      for (int w = 0; w < Warps; w++) begin
        if (stack_spill_valid && stack_spill_warp == warp_id_t'(w)) begin
          spill_want_q[w] <= 1'b1;
        end else if (capture_last && !req_fill_q && req_warp_q == warp_id_t'(w)) begin
          spill_want_q[w] <= 1'b0;
        end else if (warp_kill[w] && !(req_reserved_q && req_warp_q == warp_id_t'(w)) &&
                     !(start_spill && spill_pick_grant[w])) begin
          spill_want_q[w] <= 1'b0;
        end

        if (stack_fill_valid && stack_fill_warp == warp_id_t'(w)) begin
          fill_want_q[w] <= 1'b1;
        end else if (start_fill_request && fill_pick_grant[w]) begin
          fill_want_q[w] <= 1'b0;
        end else if (warp_kill[w]) begin
          fill_want_q[w] <= 1'b0;
        end

        if (start_fill_request && fill_pick_grant[w]) begin
          fill_out_q[w] <= 1'b1;
        end else if (fill_done && seq_warp_q == warp_id_t'(w)) begin
          fill_out_q[w] <= 1'b0;
        end

        store_count_q[w] <= store_count_q[w] +
                            StoreCountWidth'(capture_last && req_warp_q == warp_id_t'(w)) -
                            StoreCountWidth'(store_response && response_warp == warp_id_t'(w));
      end
    end
  end

  // state updates back to the pipeline
  always_comb begin
    spill_done_valid  = capture_last;
    spill_done_warp   = req_warp_q;
    spill_done_bottom = req_bottom_q;
    spill_done_addr   = req_addr_q + AddrWidth'(BlockBytes);
    fill_done_valid   = fill_done;
    fill_done_warp    = seq_warp_q;
    fill_done_top     = fill_fifo_q[fill_head_copy_top_q].entry[BlockEntries-1];
    fill_done_addr    = seq_addr_q;
    for (int w = 0; w < Warps; w++) begin
      spill_poison[w] = (store_response && wb_simt_fill.poison && response_warp == warp_id_t'(w)) ||
                        (fill_done && fill_head_poison && seq_warp_q == warp_id_t'(w));
    end
  end

  assign spill_busy = spill_want_q;
  assign fill_busy  = fill_want_q | fill_out_q;

  always_comb begin
    for (int w = 0; w < Warps; w++) begin
      spill_idle[w] = !spill_want_q[w] && !fill_want_q[w] && !fill_out_q[w] &&
                      store_count_q[w] == '0;
    end
  end

endmodule
