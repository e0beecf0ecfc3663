module orw_rfc_formal
  import orw_pkg::*;
  import orw_rfcwb_pkg::*;
#(
    parameter  bit HalfRate = 1'b0,
    parameter  int Lanes    = 4,
    parameter  int Warps    = 4,
    parameter  int Slots    = 2,
    parameter  int Ways     = 2,
    parameter  int Tags     = 4,
    parameter  int RegBits  = 2,
    parameter  int DataBits = 2,
    localparam int Ports    = 5,
    localparam int WarpBits = $clog2(Warps),
    localparam int TagBits  = $clog2(Tags),
    localparam int SlotBits = $clog2(Slots)
) (
    input logic clk,
    input logic rst_n,

    // the register the checker follows
    input logic [WarpBits-1:0] track_warp,
    input logic [ RegBits-1:0] track_reg,

    // scheduler and control
    input logic                                 rfc_enable,
    input logic                                 bind_valid,
    input logic  [  SlotBits-1:0]               bind_slot,
    input logic  [  WarpBits-1:0]               bind_warp,
    input logic                                 flush_valid,
    input logic  [  SlotBits-1:0]               flush_slot,
    input logic                                 flush_drop,
    input logic  [     Slots-1:0]               slot_valid,
    input logic  [     Slots-1:0][WarpBits-1:0] slot_warp,
    input logic  [     Warps-1:0]               warp_active,
    input logic  [     Warps-1:0][SlotBits-1:0] warp_slot,
    input logic                                 issue_valid,
    input logic  [  SlotBits-1:0]               issue_slot,
    input logic  [  WarpBits-1:0]               issue_warp,
    input logic  [NumSources-1:0]               issue_src_valid,
    input logic  [NumSources-1:0][ RegBits-1:0] issue_src,
    input hint_t [NumSources-1:0]               issue_src_hint,

    // operand lookups
    input logic [NumSources-1:0]               lookup_valid,
    input logic [NumSources-1:0][SlotBits-1:0] lookup_slot,
    input logic [NumSources-1:0][ RegBits-1:0] lookup_reg,

    // results at the five ports
    input logic [Ports-1:0]                             result_valid,
    input logic [Ports-1:0][WarpBits-1:0]               result_warp,
    input logic [Ports-1:0][ TagBits-1:0]               result_entry,
    input logic [Ports-1:0]                             result_half,
    input logic [Ports-1:0]                             result_poison,
    input logic [Ports-1:0][   Lanes-1:0]               result_mask,
    input logic [Ports-1:0][   Lanes-1:0][DataBits-1:0] result_data,

    // scoreboard answers
    input logic  [Warps-1:0][Tags-1:0]              next_dst_valid,
    input logic  [Warps-1:0][Tags-1:0]              next_dst_predicate,
    input logic  [Warps-1:0][Tags-1:0][RegBits-1:0] next_dst,
    input hint_t [Ports-1:0]                        lookup_hint,
    input logic  [Warps-1:0][Tags-1:0]              squash
);

  // unit ports
  ctrl_t                                                               ctrl;
  issue_t                                                              sched_issue;
  logic             [ NumSources-1:0]                                  collect_rfc_lookup_valid;
  slot_id_t         [ NumSources-1:0]                                  collect_rfc_lookup_slot;
  reg_idx_t         [ NumSources-1:0]                                  collect_rfc_lookup_reg;
  lane_mask_t       [ NumSources-1:0]                                  rfc_collect_hit_mask;
  row_data_t        [ NumSources-1:0]                                  rfc_collect_data;
  warp_id_t         [      Slots-1:0]                                  sched_slot_warp;
  slot_id_t         [      Warps-1:0]                                  sched_warp_slot;
  warp_info_t       [      Warps-1:0]                                  warp_info;
  logic             [      Slots-1:0]                                  rfc_sched_slot_clean;
  logic             [      Slots-1:0]                                  rfc_sched_slot_flushing;
  logic             [      Slots-1:0]                                  rfc_wb_slot_bound;
  warp_id_t         [      Slots-1:0]                                  rfc_wb_slot_warp;
  warp_id_t         [      Slots-1:0]                                  rfc_wb_slot_warp_next;
  logic             [      Slots-1:0]                                  rfc_wb_slot_alloc_ok;
  rfc_entry_state_t [      Slots-1:0][          Ways-1:0]              rfc_wb_entry;
  rfc_entry_next_t  [      Slots-1:0][          Ways-1:0]              rfc_wb_entry_next;
  logic             [      Slots-1:0][          Ways-1:0]              rfc_wb_victim;
  logic             [   NumBanks-1:0][         Slots-1:0][   Ways-1:0] rfc_wb_flush_entry_s1;
  logic             [   NumBanks-1:0]                                  rfc_wb_flush_valid_s1;
  rfc_evict_t       [   NumBanks-1:0]                                  wb_rfc_evict_s2;
  row_addr_t        [   NumBanks-1:0]                                  rfc_wb_flush_row_s1;
  lane_mask_t       [   NumBanks-1:0]                                  rfc_wb_evict_mask_s2;
  row_data_t        [   NumBanks-1:0]                                  rfc_wb_evict_data_s2;
  logic             [      Slots-1:0][          Ways-1:0]              wb_rfc_hit_s1;
  rfc_write_t       [ResultBuses-1:0]                                  wb_rfc_write_s2;
  row_data_t        [ResultBuses-1:0]                                  wb_rfc_write_data_s2;
  logic             [      Slots-1:0][          Ways-1:0]              wb_rfc_written_s2;
  logic             [      Slots-1:0][          Ways-1:0]              wb_rfc_installed_s2;
  logic             [      Slots-1:0]                                  wb_rfc_install_slot_s2;
  logic             [            2:0]                                  rfc_event_allocation;
  logic             [            2:0]                                  rfc_event_evictions;
  logic             [      Ports-1:0]                                  result_ready;
  result_t          [      Ports-1:0]                                  result;
  tag_t             [      Ports-1:0]                                  wb_sb_lookup_tag;
  logic             [      Ports-1:0]                                  sb_wb_lookup_dst_valid;
  logic             [      Ports-1:0]                                  sb_wb_lookup_dst_predicate;
  reg_idx_t         [      Ports-1:0]                                  sb_wb_lookup_dst;
  logic             [      Warps-1:0][PendingEntries-1:0]              sb_squash;
  logic             [ResultBuses-1:0]                                  wb_sb_release_valid;
  tag_t             [ResultBuses-1:0]                                  wb_sb_release_tag;
  logic             [ResultBuses-1:0]                                  wb_sb_release_poison;
  logic             [ResultBuses-1:0]                                  wb_sb_wake_valid;
  tag_t             [ResultBuses-1:0]                                  wb_sb_wake_tag;
  logic             [ResultBuses-1:0]                                  wb_sb_stall_valid;
  tag_t             [ResultBuses-1:0]                                  wb_sb_stall_tag;
  logic             [   NumBanks-1:0][    BankGroups-1:0]              wb_rf_write_valid;
  bank_row_t        [   NumBanks-1:0][    BankGroups-1:0]              wb_rf_write_row;
  lane_mask_t       [   NumBanks-1:0]                                  wb_rf_write_mask;
  row_data_t        [   NumBanks-1:0]                                  wb_rf_write_data;
  logic             [   NumBanks-1:0]                                  wb_collect_bank_busy;
  logic             [  PredPorts-1:0]                                  wb_simt_pred_valid;
  warp_id_t         [  PredPorts-1:0]                                  wb_simt_pred_warp;
  logic             [  PredPorts-1:0][     PredWidth-1:0]              wb_simt_pred_index;
  lane_mask_t       [  PredPorts-1:0]                                  wb_simt_pred_mask;
  lane_mask_t       [  PredPorts-1:0]                                  wb_simt_pred_value;
  logic             [            2:0]                                  wb_event_bank_writes;

  // scoreboard model: each pending tag keeps its destination until released
  logic             [      Warps-1:0][          Tags-1:0]              pending_q;
  logic             [      Ports-1:0]                                  result_side;
  logic             [      Warps-1:0][          Tags-1:0][        1:0] halves_q;
  logic             [      Warps-1:0][          Tags-1:0][        1:0] accept_half;
  logic             [      Warps-1:0][          Tags-1:0]              dst_valid_q;
  logic             [      Warps-1:0][          Tags-1:0]              dst_predicate_q;
  logic             [      Warps-1:0][          Tags-1:0][RegBits-1:0] dst_q;
  logic             [      Warps-1:0][          Tags-1:0]              accept;
  logic             [      Warps-1:0][          Tags-1:0]              release_tag;
  logic             [      Warps-1:0][          Tags-1:0]              writes_register;

  logic                                                                started = 1'b0;
  logic             [   WarpBits-1:0]                                  track_warp_q;
  logic             [    RegBits-1:0]                                  track_reg_q;

  // stimulus into the unit's types
  always_comb begin
    ctrl                   = '0;
    ctrl.rfc_enable        = rfc_enable;

    sched_issue            = '0;
    sched_issue.slot_valid = 1'b1;
    sched_issue.slot       = slot_id_t'(issue_slot);
    sched_issue.warp       = warp_id_t'(issue_warp);
    for (int source = 0; source < NumSources; source++) begin
      sched_issue.inst.src_valid[source] = issue_src_valid[source];
      sched_issue.inst.src[source]       = reg_idx_t'(issue_src[source]);
      sched_issue.inst.src_hint[source]  = issue_src_hint[source];
      collect_rfc_lookup_valid[source]   = lookup_valid[source];
      collect_rfc_lookup_slot[source]    = slot_id_t'(lookup_slot[source]);
      collect_rfc_lookup_reg[source]     = reg_idx_t'(lookup_reg[source]);
    end

    for (int slot = 0; slot < Slots; slot++) begin
      sched_slot_warp[slot] = warp_id_t'(slot_warp[slot]);
    end

    // each warp owns a disjoint block of rows
    for (int warp = 0; warp < Warps; warp++) begin
      sched_warp_slot[warp]    = slot_id_t'(warp_slot[warp]);
      warp_info[warp]          = '0;
      warp_info[warp].reg_base = row_addr_t'(warp << RegBits);
    end

    for (int port = 0; port < Ports; port++) begin
      result[port]           = '0;
      result[port].tag.warp  = warp_id_t'(result_warp[port]);
      result[port].tag.entry = entry_id_t'(result_entry[port]);
      result_side[port]      = HalfRate && result_half[port];
      result[port].tag.half  = result_side[port];
      result[port].mask      = lane_mask_t'(result_mask[port]);
      for (int lane = 0; lane < Lanes; lane++) begin
        result[port].data[lane*DataWidth+:DataWidth] = DataWidth'(result_data[port][lane]);
      end
      result[port].poison = result_poison[port];
    end

    sb_squash = '0;
    for (int warp = 0; warp < Warps; warp++) begin
      for (int tag = 0; tag < Tags; tag++) begin
        sb_squash[warp][tag] = squash[warp][tag];
      end
    end

    for (int port = 0; port < Ports; port++) begin
      logic [WarpBits-1:0] warp;
      logic [ TagBits-1:0] tag;
      warp                             = wb_sb_lookup_tag[port].warp[WarpBits-1:0];
      tag                              = wb_sb_lookup_tag[port].entry[TagBits-1:0];
      sb_wb_lookup_dst_valid[port]     = dst_valid_q[warp][tag];
      sb_wb_lookup_dst_predicate[port] = dst_predicate_q[warp][tag];
      sb_wb_lookup_dst[port]           = reg_idx_t'(dst_q[warp][tag]);
    end
  end

  orw_rfc #(
      .Lanes(Lanes),
      .Slots(Slots),
      .Ways (Ways)
  ) u_rfc (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .ctrl                    (ctrl),
      .collect_rfc_lookup_valid(collect_rfc_lookup_valid),
      .collect_rfc_lookup_slot (collect_rfc_lookup_slot),
      .collect_rfc_lookup_reg  (collect_rfc_lookup_reg),
      .rfc_collect_hit_mask    (rfc_collect_hit_mask),
      .rfc_collect_data        (rfc_collect_data),
      .sched_rfc_bind_valid    (bind_valid),
      .sched_rfc_bind_slot     (slot_id_t'(bind_slot)),
      .sched_rfc_bind_warp     (warp_id_t'(bind_warp)),
      .sched_rfc_flush_valid   (flush_valid),
      .sched_rfc_flush_slot    (slot_id_t'(flush_slot)),
      .sched_rfc_flush_drop    (flush_drop),
      .sched_slot_valid        (slot_valid),
      .sched_slot_warp         (sched_slot_warp),
      .sched_issue_valid       (issue_valid),
      .sched_issue             (sched_issue),
      .rfc_sched_slot_clean    (rfc_sched_slot_clean),
      .rfc_sched_slot_flushing (rfc_sched_slot_flushing),
      .rfc_wb_slot_bound       (rfc_wb_slot_bound),
      .rfc_wb_slot_warp        (rfc_wb_slot_warp),
      .rfc_wb_slot_warp_next   (rfc_wb_slot_warp_next),
      .rfc_wb_slot_alloc_ok    (rfc_wb_slot_alloc_ok),
      .rfc_wb_entry            (rfc_wb_entry),
      .rfc_wb_entry_next       (rfc_wb_entry_next),
      .rfc_wb_victim           (rfc_wb_victim),
      .rfc_wb_flush_entry_s1   (rfc_wb_flush_entry_s1),
      .rfc_wb_flush_valid_s1   (rfc_wb_flush_valid_s1),
      .wb_rfc_evict_s2         (wb_rfc_evict_s2),
      .rfc_wb_flush_row_s1     (rfc_wb_flush_row_s1),
      .rfc_wb_evict_mask_s2    (rfc_wb_evict_mask_s2),
      .rfc_wb_evict_data_s2    (rfc_wb_evict_data_s2),
      .wb_rfc_hit_s1           (wb_rfc_hit_s1),
      .wb_rfc_write_s2         (wb_rfc_write_s2),
      .wb_rfc_write_data_s2    (wb_rfc_write_data_s2),
      .wb_rfc_written_s2       (wb_rfc_written_s2),
      .wb_rfc_installed_s2     (wb_rfc_installed_s2),
      .wb_rfc_install_slot_s2  (wb_rfc_install_slot_s2),
      .rfc_event_allocation    (rfc_event_allocation),
      .rfc_event_evictions     (rfc_event_evictions)
  );

  orw_wb #(
      .HalfRate(HalfRate),
      .Lanes   (Lanes),
      .Warps   (Warps),
      .Slots   (Slots),
      .Ways    (Ways)
  ) u_wb (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .alu_result_valid          (result_valid[0]),
      .alu_result_ready          (result_ready[0]),
      .alu_result                (result[0]),
      .fma_result_valid          (result_valid[1]),
      .fma_result_ready          (result_ready[1]),
      .fma_result                (result[1]),
      .sfu_result_valid          (result_valid[2]),
      .sfu_result_ready          (result_ready[2]),
      .sfu_result                (result[2]),
      .media_result_valid        (result_valid[3]),
      .media_result_ready        (result_ready[3]),
      .media_result              (result[3]),
      .lsu_result_valid          (result_valid[4]),
      .lsu_result_ready          (result_ready[4]),
      .lsu_result                (result[4]),
      .wb_sb_lookup_tag          (wb_sb_lookup_tag),
      .sb_wb_lookup_dst_valid    (sb_wb_lookup_dst_valid),
      .sb_wb_lookup_dst_predicate(sb_wb_lookup_dst_predicate),
      .sb_wb_lookup_dst          (sb_wb_lookup_dst),
      .sb_wb_lookup_hint         (lookup_hint),
      .sb_squash                 (sb_squash),
      .wb_sb_release_valid       (wb_sb_release_valid),
      .wb_sb_release_tag         (wb_sb_release_tag),
      .wb_sb_release_poison      (wb_sb_release_poison),
      .wb_sb_wake_valid          (wb_sb_wake_valid),
      .wb_sb_wake_tag            (wb_sb_wake_tag),
      .wb_sb_stall_valid         (wb_sb_stall_valid),
      .wb_sb_stall_tag           (wb_sb_stall_tag),
      .sched_warp_active         (warp_active),
      .sched_warp_slot           (sched_warp_slot),
      .warp_info                 (warp_info),
      .rfc_wb_slot_bound         (rfc_wb_slot_bound),
      .rfc_wb_slot_warp_next     (rfc_wb_slot_warp_next),
      .rfc_wb_slot_alloc_ok      (rfc_wb_slot_alloc_ok),
      .rfc_wb_entry              (rfc_wb_entry),
      .rfc_wb_entry_next         (rfc_wb_entry_next),
      .rfc_wb_victim             (rfc_wb_victim),
      .rfc_wb_flush_entry_s1     (rfc_wb_flush_entry_s1),
      .rfc_wb_flush_valid_s1     (rfc_wb_flush_valid_s1),
      .wb_rfc_evict_s2           (wb_rfc_evict_s2),
      .rfc_wb_flush_row_s1       (rfc_wb_flush_row_s1),
      .rfc_wb_evict_mask_s2      (rfc_wb_evict_mask_s2),
      .rfc_wb_evict_data_s2      (rfc_wb_evict_data_s2),
      .wb_rfc_hit_s1             (wb_rfc_hit_s1),
      .wb_rfc_write_s2           (wb_rfc_write_s2),
      .wb_rfc_write_data_s2      (wb_rfc_write_data_s2),
      .wb_rfc_written_s2         (wb_rfc_written_s2),
      .wb_rfc_installed_s2       (wb_rfc_installed_s2),
      .wb_rfc_install_slot_s2    (wb_rfc_install_slot_s2),
      .wb_rf_write_valid         (wb_rf_write_valid),
      .wb_rf_write_row           (wb_rf_write_row),
      .wb_rf_write_mask          (wb_rf_write_mask),
      .wb_rf_write_data          (wb_rf_write_data),
      .wb_collect_bank_busy      (wb_collect_bank_busy),
      .wb_simt_pred_valid        (wb_simt_pred_valid),
      .wb_simt_pred_warp         (wb_simt_pred_warp),
      .wb_simt_pred_index        (wb_simt_pred_index),
      .wb_simt_pred_mask         (wb_simt_pred_mask),
      .wb_simt_pred_value        (wb_simt_pred_value),
      .wb_event_bank_writes      (wb_event_bank_writes)
  );

  // the units move each lane whole, so the checks compare only the bits the proof drives
  orw_rfcwb_props #(
      .Lanes(Lanes),
      .Warps(Warps),
      .Slots(Slots),
      .Ways(Ways),
      .CompareBits(DataBits)
  ) u_orw_rfcwb_props (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .track_warp              (warp_id_t'(track_warp)),
      .track_reg               (reg_idx_t'(track_reg)),
      .track_row               (warp_info[track_warp].reg_base + row_addr_t'(track_reg)),
      .track_owned             ('1),
      .wb_head_valid_s1        (u_wb.head_valid_s1),
      .wb_control_s1           (u_wb.control_s1),
      .wb_go_s1                (u_wb.go_s1),
      .wb_action_s1            (u_wb.action_s1),
      .wb_head_s1              (u_wb.head_s1),
      .wb_mask_s1              (u_wb.mask_s1),
      .wb_data_s1              (u_wb.data_s1),
      .wb_match_s1             (u_wb.match_s1),
      .wb_fits_s1              (u_wb.fits_s1),
      .wb_install_match_s1     (u_wb.install_match_s1),
      .wb_warp_match_s1        (u_wb.warp_match_s1),
      .wb_dst_s2               (u_wb.dst_s2),
      .rfc_wb_entry            (rfc_wb_entry),
      .wb_rfc_installed_s2     (wb_rfc_installed_s2),
      .rfc_flush_end           (u_rfc.flush_end),
      .rfc_slot_flushing       (rfc_sched_slot_flushing),
      .sb_squash               (sb_squash),
      .wb_queue_valid          (u_wb.u_queue.queue_out_valid),
      .wb_queue_ready          (u_wb.u_queue.queue_in_ready),
      .wb_queue_pop            (u_wb.u_queue.queue_pop),
      .wb_flush_take_s1        (u_wb.u_decide.flush_take_s1),
      .wb_evict_request_s1     (u_wb.u_decide.evict_request_s1),
      .wb_bank_request_s1      (u_wb.u_decide.bank_request_s1),
      .collect_rfc_lookup_valid(collect_rfc_lookup_valid),
      .collect_rfc_lookup_slot (collect_rfc_lookup_slot),
      .collect_rfc_lookup_reg  (collect_rfc_lookup_reg),
      .rfc_collect_hit_mask    (rfc_collect_hit_mask),
      .rfc_collect_data        (rfc_collect_data),
      .rfc_wb_slot_bound       (rfc_wb_slot_bound),
      .rfc_wb_slot_warp        (rfc_wb_slot_warp),
      .wb_rf_write_valid       (wb_rf_write_valid),
      .wb_bank_evict_q         (u_wb.u_stage2.bank_evict_q),
      .wb_rf_write_row         (wb_rf_write_row),
      .wb_rf_write_mask        (wb_rf_write_mask),
      .wb_rf_write_data        (wb_rf_write_data)
  );

  // scoreboard bookkeeping
  always_comb begin
    accept          = '0;
    accept_half     = '0;
    release_tag     = '0;
    writes_register = dst_valid_q & ~dst_predicate_q;
    for (int port = 0; port < Ports; port++) begin
      if (result_valid[port] && result_ready[port]) begin
        accept[result_warp[port]][result_entry[port]] = 1'b1;
        accept_half[result_warp[port]][result_entry[port]][result_side[port]] = 1'b1;
      end
    end
    for (int bus = 0; bus < ResultBuses; bus++) begin
      if (wb_sb_release_valid[bus]) begin
        release_tag[wb_sb_release_tag[bus].warp[WarpBits-1:0]]
            [wb_sb_release_tag[bus].entry[TagBits-1:0]] = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    started      <= 1'b1;
    track_warp_q <= track_warp;
    track_reg_q  <= track_reg;
    if (!rst_n) begin
      pending_q <= '0;
      halves_q  <= '0;
    end else begin
      pending_q <= (pending_q | accept) & ~release_tag;
      for (int warp = 0; warp < Warps; warp++) begin
        for (int tag = 0; tag < Tags; tag++) begin
          halves_q[warp][tag] <= release_tag[warp][tag] ? 2'b00 :
              halves_q[warp][tag] | accept_half[warp][tag];
        end
      end
    end
    for (int warp = 0; warp < Warps; warp++) begin
      for (int tag = 0; tag < Tags; tag++) begin
        if (!pending_q[warp][tag] && !accept[warp][tag]) begin
          dst_valid_q[warp][tag]     <= next_dst_valid[warp][tag];
          dst_predicate_q[warp][tag] <= next_dst_predicate[warp][tag];
          dst_q[warp][tag]           <= next_dst[warp][tag];
        end
      end
    end
  end

  // An eviction copy in the cycle of a stage-2 write into the same entry, by a replacement or by
  // a flush. In the flush copy of F2 the write is a hit, which the narrow task covers apart.
  always @(posedge clk) begin
    if (started && rst_n) begin
      cover ((u_rfc.flush_clear & (u_rfc.write_hit | u_rfc.write_alloc)) != '0);
`ifdef RFC_NARROW
      cover ((u_rfc.flush_clear & u_rfc.write_hit) != '0);
`endif
    end
  end

  // The narrow task binds only warp 0, to slot 0, and takes results at the ALU and FMA ports
  // only, with operand reads from the first source only and no issues, squashes or poison. The
  // other warps write only the followed register, whose bank their results then keep claiming,
  // because a flush copy in the cycle of a hit (F2) waits for FlushWaitBound cycles of claims.
`ifdef RFC_NARROW
  always @(posedge clk) begin
    if (started) begin
      assume (track_warp == '0);
      assume (!bind_valid || (bind_slot == '0 && bind_warp == '0));
      assume (result_valid[4:2] == '0 && result_poison == '0);
      assume (lookup_valid[NumSources-1:1] == '0 && !issue_valid && squash == '0);
      for (int warp = 1; warp < Warps; warp++) begin
        for (int tag = 0; tag < Tags; tag++) begin
          assume (next_dst_valid[warp][tag] && !next_dst_predicate[warp][tag] &&
                  next_dst[warp][tag] == track_reg);
        end
      end
    end
  end
`endif

  // assumptions on the neighbours
  always @(posedge clk) begin
    assume (rst_n == started);
    if (started) begin
      assume (track_warp == track_warp_q && track_reg == track_reg_q);

      // the scheduler binds a free, clean slot to a warp that holds no other slot
      if (bind_valid) begin
        assume (!rfc_wb_slot_bound[bind_slot] && rfc_sched_slot_clean[bind_slot]);
        for (int slot = 0; slot < Slots; slot++) begin
          assume (!(rfc_wb_slot_bound[slot] && rfc_wb_slot_warp[slot] == warp_id_t'(bind_warp)));
        end
      end

      // a result belongs to an issued instruction and each of its halves is produced once
      for (int port = 0; port < Ports; port++) begin
        if (result_valid[port]) begin
          assume (!halves_q[result_warp[port]][result_entry[port]][result_side[port]]);
          for (int other = 0; other < Ports; other++) begin
            if (other != port) begin
              assume (!(result_valid[other] && result_warp[other] == result_warp[port] &&
                        result_entry[other] == result_entry[port]));
            end
          end
        end
      end

      // at most one pending write of a register per warp, and no operand read while it is pending
      for (int warp = 0; warp < Warps; warp++) begin
        for (int tag = 0; tag < Tags; tag++) begin
          for (int other = 0; other < Tags; other++) begin
            if (other != tag) begin
              assume (!((pending_q[warp][tag] || accept[warp][tag]) && writes_register[warp][tag] &&
                        (pending_q[warp][other] || accept[warp][other]) &&
                        writes_register[warp][other] && dst_q[warp][tag] == dst_q[warp][other]));
            end
          end
        end
      end

      // an exited warp, whose slot drops its entries, reads no register
      for (int source = 0; source < NumSources; source++) begin
        if (lookup_valid[source]) begin
          assume (!u_rfc.slot_drop_q[lookup_slot[source]]);
        end
        if (lookup_valid[source] && rfc_wb_slot_bound[lookup_slot[source]]) begin
          for (int tag = 0; tag < Tags; tag++) begin
            assume (!(pending_q[rfc_wb_slot_warp[lookup_slot[source]][WarpBits-1:0]][tag] &&
                      writes_register[rfc_wb_slot_warp[lookup_slot[source]][WarpBits-1:0]][tag] &&
                      dst_q[rfc_wb_slot_warp[lookup_slot[source]][WarpBits-1:0]][tag] ==
                      lookup_reg[source]));
          end
        end
      end
    end
  end

endmodule
