module orw_rfcwb_props
  import orw_pkg::*;
  import orw_rfcwb_pkg::*;
#(
    parameter  int Lanes       = NumLanes,
    parameter  int Warps       = WarpsPerPartition,
    parameter  int Slots       = ActiveSlots,
    parameter  int Ways        = RfcEntries,
    parameter  int Tracks      = 1,
    parameter  int CompareBits = DataWidth,
    localparam int RowBits     = Lanes * DataWidth
) (
    input logic clk,
    input logic rst_n,

    // the registers the checker follows, all of one warp
    input warp_id_t               track_warp,
    input reg_idx_t  [Tracks-1:0] track_reg,
    input row_addr_t [Tracks-1:0] track_row,
    input logic      [Tracks-1:0] track_owned,

    // write-back stage-1 heads and decisions
    input logic        [ResultBuses-1:0] wb_head_valid_s1,
    input wb_control_t [ResultBuses-1:0] wb_control_s1,
    input logic        [ResultBuses-1:0] wb_go_s1,
    input wb_action_e  [ResultBuses-1:0] wb_action_s1,
    input result_t     [ResultBuses-1:0] wb_head_s1,
    input lane_mask_t  [ResultBuses-1:0] wb_mask_s1,
    input row_data_t   [ResultBuses-1:0] wb_data_s1,

    // prepared compares of the heads and the registers they stand for
    input logic             [ResultBuses-1:0][      Slots-1:0][Ways-1:0] wb_match_s1,
    input logic             [ResultBuses-1:0][      Slots-1:0][Ways-1:0] wb_fits_s1,
    input logic             [ResultBuses-1:0][ResultBuses-1:0]           wb_install_match_s1,
    input logic             [ResultBuses-1:0][      Slots-1:0]           wb_warp_match_s1,
    input reg_idx_t         [ResultBuses-1:0]                            wb_dst_s2,
    input rfc_entry_state_t [      Slots-1:0][       Ways-1:0]           rfc_wb_entry,

    // events around the prepared compares
    input logic [      Slots-1:0][          Ways-1:0] wb_rfc_installed_s2,
    input logic [      Slots-1:0]                     rfc_flush_end,
    input logic [      Slots-1:0]                     rfc_slot_flushing,
    input logic [      Warps-1:0][PendingEntries-1:0] sb_squash,
    input logic [     Queues-1:0]                     wb_queue_valid,
    input logic [     Queues-1:0]                     wb_queue_ready,
    input logic [     Queues-1:0]                     wb_queue_pop,
    input logic [   NumBanks-1:0]                     wb_flush_take_s1,
    input logic [ResultBuses-1:0]                     wb_evict_request_s1,
    input logic [ResultBuses-1:0][      NumBanks-1:0] wb_bank_request_s1,

    // operand lookups
    input logic       [NumSources-1:0] collect_rfc_lookup_valid,
    input slot_id_t   [NumSources-1:0] collect_rfc_lookup_slot,
    input reg_idx_t   [NumSources-1:0] collect_rfc_lookup_reg,
    input lane_mask_t [NumSources-1:0] rfc_collect_hit_mask,
    input row_data_t  [NumSources-1:0] rfc_collect_data,
    input logic       [     Slots-1:0] rfc_wb_slot_bound,
    input warp_id_t   [     Slots-1:0] rfc_wb_slot_warp,

    // bank writes, whose address copies are alike, so the first is read
    input logic       [NumBanks-1:0][BankGroups-1:0] wb_rf_write_valid,
    input logic       [NumBanks-1:0]                 wb_bank_evict_q,
    input bank_row_t  [NumBanks-1:0][BankGroups-1:0] wb_rf_write_row,
    input lane_mask_t [NumBanks-1:0]                 wb_rf_write_mask,
    input row_data_t  [NumBanks-1:0]                 wb_rf_write_data
);

  for (genvar track = 0; track < Tracks; track++) begin : g_track
    logic [   Lanes-1:0]                  update_mask;
    logic [ RowBits-1:0]                  update_data;
    logic [   Lanes-1:0]                  pending_mask_q;
    logic [ RowBits-1:0]                  pending_data_q;
    logic [   Lanes-1:0]                  known_q;
    logic [   Lanes-1:0][CompareBits-1:0] value_q;
    logic                                 lookup_all_lanes;
    logic [NumBanks-1:0]                  evict_row;
    logic                                 evict_track;

    // lanes of the followed register written by results leaving stage 1
    always_comb begin
      update_mask = '0;
      update_data = '0;
      for (int bus = 0; bus < ResultBuses; bus++) begin
        if (wb_go_s1[bus] && wb_head_s1[bus].tag.warp == track_warp &&
            wb_control_s1[bus].dst == track_reg[track] &&
            (wb_action_s1[bus] == ActionHit || wb_action_s1[bus] == ActionAlloc ||
             wb_action_s1[bus] == ActionBank)) begin
          update_mask = update_mask | wb_mask_s1[bus][Lanes-1:0];
          update_data = update_data | wb_data_s1[bus][RowBits-1:0];
        end
      end
    end

    // the last write of each lane, taken at the end of its stage-2 cycle
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pending_mask_q <= '0;
        known_q        <= '0;
      end else begin
        pending_mask_q <= update_mask;
        known_q        <= known_q | pending_mask_q;
      end
    end

    always_ff @(posedge clk) begin
      pending_data_q <= update_data;
      for (int lane = 0; lane < Lanes; lane++) begin
        if (pending_mask_q[lane]) begin
          value_q[lane] <= pending_data_q[lane*DataWidth+:CompareBits];
        end
      end
    end

    // an operand read from the cache returns the last write of every lane it hits
    for (genvar source = 0; source < NumSources; source++) begin : g_lookup
      for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
        rfc_lookup_last_a :
        assert property (@(posedge clk) disable iff (!rst_n)
            !(collect_rfc_lookup_valid[source] &&
              rfc_wb_slot_bound[collect_rfc_lookup_slot[source]] &&
              rfc_wb_slot_warp[collect_rfc_lookup_slot[source]] == track_warp &&
              collect_rfc_lookup_reg[source] == track_reg[track] &&
              rfc_collect_hit_mask[source][lane]) ||
            (known_q[lane] &&
             rfc_collect_data[source][lane*DataWidth+:CompareBits] == value_q[lane]));
      end
    end

    // an eviction carries the last write of every lane it writes
    always_comb begin
      for (int bank = 0; bank < NumBanks; bank++) begin
        evict_row[bank] = wb_rf_write_valid[bank][0] && wb_bank_evict_q[bank] &&
            wb_rf_write_row[bank][0] == row_in_bank(track_row[track]) &&
            BankWidth'(bank) == row_bank(track_row[track]);
      end
    end

    for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank
      for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
        rfc_evict_last_a :
        assert property (@(posedge clk) disable iff (!rst_n)
            !(track_owned[track] && evict_row[bank] && wb_rf_write_mask[bank][lane]) ||
            (known_q[lane] &&
             wb_rf_write_data[bank][lane*DataWidth+:CompareBits] == value_q[lane]));
      end
    end

    // the followed register read with every lane from the cache, and written back by an eviction
    always_comb begin
      lookup_all_lanes = 1'b0;
      for (int source = 0; source < NumSources; source++) begin
        lookup_all_lanes |= collect_rfc_lookup_valid[source] &&
            rfc_wb_slot_bound[collect_rfc_lookup_slot[source]] &&
            rfc_wb_slot_warp[collect_rfc_lookup_slot[source]] == track_warp &&
            collect_rfc_lookup_reg[source] == track_reg[track] &&
            &rfc_collect_hit_mask[source][Lanes-1:0];
      end
      evict_track = |evict_row;
    end

    rfc_lookup_all_lanes_c :
    cover property (@(posedge clk) disable iff (!rst_n) lookup_all_lanes);

    rfc_evict_track_c :
    cover property (@(posedge clk) disable iff (!rst_n) evict_track);
  end

  logic     [ResultBuses-1:0]                     match_wrong;
  logic     [ResultBuses-1:0]                     fits_wrong;
  logic     [ResultBuses-1:0]                     install_match_wrong;
  logic     [ResultBuses-1:0]                     warp_match_wrong;
  logic     [      Slots-1:0][          Ways-1:0] installed_q;
  logic     [      Slots-1:0]                     flush_end_q;
  logic     [      Slots-1:0]                     slot_installed_q;
  logic     [      Slots-1:0]                     slot_live_q;
  warp_id_t [      Slots-1:0]                     slot_warp_q;
  logic     [     Queues-1:0]                     moved_up_q;
  logic     [ResultBuses-1:0]                     register_head_q;
  warp_id_t [ResultBuses-1:0]                     head_warp_q;
  logic     [      Warps-1:0][PendingEntries-1:0] squash_q;
  logic                                           installed_named;
  logic                                           behind_installed;
  logic                                           consecutive_warp;
  logic                                           flush_on_victim;
  logic                                           squash_rose;
  logic                                           warp_demoted;

  // The prepared compares of a head are those of this cycle's entries and stage-2 destinations,
  // for invalid entries too.
  always_comb begin
    for (int bus = 0; bus < ResultBuses; bus++) begin
      match_wrong[bus]         = 1'b0;
      fits_wrong[bus]          = 1'b0;
      install_match_wrong[bus] = 1'b0;
      warp_match_wrong[bus]    = 1'b0;
      for (int slot = 0; slot < Slots; slot++) begin
        for (int way = 0; way < Ways; way++) begin
          logic [HintWidth:0] distance;
          if (rfc_wb_entry[slot][way].distance == DistanceDead) begin
            distance = {1'b1, {HintWidth{1'b0}}};
          end else begin
            distance = {1'b0, rfc_wb_entry[slot][way].distance};
          end
          match_wrong[bus] |= wb_match_s1[bus][slot][way] !=
              (rfc_wb_entry[slot][way].register_index == wb_control_s1[bus].dst);
          fits_wrong[bus] |= wb_fits_s1[bus][slot][way] !=
              ({1'b0, wb_control_s1[bus].hint} <= distance);
        end
      end
      for (int other = 0; other < ResultBuses; other++) begin
        install_match_wrong[bus] |= wb_install_match_s1[bus][other] !=
            (wb_dst_s2[other] == wb_control_s1[bus].dst);
      end
      for (int slot = 0; slot < Slots; slot++) begin
        warp_match_wrong[bus] |= wb_warp_match_s1[bus][slot] !=
            (rfc_wb_slot_warp[slot] == wb_control_s1[bus].tag.warp);
      end
    end
  end

  for (genvar bus = 0; bus < ResultBuses; bus++) begin : g_prepared
    rfc_prepared_match_a :
    assert property (@(posedge clk) disable iff (!rst_n)
                     !wb_head_valid_s1[bus] || !match_wrong[bus]);

    rfc_prepared_fits_a :
    assert property (@(posedge clk) disable iff (!rst_n)
                     !wb_head_valid_s1[bus] || !fits_wrong[bus]);

    rfc_prepared_install_match_a :
    assert property (@(posedge clk) disable iff (!rst_n)
                     !wb_head_valid_s1[bus] || !install_match_wrong[bus]);

    rfc_prepared_warp_match_a :
    assert property (@(posedge clk) disable iff (!rst_n)
                     !wb_head_valid_s1[bus] || !warp_match_wrong[bus]);
  end

  // state of the cycle before, for the cases around the prepared compares
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      installed_q      <= '0;
      flush_end_q      <= '0;
      slot_installed_q <= '0;
      slot_live_q      <= '0;
      slot_warp_q      <= '0;
      moved_up_q       <= '0;
      register_head_q  <= '0;
      head_warp_q      <= '0;
      squash_q         <= '0;
    end else begin
      installed_q <= wb_rfc_installed_s2;
      flush_end_q <= rfc_flush_end;
      for (int slot = 0; slot < Slots; slot++) begin
        slot_installed_q[slot] <= |wb_rfc_installed_s2[slot];
        slot_live_q[slot]      <= rfc_wb_slot_bound[slot] && !rfc_slot_flushing[slot];
      end
      slot_warp_q <= rfc_wb_slot_warp;
      // a held second entry moves up when the head leaves
      moved_up_q  <= wb_queue_pop & ~wb_queue_ready;
      for (int bus = 0; bus < ResultBuses; bus++) begin
        register_head_q[bus] <= wb_head_valid_s1[bus] && wb_control_s1[bus].writes_register;
        head_warp_q[bus]     <= wb_control_s1[bus].tag.warp;
      end
      squash_q <= sb_squash;
    end
  end

  always_comb begin
    installed_named  = 1'b0;
    behind_installed = 1'b0;
    consecutive_warp = 1'b0;
    flush_on_victim  = 1'b0;
    squash_rose      = 1'b0;
    warp_demoted     = 1'b0;

    for (int bus = 0; bus < ResultBuses; bus++) begin
      logic squashed;
      logic squashed_before;
      squashed        = 1'b0;
      squashed_before = 1'b0;
      for (int warp = 0; warp < Warps; warp++) begin
        if (wb_control_s1[bus].tag.warp == warp_id_t'(warp)) begin
          squashed        = sb_squash[warp][wb_control_s1[bus].tag.entry];
          squashed_before = squash_q[warp][wb_control_s1[bus].tag.entry];
        end
      end
      squash_rose |= wb_head_valid_s1[bus] && squashed && !squashed_before;

      for (int slot = 0; slot < Slots; slot++) begin
        logic live;
        live = rfc_wb_slot_bound[slot] && !rfc_slot_flushing[slot] &&
            rfc_wb_slot_warp[slot] == wb_control_s1[bus].tag.warp;
        warp_demoted |= wb_head_valid_s1[bus] && slot_live_q[slot] &&
            slot_warp_q[slot] == wb_control_s1[bus].tag.warp && !live;
        for (int way = 0; way < Ways; way++) begin
          installed_named |= wb_head_valid_s1[bus] && wb_match_s1[bus][slot][way] &&
              (installed_q[slot][way] || flush_end_q[slot]);
        end
      end

      for (int other = 0; other < ResultBuses; other++) begin
        consecutive_warp |= other != bus && register_head_q[other] && wb_head_valid_s1[bus] &&
            wb_control_s1[bus].writes_register && head_warp_q[other] == wb_control_s1[bus].tag.warp;
      end

      for (int bank = 0; bank < NumBanks; bank++) begin
        flush_on_victim |= wb_flush_take_s1[bank] && wb_evict_request_s1[bus] &&
            wb_bank_request_s1[bus][bank];
      end
    end

    // the SFU goes first on its shared bus, so a media head is the bus head only without one
    for (int queue = 0; queue < Queues; queue++) begin
      int   bus;
      logic head;
      case (queue)
        QueueAlu: bus = BusAlu;
        QueueFma: bus = BusFma;
        QueueLsu: bus = BusLsu;
        default:  bus = BusSfuMedia;
      endcase
      head = wb_queue_valid[queue] && (queue != QueueMedia || !wb_queue_valid[QueueSfu]);
      for (int slot = 0; slot < Slots; slot++) begin
        behind_installed |= moved_up_q[queue] && head && slot_installed_q[slot] &&
            rfc_wb_slot_bound[slot] && rfc_wb_slot_warp[slot] == wb_control_s1[bus].tag.warp;
      end
    end
  end

  // a head that names an entry installed or flushed in the cycle before
  rfc_prepared_installed_c :
  cover property (@(posedge clk) disable iff (!rst_n) installed_named);

  // a second entry that becomes the head while stage 2 installs into the slot of its warp
  rfc_prepared_behind_c :
  cover property (@(posedge clk) disable iff (!rst_n) behind_installed);

  // register results of one warp on two buses in consecutive cycles
  rfc_prepared_consecutive_c :
  cover property (@(posedge clk) disable iff (!rst_n) consecutive_warp);

  // a flush eviction takes the bank of an allocation's dirty victim
  rfc_prepared_flush_victim_c :
  cover property (@(posedge clk) disable iff (!rst_n) flush_on_victim);

  // a squash that arrives while the result waits for stage 1
  rfc_prepared_squash_c :
  cover property (@(posedge clk) disable iff (!rst_n) squash_rose);

  // the warp of a waiting result loses its slot or starts to flush
  rfc_prepared_demoted_c :
  cover property (@(posedge clk) disable iff (!rst_n) warp_demoted);

endmodule
