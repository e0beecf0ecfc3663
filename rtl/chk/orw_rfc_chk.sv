module orw_rfc_chk
  import orw_pkg::*;
  import orw_rfcwb_pkg::*;
#(
    parameter int FlushBound = 256
) (
    input logic clk,
    input logic rst_n,

    input logic     [NumSources-1:0] collect_rfc_lookup_valid,
    input slot_id_t [NumSources-1:0] collect_rfc_lookup_slot,
    input reg_idx_t [NumSources-1:0] collect_rfc_lookup_reg,
    input logic                      sched_rfc_bind_valid,
    input slot_id_t                  sched_rfc_bind_slot,

    input logic [ActiveSlots-1:0][RfcEntries-1:0] entry_valid_q,
    input logic [ActiveSlots-1:0][RfcEntries-1:0] entry_lock,
    input reg_idx_t [ActiveSlots-1:0][RfcEntries-1:0] entry_reg_q,
    input logic [ActiveSlots-1:0] slot_bound_q,
    input warp_id_t [ActiveSlots-1:0] slot_warp_q,
    input logic [ActiveSlots-1:0] slot_flush_q,
    input logic [ActiveSlots-1:0][RfcEntries-1:0] write_hit,
    input logic [ActiveSlots-1:0][RfcEntries-1:0] write_alloc,
    input logic [ActiveSlots-1:0][RfcEntries-1:0][ResultBuses-1:0] write_bus,
    input logic [ActiveSlots-1:0][RfcEntries-1:0] wb_rfc_hit_s1,
    input logic [NumBanks-1:0] rfc_wb_flush_valid_s1,
    input logic [NumBanks-1:0][ActiveSlots*RfcEntries-1:0] flush_request,
    input logic [ActiveSlots-1:0][RfcEntries-1:0] evict_entry,
    input logic [ActiveSlots-1:0] slot_drop_q,
    input logic [ActiveSlots-1:0][RfcEntries-1:0] entry_dirty,
    input logic [ActiveSlots-1:0] flush_end,
    input logic [ActiveSlots-1:0][RfcEntries-1:0] slot_victim
);

  localparam int Slots = ActiveSlots;
  localparam int Ways = RfcEntries;

  logic [     Slots-1:0]                           duplicate_register;
  logic [     Slots-1:0]                           entries_unbound;
  logic                                            warp_shared;
  logic [     Slots-1:0][                Ways-1:0] write_collision;
  logic [     Slots-1:0]                           drop_offer;
  logic [     Slots-1:0][                Ways-1:0] victim_q;
  logic [     Slots-1:0][                Ways-1:0] evict_allowed_q;
  logic [NumSources-1:0]                           lookup_multiple;
  logic [     Slots-1:0][$clog2(FlushBound+1)-1:0] flush_cycles_q;

  // structural invariants
  always_comb begin
    warp_shared = 1'b0;
    for (int slot = 0; slot < Slots; slot++) begin
      duplicate_register[slot] = 1'b0;
      entries_unbound[slot] = !slot_bound_q[slot] && (|entry_valid_q[slot] || |entry_lock[slot]);
      for (int other = slot + 1; other < Slots; other++) begin
        if (slot_bound_q[slot] && slot_bound_q[other] && slot_warp_q[slot] == slot_warp_q[other]) begin
          warp_shared = 1'b1;
        end
      end
      for (int way = 0; way < Ways; way++) begin
        write_collision[slot][way] = !$onehot0(write_bus[slot][way]) ||
            (write_hit[slot][way] && !(entry_valid_q[slot][way] && !entry_lock[slot][way]));
        for (int other = way + 1; other < Ways; other++) begin
          if (entry_valid_q[slot][way] && entry_valid_q[slot][other] && !entry_lock[slot][way] &&
              !entry_lock[slot][other] && entry_reg_q[slot][way] == entry_reg_q[slot][other]) begin
            duplicate_register[slot] = 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    for (int port = 0; port < NumSources; port++) begin
      int match_count;
      match_count = 0;
      for (int slot = 0; slot < Slots; slot++) begin
        for (int way = 0; way < Ways; way++) begin
          if (collect_rfc_lookup_valid[port] && entry_valid_q[slot][way] &&
              collect_rfc_lookup_slot[port] == SlotWidth'(slot) &&
              collect_rfc_lookup_reg[port] == entry_reg_q[slot][way]) begin
            match_count++;
          end
        end
      end
      lookup_multiple[port] = match_count > 1;
    end
  end

  rfc_register_once_a :
  assert property (@(posedge clk) disable iff (!rst_n) duplicate_register == '0);

  rfc_entries_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n) entries_unbound == '0);

  rfc_warp_one_slot_a :
  assert property (@(posedge clk) disable iff (!rst_n) !warp_shared);

  // an install goes only into the victim of its slot in the cycle before, and an eviction
  // reads an entry that was valid and dirty in the cycle before
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      victim_q        <= '0;
      evict_allowed_q <= '0;
    end else begin
      victim_q        <= slot_victim;
      evict_allowed_q <= entry_valid_q & entry_dirty;
    end
  end

  for (genvar slot = 0; slot < ActiveSlots; slot++) begin : g_victim_lock
    rfc_install_victim_only_a :
    assert property (@(posedge clk) disable iff (!rst_n) (write_alloc[slot] & ~victim_q[slot]) == '0);

    rfc_victim_onehot_a :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot(slot_victim[slot]));
  end

  rfc_evict_dirty_a :
  assert property (@(posedge clk) disable iff (!rst_n) (evict_entry & ~evict_allowed_q) == '0);

  rfc_write_collision_a :
  assert property (@(posedge clk) disable iff (!rst_n) write_collision == '0);

  rfc_lookup_single_a :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_multiple == '0);

  // binding
  rfc_bind_free_slot_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   sched_rfc_bind_valid |->
                   !slot_bound_q[sched_rfc_bind_slot] && !slot_flush_q[sched_rfc_bind_slot]);

  // flush progress
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_cycles_q <= '0;
    end else begin
      for (int slot = 0; slot < Slots; slot++) begin
        if (!slot_flush_q[slot]) begin
          flush_cycles_q[slot] <= '0;
        end else if (32'(flush_cycles_q[slot]) < FlushBound) begin
          flush_cycles_q[slot] <= flush_cycles_q[slot] + 1'b1;
        end
      end
    end
  end

  for (genvar slot = 0; slot < Slots; slot++) begin : g_slot
    rfc_flush_ends_a :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(flush_cycles_q[slot]) < FlushBound);

    rfc_flush_hit_c :
    cover property (@(posedge clk) disable iff (!rst_n) slot_flush_q[slot] && |write_hit[slot]);

    rfc_flush_with_lock_c :
    cover property (@(posedge clk) disable iff (!rst_n) slot_flush_q[slot] && |entry_lock[slot]);
  end

  rfc_flush_four_banks_c :
  cover property (@(posedge clk) disable iff (!rst_n) &rfc_wb_flush_valid_s1);

  // a dropping slot offers nothing to the banks
  always_comb begin
    drop_offer = '0;
    for (int bank = 0; bank < NumBanks; bank++) begin
      for (int slot = 0; slot < Slots; slot++) begin
        drop_offer[slot] = drop_offer[slot] ||
            (slot_drop_q[slot] && flush_request[bank][slot*Ways+:Ways] != '0);
      end
    end
  end

  for (genvar slot = 0; slot < ActiveSlots; slot++) begin : g_drop
    rfc_drop_no_offer_a :
    assert property (@(posedge clk) disable iff (!rst_n) !drop_offer[slot]);

    rfc_drop_flushing_a :
    assert property (@(posedge clk) disable iff (!rst_n) slot_drop_q[slot] |-> slot_flush_q[slot]);

    rfc_drop_dirty_c :
    cover property (@(posedge clk) disable iff (!rst_n)
                    flush_end[slot] && slot_drop_q[slot] && |(entry_valid_q[slot] & entry_dirty[slot]));
  end

  rfc_stage1_hit_c :
  cover property (@(posedge clk) disable iff (!rst_n) |wb_rfc_hit_s1);

endmodule

bind orw_rfc orw_rfc_chk u_orw_rfc_chk (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .collect_rfc_lookup_valid(collect_rfc_lookup_valid),
    .collect_rfc_lookup_slot (collect_rfc_lookup_slot),
    .collect_rfc_lookup_reg  (collect_rfc_lookup_reg),
    .sched_rfc_bind_valid    (sched_rfc_bind_valid),
    .sched_rfc_bind_slot     (sched_rfc_bind_slot),
    .entry_valid_q           (entry_valid_q),
    .entry_lock              (entry_lock),
    .entry_reg_q             (entry_reg_q),
    .slot_bound_q            (slot_bound_q),
    .slot_warp_q             (slot_warp_q),
    .slot_flush_q            (slot_flush_q),
    .write_hit               (write_hit),
    .write_alloc             (write_alloc),
    .write_bus               (write_bus),
    .wb_rfc_hit_s1           (wb_rfc_hit_s1),
    .rfc_wb_flush_valid_s1   (rfc_wb_flush_valid_s1),
    .flush_request           (flush_request),
    .evict_entry             (evict_entry),
    .slot_drop_q             (slot_drop_q),
    .entry_dirty             (entry_dirty),
    .flush_end               (flush_end),
    .slot_victim             (slot_victim)
);
