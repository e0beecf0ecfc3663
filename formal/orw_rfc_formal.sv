module orw_rfc_formal
  import orw_pkg::*;
  import orw_rfcwb_pkg::*;
#(
    parameter int DataBits = 4
) (
    input logic clk,
    input logic rst_n,

    // the register and slot the checker follows
    input slot_id_t track_slot,
    input reg_idx_t track_reg,

    input logic                                       rfc_enable,
    input logic       [NumSources-1:0]                collect_rfc_lookup_valid,
    input slot_id_t   [NumSources-1:0]                collect_rfc_lookup_slot,
    input reg_idx_t   [NumSources-1:0]                collect_rfc_lookup_reg,
    input logic                                       sched_rfc_bind_valid,
    input slot_id_t                                   sched_rfc_bind_slot,
    input warp_id_t                                   sched_rfc_bind_warp,
    input logic                                       sched_rfc_flush_valid,
    input slot_id_t                                   sched_rfc_flush_slot,
    input logic       [ActiveSlots-1:0]               sched_slot_valid,
    input warp_id_t   [ActiveSlots-1:0]               sched_slot_warp,
    input logic                                       issue_valid,
    input slot_id_t                                   issue_slot,
    input warp_id_t                                   issue_warp,
    input logic       [NumSources-1:0]                issue_src_valid,
    input reg_idx_t   [NumSources-1:0]                issue_src,
    input hint_t      [NumSources-1:0]                issue_src_hint,
    input rfc_index_t [NumBanks-1:0]                  wb_rfc_evict_index_s1,
    input logic       [ActiveSlots-1:0][RfcEntries-1:0] wb_rfc_hit_s1,
    input logic       [ActiveSlots-1:0][RfcEntries-1:0] wb_rfc_lock_s1,
    input rfc_write_t [ResultBuses-1:0]               wb_rfc_write_s2,
    input logic       [ResultBuses-1:0][DataBits-1:0] write_bits
);

  ctrl_t                                            ctrl;
  issue_t                                           sched_issue;
  row_data_t        [ResultBuses-1:0]               wb_rfc_write_data_s2;
  lane_mask_t       [NumSources-1:0]                rfc_collect_hit_mask;
  row_data_t        [NumSources-1:0]                rfc_collect_data;
  logic             [ActiveSlots-1:0]               rfc_sched_slot_clean;
  logic             [ActiveSlots-1:0]               rfc_sched_slot_flushing;
  logic             [ActiveSlots-1:0]               rfc_wb_slot_bound;
  warp_id_t         [ActiveSlots-1:0]               rfc_wb_slot_warp;
  logic             [ActiveSlots-1:0]               rfc_wb_slot_alloc_ok;
  rfc_entry_state_t [ActiveSlots-1:0][RfcEntries-1:0] rfc_wb_entry;
  way_t             [ActiveSlots-1:0]               rfc_wb_victim;
  logic             [NumBanks-1:0]                  rfc_wb_flush_valid_s1;
  row_addr_t        [NumBanks-1:0]                  rfc_wb_evict_row_s2;
  lane_mask_t       [NumBanks-1:0]                  rfc_wb_evict_mask_s2;
  row_data_t        [NumBanks-1:0]                  rfc_wb_evict_data_s2;
  logic             [2:0]                           rfc_event_allocation;
  logic             [2:0]                           rfc_event_evictions;

  logic                                             started = 1'b0;
  slot_id_t                                         track_slot_q;
  reg_idx_t                                         track_reg_q;

  // lanes are alike, so lane 0 alone carries data, a few bits wide
  always_comb begin
    ctrl            = '0;
    ctrl.rfc_enable = rfc_enable;

    sched_issue                   = '0;
    sched_issue.slot_valid        = 1'b1;
    sched_issue.slot              = issue_slot;
    sched_issue.warp              = issue_warp;
    sched_issue.inst.src_valid    = issue_src_valid;
    sched_issue.inst.src          = issue_src;
    sched_issue.inst.src_hint     = issue_src_hint;

    for (int bus = 0; bus < ResultBuses; bus++) begin
      wb_rfc_write_data_s2[bus] = row_data_t'(write_bits[bus]);
    end
  end

  orw_rfc u_rfc (
      .sched_issue_valid   (issue_valid),
      .*
  );

  always @(posedge clk) begin
    started      <= 1'b1;
    track_slot_q <= track_slot;
    track_reg_q  <= track_reg;
  end

  // assumptions: reset first, a fixed followed register, write-back keeps its contract,
  // and the scheduler binds only a free slot
  always @(posedge clk) begin
    assume (rst_n == started);
    if (started) begin
      assume (track_slot == track_slot_q && track_reg == track_reg_q);
      assume (!u_rfc.u_orw_rfc_props.bad_target);
      assume (!u_rfc.u_orw_rfc_props.double_write);
      assume (!u_rfc.u_orw_rfc_props.double_install);
      assume (!u_rfc.u_orw_rfc_props.second_copy);
      assume (!u_rfc.u_orw_rfc_props.install_unlocked);
      assume (!u_rfc.u_orw_rfc_props.hit_unmarked);
      assume (!u_rfc.u_orw_rfc_props.lock_wrong);
      assume (!u_rfc.u_orw_rfc_props.hit_wrong);
      if (sched_rfc_bind_valid) begin
        assume (!rfc_wb_slot_bound[sched_rfc_bind_slot] && rfc_sched_slot_clean[sched_rfc_bind_slot]);
      end
    end
  end

endmodule
