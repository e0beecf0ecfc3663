module orw_wb_decide
  import orw_pkg::*;
  import orw_rfcwb_pkg::*;
#(
    parameter int Warps = WarpsPerPartition,
    parameter int Slots = ActiveSlots,
    parameter int Ways  = RfcEntries
) (
    input logic clk,
    input logic rst_n,

    // bus heads and their prepared compares
    input logic        [ResultBuses-1:0]                            head_valid_s1,
    input wb_control_t [ResultBuses-1:0]                            control_s1,
    input logic        [ResultBuses-1:0][      Slots-1:0][Ways-1:0] match_s1,
    input logic        [ResultBuses-1:0][      Slots-1:0][Ways-1:0] fits_s1,
    input logic        [ResultBuses-1:0][ResultBuses-1:0]           install_match_s1,
    input logic        [ResultBuses-1:0][      Slots-1:0]           warp_match_s1,

    // warps and squash bits
    input logic     [Warps-1:0][PendingEntries-1:0] sb_squash,
    input logic     [Warps-1:0]                     sched_warp_active,
    input slot_id_t [Warps-1:0]                     sched_warp_slot,

    // register-file cache
    input  logic             [   Slots-1:0]                      rfc_wb_slot_bound,
    input  logic             [   Slots-1:0]                      rfc_wb_slot_alloc_ok,
    input  rfc_entry_state_t [   Slots-1:0][ Ways-1:0]           rfc_wb_entry,
    input  logic             [   Slots-1:0][ Ways-1:0]           rfc_wb_victim,
    input  logic             [NumBanks-1:0]                      rfc_wb_flush_valid_s1,
    input  logic             [NumBanks-1:0][Slots-1:0][Ways-1:0] rfc_wb_flush_entry_s1,
    input  row_addr_t        [NumBanks-1:0]                      rfc_wb_flush_row_s1,
    output logic             [   Slots-1:0][ Ways-1:0]           wb_rfc_hit_s1,

    // stage 2 as registered, and the halves seen at half rate
    input logic [      Slots-1:0][ Ways-1:0] written_s2,
    input logic [      Slots-1:0][ Ways-1:0] installed_s2,
    input logic [ResultBuses-1:0][Slots-1:0] install_slot_s2,
    input logic [ResultBuses-1:0]            half_seen_s1,
    input logic [ResultBuses-1:0]            half_poison_s1,

    // decision
    output logic        [ResultBuses-1:0]                            go_s1,
    output wb_action_e  [ResultBuses-1:0]                            action_s1,
    output logic        [ResultBuses-1:0][      Slots-1:0][Ways-1:0] write_entry_s1,
    output logic        [ResultBuses-1:0][      Slots-1:0][Ways-1:0] install_entry_s1,
    output logic        [ResultBuses-1:0]                            release_s1,
    output logic        [ResultBuses-1:0]                            poison_s1,
    output bank_write_t [   NumBanks-1:0]                            bank_write_s1,
    output logic        [   NumBanks-1:0][ResultBuses-1:0]           bank_bus_s1,
    output rfc_evict_t  [   NumBanks-1:0]                            evict_s1,

    // stall report
    output logic [ResultBuses-1:0] wb_sb_stall_valid,
    output tag_t [ResultBuses-1:0] wb_sb_stall_tag
);

  typedef logic [Ways-1:0] way_mask_t;
  typedef logic [Slots-1:0][Ways-1:0] entry_mask_t;

  // head fields
  logic             [ResultBuses-1:0][         Warps-1:0] warp_s1;
  hint_t            [ResultBuses-1:0]                     hint_s1;
  row_addr_t        [ResultBuses-1:0]                     row_s1;
  logic             [ResultBuses-1:0][PendingEntries-1:0] squash_row_s1;
  slot_id_t         [ResultBuses-1:0]                     warp_slot_s1;
  logic             [ResultBuses-1:0]                     warp_active_s1;

  // result class
  logic             [ResultBuses-1:0]                     drop_s1;
  logic             [ResultBuses-1:0]                     predicate_s1;
  logic             [ResultBuses-1:0]                     register_s1;
  logic             [ResultBuses-1:0]                     candidate_s1;
  logic             [ResultBuses-1:0]                     writing_s1;

  // terms of each slot, formed before the slot of a result is known
  rfc_entry_state_t [      Slots-1:0]                     slot_victim_state;

  // Hits of the entries and compares of the warp with the slots, kept as nets so that synthesis
  // does not copy them into every select behind them.
  (* keep *)
  way_mask_t        [ResultBuses-1:0][         Slots-1:0] entry_hit_way_s1;
  (* keep *)
  logic             [ResultBuses-1:0][         Slots-1:0] slot_match_s1;
  logic             [ResultBuses-1:0][   ResultBuses-1:0] forward_s1;
  logic             [ResultBuses-1:0][         Slots-1:0] slot_hit_s1;
  logic             [ResultBuses-1:0][         Slots-1:0] slot_alloc_open_s1;

  // hits and allocations
  entry_mask_t      [ResultBuses-1:0]                     hit_entry_s1;
  logic             [ResultBuses-1:0]                     hit_s1;
  entry_mask_t      [ResultBuses-1:0]                     victim_entry_s1;
  rfc_entry_state_t [ResultBuses-1:0]                     victim_state_s1;
  logic             [ResultBuses-1:0]                     victim_dirty_s1;
  logic             [ResultBuses-1:0][     BankWidth-1:0] victim_bank_s1;
  logic             [ResultBuses-1:0]                     victim_open_s1;
  logic             [ResultBuses-1:0]                     alloc_ready_s1;
  logic             [ResultBuses-1:0]                     alloc_s1;
  logic             [      Slots-1:0][          Ways-1:0] lock_s1;
  logic             [ResultBuses-1:0][   ResultBuses-1:0] same_warp_s1;

  // banks
  logic             [   BusWidth-1:0]                     rotate_q;
  logic             [ResultBuses-1:0][   ResultBuses-1:0] ahead_s1;
  logic             [ResultBuses-1:0]                     evict_request_s1;
  logic             [ResultBuses-1:0][      NumBanks-1:0] bank_request_s1;
  logic             [   NumBanks-1:0][   ResultBuses-1:0] bank_grant_s1;
  logic             [   NumBanks-1:0]                     result_bank_request_s1;
  logic             [   NumBanks-1:0]                     flush_take_s1;
  logic             [   NumBanks-1:0][FlushWaitWidth-1:0] flush_wait_q;
  logic             [   NumBanks-1:0]                     evict_load_s1;

  // stall report
  logic             [ResultBuses-1:0]                     stall_valid_q;
  tag_t             [ResultBuses-1:0]                     stall_tag_q;

  always_comb begin
    for (int bus = 0; bus < ResultBuses; bus++) begin
      warp_s1[bus] = control_s1[bus].warp_onehot[Warps-1:0];
      hint_s1[bus] = control_s1[bus].hint;
      row_s1[bus]  = control_s1[bus].row;
    end
  end

  // The warp state of each head is chosen by a one-hot warp decoded when the result entered its
  // skid buffer, which keeps a decoder and its fan-out off the start of stage 1.
  always_comb begin
    for (int bus = 0; bus < ResultBuses; bus++) begin
      squash_row_s1[bus]  = '0;
      warp_slot_s1[bus]   = '0;
      warp_active_s1[bus] = 1'b0;
      for (int warp = 0; warp < Warps; warp++) begin
        if (warp_s1[bus][warp]) begin
          squash_row_s1[bus]  = squash_row_s1[bus] | sb_squash[warp];
          warp_slot_s1[bus]   = warp_slot_s1[bus] | sched_warp_slot[warp];
          warp_active_s1[bus] = warp_active_s1[bus] | sched_warp_active[warp];
        end
      end
    end
  end

  // result class
  always_comb begin
    for (int bus = 0; bus < ResultBuses; bus++) begin
      entry_id_t entry;
      entry = control_s1[bus].tag.entry;
      drop_s1[bus] = squash_row_s1[bus][entry];
      predicate_s1[bus] = control_s1[bus].writes_predicate && !drop_s1[bus];
      register_s1[bus] = control_s1[bus].writes_register && !drop_s1[bus];
      candidate_s1[bus] = head_valid_s1[bus] && register_s1[bus];
      writing_s1[bus] = head_valid_s1[bus] && control_s1[bus].writes_register;
    end
  end

  // release after both halves at half rate, where the poison of the first half is kept
  always_comb begin
    for (int bus = 0; bus < ResultBuses; bus++) begin
      release_s1[bus] = half_seen_s1[bus];
      poison_s1[bus]  = !drop_s1[bus] && (control_s1[bus].poison || half_poison_s1[bus]);
    end
  end

  // victim of each slot from the background order, one-hot
  always_comb begin
    for (int slot = 0; slot < Slots; slot++) begin
      slot_victim_state[slot] = '0;
      for (int way = 0; way < Ways; way++) begin
        if (rfc_wb_victim[slot][way]) begin
          slot_victim_state[slot] = slot_victim_state[slot] | rfc_wb_entry[slot][way];
        end
      end
    end
  end

  // Hits of the entries, and of an install in stage 2 into the slot of the result. Every entry
  // of every slot was compared with each destination in the skid stage, and the allocation checks
  // are made per slot as well, so the slot match only selects. The victim checks take the hits of
  // the entries only, because an entry installed in stage 2 is refused as written whatever
  // matches it.
  always_comb begin
    for (int bus = 0; bus < ResultBuses; bus++) begin
      for (int slot = 0; slot < Slots; slot++) begin
        for (int way = 0; way < Ways; way++) begin
          entry_hit_way_s1[bus][slot][way] = rfc_wb_entry[slot][way].valid &&
              !installed_s2[slot][way] && match_s1[bus][slot][way];
        end
        slot_hit_s1[bus][slot] = |entry_hit_way_s1[bus][slot];
      end
    end
  end

  always_comb begin
    for (int bus = 0; bus < ResultBuses; bus++) begin
      for (int other = 0; other < ResultBuses; other++) begin
        logic same_slot;
        same_slot = 1'b0;
        for (int slot = 0; slot < Slots; slot++) begin
          same_slot = same_slot || (slot_match_s1[bus][slot] && install_slot_s2[other][slot]);
        end
        forward_s1[bus][other] = same_slot && install_match_s1[bus][other];
      end
    end
  end

  // Each way is checked as a victim and the victim index selects last. A victim must not be
  // locked, written in stage 2 or hit by a result of the warp on any bus. An installed entry is
  // refused as written. The hits of the other buses are taken before the squash check, which
  // keeps the late squash off this wide fan-out and only refuses a victim that a squashed result
  // would have hit.
  always_comb begin
    for (int bus = 0; bus < ResultBuses; bus++) begin
      for (int slot = 0; slot < Slots; slot++) begin
        logic victim_open;
        victim_open = 1'b0;
        for (int way = 0; way < Ways; way++) begin
          logic way_open;
          way_open = !written_s2[slot][way] &&
              (!rfc_wb_entry[slot][way].valid || fits_s1[bus][slot][way]);
          for (int other = 0; other < ResultBuses; other++) begin
            if (same_warp_s1[bus][other] && writing_s1[other] &&
                entry_hit_way_s1[other][slot][way]) begin
              way_open = 1'b0;
            end
          end
          victim_open = victim_open | (rfc_wb_victim[slot][way] && way_open);
        end
        slot_alloc_open_s1[bus][slot] = rfc_wb_slot_alloc_ok[slot] &&
            warp_slot_s1[bus] == SlotWidth'(slot) && !slot_hit_s1[bus][slot] && victim_open;
      end
    end
  end

  // slot of the result warp, bound from promotion to the end of its flush, its warp compared in
  // the skid stage
  always_comb begin
    for (int bus = 0; bus < ResultBuses; bus++) begin
      for (int slot = 0; slot < Slots; slot++) begin
        slot_match_s1[bus][slot] = rfc_wb_slot_bound[slot] && warp_match_s1[bus][slot];
      end
    end
  end

  // victim entry of the slot of the result warp, one-hot
  always_comb begin
    for (int bus = 0; bus < ResultBuses; bus++) begin
      victim_state_s1[bus] = '0;
      victim_open_s1[bus]  = 1'b0;
      for (int slot = 0; slot < Slots; slot++) begin
        victim_entry_s1[bus][slot] = rfc_wb_victim[slot] & {Ways{slot_match_s1[bus][slot]}};
        if (slot_match_s1[bus][slot]) begin
          victim_state_s1[bus] = victim_state_s1[bus] | slot_victim_state[slot];
          victim_open_s1[bus]  = victim_open_s1[bus] | slot_alloc_open_s1[bus][slot];
        end
      end
    end
  end

  // Hits, including an allocation of the same register still in stage 2. A forwarded hit takes
  // the entry that stage 2 installs into the slot of the result, which is one at most.
  always_comb begin
    for (int bus = 0; bus < ResultBuses; bus++) begin
      hit_s1[bus] = candidate_s1[bus] && (|(slot_match_s1[bus] & slot_hit_s1[bus]) ||
          |forward_s1[bus]);
      for (int slot = 0; slot < Slots; slot++) begin
        hit_entry_s1[bus][slot] = (entry_hit_way_s1[bus][slot] |
            (installed_s2[slot] & {Ways{|forward_s1[bus]}})) & {Ways{slot_match_s1[bus][slot]}};
      end
    end
  end

  // results of one warp share its slot
  always_comb begin
    for (int bus = 0; bus < ResultBuses; bus++) begin
      for (int other = 0; other < ResultBuses; other++) begin
        same_warp_s1[bus][other] = control_s1[bus].tag.warp == control_s1[other].tag.warp;
      end
    end
  end

  always_comb begin
    wb_rfc_hit_s1 = '0;
    for (int bus = 0; bus < ResultBuses; bus++) begin
      if (candidate_s1[bus]) begin
        wb_rfc_hit_s1 = wb_rfc_hit_s1 | hit_entry_s1[bus];
      end
    end
  end

  // victim from the background order, refused if hit, written or locked this cycle
  always_comb begin
    for (int bus = 0; bus < ResultBuses; bus++) begin
      victim_dirty_s1[bus] = victim_state_s1[bus].valid && victim_state_s1[bus].dirty;
      victim_bank_s1[bus] = row_bank(victim_state_s1[bus].row);
      alloc_ready_s1[bus] = candidate_s1[bus] && victim_open_s1[bus] && !(|forward_s1[bus]) &&
          warp_active_s1[bus] && hint_s1[bus] != HintDead;
    end
  end

  // bus order of this cycle, the bus at rotate_q first
  always_comb begin
    for (int bus = 0; bus < ResultBuses; bus++) begin
      for (int other = 0; other < ResultBuses; other++) begin
        logic [BusWidth-1:0] bus_position;
        logic [BusWidth-1:0] other_position;
        bus_position = BusWidth'(bus) - rotate_q;
        other_position = BusWidth'(other) - rotate_q;
        ahead_s1[bus][other] = other_position < bus_position;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rotate_q <= '0;
    end else begin
      rotate_q <= rotate_q + 1'b1;
    end
  end

  // one allocation per slot, the first ready bus in turn
  always_comb begin
    for (int bus = 0; bus < ResultBuses; bus++) begin
      alloc_s1[bus] = alloc_ready_s1[bus];
      for (int other = 0; other < ResultBuses; other++) begin
        if (alloc_ready_s1[other] && same_warp_s1[bus][other] && ahead_s1[bus][other]) begin
          alloc_s1[bus] = 1'b0;
        end
      end
    end
  end

  // each bus asks for at most one bank, the victim's bank or its own
  always_comb begin
    for (int bus = 0; bus < ResultBuses; bus++) begin
      bank_request_s1[bus]  = '0;
      evict_request_s1[bus] = alloc_s1[bus] && victim_dirty_s1[bus];
      if (head_valid_s1[bus] && register_s1[bus] && !hit_s1[bus] &&
          (!alloc_s1[bus] || victim_dirty_s1[bus])) begin
        if (evict_request_s1[bus]) begin
          bank_request_s1[bus][victim_bank_s1[bus]] = 1'b1;
        end else begin
          bank_request_s1[bus][row_bank(row_s1[bus])] = 1'b1;
        end
      end
    end
  end

  // a flush eviction takes a bank that holds no stage-1 result's register, or one it has waited
  // on for the bound. The claim leaves out hits and allocations, which come too late in the cycle.
  always_comb begin
    for (int bank = 0; bank < NumBanks; bank++) begin
      result_bank_request_s1[bank] = 1'b0;
      for (int bus = 0; bus < ResultBuses; bus++) begin
        result_bank_request_s1[bank] = result_bank_request_s1[bank] ||
            (head_valid_s1[bus] && register_s1[bus] &&
             row_bank(row_s1[bus]) == BankWidth'(bank));
      end
      flush_take_s1[bank] = rfc_wb_flush_valid_s1[bank] &&
          (!result_bank_request_s1[bank] || 32'(flush_wait_q[bank]) == FlushWaitBound);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_wait_q <= '0;
    end else begin
      for (int bank = 0; bank < NumBanks; bank++) begin
        if (!rfc_wb_flush_valid_s1[bank] || flush_take_s1[bank]) begin
          flush_wait_q[bank] <= '0;
        end else begin
          flush_wait_q[bank] <= flush_wait_q[bank] + 1'b1;
        end
      end
    end
  end

  // per-bank grant in bus turn
  always_comb begin
    for (int bank = 0; bank < NumBanks; bank++) begin
      for (int bus = 0; bus < ResultBuses; bus++) begin
        bank_grant_s1[bank][bus] = bank_request_s1[bus][bank] && !flush_take_s1[bank];
        for (int other = 0; other < ResultBuses; other++) begin
          if (bank_request_s1[other][bank] && ahead_s1[bus][other]) begin
            bank_grant_s1[bank][bus] = 1'b0;
          end
        end
      end
    end
  end

  // the eviction of each bank, a taken flush offer or the dirty victim of the granted bus
  always_comb begin
    for (int bank = 0; bank < NumBanks; bank++) begin
      entry_mask_t entry;
      evict_load_s1[bank] = 1'b0;
      entry = '0;
      for (int bus = 0; bus < ResultBuses; bus++) begin
        bank_bus_s1[bank][bus] = bank_grant_s1[bank][bus] && !evict_request_s1[bus];
        if (bank_grant_s1[bank][bus] && evict_request_s1[bus]) begin
          evict_load_s1[bank] = 1'b1;
          entry = entry | victim_entry_s1[bus];
        end
      end
      if (flush_take_s1[bank]) begin
        entry = rfc_wb_flush_entry_s1[bank];
      end
      evict_s1[bank] = '0;
      evict_s1[bank].valid = flush_take_s1[bank] || evict_load_s1[bank];
      for (int slot = 0; slot < Slots; slot++) begin
        evict_s1[bank].entry[slot][Ways-1:0] = entry[slot];
      end
    end
  end

  // decision
  always_comb begin
    for (int bus = 0; bus < ResultBuses; bus++) begin
      logic granted;
      granted = 1'b0;
      for (int bank = 0; bank < NumBanks; bank++) begin
        granted = granted | bank_grant_s1[bank][bus];
      end
      go_s1[bus] = 1'b0;
      action_s1[bus] = ActionRelease;
      if (head_valid_s1[bus]) begin
        if (predicate_s1[bus]) begin
          go_s1[bus] = 1'b1;
          action_s1[bus] = ActionPred;
        end else if (!register_s1[bus]) begin
          go_s1[bus] = 1'b1;
        end else if (hit_s1[bus]) begin
          go_s1[bus] = 1'b1;
          action_s1[bus] = ActionHit;
        end else if (alloc_s1[bus]) begin
          go_s1[bus] = !victim_dirty_s1[bus] || granted;
          action_s1[bus] = ActionAlloc;
        end else begin
          go_s1[bus] = granted;
          action_s1[bus] = ActionBank;
        end
      end
    end
  end

  // entries that a hit writes and an allocation writes and installs, one-hot
  always_comb begin
    for (int bus = 0; bus < ResultBuses; bus++) begin
      write_entry_s1[bus]   = '0;
      install_entry_s1[bus] = '0;
      if (action_s1[bus] == ActionHit) begin
        write_entry_s1[bus] = hit_entry_s1[bus];
      end
      if (action_s1[bus] == ActionAlloc) begin
        write_entry_s1[bus]   = victim_entry_s1[bus];
        install_entry_s1[bus] = victim_entry_s1[bus];
      end
    end
  end

  // the entry that an allocation locks, for the checkers, since the cache takes the lock from
  // the stage-2 install
  always_comb begin
    lock_s1 = '0;
    for (int bus = 0; bus < ResultBuses; bus++) begin
      if (go_s1[bus]) begin
        lock_s1 = lock_s1 | install_entry_s1[bus];
      end
    end
  end

  // bank writes, loaded in stage 1 from a result or marked as an eviction
  always_comb begin
    for (int bank = 0; bank < NumBanks; bank++) begin
      bank_write_s1[bank] = '0;
      if (flush_take_s1[bank]) begin
        bank_write_s1[bank].valid = 1'b1;
        bank_write_s1[bank].row   = row_in_bank(rfc_wb_flush_row_s1[bank]);
      end else if (evict_load_s1[bank]) begin
        bank_write_s1[bank].valid = 1'b1;
        for (int bus = 0; bus < ResultBuses; bus++) begin
          if (bank_grant_s1[bank][bus]) begin
            bank_write_s1[bank].row = row_in_bank(victim_state_s1[bus].row);
          end
        end
      end else begin
        for (int bus = 0; bus < ResultBuses; bus++) begin
          if (bank_bus_s1[bank][bus]) begin
            bank_write_s1[bank].valid = 1'b1;
            bank_write_s1[bank].row   = row_in_bank(row_s1[bus]);
          end
        end
      end
    end
  end

  // a head that stays in stage 1 is reported, so its woken entry sleeps again
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stall_valid_q <= '0;
    end else begin
      for (int bus = 0; bus < ResultBuses; bus++) begin
        stall_valid_q[bus] <= head_valid_s1[bus] && !go_s1[bus];
      end
    end
  end

  // the tag is read only with a stall, so it loads on every head
  always_ff @(posedge clk) begin
    for (int bus = 0; bus < ResultBuses; bus++) begin
      if (head_valid_s1[bus]) begin
        stall_tag_q[bus] <= control_s1[bus].tag;
      end
    end
  end

  assign wb_sb_stall_valid = stall_valid_q;
  assign wb_sb_stall_tag   = stall_tag_q;

endmodule
