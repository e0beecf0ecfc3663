module orw_fetch
  import orw_pkg::*;
  import orw_front_pkg::*;
#(
    parameter bit PartitionId = 1'b0
) (
    input logic  clk,
    input logic  rst_n,
    // the code window and the invalidate pulse are the only fields used here
    /* verilator lint_off UNUSEDSIGNAL */
    input ctrl_t ctrl,
    /* verilator lint_on UNUSEDSIGNAL */

    // warps
    input logic                             launch_valid,
    // a launch resets the warp here, so only its number and start pc are used
    /* verilator lint_off UNUSEDSIGNAL */
    input launch_t                          launch,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic     [WarpsPerPartition-1:0] warp_kill,
    input logic     [WarpsPerPartition-1:0] sched_fetch_eligible,
    input logic                             simt_fetch_redirect_valid,
    input warp_id_t                         simt_fetch_redirect_warp,
    input pc_t                              simt_fetch_redirect_pc,

    // decode
    input  logic                                  decode_fetch_credit_valid,
    input  warp_id_t                              decode_fetch_credit_warp,
    output logic                                  fetch_decode_valid,
    output fetch_packet_t                         fetch_decode_packet,
    output pc_t           [WarpsPerPartition-1:0] fetch_decode_pc,

    // axi4 read manager
    output logic                     icache_arvalid,
    input  logic                     icache_arready,
    output logic [   AxiIdWidth-1:0] icache_arid,
    output logic [    AddrWidth-1:0] icache_araddr,
    output logic [  AxiLenWidth-1:0] icache_arlen,
    output logic [ AxiSizeWidth-1:0] icache_arsize,
    output logic [AxiBurstWidth-1:0] icache_arburst,
    input  logic                     icache_rvalid,
    output logic                     icache_rready,
    input  logic [   AxiIdWidth-1:0] icache_rid,
    input  logic [ AxiDataWidth-1:0] icache_rdata,
    input  logic [ AxiRespWidth-1:0] icache_rresp,
    input  logic                     icache_rlast,

    output logic fetch_event_miss
);

  localparam int W = WarpsPerPartition;
  localparam int HalfSelectBit = $clog2(InstBytes);

  typedef logic [BufferCountWidth-1:0] credit_t;

  // per-warp fetch state
  pc_t          [              W-1:0]                      warp_pc_q;
  logic         [              W-1:0]                      warp_run_q;
  credit_t      [              W-1:0]                      warp_used_q;

  logic         [              W-1:0]                      launch_hit;
  logic         [              W-1:0]                      launch_flush_q;
  logic         [              W-1:0]                      redirect_hit;
  logic         [              W-1:0]                      flush;
  logic         [              W-1:0]                      busy;
  logic         [              W-1:0]                      fetch_ready;
  logic         [              W-1:0]                      priority_request;
  logic         [              W-1:0]                      normal_request;
  logic         [              W-1:0]                      waiter_release;
  logic         [              W-1:0][FetchCountWidth-1:0] warp_count;

  // selection
  logic         [              W-1:0]                      rr_above_q;
  logic         [              W-1:0]                      grant;
  logic         [              W-1:0]                      grant_above;
  logic                                                    select_valid;
  warp_id_t                                                select_warp;
  pc_t                                                     select_pc;
  logic         [FetchCountWidth-1:0]                      select_count;

  // lookup stage
  logic                                                    lookup_valid_l;
  warp_id_t                                                lookup_warp_l;
  pc_t                                                     lookup_pc_l;
  logic         [FetchCountWidth-1:0]                      lookup_count_l;
  logic                                                    lookup_bus_error_l;
  logic                                                    lookup_drop_l;
  logic                                                    lookup_window_fault_l;
  logic                                                    lookup_pair_outside_l;
  logic         [FetchCountWidth-1:0]                      lookup_deliver_count_l;
  logic                                                    lookup_misaligned_l;
  logic                                                    lookup_fault_l;
  cause_e                                                  lookup_cause_l;
  logic         [     ICacheWays-1:0]                      lookup_way_hit_l;
  logic         [       WayWidth-1:0]                      lookup_hit_way_l;
  logic                                                    lookup_hit_l;
  logic                                                    lookup_miss_l;
  logic                                                    lookup_done_l;
  set_idx_t                                                lookup_set_l;

  // data stage
  logic                                                    data_valid_d;
  warp_id_t                                                data_warp_d;
  pc_t                                                     data_pc_d;
  logic         [FetchCountWidth-1:0]                      data_count_d;
  logic         [FetchCountWidth-1:0]                      data_reserved_d;
  logic                                                    data_hit_d;
  logic                                                    data_fault_d;
  cause_e                                                  data_cause_d;
  logic                                                    data_drop_d;
  inst_word_t   [     FetchSlots-1:0]                      data_word_d;
  logic         [FetchCountWidth-1:0]                      data_delivered_d;
  logic         [FetchCountWidth-1:0]                      data_returned_d;
  logic                                                    data_stop_d;
  logic                                                    data_deliver_d;

  // tag array
  line_tag_t    [     ICacheSets-1:0][     ICacheWays-1:0] tag_q;
  logic         [     ICacheSets-1:0][     ICacheWays-1:0] tag_valid_q;
  logic         [     ICacheSets-1:0][       WayWidth-1:0] lru_q;

  // data macro
  logic                                                    ram_ce;
  logic                                                    ram_we;
  icache_addr_t                                            ram_addr;
  logic         [   AxiDataWidth-1:0]                      ram_wdata;
  logic         [   AxiDataWidth-1:0]                      ram_rdata;

  // miss registers
  logic         [              W-1:0]                      miss_warp_waiting;
  logic         [              W-1:0]                      miss_warp_priority;
  logic         [              W-1:0]                      miss_warp_error;
  logic                                                    miss_alloc_valid;
  logic         [       WayWidth-1:0]                      miss_alloc_way;
  logic                                                    miss_fill_write_valid;
  icache_addr_t                                            miss_fill_write_addr;
  logic         [   AxiDataWidth-1:0]                      miss_fill_write_data;
  logic                                                    miss_fill_done_valid;
  set_idx_t                                                miss_fill_done_set;
  logic         [       WayWidth-1:0]                      miss_fill_done_way;

  function automatic warp_id_t one_hot_index(logic [W-1:0] one);
    warp_id_t index;
    index = '0;
    for (int w = 0; w < W; w++) begin
      if (one[w]) index = index | warp_id_t'(w);
    end
    return index;
  endfunction

  // per-warp events
  always_comb begin
    for (int w = 0; w < W; w++) begin
      launch_hit[w] = launch_valid && launch.warp == GlobalWarpWidth'(int'(PartitionId) * W + w);
      redirect_hit[w] = simt_fetch_redirect_valid && simt_fetch_redirect_warp == warp_id_t'(w);
      flush[w] = warp_kill[w] || launch_flush_q[w];
      busy[w] = (lookup_valid_l && lookup_warp_l == warp_id_t'(w)) ||
                (data_valid_d && data_warp_d == warp_id_t'(w));
    end
  end

  // a launch flushes the warp one cycle late to keep the launch fan-out off the selection path
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      launch_flush_q <= '0;
    end else begin
      launch_flush_q <= launch_hit;
    end
  end

  // warp selection, waiters of a refilled line first
  always_comb begin
    for (int w = 0; w < W; w++) begin
      fetch_ready[w] = warp_run_q[w] && sched_fetch_eligible[w] && !flush[w] &&
                       !redirect_hit[w] && !busy[w] &&
                       warp_used_q[w] < credit_t'(BufferEntries);
    end
    priority_request = fetch_ready & miss_warp_priority;
    normal_request   = fetch_ready & ~miss_warp_waiting;
  end

  // slots each warp would fetch, known before the pick
  always_comb begin
    for (int w = 0; w < W; w++) begin
      warp_count[w] = (warp_used_q[w] == '0 && !warp_pc_q[w][HalfSelectBit]) ?
          FetchCountWidth'(FetchSlots) : FetchCountWidth'(1);
    end
  end

  // round robin among the waiters of a refilled line, else among the others
  orw_pick_rotate #(
      .Width (W),
      .Levels(2)
  ) u_select_pick (
      .request    ({normal_request, priority_request}),
      .above      (rr_above_q),
      .grant      (grant),
      .grant_above(grant_above)
  );

  assign select_valid = |(normal_request | priority_request);
  assign select_warp  = one_hot_index(grant);

  always_comb begin
    select_pc    = '0;
    select_count = '0;
    for (int w = 0; w < W; w++) begin
      select_pc    = select_pc | (grant[w] ? warp_pc_q[w] : '0);
      select_count = select_count | (grant[w] ? warp_count[w] : '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr_above_q <= '0;
    end else if (select_valid) begin
      rr_above_q <= grant_above;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_valid_l <= 1'b0;
    end else begin
      lookup_valid_l <= select_valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_warp_l      <= '0;
      lookup_pc_l        <= '0;
      lookup_count_l     <= '0;
      lookup_bus_error_l <= 1'b0;
    end else if (select_valid) begin
      lookup_warp_l      <= select_warp;
      lookup_pc_l        <= select_pc;
      lookup_count_l     <= select_count;
      lookup_bus_error_l <= |(grant & miss_warp_error);
    end
  end

  // lookup stage checks
  assign lookup_set_l          = pc_set(lookup_pc_l);
  assign lookup_drop_l         = 32'(lookup_warp_l) < W && flush[lookup_warp_l];
  assign lookup_window_fault_l = lookup_pc_l < ctrl.code_base || lookup_pc_l >= ctrl.code_limit;
  assign lookup_misaligned_l   = lookup_pc_l[HalfSelectBit-1:0] != '0;
  assign lookup_fault_l        = lookup_window_fault_l || lookup_misaligned_l || lookup_bus_error_l;

  // a pair starts 16-byte aligned above the base, so only the limit can cut its second word, and
  // the cut trims the delivered count without touching the hit and miss logic
  assign lookup_pair_outside_l = lookup_count_l == FetchCountWidth'(FetchSlots) &&
      (lookup_pc_l | pc_t'(InstBytes)) >= ctrl.code_limit;
  assign lookup_deliver_count_l = lookup_pair_outside_l ? FetchCountWidth'(1) : lookup_count_l;

  always_comb begin
    if (lookup_window_fault_l) lookup_cause_l = CausePcWindow;
    else if (lookup_misaligned_l) lookup_cause_l = CausePcMisaligned;
    else lookup_cause_l = CauseFetchError;
  end

  // tag compare
  always_comb begin
    lookup_hit_way_l = '0;
    for (int v = 0; v < ICacheWays; v++) begin
      lookup_way_hit_l[v] = tag_valid_q[lookup_set_l][v] &&
          tag_q[lookup_set_l][v] == pc_tag(lookup_pc_l);
      if (lookup_way_hit_l[v]) lookup_hit_way_l = WayWidth'(v);
    end
  end

  // a refill beat owns the macro, so a hit in the same cycle is dropped and fetched again
  assign lookup_hit_l = lookup_valid_l && !lookup_drop_l && !lookup_fault_l &&
                        |lookup_way_hit_l && !miss_fill_write_valid;
  assign lookup_miss_l = lookup_valid_l && !lookup_drop_l && !lookup_fault_l &&
                         !(|lookup_way_hit_l);
  assign lookup_done_l = lookup_valid_l && !lookup_drop_l &&
                         (lookup_fault_l || lookup_hit_l || lookup_miss_l);

  always_comb begin
    for (int w = 0; w < W; w++) begin
      waiter_release[w] = flush[w] || !sched_fetch_eligible[w] || redirect_hit[w] ||
                          (lookup_done_l && lookup_warp_l == warp_id_t'(w));
    end
  end

  // tag array update
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_q <= '0;
    end else if (miss_alloc_valid) begin
      tag_q[lookup_set_l][miss_alloc_way] <= pc_tag(lookup_pc_l);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_valid_q <= '0;
    end else begin
      if (ctrl.icache_invalidate) begin
        tag_valid_q <= '0;
      end else if (miss_fill_done_valid) begin
        tag_valid_q[miss_fill_done_set][miss_fill_done_way] <= 1'b1;
      end
      if (miss_alloc_valid) begin
        tag_valid_q[lookup_set_l][miss_alloc_way] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lru_q <= '0;
    end else if (lookup_hit_l) begin
      lru_q[lookup_set_l] <= ~lookup_hit_way_l;
    end else if (miss_alloc_valid) begin
      lru_q[lookup_set_l] <= ~miss_alloc_way;
    end
  end

  // data macro, refill first
  assign ram_ce = miss_fill_write_valid || lookup_hit_l;
  assign ram_we = miss_fill_write_valid;
  assign ram_addr  = miss_fill_write_valid ? miss_fill_write_addr :
      {lookup_hit_way_l, lookup_set_l, pc_beat(
      lookup_pc_l
  )};
  assign ram_wdata = miss_fill_write_data;

  orw_ram_sp #(
      .Width(AxiDataWidth),
      .Depth(ICacheRamDepth)
  ) u_data_ram (
      .clk      (clk),
      .ram_ce   (ram_ce),
      .ram_we   (ram_we),
      .ram_addr (ram_addr),
      .ram_wdata(ram_wdata),
      .ram_rdata(ram_rdata)
  );

  orw_fetch_miss u_miss (
      .clk                  (clk),
      .rst_n                (rst_n),
      .icache_invalidate    (ctrl.icache_invalidate),
      .lookup_miss_valid    (lookup_miss_l),
      .lookup_miss_warp     (lookup_warp_l),
      .lookup_miss_line     (pc_line(lookup_pc_l)),
      .lookup_set_valid     (tag_valid_q[lookup_set_l]),
      .lookup_set_lru       (lru_q[lookup_set_l]),
      .waiter_release       (waiter_release),
      .miss_warp_waiting    (miss_warp_waiting),
      .miss_warp_priority   (miss_warp_priority),
      .miss_warp_error      (miss_warp_error),
      .miss_alloc_valid     (miss_alloc_valid),
      .miss_alloc_way       (miss_alloc_way),
      .miss_fill_write_valid(miss_fill_write_valid),
      .miss_fill_write_addr (miss_fill_write_addr),
      .miss_fill_write_data (miss_fill_write_data),
      .miss_fill_done_valid (miss_fill_done_valid),
      .miss_fill_done_set   (miss_fill_done_set),
      .miss_fill_done_way   (miss_fill_done_way),
      .icache_arvalid       (icache_arvalid),
      .icache_arready       (icache_arready),
      .icache_arid          (icache_arid),
      .icache_araddr        (icache_araddr),
      .icache_arlen         (icache_arlen),
      .icache_arsize        (icache_arsize),
      .icache_arburst       (icache_arburst),
      .icache_rvalid        (icache_rvalid),
      .icache_rready        (icache_rready),
      .icache_rid           (icache_rid),
      .icache_rdata         (icache_rdata),
      .icache_rresp         (icache_rresp),
      .icache_rlast         (icache_rlast)
  );

  // registered to keep the tag compare off the counter path
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_event_miss <= 1'b0;
    end else begin
      fetch_event_miss <= miss_alloc_valid;
    end
  end

  // data stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_valid_d <= 1'b0;
    end else begin
      data_valid_d <= lookup_valid_l && !lookup_drop_l;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_warp_d     <= '0;
      data_pc_d       <= '0;
      data_count_d    <= '0;
      data_reserved_d <= '0;
      data_hit_d      <= 1'b0;
      data_fault_d    <= 1'b0;
      data_cause_d    <= CauseNone;
    end else if (lookup_valid_l) begin
      data_warp_d     <= lookup_warp_l;
      data_pc_d       <= lookup_pc_l;
      data_count_d    <= lookup_deliver_count_l;
      data_reserved_d <= lookup_count_l;
      data_hit_d      <= lookup_hit_l;
      data_fault_d    <= lookup_fault_l;
      data_cause_d    <= lookup_cause_l;
    end
  end

  // pre-decode
  assign data_drop_d = 32'(data_warp_d) < W && flush[data_warp_d];
  assign data_word_d[0] = data_pc_d[HalfSelectBit] ? ram_rdata[AxiDataWidth-1-:InstWidth] :
      ram_rdata[InstWidth-1:0];
  assign data_word_d[1] = ram_rdata[AxiDataWidth-1-:InstWidth];

  always_comb begin
    data_delivered_d = '0;
    data_stop_d      = 1'b0;
    if (data_fault_d) begin
      data_delivered_d = FetchCountWidth'(1);
      data_stop_d      = 1'b1;
    end else if (data_hit_d) begin
      if (opcode_redirects(data_word_d[0][OpcodeWidth-1:0])) begin
        data_delivered_d = FetchCountWidth'(1);
        data_stop_d      = 1'b1;
      end else begin
        data_delivered_d = data_count_d;
        data_stop_d = data_count_d == FetchCountWidth'(FetchSlots) &&
            opcode_redirects(data_word_d[1][OpcodeWidth-1:0]);
      end
    end
  end

  assign data_returned_d = data_reserved_d - data_delivered_d;
  assign data_deliver_d  = data_valid_d && !data_drop_d && (data_hit_d || data_fault_d);

  // output register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_decode_valid <= 1'b0;
    end else begin
      fetch_decode_valid <= data_deliver_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_decode_packet <= '0;
    end else if (data_deliver_d) begin
      fetch_decode_packet.warp  <= data_warp_d;
      fetch_decode_packet.count <= data_delivered_d;
      fetch_decode_packet.fault <= data_fault_d;
      fetch_decode_packet.cause <= data_fault_d ? data_cause_d : CauseNone;
      fetch_decode_packet.pc    <= data_pc_d;
      fetch_decode_packet.word  <= data_fault_d ? '0 : data_word_d;
    end
  end

  // per-warp pc, run and credit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      warp_pc_q  <= '0;
      warp_run_q <= '0;
    end else begin
      for (int w = 0; w < W; w++) begin
        if (redirect_hit[w]) begin
          warp_pc_q[w]  <= simt_fetch_redirect_pc;
          warp_run_q[w] <= 1'b1;
        end else if (launch_hit[w]) begin
          // decode names this pc in a watchdog record until the redirect with the start pc comes
          warp_pc_q[w] <= launch.start_pc;
        end else if (launch_flush_q[w]) begin
          warp_run_q[w] <= 1'b0;
        end else if (data_deliver_d && data_warp_d == warp_id_t'(w)) begin
          if (data_hit_d) warp_pc_q[w] <= data_pc_d + pc_t'(InstBytes) * pc_t'(data_delivered_d);
          if (data_stop_d) warp_run_q[w] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      warp_used_q <= '0;
    end else begin
      for (int w = 0; w < W; w++) begin
        if (flush[w]) begin
          warp_used_q[w] <= '0;
        end else begin
          warp_used_q[w] <= warp_used_q[w]
              + (grant[w] ? credit_t'(warp_count[w]) : '0)
              - ((data_valid_d && data_warp_d == warp_id_t'(w)) ? credit_t'(data_returned_d) : '0)
              - ((decode_fetch_credit_valid && decode_fetch_credit_warp == warp_id_t'(w)) ?
                 credit_t'(1) : '0);
        end
      end
    end
  end

  assign fetch_decode_pc = warp_pc_q;

endmodule
