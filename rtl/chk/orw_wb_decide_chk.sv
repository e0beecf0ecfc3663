module orw_wb_decide_chk
  import orw_pkg::*;
  import orw_rfcwb_pkg::*;
#(
    parameter int Slots = ActiveSlots,
    parameter int Ways  = RfcEntries
) (
    input logic clk,
    input logic rst_n,

    input logic        [ResultBuses-1:0]                      head_valid_s1,
    input wb_control_t [ResultBuses-1:0]                      control_s1,
    input logic        [ResultBuses-1:0]                      go_s1,
    input wb_action_e  [ResultBuses-1:0]                      action_s1,
    input logic        [ResultBuses-1:0][Slots-1:0][Ways-1:0] write_entry_s1,
    input logic        [ResultBuses-1:0][Slots-1:0][Ways-1:0] install_entry_s1,
    input logic        [ResultBuses-1:0]                      predicate_s1,
    input logic        [ResultBuses-1:0]                      drop_s1,
    input logic        [      Slots-1:0][ Ways-1:0]           wb_rfc_hit_s1,
    input logic        [      Slots-1:0][ Ways-1:0]           lock_s1,
    input logic        [      Slots-1:0]                      rfc_wb_slot_bound,
    input logic        [ResultBuses-1:0][      Slots-1:0]     warp_match_s1,

    input logic [NumBanks-1:0][ResultBuses-1:0] bank_grant_s1,
    input logic [NumBanks-1:0]                  rfc_wb_flush_valid_s1,
    input logic [NumBanks-1:0]                  flush_take_s1,
    input logic [NumBanks-1:0]                  result_bank_request_s1
);

  logic [ResultBuses-1:0] misrouted;
  logic [      Slots-1:0] alloc_twice;
  logic [      Slots-1:0] lock_unclaimed;
  logic [      Slots-1:0] hit_unclaimed;
  logic [ResultBuses-1:0] entry_wrong;

  // predicates come from the alu and fma buses
  always_comb begin
    for (int bus = 0; bus < ResultBuses; bus++) begin
      misrouted[bus] = head_valid_s1[bus] && bus != BusAlu && bus != BusFma && !drop_s1[bus] &&
          control_s1[bus].dst_valid && control_s1[bus].dst_predicate;
    end
  end

  wb_result_bus_a :
  assert property (@(posedge clk) disable iff (!rst_n) misrouted == '0);

  // one allocation per slot, never into an entry hit this cycle
  always_comb begin
    alloc_twice = '0;
    for (int slot = 0; slot < Slots; slot++) begin
      int count;
      count = 0;
      for (int bus = 0; bus < ResultBuses; bus++) begin
        if (go_s1[bus] && install_entry_s1[bus][slot] != '0) begin
          count++;
        end
      end
      alloc_twice[slot] = count > 1;
    end
  end

  wb_one_alloc_a :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_twice == '0);

  // a hit or an allocation names one entry, which an allocation also installs
  always_comb begin
    for (int bus = 0; bus < ResultBuses; bus++) begin
      if (go_s1[bus] && (action_s1[bus] == ActionHit || action_s1[bus] == ActionAlloc)) begin
        entry_wrong[bus] = !$onehot(write_entry_s1[bus]) ||
            install_entry_s1[bus] != (action_s1[bus] == ActionAlloc ? write_entry_s1[bus] : '0);
      end else begin
        entry_wrong[bus] = go_s1[bus] && (write_entry_s1[bus] != '0 || install_entry_s1[bus] != '0);
      end
    end
  end

  wb_entry_onehot_a :
  assert property (@(posedge clk) disable iff (!rst_n) entry_wrong == '0);

  wb_victim_not_hit_a :
  assert property (@(posedge clk) disable iff (!rst_n) (lock_s1 & wb_rfc_hit_s1) == '0);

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
    for (int slot = 0; slot < Slots; slot++) begin
      logic allocating;
      logic bound_live;
      allocating = 1'b0;
      bound_live = 1'b0;
      for (int bus = 0; bus < ResultBuses; bus++) begin
        if (go_s1[bus] && install_entry_s1[bus][slot] != '0) begin
          allocating = 1'b1;
        end
        if (head_valid_s1[bus] && !drop_s1[bus] && rfc_wb_slot_bound[slot] &&
            warp_match_s1[bus][slot]) begin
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
  wb_stall_c :
  cover property (@(posedge clk) disable iff (!rst_n) |(head_valid_s1 & ~go_s1));

  wb_predicate_c :
  cover property (@(posedge clk) disable iff (!rst_n) |(go_s1 & predicate_s1));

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

endmodule

bind orw_wb_decide orw_wb_decide_chk #(
    .Slots(Slots),
    .Ways (Ways)
) u_orw_wb_decide_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .head_valid_s1         (head_valid_s1),
    .control_s1            (control_s1),
    .go_s1                 (go_s1),
    .action_s1             (action_s1),
    .write_entry_s1        (write_entry_s1),
    .install_entry_s1      (install_entry_s1),
    .predicate_s1          (predicate_s1),
    .drop_s1               (drop_s1),
    .wb_rfc_hit_s1         (wb_rfc_hit_s1),
    .lock_s1               (lock_s1),
    .rfc_wb_slot_bound     (rfc_wb_slot_bound),
    .warp_match_s1         (warp_match_s1),
    .bank_grant_s1         (bank_grant_s1),
    .rfc_wb_flush_valid_s1 (rfc_wb_flush_valid_s1),
    .flush_take_s1         (flush_take_s1),
    .result_bank_request_s1(result_bank_request_s1)
);
