module orw_fetch_chk
  import orw_pkg::*;
  import orw_front_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                     icache_arvalid,
    input logic                     icache_arready,
    input logic [   AxiIdWidth-1:0] icache_arid,
    input logic [    AddrWidth-1:0] icache_araddr,
    input logic [  AxiLenWidth-1:0] icache_arlen,
    input logic [ AxiSizeWidth-1:0] icache_arsize,
    input logic [AxiBurstWidth-1:0] icache_arburst,
    input logic                     icache_rvalid,
    input logic                     icache_rready,
    input logic [   AxiIdWidth-1:0] icache_rid,

    input logic                                                   simt_fetch_redirect_valid,
    input warp_id_t                                               simt_fetch_redirect_warp,
    input logic                                                   decode_fetch_credit_valid,
    input warp_id_t                                               decode_fetch_credit_warp,
    input logic                                                   fetch_decode_valid,
    input logic                                                   fetch_decode_fault,
    input logic     [  FetchCountWidth-1:0]                       fetch_decode_count,
    input pc_t                                                    fetch_decode_packet_pc,
    input pc_t                                                    code_base,
    input pc_t                                                    code_limit,
    input logic     [WarpsPerPartition-1:0]                       sched_fetch_eligible,
    input logic     [WarpsPerPartition-1:0]                       flush,
    input logic     [WarpsPerPartition-1:0]                       busy,
    input logic     [WarpsPerPartition-1:0]                       warp_run_q,
    input logic     [WarpsPerPartition-1:0][BufferCountWidth-1:0] warp_used_q,
    input logic                                                   lookup_valid_l,
    input warp_id_t                                               lookup_warp_l,
    input logic                                                   lookup_hit_l,
    input logic                                                   lookup_miss_l,
    input logic                                                   lookup_drop_l,
    input logic                                                   lookup_fault_l,
    input logic                                                   lookup_pair_outside_l,
    input logic                                                   miss_fill_write_valid,
    input logic     [WarpsPerPartition-1:0]                       miss_warp_priority,

    input logic       [MissRegisters-1:0][                  1:0] miss_phase,
    input line_addr_t [MissRegisters-1:0]                        miss_line,
    input logic       [MissRegisters-1:0]                        miss_stale,
    input logic       [MissRegisters-1:0][WarpsPerPartition-1:0] miss_waiter,
    input logic       [MissRegisters-1:0][        BeatWidth-1:0] miss_beat,
    input logic                                                  miss_alloc_valid,
    input logic       [   ICacheWays-1:0]                        miss_way_locked,
    input logic       [     WayWidth-1:0]                        miss_victim_way,
    input logic                                                  beat_valid_q,
    input logic       [  MissIdWidth-1:0]                        beat_id_q,
    input logic                                                  beat_rlast_q,
    input logic                                                  merge_valid
);

  localparam int W = WarpsPerPartition;

  // the lint tool counts the reset in disable iff as a synchronous use of the async reset
  /* verilator lint_off SYNCASYNCNET */
  localparam logic [1:0] PhaseIdle = 2'd0;
  localparam logic [1:0] PhaseFill = 2'd2;

  // a refused miss waits behind at most the misses of the other warps
  localparam int MissQueueBound = W - 1;

  // a waiter with priority is looked up within one round over the warps, plus the refill beats
  // of both miss registers that can take the macro from it
  localparam int PriorityBound = 3 * W + 2 * MissRegisters * LineBeats;

  // ready low in reset
  always @(posedge clk) begin
    if (!rst_n) rready_in_reset_a : assert (!icache_rready);
    if (!rst_n) arvalid_in_reset_a : assert (!icache_arvalid);
  end

  // address channel
  ar_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    icache_arvalid && !icache_arready |=> icache_arvalid && $stable(
      icache_arid
  ) && $stable(
      icache_araddr
  ));

  ar_format_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    icache_arvalid |-> icache_araddr[OffsetWidth-1:0] == '0 && icache_arlen == RefillLen &&
                       icache_arsize == RefillSize && icache_arburst == BurstIncr);

  ar_owner_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    icache_arvalid |-> miss_phase[icache_arid] == PhaseFill);

  // read data channel
  r_owner_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    icache_rvalid && icache_rready |-> miss_phase[icache_rid] == PhaseFill);

  r_last_beat_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    beat_valid_q |-> beat_rlast_q == (miss_beat[beat_id_q] == BeatWidth'(LineBeats - 1)));

  // miss registers
  for (genvar m = 0; m < MissRegisters; m++) begin : g_miss
    idle_no_waiter_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      miss_phase[m] == PhaseIdle |-> miss_waiter[m] == '0);

    for (genvar n = m + 1; n < MissRegisters; n++) begin : g_pair
      one_waiter_list_a :
      assert property (@(posedge clk) disable iff (!rst_n) (miss_waiter[m] & miss_waiter[n]) == '0);

      no_duplicate_line_a :
      assert property (@(posedge clk) disable iff (!rst_n)
        miss_phase[m] != PhaseIdle && miss_phase[n] != PhaseIdle && !miss_stale[m] &&
        !miss_stale[n] |-> miss_line[m] != miss_line[n]);
    end

    miss_outstanding_c :
    cover property (@(posedge clk) disable iff (!rst_n) miss_phase[m] == PhaseFill);

    stale_fill_c :
    cover property (@(posedge clk) disable iff (!rst_n)
      miss_phase[m] == PhaseFill && miss_stale[m]);
  end

  victim_unlocked_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    miss_alloc_valid |-> !miss_way_locked[miss_victim_way]);

  // credits
  for (genvar w = 0; w < W; w++) begin : g_warp
    credit_bound_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      warp_used_q[w] <= BufferCountWidth'(BufferEntries));

    credit_return_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      decode_fetch_credit_valid && decode_fetch_credit_warp == warp_id_t'(w) && !flush[w] |->
      warp_used_q[w] != '0);

    priority_served_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      miss_warp_priority[w] |-> ##[0:PriorityBound] !miss_warp_priority[w]);
  end

  // Refused misses are served in arrival order. Each refused warp keeps the cycle of its refusal
  // until its next lookup or until it stops fetching, and every allocation must go to the earliest
  // of the waiting warps.
  logic   [W-1:0] refused_wait_q;
  longint         refused_at_q    [W];
  int             overtaken_q     [W];
  longint         cycle_q;
  logic           lookup_refused;
  logic   [W-1:0] refused_leave;
  logic   [W-1:0] refused_earlier;

  assign lookup_refused = lookup_miss_l && !merge_valid && !miss_alloc_valid;

  always_comb begin
    for (int w = 0; w < W; w++) begin
      refused_leave[w] = flush[w] || !sched_fetch_eligible[w] ||
          (simt_fetch_redirect_valid && simt_fetch_redirect_warp == warp_id_t'(w)) ||
          (lookup_valid_l && lookup_warp_l == warp_id_t'(w) && !lookup_drop_l &&
           (lookup_hit_l || lookup_fault_l || lookup_miss_l) && !lookup_refused);
      refused_earlier[w] = refused_wait_q[w] && lookup_warp_l != warp_id_t'(w) &&
          (!refused_wait_q[lookup_warp_l] || refused_at_q[w] < refused_at_q[lookup_warp_l]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_q        <= 0;
      refused_wait_q <= '0;
      for (int w = 0; w < W; w++) begin
        refused_at_q[w] <= 0;
        overtaken_q[w]  <= 0;
      end
    end else begin
      cycle_q <= cycle_q + 1;
      for (int w = 0; w < W; w++) begin
        if (lookup_refused && lookup_warp_l == warp_id_t'(w)) begin
          refused_wait_q[w] <= 1'b1;
          if (!refused_wait_q[w]) begin
            refused_at_q[w] <= cycle_q;
            overtaken_q[w]  <= 0;
          end
        end else if (refused_leave[w]) begin
          refused_wait_q[w] <= 1'b0;
        end else if (refused_wait_q[w] && miss_alloc_valid) begin
          overtaken_q[w] <= overtaken_q[w] + 1;
        end
      end
    end
  end

  miss_order_a :
  assert property (@(posedge clk) disable iff (!rst_n) miss_alloc_valid |-> refused_earlier == '0);

  for (genvar w = 0; w < W; w++) begin : g_refused
    miss_queue_bound_a :
    assert property (@(posedge clk) disable iff (!rst_n) overtaken_q[w] <= MissQueueBound);
  end

  miss_refused_c :
  cover property (@(posedge clk) disable iff (!rst_n) lookup_refused);

  miss_queue_served_c :
  cover property (@(posedge clk) disable iff (!rst_n)
    miss_alloc_valid && refused_wait_q[lookup_warp_l]);

  // redirects only reach a stopped warp with nothing in flight
  redirect_stopped_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    simt_fetch_redirect_valid && !flush[simt_fetch_redirect_warp] |->
    !warp_run_q[simt_fetch_redirect_warp] && !busy[simt_fetch_redirect_warp]);

  // packets to decode
  packet_count_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    fetch_decode_valid |-> fetch_decode_count inside {1, 2} &&
                           (!fetch_decode_fault || fetch_decode_count == 1));

  // every delivered word lies inside the window that its lookup saw two cycles before
  pc_t [1:0] base_q;
  pc_t [1:0] limit_q;
  pc_t       packet_last_pc;

  always_ff @(posedge clk) begin
    base_q  <= {base_q[0], code_base};
    limit_q <= {limit_q[0], code_limit};
  end

  assign packet_last_pc = fetch_decode_packet_pc +
      pc_t'(InstBytes) * (pc_t'(fetch_decode_count) - pc_t'(1));

  packet_window_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    fetch_decode_valid && !fetch_decode_fault |->
    fetch_decode_packet_pc >= base_q[1] && packet_last_pc < limit_q[1]);

  pair_cut_c :
  cover property (@(posedge clk) disable iff (!rst_n) lookup_hit_l && lookup_pair_outside_l);

  // lookup outcomes
  lookup_outcome_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    lookup_valid_l && !lookup_drop_l |->
    $onehot0(
      {lookup_hit_l, lookup_miss_l, lookup_fault_l}
  ));

  merge_c :
  cover property (@(posedge clk) disable iff (!rst_n) lookup_miss_l && merge_valid);

  refill_blocks_hit_c :
  cover property (@(posedge clk) disable iff (!rst_n)
    lookup_valid_l && !lookup_drop_l && !lookup_fault_l && !lookup_miss_l && !lookup_hit_l &&
    miss_fill_write_valid);

  both_locked_c :
  cover property (@(posedge clk) disable iff (!rst_n) lookup_miss_l && &miss_way_locked);

  ineligible_waiter_c :
  cover property (@(posedge clk) disable iff (!rst_n) |(miss_waiter[0] & ~sched_fetch_eligible));

endmodule

bind orw_fetch orw_fetch_chk u_orw_fetch_chk (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .icache_arvalid           (icache_arvalid),
    .icache_arready           (icache_arready),
    .icache_arid              (icache_arid),
    .icache_araddr            (icache_araddr),
    .icache_arlen             (icache_arlen),
    .icache_arsize            (icache_arsize),
    .icache_arburst           (icache_arburst),
    .icache_rvalid            (icache_rvalid),
    .icache_rready            (icache_rready),
    .icache_rid               (icache_rid),
    .simt_fetch_redirect_valid(simt_fetch_redirect_valid),
    .simt_fetch_redirect_warp (simt_fetch_redirect_warp),
    .decode_fetch_credit_valid(decode_fetch_credit_valid),
    .decode_fetch_credit_warp (decode_fetch_credit_warp),
    .fetch_decode_valid       (fetch_decode_valid),
    .fetch_decode_fault       (fetch_decode_packet.fault),
    .fetch_decode_count       (fetch_decode_packet.count),
    .fetch_decode_packet_pc   (fetch_decode_packet.pc),
    .code_base                (ctrl.code_base),
    .code_limit               (ctrl.code_limit),
    .sched_fetch_eligible     (sched_fetch_eligible),
    .flush                    (flush),
    .busy                     (busy),
    .warp_run_q               (warp_run_q),
    .warp_used_q              (warp_used_q),
    .lookup_valid_l           (lookup_valid_l),
    .lookup_warp_l            (lookup_warp_l),
    .lookup_hit_l             (lookup_hit_l),
    .lookup_miss_l            (lookup_miss_l),
    .lookup_drop_l            (lookup_drop_l),
    .lookup_fault_l           (lookup_fault_l),
    .lookup_pair_outside_l    (lookup_pair_outside_l),
    .miss_fill_write_valid    (miss_fill_write_valid),
    .miss_warp_priority       (miss_warp_priority),
    .miss_phase               (u_miss.phase_q),
    .miss_line                (u_miss.line_q),
    .miss_stale               (u_miss.stale_q),
    .miss_waiter              (u_miss.waiter_q),
    .miss_beat                (u_miss.beat_q),
    .miss_alloc_valid         (miss_alloc_valid),
    .miss_way_locked          (u_miss.way_locked),
    .miss_victim_way          (u_miss.victim_way),
    .beat_valid_q             (u_miss.beat_valid_q),
    .beat_id_q                (u_miss.beat_id_q),
    .beat_rlast_q             (u_miss.beat_rlast_q),
    .merge_valid              (u_miss.merge_valid)
);
