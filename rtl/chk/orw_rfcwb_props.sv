module orw_rfcwb_props
  import orw_pkg::*;
  import orw_rfcwb_pkg::*;
#(
    parameter  int Lanes       = NumLanes,
    parameter  int Slots       = ActiveSlots,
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

    // write-back stage-1 decisions
    input logic       [ResultBuses-1:0] wb_go_s1,
    input wb_action_e [ResultBuses-1:0] wb_action_s1,
    input result_t    [ResultBuses-1:0] wb_head_s1,
    input reg_idx_t   [ResultBuses-1:0] wb_dst_s1,
    input lane_mask_t [ResultBuses-1:0] wb_mask_s1,
    input row_data_t  [ResultBuses-1:0] wb_data_s1,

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
            wb_dst_s1[bus] == track_reg[track] &&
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

endmodule
