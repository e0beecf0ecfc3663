module orw_wb
  import orw_pkg::*;
  import orw_rfcwb_pkg::*;
#(
    parameter bit HalfRate = 1'b0,
    parameter int Lanes    = NumLanes,
    parameter int Warps    = WarpsPerPartition,
    parameter int Slots    = ActiveSlots,
    parameter int Ways     = RfcEntries
) (
    input logic clk,
    input logic rst_n,

    // result ports
    input  logic    alu_result_valid,
    output logic    alu_result_ready,
    input  result_t alu_result,
    input  logic    fma_result_valid,
    output logic    fma_result_ready,
    input  result_t fma_result,
    input  logic    sfu_result_valid,
    output logic    sfu_result_ready,
    input  result_t sfu_result,
    input  logic    media_result_valid,
    output logic    media_result_ready,
    input  result_t media_result,
    input  logic    lsu_result_valid,
    output logic    lsu_result_ready,
    input  result_t lsu_result,

    // scoreboard
    output tag_t     [ResultPorts-1:0]                     wb_sb_lookup_tag,
    input  logic     [ResultPorts-1:0]                     sb_wb_lookup_dst_valid,
    input  logic     [ResultPorts-1:0]                     sb_wb_lookup_dst_predicate,
    input  reg_idx_t [ResultPorts-1:0]                     sb_wb_lookup_dst,
    input  hint_t    [ResultPorts-1:0]                     sb_wb_lookup_hint,
    input  logic     [      Warps-1:0][PendingEntries-1:0] sb_squash,
    output logic     [ResultBuses-1:0]                     wb_sb_release_valid,
    output tag_t     [ResultBuses-1:0]                     wb_sb_release_tag,
    output logic     [ResultBuses-1:0]                     wb_sb_release_poison,
    output logic     [ResultBuses-1:0]                     wb_sb_wake_valid,
    output tag_t     [ResultBuses-1:0]                     wb_sb_wake_tag,
    output logic     [ResultBuses-1:0]                     wb_sb_stall_valid,
    output tag_t     [ResultBuses-1:0]                     wb_sb_stall_tag,

    // warps
    input logic       [Warps-1:0] sched_warp_active,
    input slot_id_t   [Warps-1:0] sched_warp_slot,
    input warp_info_t [Warps-1:0] warp_info,

    // register-file cache
    input  logic             [      Slots-1:0]                      rfc_wb_slot_bound,
    input  warp_id_t         [      Slots-1:0]                      rfc_wb_slot_warp_next,
    input  logic             [      Slots-1:0]                      rfc_wb_slot_alloc_ok,
    input  rfc_entry_state_t [      Slots-1:0][ Ways-1:0]           rfc_wb_entry,
    input  rfc_entry_next_t  [      Slots-1:0][ Ways-1:0]           rfc_wb_entry_next,
    input  logic             [      Slots-1:0][ Ways-1:0]           rfc_wb_victim,
    input  logic             [   NumBanks-1:0]                      rfc_wb_flush_valid_s1,
    input  logic             [   NumBanks-1:0][Slots-1:0][Ways-1:0] rfc_wb_flush_entry_s1,
    input  row_addr_t        [   NumBanks-1:0]                      rfc_wb_flush_row_s1,
    output rfc_evict_t       [   NumBanks-1:0]                      wb_rfc_evict_s2,
    input  lane_mask_t       [   NumBanks-1:0]                      rfc_wb_evict_mask_s2,
    input  row_data_t        [   NumBanks-1:0]                      rfc_wb_evict_data_s2,
    output logic             [      Slots-1:0][ Ways-1:0]           wb_rfc_hit_s1,
    output rfc_write_t       [ResultBuses-1:0]                      wb_rfc_write_s2,
    output row_data_t        [ResultBuses-1:0]                      wb_rfc_write_data_s2,
    output logic             [      Slots-1:0][ Ways-1:0]           wb_rfc_written_s2,
    output logic             [      Slots-1:0][ Ways-1:0]           wb_rfc_installed_s2,
    output logic             [      Slots-1:0]                      wb_rfc_install_slot_s2,

    // register banks
    output logic       [NumBanks-1:0][BankGroups-1:0] wb_rf_write_valid,
    output bank_row_t  [NumBanks-1:0][BankGroups-1:0] wb_rf_write_row,
    output lane_mask_t [NumBanks-1:0]                 wb_rf_write_mask,
    output row_data_t  [NumBanks-1:0]                 wb_rf_write_data,
    output logic       [NumBanks-1:0]                 wb_collect_bank_busy,

    // predicates
    output logic       [PredPorts-1:0]                wb_simt_pred_valid,
    output warp_id_t   [PredPorts-1:0]                wb_simt_pred_warp,
    output logic       [PredPorts-1:0][PredWidth-1:0] wb_simt_pred_index,
    output lane_mask_t [PredPorts-1:0]                wb_simt_pred_mask,
    output lane_mask_t [PredPorts-1:0]                wb_simt_pred_value,

    output logic [2:0] wb_event_bank_writes
);

  // stage 1
  logic        [ResultBuses-1:0]                            head_valid_s1;
  // the head control fields and prepared compares, kept as nets so that the skid selects are not
  // copied into the logic behind them
  (* keep *)
  wb_control_t [ResultBuses-1:0]                            control_s1;
  (* keep *)
  logic        [ResultBuses-1:0][      Slots-1:0][Ways-1:0] match_s1;
  (* keep *)
  logic        [ResultBuses-1:0][      Slots-1:0][Ways-1:0] fits_s1;
  (* keep *)
  logic        [ResultBuses-1:0][ResultBuses-1:0]           install_match_s1;
  logic        [ResultBuses-1:0][      Slots-1:0]           warp_match_s1;
  result_t     [ResultBuses-1:0]                            head_s1;
  lane_mask_t  [ResultBuses-1:0]                            mask_s1;
  lane_mask_t  [ResultBuses-1:0]                            pred_s1;
  row_data_t   [ResultBuses-1:0]                            data_s1;
  logic        [     Queues-1:0]                            queue_completes;
  logic        [ResultBuses-1:0]                            half_seen_s1;
  logic        [ResultBuses-1:0]                            half_poison_s1;
  logic        [ResultBuses-1:0]                            go_s1;
  wb_action_e  [ResultBuses-1:0]                            action_s1;
  logic        [ResultBuses-1:0][      Slots-1:0][Ways-1:0] write_entry_s1;
  logic        [ResultBuses-1:0][      Slots-1:0][Ways-1:0] install_entry_s1;
  logic        [ResultBuses-1:0]                            release_s1;
  logic        [ResultBuses-1:0]                            poison_s1;
  bank_write_t [   NumBanks-1:0]                            bank_write_s1;
  logic        [   NumBanks-1:0][ResultBuses-1:0]           bank_bus_s1;
  rfc_evict_t  [   NumBanks-1:0]                            evict_s1;

  // stage 2
  reg_idx_t    [ResultBuses-1:0]                            dst_s2;
  logic        [ResultBuses-1:0][      Slots-1:0]           install_slot_s2;
  // read by the record of halves at half rate only
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [ResultBuses-1:0]                            valid_s2;
  tag_t        [ResultBuses-1:0]                            tag_s2;
  logic        [ResultBuses-1:0]                            release_s2;
  logic        [ResultBuses-1:0]                            poison_s2;
  /* verilator lint_on UNUSEDSIGNAL */

  orw_wb_queue #(
      .HalfRate(HalfRate),
      .Lanes   (Lanes),
      .Warps   (Warps),
      .Slots   (Slots),
      .Ways    (Ways)
  ) u_queue (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .alu_result_valid          (alu_result_valid),
      .alu_result_ready          (alu_result_ready),
      .alu_result                (alu_result),
      .fma_result_valid          (fma_result_valid),
      .fma_result_ready          (fma_result_ready),
      .fma_result                (fma_result),
      .sfu_result_valid          (sfu_result_valid),
      .sfu_result_ready          (sfu_result_ready),
      .sfu_result                (sfu_result),
      .media_result_valid        (media_result_valid),
      .media_result_ready        (media_result_ready),
      .media_result              (media_result),
      .lsu_result_valid          (lsu_result_valid),
      .lsu_result_ready          (lsu_result_ready),
      .lsu_result                (lsu_result),
      .wb_sb_lookup_tag          (wb_sb_lookup_tag),
      .sb_wb_lookup_dst_valid    (sb_wb_lookup_dst_valid),
      .sb_wb_lookup_dst_predicate(sb_wb_lookup_dst_predicate),
      .sb_wb_lookup_dst          (sb_wb_lookup_dst),
      .sb_wb_lookup_hint         (sb_wb_lookup_hint),
      .warp_info                 (warp_info),
      .queue_completes           (queue_completes),
      .wb_sb_wake_valid          (wb_sb_wake_valid),
      .wb_sb_wake_tag            (wb_sb_wake_tag),
      .rfc_wb_entry_next         (rfc_wb_entry_next),
      .rfc_wb_slot_warp_next     (rfc_wb_slot_warp_next),
      .dst_s2                    (dst_s2),
      .head_valid_s1             (head_valid_s1),
      .control_s1                (control_s1),
      .head_s1                   (head_s1),
      .mask_s1                   (mask_s1),
      .pred_s1                   (pred_s1),
      .data_s1                   (data_s1),
      .match_s1                  (match_s1),
      .fits_s1                   (fits_s1),
      .install_match_s1          (install_match_s1),
      .warp_match_s1             (warp_match_s1),
      .go_s1                     (go_s1)
  );

  orw_wb_decide #(
      .Warps(Warps),
      .Slots(Slots),
      .Ways (Ways)
  ) u_decide (
      .clk                  (clk),
      .rst_n                (rst_n),
      .head_valid_s1        (head_valid_s1),
      .control_s1           (control_s1),
      .match_s1             (match_s1),
      .fits_s1              (fits_s1),
      .install_match_s1     (install_match_s1),
      .warp_match_s1        (warp_match_s1),
      .sb_squash            (sb_squash),
      .sched_warp_active    (sched_warp_active),
      .sched_warp_slot      (sched_warp_slot),
      .rfc_wb_slot_bound    (rfc_wb_slot_bound),
      .rfc_wb_slot_alloc_ok (rfc_wb_slot_alloc_ok),
      .rfc_wb_entry         (rfc_wb_entry),
      .rfc_wb_victim        (rfc_wb_victim),
      .rfc_wb_flush_valid_s1(rfc_wb_flush_valid_s1),
      .rfc_wb_flush_entry_s1(rfc_wb_flush_entry_s1),
      .rfc_wb_flush_row_s1  (rfc_wb_flush_row_s1),
      .wb_rfc_hit_s1        (wb_rfc_hit_s1),
      .written_s2           (wb_rfc_written_s2),
      .installed_s2         (wb_rfc_installed_s2),
      .install_slot_s2      (install_slot_s2),
      .half_seen_s1         (half_seen_s1),
      .half_poison_s1       (half_poison_s1),
      .go_s1                (go_s1),
      .action_s1            (action_s1),
      .write_entry_s1       (write_entry_s1),
      .install_entry_s1     (install_entry_s1),
      .release_s1           (release_s1),
      .poison_s1            (poison_s1),
      .bank_write_s1        (bank_write_s1),
      .bank_bus_s1          (bank_bus_s1),
      .evict_s1             (evict_s1),
      .wb_sb_stall_valid    (wb_sb_stall_valid),
      .wb_sb_stall_tag      (wb_sb_stall_tag)
  );

  // release after both halves at half rate
  if (HalfRate) begin : g_half
    orw_wb_half #(
        .Warps(Warps)
    ) u_half (
        .clk            (clk),
        .rst_n          (rst_n),
        .valid_s2       (valid_s2),
        .tag_s2         (tag_s2),
        .release_s2     (release_s2),
        .poison_s2      (poison_s2),
        .queue_tag      (wb_sb_lookup_tag),
        .queue_completes(queue_completes),
        .control_s1     (control_s1),
        .half_seen_s1   (half_seen_s1),
        .half_poison_s1 (half_poison_s1)
    );
  end else begin : g_full
    assign queue_completes = '1;
    assign half_seen_s1    = '1;
    assign half_poison_s1  = '0;
  end

  orw_wb_stage2 #(
      .HalfRate(HalfRate),
      .Lanes   (Lanes),
      .Slots   (Slots),
      .Ways    (Ways)
  ) u_stage2 (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .head_valid_s1         (head_valid_s1),
      .control_s1            (control_s1),
      .head_s1               (head_s1),
      .mask_s1               (mask_s1),
      .pred_s1               (pred_s1),
      .go_s1                 (go_s1),
      .action_s1             (action_s1),
      .write_entry_s1        (write_entry_s1),
      .install_entry_s1      (install_entry_s1),
      .release_s1            (release_s1),
      .poison_s1             (poison_s1),
      .bank_write_s1         (bank_write_s1),
      .bank_bus_s1           (bank_bus_s1),
      .evict_s1              (evict_s1),
      .valid_s2              (valid_s2),
      .dst_s2                (dst_s2),
      .tag_s2                (tag_s2),
      .release_s2            (release_s2),
      .poison_s2             (poison_s2),
      .written_s2            (wb_rfc_written_s2),
      .installed_s2          (wb_rfc_installed_s2),
      .install_slot_s2       (install_slot_s2),
      .wb_rfc_install_slot_s2(wb_rfc_install_slot_s2),
      .wb_rfc_evict_s2       (wb_rfc_evict_s2),
      .rfc_wb_evict_mask_s2  (rfc_wb_evict_mask_s2),
      .rfc_wb_evict_data_s2  (rfc_wb_evict_data_s2),
      .wb_rfc_write_s2       (wb_rfc_write_s2),
      .wb_rfc_write_data_s2  (wb_rfc_write_data_s2),
      .wb_rf_write_valid     (wb_rf_write_valid),
      .wb_rf_write_row       (wb_rf_write_row),
      .wb_rf_write_mask      (wb_rf_write_mask),
      .wb_rf_write_data      (wb_rf_write_data),
      .wb_collect_bank_busy  (wb_collect_bank_busy),
      .wb_sb_release_valid   (wb_sb_release_valid),
      .wb_sb_release_tag     (wb_sb_release_tag),
      .wb_sb_release_poison  (wb_sb_release_poison),
      .wb_simt_pred_valid    (wb_simt_pred_valid),
      .wb_simt_pred_warp     (wb_simt_pred_warp),
      .wb_simt_pred_index    (wb_simt_pred_index),
      .wb_simt_pred_mask     (wb_simt_pred_mask),
      .wb_simt_pred_value    (wb_simt_pred_value),
      .wb_event_bank_writes  (wb_event_bank_writes)
  );

endmodule
