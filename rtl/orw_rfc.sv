module orw_rfc
  import orw_pkg::*;
  import orw_rfcwb_pkg::*;
#(
    parameter int Lanes = NumLanes,
    parameter int Slots = ActiveSlots,
    parameter int Ways  = RfcEntries
) (
    input logic  clk,
    input logic  rst_n,
    // only rfc_enable of the control registers and the sources of an issue are used
    /* verilator lint_off UNUSEDSIGNAL */
    input ctrl_t ctrl,

    // operand lookups
    input  logic       [NumSources-1:0] collect_rfc_lookup_valid,
    input  slot_id_t   [NumSources-1:0] collect_rfc_lookup_slot,
    input  reg_idx_t   [NumSources-1:0] collect_rfc_lookup_reg,
    output lane_mask_t [NumSources-1:0] rfc_collect_hit_mask,
    output row_data_t  [NumSources-1:0] rfc_collect_data,

    // slot binding
    input  logic                 sched_rfc_bind_valid,
    input  slot_id_t             sched_rfc_bind_slot,
    input  warp_id_t             sched_rfc_bind_warp,
    input  logic                 sched_rfc_flush_valid,
    input  slot_id_t             sched_rfc_flush_slot,
    input  logic                 sched_rfc_flush_drop,
    input  logic     [Slots-1:0] sched_slot_valid,
    input  warp_id_t [Slots-1:0] sched_slot_warp,
    input  logic                 sched_issue_valid,
    input  issue_t               sched_issue,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic     [Slots-1:0] rfc_sched_slot_clean,
    output logic     [Slots-1:0] rfc_sched_slot_flushing,

    // state seen by write-back stage 1
    output logic             [Slots-1:0]           rfc_wb_slot_bound,
    output warp_id_t         [Slots-1:0]           rfc_wb_slot_warp,
    output warp_id_t         [Slots-1:0]           rfc_wb_slot_warp_next,
    output logic             [Slots-1:0]           rfc_wb_slot_alloc_ok,
    output rfc_entry_state_t [Slots-1:0][Ways-1:0] rfc_wb_entry,
    output rfc_entry_next_t  [Slots-1:0][Ways-1:0] rfc_wb_entry_next,
    output logic             [Slots-1:0][Ways-1:0] rfc_wb_victim,

    // flush offers and eviction read ports, one per bank
    output logic       [NumBanks-1:0]                      rfc_wb_flush_valid_s1,
    output logic       [NumBanks-1:0][Slots-1:0][Ways-1:0] rfc_wb_flush_entry_s1,
    output row_addr_t  [NumBanks-1:0]                      rfc_wb_flush_row_s1,
    input  rfc_evict_t [NumBanks-1:0]                      wb_rfc_evict_s2,
    output lane_mask_t [NumBanks-1:0]                      rfc_wb_evict_mask_s2,
    output row_data_t  [NumBanks-1:0]                      rfc_wb_evict_data_s2,

    // stage-1 hits and stage-2 writes from write-back
    input logic       [      Slots-1:0][Ways-1:0] wb_rfc_hit_s1,
    input rfc_write_t [ResultBuses-1:0]           wb_rfc_write_s2,
    input row_data_t  [ResultBuses-1:0]           wb_rfc_write_data_s2,
    input logic       [      Slots-1:0][Ways-1:0] wb_rfc_written_s2,
    input logic       [      Slots-1:0][Ways-1:0] wb_rfc_installed_s2,
    input logic       [      Slots-1:0]           wb_rfc_install_slot_s2,

    // events
    output logic [2:0] rfc_event_allocation,
    output logic [2:0] rfc_event_evictions
);

  localparam int Entries = Slots * Ways;
  localparam int RowBits = Lanes * DataWidth;

  typedef logic [Lanes-1:0] lanes_t;
  typedef logic [RowBits-1:0] cache_row_t;

  // entry state
  logic       [   Slots-1:0][     Ways-1:0]                                 entry_valid_q;
  logic       [   Slots-1:0][     Ways-1:0]                                 entry_dirty_q;
  reg_idx_t   [   Slots-1:0][     Ways-1:0]                                 entry_reg_q;
  row_addr_t  [   Slots-1:0][     Ways-1:0]                                 entry_row_q;
  hint_t      [   Slots-1:0][     Ways-1:0]                                 entry_distance_q;
  lanes_t     [   Slots-1:0][     Ways-1:0]                                 entry_lanes_q;
  logic       [   Slots-1:0][     Ways-1:0][      Lanes-1:0][DataWidth-1:0] entry_data_q;
  logic       [   Slots-1:0][     Ways-1:0]                                 written_q;

  // slot state
  logic       [   Slots-1:0]                                                slot_bound_q;
  warp_id_t   [   Slots-1:0]                                                slot_warp_q;
  logic       [   Slots-1:0]                                                slot_flush_q;
  logic       [   Slots-1:0]                                                slot_unbind_q;
  logic       [   Slots-1:0]                                                slot_drop_q;
  logic       [   Slots-1:0][     Ways-1:0]                                 victim_first_q;
  logic       [   Slots-1:0][     Ways-1:0]                                 victim_second_q;
  logic       [   Slots-1:0][     Ways-1:0]                                 slot_victim;
  logic       [   Slots-1:0][     Ways-1:0]                                 victim_all;
  logic       [   Slots-1:0][     Ways-1:0]                                 victim_other;
  logic                                                                     enable_q;

  // per-entry views of this cycle
  logic       [   Slots-1:0][     Ways-1:0]                                 entry_lock;
  logic       [   Slots-1:0][     Ways-1:0]                                 entry_dirty;
  logic       [   Slots-1:0][     Ways-1:0]                                 write_hit;
  logic       [   Slots-1:0][     Ways-1:0]                                 write_alloc;
  lanes_t     [   Slots-1:0][     Ways-1:0]                                 write_mask;
  hint_t      [   Slots-1:0][     Ways-1:0]                                 write_hint;
  reg_idx_t   [   Slots-1:0][     Ways-1:0]                                 write_reg;
  row_addr_t  [   Slots-1:0][     Ways-1:0]                                 write_row;
  logic       [   Slots-1:0][     Ways-1:0][ResultBuses-1:0]                write_bus;
  logic       [   Slots-1:0][     Ways-1:0]                                 evict_entry;
  logic       [   Slots-1:0][     Ways-1:0]                                 flush_clear;
  logic       [   Slots-1:0]                                                flush_end;
  logic       [   Slots-1:0]                                                issue_slot;
  hint_t      [   Slots-1:0][     Ways-1:0]                                 issue_distance;
  reg_idx_t   [   Slots-1:0][     Ways-1:0]                                 register_next;
  hint_t      [   Slots-1:0][     Ways-1:0]                                 distance_next;
  logic                                                                     enable_fall;

  // flush offers and eviction reads
  logic       [NumBanks-1:0][  Entries-1:0]                                 flush_request;
  logic       [NumBanks-1:0][  Entries-1:0]                                 flush_select;
  logic       [NumBanks-1:0][  Entries-1:0]                                 evict_select;

  // flat views for the one-hot read muxes
  logic       [ Entries-1:0]                                                flat_valid;
  logic       [ Entries-1:0]                                                flat_dirty;
  logic       [ Entries-1:0]                                                flat_lock;
  logic       [ Entries-1:0]                                                flat_flush;
  logic       [ Entries-1:0][SlotWidth-1:0]                                 flat_slot;
  reg_idx_t   [ Entries-1:0]                                                flat_reg;
  row_addr_t  [ Entries-1:0]                                                flat_row;
  lanes_t     [ Entries-1:0]                                                flat_lanes;
  cache_row_t [ Entries-1:0]                                                flat_data;

  // Write-back registers its installs, writes and evictions at the end of stage 1, and the cache
  // takes them from those registers, so no register here waits on the decision of stage 1. The
  // locks, dirty bits and victims that stage 1 reads start from the union masks and installed
  // slots of write-back stage 2. An entry is locked in the cycle its install is in stage 2. The
  // dirty bit of an entry that a flush takes is cleared in the cycle of its bank write, and until
  // then it reads as clean unless stage 2 wrote the entry in the cycle of the take.
  always_comb begin
    for (int slot = 0; slot < Slots; slot++) begin
      for (int way = 0; way < Ways; way++) begin
        evict_entry[slot][way] = 1'b0;
        for (int bank = 0; bank < NumBanks; bank++) begin
          if (wb_rfc_evict_s2[bank].valid && wb_rfc_evict_s2[bank].entry[slot][way]) begin
            evict_entry[slot][way] = 1'b1;
          end
        end
        flush_clear[slot][way] = evict_entry[slot][way] && !written_q[slot][way];
        entry_lock[slot][way] = write_alloc[slot][way];
        entry_dirty[slot][way] = entry_dirty_q[slot][way] && !flush_clear[slot][way] &&
            !entry_lock[slot][way];
      end
    end
  end

  always_comb begin
    for (int slot = 0; slot < Slots; slot++) begin
      for (int way = 0; way < Ways; way++) begin
        flat_valid[slot*Ways+way] = entry_valid_q[slot][way];
        flat_dirty[slot*Ways+way] = entry_dirty[slot][way];
        flat_lock[slot*Ways+way]  = entry_lock[slot][way];
        flat_flush[slot*Ways+way] = slot_flush_q[slot] && !slot_drop_q[slot];
        flat_slot[slot*Ways+way]  = SlotWidth'(slot);
        flat_reg[slot*Ways+way]   = entry_reg_q[slot][way];
        flat_row[slot*Ways+way]   = entry_row_q[slot][way];
        flat_lanes[slot*Ways+way] = entry_lanes_q[slot][way];
        flat_data[slot*Ways+way]  = entry_data_q[slot][way];
      end
    end
  end

  // operand lookups
  always_comb begin
    for (int port = 0; port < NumSources; port++) begin
      rfc_collect_hit_mask[port] = '0;
      rfc_collect_data[port] = '0;
      for (int entry = 0; entry < Entries; entry++) begin
        if (collect_rfc_lookup_valid[port] && flat_valid[entry] &&
            flat_slot[entry] == collect_rfc_lookup_slot[port] &&
            flat_reg[entry] == collect_rfc_lookup_reg[port]) begin
          rfc_collect_hit_mask[port] = rfc_collect_hit_mask[port] | lane_mask_t'(flat_lanes[entry]);
          rfc_collect_data[port] = rfc_collect_data[port] | row_data_t'(flat_data[entry]);
        end
      end
    end
  end

  // flush offers the lowest dirty entry of a flushing slot in each bank, and write-back takes it
  always_comb begin
    for (int bank = 0; bank < NumBanks; bank++) begin
      for (int entry = 0; entry < Entries; entry++) begin
        flush_request[bank][entry] = flat_flush[entry] && flat_valid[entry] &&
            flat_dirty[entry] && !flat_lock[entry] &&
            row_bank(flat_row[entry]) == BankWidth'(bank);
      end
      for (int entry = 0; entry < Entries; entry++) begin
        logic [Entries-1:0] lower;
        lower = (Entries'(1) << entry) - 1'b1;
        flush_select[bank][entry] = flush_request[bank][entry] && (flush_request[bank] & lower) == '0;
      end
      rfc_wb_flush_valid_s1[bank] = |flush_request[bank];
    end
  end

  // the entry and row of each offer, so write-back registers the eviction and bank address
  always_comb begin
    for (int bank = 0; bank < NumBanks; bank++) begin
      rfc_wb_flush_row_s1[bank] = '0;
      for (int entry = 0; entry < Entries; entry++) begin
        if (flush_select[bank][entry]) begin
          rfc_wb_flush_row_s1[bank] = rfc_wb_flush_row_s1[bank] | flat_row[entry];
        end
      end
      for (int slot = 0; slot < Slots; slot++) begin
        for (int way = 0; way < Ways; way++) begin
          rfc_wb_flush_entry_s1[bank][slot][way] = flush_select[bank][slot*Ways+way];
        end
      end
    end
  end

  // eviction reads through the entry that write-back registered in stage 1
  always_comb begin
    for (int bank = 0; bank < NumBanks; bank++) begin
      for (int slot = 0; slot < Slots; slot++) begin
        for (int way = 0; way < Ways; way++) begin
          evict_select[bank][slot*Ways+way] = wb_rfc_evict_s2[bank].valid &&
              wb_rfc_evict_s2[bank].entry[slot][way];
        end
      end
    end
  end

  always_comb begin
    for (int bank = 0; bank < NumBanks; bank++) begin
      rfc_wb_evict_mask_s2[bank] = '0;
      rfc_wb_evict_data_s2[bank] = '0;
      for (int entry = 0; entry < Entries; entry++) begin
        if (evict_select[bank][entry]) begin
          rfc_wb_evict_mask_s2[bank] = rfc_wb_evict_mask_s2[bank] | lane_mask_t'(flat_lanes[entry]);
          rfc_wb_evict_data_s2[bank] = rfc_wb_evict_data_s2[bank] | row_data_t'(flat_data[entry]);
        end
      end
    end
  end

  // Stage-2 writes by entry. Whether an entry is written or installed comes from the union
  // masks, and only its fields and data are chosen by bus.
  always_comb begin
    for (int slot = 0; slot < Slots; slot++) begin
      for (int way = 0; way < Ways; way++) begin
        write_alloc[slot][way] = wb_rfc_installed_s2[slot][way];
        write_hit[slot][way]   = wb_rfc_written_s2[slot][way] && !wb_rfc_installed_s2[slot][way];
        write_mask[slot][way]  = '0;
        write_hint[slot][way]  = '0;
        write_reg[slot][way]   = '0;
        write_row[slot][way]   = '0;
        write_bus[slot][way]   = '0;
        for (int bus = 0; bus < ResultBuses; bus++) begin
          if (wb_rfc_write_s2[bus].entry[slot][way]) begin
            write_bus[slot][way][bus] = 1'b1;
            write_mask[slot][way]     = write_mask[slot][way] | lanes_t'(wb_rfc_write_s2[bus].mask);
            write_hint[slot][way]     = write_hint[slot][way] | wb_rfc_write_s2[bus].hint;
            write_reg[slot][way]      = write_reg[slot][way] | wb_rfc_write_s2[bus].register_index;
            write_row[slot][way]      = write_row[slot][way] | wb_rfc_write_s2[bus].row;
          end
        end
      end
    end
  end

  // flush end waits for dirty entries, replacements and in-place writes of the slot
  always_comb begin
    for (int slot = 0; slot < Slots; slot++) begin
      flush_end[slot] = slot_flush_q[slot];
      for (int way = 0; way < Ways; way++) begin
        if ((entry_valid_q[slot][way] && entry_dirty[slot][way] && !slot_drop_q[slot]) ||
            wb_rfc_hit_s1[slot][way] || write_hit[slot][way] || write_alloc[slot][way]) begin
          flush_end[slot] = 1'b0;
        end
      end
    end
  end

  // next-use distances advance with every issue of the slot warp
  always_comb begin
    for (int slot = 0; slot < Slots; slot++) begin
      issue_slot[slot] = sched_issue_valid && sched_issue.slot_valid &&
          sched_issue.slot == SlotWidth'(slot) && slot_bound_q[slot] &&
          sched_issue.warp == slot_warp_q[slot];
      for (int way = 0; way < Ways; way++) begin
        if (entry_distance_q[slot][way] == DistanceDead || entry_distance_q[slot][way] == DistanceFar) begin
          issue_distance[slot][way] = entry_distance_q[slot][way];
        end else begin
          issue_distance[slot][way] = entry_distance_q[slot][way] - 1'b1;
        end
        for (int source = NumSources - 1; source >= 0; source--) begin
          if (sched_issue.inst.src_valid[source] &&
              sched_issue.inst.src[source] == entry_reg_q[slot][way]) begin
            issue_distance[slot][way] = sched_issue.inst.src_hint[source];
          end
        end
      end
    end
  end

  // register and next-use distance after this cycle
  always_comb begin
    for (int slot = 0; slot < Slots; slot++) begin
      for (int way = 0; way < Ways; way++) begin
        register_next[slot][way] = write_alloc[slot][way] ? write_reg[slot][way] :
            entry_reg_q[slot][way];
        if (write_alloc[slot][way] || write_hit[slot][way]) begin
          distance_next[slot][way] = write_hint[slot][way];
        end else if (issue_slot[slot]) begin
          distance_next[slot][way] = issue_distance[slot][way];
        end else begin
          distance_next[slot][way] = entry_distance_q[slot][way];
        end
      end
    end
  end

  assign enable_fall = enable_q && !ctrl.rfc_enable;

  // entry control state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid_q    <= '0;
      entry_dirty_q    <= '0;
      entry_reg_q      <= '0;
      entry_row_q      <= '0;
      entry_distance_q <= '0;
      entry_lanes_q    <= '0;
      written_q        <= '0;
    end else begin
      written_q        <= write_hit | write_alloc;
      entry_reg_q      <= register_next;
      entry_distance_q <= distance_next;
      for (int slot = 0; slot < Slots; slot++) begin
        for (int way = 0; way < Ways; way++) begin
          if (flush_end[slot]) begin
            entry_valid_q[slot][way] <= 1'b0;
            entry_dirty_q[slot][way] <= 1'b0;
          end else if (write_alloc[slot][way]) begin
            entry_valid_q[slot][way] <= 1'b1;
            entry_dirty_q[slot][way] <= 1'b1;
            entry_row_q[slot][way]   <= write_row[slot][way];
            entry_lanes_q[slot][way] <= write_mask[slot][way];
          end else if (write_hit[slot][way]) begin
            entry_dirty_q[slot][way] <= 1'b1;
            entry_lanes_q[slot][way] <= entry_lanes_q[slot][way] | write_mask[slot][way];
          end else if (flush_clear[slot][way]) begin
            entry_dirty_q[slot][way] <= 1'b0;
          end
        end
      end
    end
  end

  // entry data, merged lane by lane under the write mask
  for (genvar slot = 0; slot < Slots; slot++) begin : g_slot
    for (genvar way = 0; way < Ways; way++) begin : g_way
      cache_row_t write_data;
      cache_row_t write_bits;

      always_comb begin
        write_data = '0;
        for (int bus = 0; bus < ResultBuses; bus++) begin
          if (write_bus[slot][way][bus]) begin
            write_data = write_data | cache_row_t'(wb_rfc_write_data_s2[bus]);
          end
        end
        for (int lane = 0; lane < Lanes; lane++) begin
          write_bits[lane*DataWidth+:DataWidth] = {DataWidth{write_mask[slot][way][lane]}};
        end
      end

      always_ff @(posedge clk) begin
        if (|write_mask[slot][way]) begin
          entry_data_q[slot][way] <= (entry_data_q[slot][way] & ~write_bits) | (write_data & write_bits);
        end
      end
    end
  end

  // slot binding and flush
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_bound_q  <= '0;
      slot_warp_q   <= '0;
      slot_flush_q  <= '0;
      slot_unbind_q <= '0;
      slot_drop_q   <= '0;
      enable_q      <= 1'b0;
    end else begin
      enable_q <= ctrl.rfc_enable;
      for (int slot = 0; slot < Slots; slot++) begin
        if (flush_end[slot]) begin
          slot_flush_q[slot]  <= 1'b0;
          slot_unbind_q[slot] <= 1'b0;
          slot_drop_q[slot]   <= 1'b0;
          if (slot_unbind_q[slot]) begin
            slot_bound_q[slot] <= 1'b0;
          end
        end
        if (enable_fall && slot_bound_q[slot]) begin
          slot_flush_q[slot] <= 1'b1;
        end
        // an exited warp reads its registers no more, so its entries are dropped, not written back
        if (sched_rfc_flush_valid && sched_rfc_flush_slot == SlotWidth'(slot) && slot_bound_q[slot]) begin
          slot_flush_q[slot]  <= 1'b1;
          slot_unbind_q[slot] <= 1'b1;
          slot_drop_q[slot]   <= sched_rfc_flush_drop;
        end
        if (sched_rfc_bind_valid && sched_rfc_bind_slot == SlotWidth'(slot)) begin
          slot_bound_q[slot]  <= 1'b1;
          slot_warp_q[slot]   <= sched_rfc_bind_warp;
          slot_flush_q[slot]  <= 1'b0;
          slot_unbind_q[slot] <= 1'b0;
          slot_drop_q[slot]   <= 1'b0;
        end
      end
    end
  end

  // The victim of a slot is its first choice, or the second choice while stage 2 installs into
  // the slot, because the install is the allocation that took the first choice in stage 1.
  always_comb begin
    for (int slot = 0; slot < Slots; slot++) begin
      slot_victim[slot] = wb_rfc_install_slot_s2[slot] ? victim_second_q[slot] : victim_first_q[slot];
    end
  end

  // replacement order from the state after this cycle, the farthest next use first and free
  // entries before all, and a second choice without the current victim
  always_comb begin
    for (int slot = 0; slot < Slots; slot++) begin
      logic [Ways-1:0][3:0] rank;
      for (int way = 0; way < Ways; way++) begin
        if (!entry_valid_q[slot][way] && !write_alloc[slot][way]) begin
          rank[way] = 4'd9;
        end else if (distance_next[slot][way] == DistanceDead) begin
          rank[way] = 4'd8;
        end else begin
          rank[way] = {1'b0, distance_next[slot][way]};
        end
      end

      // the lowest way of the highest rank, compared in pairs
      for (int way = 0; way < Ways; way++) begin
        victim_all[slot][way]   = 1'b1;
        victim_other[slot][way] = !slot_victim[slot][way];
        for (int rival = 0; rival < Ways; rival++) begin
          if (rival < way && rank[rival] >= rank[way]) begin
            victim_all[slot][way] = 1'b0;
            if (!slot_victim[slot][rival]) begin
              victim_other[slot][way] = 1'b0;
            end
          end
          if (rival > way && rank[rival] > rank[way]) begin
            victim_all[slot][way] = 1'b0;
            if (!slot_victim[slot][rival]) begin
              victim_other[slot][way] = 1'b0;
            end
          end
        end
      end
    end
  end

  // both choices one-hot, and way 0 after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      victim_first_q  <= '{default: Ways'(1)};
      victim_second_q <= '{default: Ways'(1)};
    end else begin
      victim_first_q  <= victim_all;
      victim_second_q <= victim_other;
    end
  end

  // events of the stage-2 writes and evictions
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rfc_event_allocation <= '0;
      rfc_event_evictions  <= '0;
    end else begin
      logic [2:0] allocations;
      logic [2:0] evictions;
      allocations = '0;
      evictions   = '0;
      for (int bus = 0; bus < ResultBuses; bus++) begin
        allocations = allocations + 3'(|wb_rfc_write_s2[bus].install);
      end
      for (int bank = 0; bank < NumBanks; bank++) begin
        evictions = evictions + 3'(wb_rfc_evict_s2[bank].valid);
      end
      rfc_event_allocation <= allocations;
      rfc_event_evictions  <= evictions;
    end
  end

  // exported state
  always_comb begin
    for (int slot = 0; slot < Slots; slot++) begin
      rfc_wb_slot_bound[slot] = slot_bound_q[slot];
      rfc_wb_slot_warp[slot] = slot_warp_q[slot];
      rfc_wb_slot_warp_next[slot] = sched_rfc_bind_valid && sched_rfc_bind_slot == SlotWidth'(slot) ?
          sched_rfc_bind_warp : slot_warp_q[slot];
      rfc_wb_slot_alloc_ok[slot] = slot_bound_q[slot] && !slot_flush_q[slot] && ctrl.rfc_enable &&
          sched_slot_valid[slot] && sched_slot_warp[slot] == slot_warp_q[slot];
      rfc_wb_victim[slot] = slot_victim[slot];
      rfc_sched_slot_clean[slot] = !slot_flush_q[slot];
      rfc_sched_slot_flushing[slot] = slot_flush_q[slot];
      for (int way = 0; way < Ways; way++) begin
        rfc_wb_entry[slot][way].valid = entry_valid_q[slot][way];
        rfc_wb_entry[slot][way].dirty = entry_dirty[slot][way];
        rfc_wb_entry[slot][way].register_index = entry_reg_q[slot][way];
        rfc_wb_entry[slot][way].row = entry_row_q[slot][way];
        rfc_wb_entry[slot][way].distance = entry_distance_q[slot][way];
        rfc_wb_entry_next[slot][way].register_index = register_next[slot][way];
        rfc_wb_entry_next[slot][way].distance = distance_next[slot][way];
        if ((entry_valid_q[slot][way] && entry_dirty[slot][way]) || entry_lock[slot][way]) begin
          rfc_sched_slot_clean[slot] = 1'b0;
        end
      end
    end
  end

endmodule
