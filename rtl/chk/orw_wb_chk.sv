module orw_wb_chk
  import orw_pkg::*;
  import orw_rfcwb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic    alu_result_valid,
    input logic    alu_result_ready,
    input result_t alu_result,
    input logic    fma_result_valid,
    input logic    fma_result_ready,
    input result_t fma_result,
    input logic    sfu_result_valid,
    input logic    sfu_result_ready,
    input result_t sfu_result,
    input logic    media_result_valid,
    input logic    media_result_ready,
    input result_t media_result,
    input logic    lsu_result_valid,
    input logic    lsu_result_ready,
    input result_t lsu_result,

    input logic       [ResultBuses-1:0]                 head_valid_s1,
    input logic       [ResultBuses-1:0]                 go_s1,
    input wb_action_e [ResultBuses-1:0]                 action_s1,
    input rfc_index_t [ResultBuses-1:0]                 target_s1,
    input logic       [ResultBuses-1:0]                 predicate_s1,
    input logic       [ResultBuses-1:0]                 fill_s1,
    input logic       [ActiveSlots-1:0][RfcEntries-1:0] wb_rfc_hit_s1,
    input logic       [ActiveSlots-1:0][RfcEntries-1:0] lock_s1,
    input logic       [ActiveSlots-1:0]                 rfc_wb_slot_bound,
    input warp_id_t   [ActiveSlots-1:0]                 rfc_wb_slot_warp,

    input logic [ResultBuses-1:0] wb_sb_release_valid,
    input tag_t [ResultBuses-1:0] wb_sb_release_tag,
    input logic [NumBanks-1:0][BankGroups-1:0] wb_rf_write_valid,
    input logic [NumBanks-1:0]    wb_collect_bank_busy,

    input result_t [ResultBuses-1:0] head_s1,
    input logic    [ResultBuses-1:0] dst_valid_s1,
    input logic    [ResultBuses-1:0] dst_predicate_s1,
    input logic    [ResultBuses-1:0] drop_s1,

    input logic [NumBanks-1:0][ResultBuses-1:0] bank_grant_s1,
    input logic [NumBanks-1:0]                  rfc_wb_flush_valid_s1,
    input logic [NumBanks-1:0]                  flush_take_s1,
    input logic [NumBanks-1:0]                  result_bank_request_s1,

    input logic [ResultBuses-1:0] wb_sb_wake_valid,
    input tag_t [ResultBuses-1:0] wb_sb_wake_tag,
    input logic [ResultBuses-1:0] wb_sb_stall_valid,
    input tag_t [ResultBuses-1:0] wb_sb_stall_tag
);

  logic [ResultBuses-1:0] result_valid;
  logic [  ResultBuses:0] result_ready;
  logic                   release_twice;
  logic [ActiveSlots-1:0] alloc_twice;
  logic [ResultBuses-1:0] misrouted;
  logic [ActiveSlots-1:0] lock_unclaimed;
  logic [ActiveSlots-1:0] hit_unclaimed;

  assign result_valid = {lsu_result_valid, sfu_result_valid, fma_result_valid, alu_result_valid};
  assign result_ready = {
    lsu_result_ready, media_result_ready, sfu_result_ready, fma_result_ready, alu_result_ready
  };

  // result ports hold their payload until accepted
  wb_alu_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   alu_result_valid && !alu_result_ready |=> alu_result_valid && $stable(
      alu_result
  ));

  wb_fma_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   fma_result_valid && !fma_result_ready |=> fma_result_valid && $stable(
      fma_result
  ));

  wb_sfu_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   sfu_result_valid && !sfu_result_ready |=> sfu_result_valid && $stable(
      sfu_result
  ));

  wb_media_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   media_result_valid && !media_result_ready |=>
                   media_result_valid && $stable(
      media_result
  ));

  wb_lsu_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   lsu_result_valid && !lsu_result_ready |=> lsu_result_valid && $stable(
      lsu_result
  ));

  // no port accepts while in reset
  wb_ready_in_reset_a :
  assert property (@(posedge clk) !rst_n |-> result_ready == '0);

  // collectors see every bank write, and every copy of a bank's enable agrees
  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_copy
    wb_bank_busy_a :
    assert property (@(posedge clk) disable iff (!rst_n)
                     wb_rf_write_valid[bank] == {BankGroups{wb_collect_bank_busy[bank]}});
  end

  // predicates come from the alu and fma buses, stack fills from the lsu bus
  always_comb begin
    for (int bus = 0; bus < ResultBuses; bus++) begin
      misrouted[bus] = head_valid_s1[bus] && bus != BusLsu && head_s1[bus].tag.simt;
      if (head_valid_s1[bus] && bus != BusAlu && bus != BusFma && !head_s1[bus].tag.simt &&
          !drop_s1[bus] && dst_valid_s1[bus] && dst_predicate_s1[bus]) begin
        misrouted[bus] = 1'b1;
      end
    end
  end

  wb_result_bus_a :
  assert property (@(posedge clk) disable iff (!rst_n) misrouted == '0);

  // one allocation per slot, never into an entry hit this cycle
  always_comb begin
    alloc_twice = '0;
    for (int slot = 0; slot < ActiveSlots; slot++) begin
      int count;
      count = 0;
      for (int bus = 0; bus < ResultBuses; bus++) begin
        if (go_s1[bus] && action_s1[bus] == ActionAlloc && target_s1[bus].slot == SlotWidth'(slot)) begin
          count++;
        end
      end
      alloc_twice[slot] = count > 1;
    end
  end

  wb_one_alloc_a :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_twice == '0);

  wb_victim_not_hit_a :
  assert property (@(posedge clk) disable iff (!rst_n) (lock_s1 & wb_rfc_hit_s1) == '0);

  // a tag is released by one bus at a time
  always_comb begin
    release_twice = 1'b0;
    for (int bus = 0; bus < ResultBuses; bus++) begin
      for (int other = bus + 1; other < ResultBuses; other++) begin
        if (wb_sb_release_valid[bus] && wb_sb_release_valid[other] &&
            wb_sb_release_tag[bus] == wb_sb_release_tag[other]) begin
          release_twice = 1'b1;
        end
      end
    end
  end

  wb_release_once_a :
  assert property (@(posedge clk) disable iff (!rst_n) !release_twice);

  wb_fill_not_released_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   wb_sb_release_valid[BusLsu] |-> !wb_sb_release_tag[BusLsu].simt);

  // stack traffic is never dropped and never waits, whatever the squash bits say
  wb_fill_goes_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   head_valid_s1[BusLsu] && head_s1[BusLsu].tag.simt |->
                   go_s1[BusLsu] && action_s1[BusLsu] == ActionFill && !drop_s1[BusLsu]);

  // a dropped result leaves at once, with no bank, lock or cache write
  for (genvar bus = 0; bus < ResultBuses; bus++) begin : g_drop
    logic granted;

    always_comb begin
      granted = 1'b0;
      for (int bank = 0; bank < NumBanks; bank++) begin
        granted = granted | bank_grant_s1[bank][bus];
      end
    end

    wb_drop_release_a :
    assert property (@(posedge clk) disable iff (!rst_n)
                     head_valid_s1[bus] && drop_s1[bus] |->
                     go_s1[bus] && action_s1[bus] == ActionRelease && !granted);

    wb_drop_c :
    cover property (@(posedge clk) disable iff (!rst_n) head_valid_s1[bus] && drop_s1[bus]);
  end

  // RFC locks and hits of a slot come only from live results of the warp bound to it
  always_comb begin
    lock_unclaimed = '0;
    hit_unclaimed  = '0;
    for (int slot = 0; slot < ActiveSlots; slot++) begin
      logic allocating;
      logic bound_live;
      allocating = 1'b0;
      bound_live = 1'b0;
      for (int bus = 0; bus < ResultBuses; bus++) begin
        if (go_s1[bus] && action_s1[bus] == ActionAlloc && target_s1[bus].slot == SlotWidth'(slot)) begin
          allocating = 1'b1;
        end
        if (head_valid_s1[bus] && !drop_s1[bus] && !fill_s1[bus] && rfc_wb_slot_bound[slot] &&
            rfc_wb_slot_warp[slot] == head_s1[bus].tag.warp) begin
          bound_live = 1'b1;
        end
      end
      lock_unclaimed[slot] = |lock_s1[slot] && !allocating;
      hit_unclaimed[slot]  = |wb_rfc_hit_s1[slot] && !bound_live;
    end
  end

  wb_lock_claimed_a :
  assert property (@(posedge clk) disable iff (!rst_n) lock_unclaimed == '0);

  wb_hit_claimed_a :
  assert property (@(posedge clk) disable iff (!rst_n) hit_unclaimed == '0);

  // traffic seen
  wb_four_bank_writes_c :
  cover property (@(posedge clk) disable iff (!rst_n) &wb_collect_bank_busy);

  wb_stall_c :
  cover property (@(posedge clk) disable iff (!rst_n) |(head_valid_s1 & ~go_s1));

  wb_predicate_c :
  cover property (@(posedge clk) disable iff (!rst_n) |(go_s1 & predicate_s1));

  wb_fill_c :
  cover property (@(posedge clk) disable iff (!rst_n) |(go_s1 & fill_s1));

  wb_all_valid_c :
  cover property (@(posedge clk) disable iff (!rst_n) &result_valid);

  // one bank write per bank and cycle, and a flush eviction waits for results at most the bound
  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank
    wb_bank_one_grant_a :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(bank_grant_s1[bank]));

    wb_bank_flush_take_a :
    assert property (@(posedge clk) disable iff (!rst_n)
                     flush_take_s1[bank] |->
                     rfc_wb_flush_valid_s1[bank] && bank_grant_s1[bank] == '0);

    wb_bank_results_first_a :
    assert property (@(posedge clk) disable iff (!rst_n)
                     rfc_wb_flush_valid_s1[bank] && !result_bank_request_s1[bank] |->
                     flush_take_s1[bank]);

    wb_bank_flush_bound_a :
    assert property (@(posedge clk) disable iff (!rst_n)
                     rfc_wb_flush_valid_s1[bank] && !flush_take_s1[bank] [* FlushWaitBound]
                     |=> !rfc_wb_flush_valid_s1[bank] || flush_take_s1[bank]);

    wb_bank_flush_wait_c :
    cover property (@(posedge clk) disable iff (!rst_n)
                    rfc_wb_flush_valid_s1[bank] && !flush_take_s1[bank] [* FlushWaitBound]
                    ##1 flush_take_s1[bank]);
  end

  // a woken result is released two cycles later, unless it is reported as stalled then
  for (genvar bus = 0; bus < ResultBuses; bus++) begin : g_wake
    wb_wake_release_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        wb_sb_wake_valid[bus] |-> ##2
        (wb_sb_release_valid[bus] && wb_sb_release_tag[bus] == $past(
        wb_sb_wake_tag[bus], 2
    )) || (wb_sb_stall_valid[bus] && wb_sb_stall_tag[bus] == $past(
        wb_sb_wake_tag[bus], 2
    )));

    wb_wake_simt_a :
    assert property (@(posedge clk) disable iff (!rst_n)
                     wb_sb_wake_valid[bus] |-> !wb_sb_wake_tag[bus].simt);

    wb_wake_c :
    cover property (@(posedge clk) disable iff (!rst_n) wb_sb_wake_valid[bus]);

    wb_wake_stall_c :
    cover property (@(posedge clk) disable iff (!rst_n)
                    wb_sb_wake_valid[bus] ##2 wb_sb_stall_valid[bus]);
  end

endmodule

bind orw_wb orw_wb_chk u_orw_wb_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .alu_result_valid      (alu_result_valid),
    .alu_result_ready      (alu_result_ready),
    .alu_result            (alu_result),
    .fma_result_valid      (fma_result_valid),
    .fma_result_ready      (fma_result_ready),
    .fma_result            (fma_result),
    .sfu_result_valid      (sfu_result_valid),
    .sfu_result_ready      (sfu_result_ready),
    .sfu_result            (sfu_result),
    .media_result_valid    (media_result_valid),
    .media_result_ready    (media_result_ready),
    .media_result          (media_result),
    .lsu_result_valid      (lsu_result_valid),
    .lsu_result_ready      (lsu_result_ready),
    .lsu_result            (lsu_result),
    .head_valid_s1         (head_valid_s1),
    .go_s1                 (go_s1),
    .action_s1             (action_s1),
    .target_s1             (target_s1),
    .predicate_s1          (predicate_s1),
    .fill_s1               (fill_s1),
    .wb_rfc_hit_s1         (wb_rfc_hit_s1),
    .lock_s1               (lock_s1),
    .rfc_wb_slot_bound     (rfc_wb_slot_bound),
    .rfc_wb_slot_warp      (rfc_wb_slot_warp),
    .wb_sb_release_valid   (wb_sb_release_valid),
    .wb_sb_release_tag     (wb_sb_release_tag),
    .wb_rf_write_valid     (wb_rf_write_valid),
    .wb_collect_bank_busy  (wb_collect_bank_busy),
    .head_s1               (head_s1),
    .dst_valid_s1          (dst_valid_s1),
    .dst_predicate_s1      (dst_predicate_s1),
    .drop_s1               (drop_s1),
    .bank_grant_s1         (bank_grant_s1),
    .rfc_wb_flush_valid_s1 (rfc_wb_flush_valid_s1),
    .flush_take_s1         (flush_take_s1),
    .result_bank_request_s1(result_bank_request_s1),
    .wb_sb_wake_valid      (wb_sb_wake_valid),
    .wb_sb_wake_tag        (wb_sb_wake_tag),
    .wb_sb_stall_valid     (wb_sb_stall_valid),
    .wb_sb_stall_tag       (wb_sb_stall_tag)
);
