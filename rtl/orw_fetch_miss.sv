module orw_fetch_miss
  import orw_pkg::*;
  import orw_front_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic icache_invalidate,

    // miss of the lookup stage
    input logic                               lookup_miss_valid,
    input warp_id_t                           lookup_miss_warp,
    input line_addr_t                         lookup_miss_line,
    input logic       [       ICacheWays-1:0] lookup_set_valid,
    input logic       [         WayWidth-1:0] lookup_set_lru,
    input logic       [WarpsPerPartition-1:0] waiter_release,

    // waiting warps
    output logic [WarpsPerPartition-1:0] miss_warp_waiting,
    output logic [WarpsPerPartition-1:0] miss_warp_priority,
    output logic [WarpsPerPartition-1:0] miss_warp_error,

    // tag array and data macro
    output logic                            miss_alloc_valid,
    output logic         [    WayWidth-1:0] miss_alloc_way,
    output logic                            miss_fill_write_valid,
    output icache_addr_t                    miss_fill_write_addr,
    output logic         [AxiDataWidth-1:0] miss_fill_write_data,
    output logic                            miss_fill_done_valid,
    output set_idx_t                        miss_fill_done_set,
    output logic         [    WayWidth-1:0] miss_fill_done_way,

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
    // slverr and decerr both have bit 1 set, and exokay never answers a normal read
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [ AxiRespWidth-1:0] icache_rresp,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                     icache_rlast
);

  typedef enum logic [1:0] {
    MissIdle,
    MissRequest,
    MissFill,
    MissReady
  } miss_phase_e;

  localparam int W = WarpsPerPartition;

  miss_phase_e [MissRegisters-1:0]               phase_q;
  miss_phase_e [MissRegisters-1:0]               phase_next;
  line_addr_t  [MissRegisters-1:0]               line_q;
  logic        [MissRegisters-1:0][WayWidth-1:0] way_q;
  logic        [MissRegisters-1:0][       W-1:0] waiter_q;
  logic        [MissRegisters-1:0][       W-1:0] waiter_next;
  logic        [MissRegisters-1:0]               stale_q;
  logic        [MissRegisters-1:0]               stale_next;
  logic        [MissRegisters-1:0]               error_q;
  logic        [MissRegisters-1:0]               error_next;
  beat_idx_t   [MissRegisters-1:0]               beat_q;

  logic        [MissRegisters-1:0]               merge_hit;
  logic        [MissRegisters-1:0]               miss_free;
  logic        [   ICacheWays-1:0]               way_locked;
  logic        [   ICacheWays-1:0]               way_open;
  logic                                          merge_valid;
  logic                                          free_valid;
  logic        [  MissIdWidth-1:0]               free_id;
  logic        [     WayWidth-1:0]               victim_way;
  logic        [  MissIdWidth-1:0]               merge_id;
  logic        [            W-1:0]               miss_warp_bit;

  logic        [            W-1:0]               queued_q;
  logic        [            W-1:0][       W-1:0] queue_older_q;
  logic        [            W-1:0]               queue_head;
  logic                                          queue_empty;
  logic                                          lookup_is_head;
  logic                                          miss_refused;

  logic                                          ar_load;
  logic        [  MissIdWidth-1:0]               ar_pick_id;
  logic                                          ar_pick_valid;

  logic                                          rready_q;
  logic                                          beat_valid_q;
  logic        [  MissIdWidth-1:0]               beat_id_q;
  logic        [ AxiDataWidth-1:0]               beat_data_q;
  logic                                          beat_error_q;
  logic                                          beat_rlast_q;
  logic                                          beat_accept;
  logic                                          beat_last;
  logic                                          done_error;
  logic                                          done_stale;

  // merge onto a miss in flight
  always_comb begin
    merge_hit = '0;
    merge_id  = '0;
    for (int m = 0; m < MissRegisters; m++) begin
      merge_hit[m] = (phase_q[m] inside {MissRequest, MissFill}) && !stale_q[m] &&
                     line_q[m] == lookup_miss_line;
    end
    for (int m = MissRegisters - 1; m >= 0; m--) begin
      if (merge_hit[m]) merge_id = MissIdWidth'(m);
    end
  end
  assign merge_valid = |merge_hit;

  // free miss register
  always_comb begin
    free_id = '0;
    for (int m = 0; m < MissRegisters; m++) begin
      miss_free[m] = phase_q[m] == MissIdle;
    end
    for (int m = MissRegisters - 1; m >= 0; m--) begin
      if (miss_free[m]) free_id = MissIdWidth'(m);
    end
  end
  assign free_valid = |miss_free;

  // ways being refilled, or holding a line its waiters have not looked up yet, are never replaced
  always_comb begin
    way_locked = '0;
    for (int m = 0; m < MissRegisters; m++) begin
      if (phase_q[m] != MissIdle && line_q[m][SetWidth-1:0] == lookup_miss_line[SetWidth-1:0]) begin
        way_locked[way_q[m]] = 1'b1;
      end
    end
  end
  assign way_open = ~way_locked;

  // victim choice, an invalid way first
  always_comb begin
    victim_way = way_open[lookup_set_lru] ? lookup_set_lru : ~lookup_set_lru;
    for (int v = ICacheWays - 1; v >= 0; v--) begin
      if (way_open[v] && !lookup_set_valid[v]) victim_way = WayWidth'(v);
    end
  end

  // Misses refused for want of a register queue in arrival order. While the queue holds a warp,
  // a free register goes only to the head, so a later miss can never overtake a refused one.
  always_comb begin
    for (int w = 0; w < W; w++) begin
      queue_head[w] = queued_q[w];
      for (int other = 0; other < W; other++) begin
        if (other != w && queued_q[other] && queue_older_q[other][w]) queue_head[w] = 1'b0;
      end
    end
  end

  assign queue_empty = queued_q == '0;
  assign lookup_is_head = 32'(lookup_miss_warp) < W && queue_head[lookup_miss_warp];
  assign miss_alloc_valid = lookup_miss_valid && !merge_valid && free_valid && |way_open &&
                            (queue_empty || lookup_is_head);
  assign miss_refused = lookup_miss_valid && !merge_valid && !miss_alloc_valid;
  assign miss_alloc_way = victim_way;
  assign miss_warp_bit = W'(1) << lookup_miss_warp;

  // a queued warp leaves on a lookup that is not refused again, or when it stops fetching
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queued_q <= '0;
    end else begin
      queued_q <= (queued_q & ~waiter_release) | (miss_refused ? miss_warp_bit : '0);
    end
  end

  // age order, a set bit marks the row warp as queued earlier
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_older_q <= '0;
    end else if (miss_refused && (32'(lookup_miss_warp) < W && !queued_q[lookup_miss_warp])) begin
      for (int row = 0; row < W; row++) begin
        for (int column = 0; column < W; column++) begin
          if (column == int'(lookup_miss_warp) && row != column) begin
            queue_older_q[row][column] <= 1'b1;
          end else if (row == int'(lookup_miss_warp)) begin
            queue_older_q[row][column] <= 1'b0;
          end
        end
      end
    end
  end

  // address channel
  always_comb begin
    ar_pick_valid = 1'b0;
    ar_pick_id    = '0;
    for (int m = MissRegisters - 1; m >= 0; m--) begin
      if (phase_q[m] == MissRequest) begin
        ar_pick_valid = 1'b1;
        ar_pick_id    = MissIdWidth'(m);
      end
    end
  end
  assign ar_load = (!icache_arvalid || icache_arready) && ar_pick_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      icache_arvalid <= 1'b0;
    end else if (!icache_arvalid || icache_arready) begin
      icache_arvalid <= ar_pick_valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      icache_arid   <= '0;
      icache_araddr <= '0;
    end else if (ar_load) begin
      icache_arid   <= AxiIdWidth'(ar_pick_id);
      icache_araddr <= {line_q[ar_pick_id], {OffsetWidth{1'b0}}};
    end
  end

  assign icache_arlen   = RefillLen;
  assign icache_arsize  = RefillSize;
  assign icache_arburst = BurstIncr;

  // read data channel, one registered beat
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rready_q <= 1'b0;
    end else begin
      rready_q <= 1'b1;
    end
  end
  assign icache_rready = rready_q;
  assign beat_accept   = icache_rvalid && icache_rready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_q <= 1'b0;
    end else begin
      beat_valid_q <= beat_accept;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_id_q    <= '0;
      beat_data_q  <= '0;
      beat_error_q <= 1'b0;
      beat_rlast_q <= 1'b0;
    end else if (beat_accept) begin
      beat_id_q    <= MissIdWidth'(icache_rid);
      beat_data_q  <= icache_rdata;
      beat_error_q <= icache_rresp[1];
      beat_rlast_q <= icache_rlast;
    end
  end

  // macro write of the registered beat
  assign beat_last = beat_valid_q && beat_rlast_q;
  assign done_error = error_q[beat_id_q] || beat_error_q;
  assign done_stale = stale_q[beat_id_q] || icache_invalidate;

  assign miss_fill_write_valid = beat_valid_q;
  assign miss_fill_write_addr = {
    way_q[beat_id_q], line_q[beat_id_q][SetWidth-1:0], beat_q[beat_id_q]
  };
  assign miss_fill_write_data = beat_data_q;

  assign miss_fill_done_valid = beat_last && !done_error && !done_stale;
  assign miss_fill_done_set = line_q[beat_id_q][SetWidth-1:0];
  assign miss_fill_done_way = way_q[beat_id_q];

  // miss register state
  always_comb begin
    for (int m = 0; m < MissRegisters; m++) begin
      phase_next[m]  = phase_q[m];
      waiter_next[m] = waiter_q[m] & ~waiter_release;
      stale_next[m]  = stale_q[m];
      error_next[m]  = error_q[m];

      unique case (phase_q[m])
        MissIdle: begin
          waiter_next[m] = '0;
          if (miss_alloc_valid && free_id == MissIdWidth'(m)) begin
            phase_next[m]  = MissRequest;
            waiter_next[m] = miss_warp_bit;
            stale_next[m]  = 1'b0;
            error_next[m]  = 1'b0;
          end
        end
        MissRequest, MissFill: begin
          if (ar_load && ar_pick_id == MissIdWidth'(m)) phase_next[m] = MissFill;
          if (icache_invalidate) stale_next[m] = 1'b1;
          if (lookup_miss_valid && merge_valid && merge_id == MissIdWidth'(m)) begin
            waiter_next[m] = waiter_next[m] | miss_warp_bit;
          end
          if (beat_valid_q && beat_id_q == MissIdWidth'(m)) begin
            error_next[m] = done_error;
            if (beat_last) begin
              if (done_stale) begin
                phase_next[m]  = MissIdle;
                waiter_next[m] = '0;
              end else begin
                phase_next[m] = MissReady;
              end
            end
          end
        end
        MissReady: begin
          if (icache_invalidate || waiter_q[m] == '0) begin
            phase_next[m]  = MissIdle;
            waiter_next[m] = '0;
          end
        end
        default: phase_next[m] = MissIdle;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q  <= {MissRegisters{MissIdle}};
      waiter_q <= '0;
      stale_q  <= '0;
      error_q  <= '0;
    end else begin
      phase_q  <= phase_next;
      waiter_q <= waiter_next;
      stale_q  <= stale_next;
      error_q  <= error_next;
    end
  end

  // line, way and beat count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_q <= '0;
      way_q  <= '0;
      beat_q <= '0;
    end else begin
      for (int m = 0; m < MissRegisters; m++) begin
        if (miss_alloc_valid && free_id == MissIdWidth'(m)) begin
          line_q[m] <= lookup_miss_line;
          way_q[m]  <= victim_way;
          beat_q[m] <= '0;
        end else if (beat_valid_q && beat_id_q == MissIdWidth'(m)) begin
          beat_q[m] <= beat_q[m] + 1'b1;
        end
      end
    end
  end

  // Waiting warps. A queued warp keeps fetching, so it can still hit or join a refill, and the
  // queue head goes first while a register is free.
  always_comb begin
    miss_warp_waiting  = '0;
    miss_warp_priority = free_valid ? queue_head : '0;
    miss_warp_error    = '0;
    for (int m = 0; m < MissRegisters; m++) begin
      miss_warp_waiting = miss_warp_waiting | waiter_q[m];
      if (phase_q[m] == MissReady) begin
        miss_warp_priority = miss_warp_priority | waiter_q[m];
        if (error_q[m]) miss_warp_error = miss_warp_error | waiter_q[m];
      end
    end
  end

endmodule
