module orw_partition
  import orw_pkg::*;
  import orw_front_pkg::*;
  import orw_rfcwb_pkg::*;
#(
    parameter bit HalfRate = 1'b0,
    parameter bit PartitionId = 1'b0
) (
    input logic  clk,
    input logic  rst_n,
    input ctrl_t ctrl,

    // instruction fetch
    output logic                     icache_arvalid,
    input  logic                     icache_arready,
    output logic [   AxiIdWidth-1:0] icache_arid,
    output logic [    AddrWidth-1:0] icache_araddr,
    output logic [  AxiLenWidth-1:0] icache_arlen,
    output logic [ AxiSizeWidth-1:0] icache_arsize,
    output logic [AxiBurstWidth-1:0] icache_arburst,
    input  logic                     icache_rvalid,
    output logic                     icache_rready,
    input  logic [   AxiIdWidth-1:0] icache_rid,
    input  logic [ AxiDataWidth-1:0] icache_rdata,
    input  logic [ AxiRespWidth-1:0] icache_rresp,
    input  logic                     icache_rlast,

    // warps
    input logic                               launch_valid,
    input launch_t                            launch,
    input logic       [YieldQuantumWidth-1:0] launch_yield_quantum,
    input warp_info_t [WarpsPerPartition-1:0] warp_info,
    input logic       [WarpsPerPartition-1:0] warp_kill,
    input logic       [WarpsPerPartition-1:0] warp_trapped,

    // own execution ports
    output logic      alu_dispatch_valid,
    input  logic      alu_dispatch_ready,
    output dispatch_t alu_dispatch,
    output logic      fma_dispatch_valid,
    input  logic      fma_dispatch_ready,
    output dispatch_t fma_dispatch,

    // results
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

    // shared port requests
    output logic      [NumSharedPorts-1:0] collect_arb_req_valid,
    output dispatch_t [NumSharedPorts-1:0] collect_arb_req,
    input  logic      [NumSharedPorts-1:0] arb_collect_grant,
    input  logic      [NumSharedPorts-1:0] arb_collect_hold,
    input  logic                           arb_sched_sfu_credit_turn,
    output logic      [NumSharedPorts-1:0] collect_arb_credit_return,
    output logic                           sched_arb_sfu_take,
    output logic                           sched_arb_sfu_cancel,
    input  logic      [NumSharedPorts-1:0] arb_sched_grant,

    // warp control
    output logic                             simt_warpctl_bar_arrive_valid,
    output warp_id_t                         simt_warpctl_bar_arrive_warp,
    output logic                             simt_warpctl_exit_valid,
    output warp_id_t                         simt_warpctl_exit_warp,
    input  logic     [WarpsPerPartition-1:0] warpctl_simt_bar_release,
    input  logic     [WarpsPerPartition-1:0] warpctl_simt_bar_timeout,
    output logic     [WarpsPerPartition-1:0] part_warpctl_drained,

    // traps and events
    output logic                                 sb_trap_event_valid,
    output trap_event_t                          sb_trap_event,
    input  logic         [WarpsPerPartition-1:0] trap_sb_watchdog,
    output logic         [WarpsPerPartition-1:0] part_trap_issued,
    output part_events_t                         part_events,

    // trace
    output logic          trace_issue_valid,
    output trace_issue_t  trace_issue,
    output logic          trace_stall_valid,
    output stall_reason_e trace_stall,
    output logic          trace_retire_valid,
    output trace_retire_t trace_retire
);

  localparam int W = WarpsPerPartition;

  // front end
  logic fetch_decode_valid;
  fetch_packet_t fetch_decode_packet;
  pc_t [W-1:0] fetch_decode_pc;
  logic decode_fetch_credit_valid;
  warp_id_t decode_fetch_credit_warp;
  logic fetch_event_miss;
  logic [W-1:0] decode_sched_head_valid;
  inst_t [W-1:0] decode_sched_head;
  logic [W-1:0] decode_sched_next_valid;
  inst_t [W-1:0] decode_sched_next;
  pc_t [W-1:0] decode_sb_next_pc;

  // scoreboard
  logic [W-1:0] sb_sched_ready;
  logic [W-1:0] sb_sched_next_ready;
  logic [W-1:0][PendingEntries-1:0] sb_sched_depend;
  logic [W-1:0][PendingEntries-1:0] sb_sched_next_depend;
  logic [W-1:0][PendingEntries-1:0] sb_sched_pending;
  logic [W-1:0] sb_sched_fault;
  logic [W-1:0] sb_sched_wait_long;
  entry_id_t [W-1:0] sb_sched_entry;
  seq_t [W-1:0] sb_sched_seq;
  logic [W-1:0] sb_sched_stopped;
  logic [W-1:0][PendingEntries-1:0] sb_squash;
  logic [W-1:0] sb_part_drained;
  logic sb_trace_retire_valid;
  trace_retire_t sb_trace_retire;
  logic [ResultPorts-1:0] sb_wb_lookup_dst_valid;
  logic [ResultPorts-1:0] sb_wb_lookup_dst_predicate;
  reg_idx_t [ResultPorts-1:0] sb_wb_lookup_dst;
  hint_t [ResultPorts-1:0] sb_wb_lookup_hint;

  // scheduler
  logic [NumSharedPorts-1:0] arb_sched_last_grant;
  logic sched_decode_pop_valid;
  warp_id_t sched_decode_pop_warp;
  logic [W-1:0] sched_fetch_eligible;
  logic sched_issue_valid;
  issue_t sched_issue;
  logic sched_collect_issue_valid;
  issue_t sched_collect_issue;
  issue_t sched_collect_lookup_issue;
  issue_t sched_collect_read_issue;
  logic sched_simt_issue_valid;
  issue_t sched_simt_issue;
  logic sched_rfc_issue_valid;
  issue_t sched_rfc_issue;
  logic [ActiveSlots-1:0] sched_slot_valid;
  warp_id_t [ActiveSlots-1:0] sched_slot_warp;
  logic [W-1:0] sched_warp_active;
  slot_id_t [W-1:0] sched_warp_slot;
  logic sched_rfc_bind_valid;
  slot_id_t sched_rfc_bind_slot;
  warp_id_t sched_rfc_bind_warp;
  logic sched_rfc_flush_valid;
  slot_id_t sched_rfc_flush_slot;
  logic sched_rfc_flush_drop;
  logic sched_trace_issue_valid;
  trace_issue_t sched_trace_issue;
  logic sched_trace_stall_valid;
  stall_reason_e sched_trace_stall;
  logic sched_event_issued;

  // simt
  logic simt_fetch_redirect_valid;
  warp_id_t simt_fetch_redirect_warp;
  pc_t simt_fetch_redirect_pc;
  lane_mask_t [W-1:0] simt_sched_active;
  lane_mask_t [W-1:0][NumPredicates-2:0] simt_sched_pred;
  logic [W-1:0] simt_sched_wait;
  logic [W-1:0] simt_sched_wait_long;
  logic simt_sb_complete_valid;
  warp_id_t simt_sb_complete_warp;
  entry_id_t simt_sb_complete_entry;
  logic simt_sb_complete_fault;
  cause_e simt_sb_complete_cause;
  logic [W-1:0] simt_part_idle;
  logic simt_event_switch;
  logic simt_event_yield;

  // collectors
  logic [NumSources-1:0] collect_rfc_lookup_valid;
  slot_id_t [NumSources-1:0] collect_rfc_lookup_slot;
  reg_idx_t [NumSources-1:0] collect_rfc_lookup_reg;
  logic [NumBanks-1:0] collect_rf_read_valid;
  bank_row_t [NumBanks-1:0] collect_rf_read_row;
  logic collect_simt_brx_valid;
  warp_id_t collect_simt_brx_warp;
  entry_id_t collect_simt_brx_entry;
  lane_mask_t collect_simt_brx_mask;
  row_data_t collect_simt_brx_target;
  logic [NumCollectors-1:0] collect_sb_war_valid;
  warp_id_t [NumCollectors-1:0] collect_sb_war_warp;
  reg_idx_t [NumCollectors-1:0][NumSources-1:0] collect_sb_war_reg;
  logic [NumCollectors-1:0][NumSources-1:0] collect_sb_war_pending;
  logic collect_sb_drop_valid;
  warp_id_t collect_sb_drop_warp;
  entry_id_t collect_sb_drop_entry;
  logic [CollectorWidth:0] collect_sched_free_count;
  logic [2:0] collect_event_bank_reads;
  logic [1:0] collect_event_rfc_hits;
  logic collect_event_bank_conflict;
  logic [orw_collect_pkg::FaultSources-1:0] part_collect_fault_valid;
  warp_id_t [orw_collect_pkg::FaultSources-1:0] part_collect_fault_warp;
  entry_id_t [orw_collect_pkg::FaultSources-1:0] part_collect_fault_entry;
  logic [W-1:0] part_collect_stop;

  // register file and cache
  row_data_t [NumBanks-1:0] rf_collect_read_data;
  lane_mask_t [NumSources-1:0] rfc_collect_hit_mask;
  row_data_t [NumSources-1:0] rfc_collect_data;
  logic [ActiveSlots-1:0] rfc_sched_slot_clean;
  logic [ActiveSlots-1:0] rfc_sched_slot_flushing;
  logic [2:0] rfc_event_allocation;
  logic [2:0] rfc_event_evictions;

  // write-back
  tag_t [ResultPorts-1:0] wb_sb_lookup_tag;
  logic [ResultBuses-1:0] wb_sb_release_valid;
  tag_t [ResultBuses-1:0] wb_sb_release_tag;
  logic [ResultBuses-1:0] wb_sb_release_poison;
  logic [ResultBuses-1:0] wb_sb_wake_valid;
  tag_t [ResultBuses-1:0] wb_sb_wake_tag;
  logic [ResultBuses-1:0] wb_sb_stall_valid;
  tag_t [ResultBuses-1:0] wb_sb_stall_tag;
  logic [NumBanks-1:0][BankGroups-1:0] wb_rf_write_valid;
  bank_row_t [NumBanks-1:0][BankGroups-1:0] wb_rf_write_row;
  lane_mask_t [NumBanks-1:0] wb_rf_write_mask;
  row_data_t [NumBanks-1:0] wb_rf_write_data;
  logic [NumBanks-1:0] wb_collect_bank_busy;
  logic [PredPorts-1:0] wb_simt_pred_valid;
  warp_id_t [PredPorts-1:0] wb_simt_pred_warp;
  logic [PredPorts-1:0][PredWidth-1:0] wb_simt_pred_index;
  lane_mask_t [PredPorts-1:0] wb_simt_pred_mask;
  lane_mask_t [PredPorts-1:0] wb_simt_pred_value;
  logic [2:0] wb_event_bank_writes;

  // rfc and write-back pair
  logic [ActiveSlots-1:0] rfc_wb_slot_bound;
  warp_id_t [ActiveSlots-1:0] rfc_wb_slot_warp;
  warp_id_t [ActiveSlots-1:0] rfc_wb_slot_warp_next;
  logic [ActiveSlots-1:0] rfc_wb_slot_alloc_ok;
  rfc_entry_state_t [ActiveSlots-1:0][RfcEntries-1:0] rfc_wb_entry;
  rfc_entry_next_t [ActiveSlots-1:0][RfcEntries-1:0] rfc_wb_entry_next;
  logic [ActiveSlots-1:0][RfcEntries-1:0] rfc_wb_victim;
  logic [NumBanks-1:0][ActiveSlots-1:0][RfcEntries-1:0] rfc_wb_flush_entry_s1;
  logic [NumBanks-1:0] rfc_wb_flush_valid_s1;
  rfc_evict_t [NumBanks-1:0] wb_rfc_evict_s2;
  row_addr_t [NumBanks-1:0] rfc_wb_flush_row_s1;
  lane_mask_t [NumBanks-1:0] rfc_wb_evict_mask_s2;
  row_data_t [NumBanks-1:0] rfc_wb_evict_data_s2;
  logic [ActiveSlots-1:0][RfcEntries-1:0] wb_rfc_hit_s1;
  rfc_write_t [ResultBuses-1:0] wb_rfc_write_s2;
  row_data_t [ResultBuses-1:0] wb_rfc_write_data_s2;
  logic [ActiveSlots-1:0][RfcEntries-1:0] wb_rfc_written_s2;
  logic [ActiveSlots-1:0][RfcEntries-1:0] wb_rfc_installed_s2;
  logic [ActiveSlots-1:0] wb_rfc_install_slot_s2;

  orw_fetch #(
      .PartitionId(PartitionId)
  ) u_fetch (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .ctrl                     (ctrl),
      .launch_valid             (launch_valid),
      .launch                   (launch),
      .warp_kill                (warp_kill),
      .sched_fetch_eligible     (sched_fetch_eligible),
      .simt_fetch_redirect_valid(simt_fetch_redirect_valid),
      .simt_fetch_redirect_warp (simt_fetch_redirect_warp),
      .simt_fetch_redirect_pc   (simt_fetch_redirect_pc),
      .decode_fetch_credit_valid(decode_fetch_credit_valid),
      .decode_fetch_credit_warp (decode_fetch_credit_warp),
      .fetch_decode_valid       (fetch_decode_valid),
      .fetch_decode_packet      (fetch_decode_packet),
      .fetch_decode_pc          (fetch_decode_pc),
      .icache_arvalid           (icache_arvalid),
      .icache_arready           (icache_arready),
      .icache_arid              (icache_arid),
      .icache_araddr            (icache_araddr),
      .icache_arlen             (icache_arlen),
      .icache_arsize            (icache_arsize),
      .icache_arburst           (icache_arburst),
      .icache_rvalid            (icache_rvalid),
      .icache_rready            (icache_rready),
      .icache_rid               (icache_rid),
      .icache_rdata             (icache_rdata),
      .icache_rresp             (icache_rresp),
      .icache_rlast             (icache_rlast),
      .fetch_event_miss         (fetch_event_miss)
  );

  orw_decode #(
      .PartitionId(PartitionId)
  ) u_decode (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .launch_valid             (launch_valid),
      .launch                   (launch),
      .warp_kill                (warp_kill),
      .warp_info                (warp_info),
      .fetch_decode_valid       (fetch_decode_valid),
      .fetch_decode_packet      (fetch_decode_packet),
      .fetch_decode_pc          (fetch_decode_pc),
      .decode_fetch_credit_valid(decode_fetch_credit_valid),
      .decode_fetch_credit_warp (decode_fetch_credit_warp),
      .sched_decode_pop_valid   (sched_decode_pop_valid),
      .sched_decode_pop_warp    (sched_decode_pop_warp),
      .decode_sched_head_valid  (decode_sched_head_valid),
      .decode_sched_head        (decode_sched_head),
      .decode_sched_next_valid  (decode_sched_next_valid),
      .decode_sched_next        (decode_sched_next),
      .decode_sb_next_pc        (decode_sb_next_pc)
  );

  orw_scoreboard #(
      .PartitionId(PartitionId)
  ) u_scoreboard (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .launch_valid              (launch_valid),
      .launch                    (launch),
      .warp_kill                 (warp_trapped),
      .trap_sb_watchdog          (trap_sb_watchdog),
      .decode_sched_head_valid   (decode_sched_head_valid),
      .decode_sched_head         (decode_sched_head),
      .decode_sched_next_valid   (decode_sched_next_valid),
      .decode_sched_next         (decode_sched_next),
      .decode_sb_next_pc         (decode_sb_next_pc),
      .sched_issue_valid         (sched_issue_valid),
      .sched_issue               (sched_issue),
      .collect_sb_war_valid      (collect_sb_war_valid),
      .collect_sb_war_warp       (collect_sb_war_warp),
      .collect_sb_war_reg        (collect_sb_war_reg),
      .collect_sb_war_pending    (collect_sb_war_pending),
      .collect_sb_drop_valid     (collect_sb_drop_valid),
      .collect_sb_drop_warp      (collect_sb_drop_warp),
      .collect_sb_drop_entry     (collect_sb_drop_entry),
      .wb_sb_lookup_tag          (wb_sb_lookup_tag),
      .sb_wb_lookup_dst_valid    (sb_wb_lookup_dst_valid),
      .sb_wb_lookup_dst_predicate(sb_wb_lookup_dst_predicate),
      .sb_wb_lookup_dst          (sb_wb_lookup_dst),
      .sb_wb_lookup_hint         (sb_wb_lookup_hint),
      .wb_sb_release_valid       (wb_sb_release_valid),
      .wb_sb_release_tag         (wb_sb_release_tag),
      .wb_sb_release_poison      (wb_sb_release_poison),
      .wb_sb_wake_valid          (wb_sb_wake_valid),
      .wb_sb_wake_tag            (wb_sb_wake_tag),
      .wb_sb_stall_valid         (wb_sb_stall_valid),
      .wb_sb_stall_tag           (wb_sb_stall_tag),
      .simt_sb_complete_valid    (simt_sb_complete_valid),
      .simt_sb_complete_warp     (simt_sb_complete_warp),
      .simt_sb_complete_entry    (simt_sb_complete_entry),
      .simt_sb_complete_fault    (simt_sb_complete_fault),
      .simt_sb_complete_cause    (simt_sb_complete_cause),
      .simt_sched_active         (simt_sched_active),
      .sb_sched_ready            (sb_sched_ready),
      .sb_sched_next_ready       (sb_sched_next_ready),
      .sb_sched_depend           (sb_sched_depend),
      .sb_sched_next_depend      (sb_sched_next_depend),
      .sb_sched_pending          (sb_sched_pending),
      .sb_sched_fault            (sb_sched_fault),
      .sb_sched_wait_long        (sb_sched_wait_long),
      .sb_sched_entry            (sb_sched_entry),
      .sb_sched_seq              (sb_sched_seq),
      .sb_sched_stopped          (sb_sched_stopped),
      .sb_squash                 (sb_squash),
      .sb_part_drained           (sb_part_drained),
      .sb_trace_retire_valid     (sb_trace_retire_valid),
      .sb_trace_retire           (sb_trace_retire),
      .sb_trap_event_valid       (sb_trap_event_valid),
      .sb_trap_event             (sb_trap_event)
  );

  orw_sched #(
      .HalfRate   (HalfRate),
      .PartitionId(PartitionId)
  ) u_sched (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .ctrl                       (ctrl),
      .launch_valid               (launch_valid),
      .launch                     (launch),
      .warp_kill                  (warp_kill),
      .decode_sched_head_valid    (decode_sched_head_valid),
      .decode_sched_head          (decode_sched_head),
      .decode_sched_next_valid    (decode_sched_next_valid),
      .decode_sched_next          (decode_sched_next),
      .sched_decode_pop_valid     (sched_decode_pop_valid),
      .sched_decode_pop_warp      (sched_decode_pop_warp),
      .sched_fetch_eligible       (sched_fetch_eligible),
      .sb_sched_ready             (sb_sched_ready),
      .sb_sched_next_ready        (sb_sched_next_ready),
      .sb_sched_depend            (sb_sched_depend),
      .sb_sched_next_depend       (sb_sched_next_depend),
      .sb_sched_pending           (sb_sched_pending),
      .sb_sched_fault             (sb_sched_fault),
      .sb_sched_wait_long         (sb_sched_wait_long),
      .sb_sched_entry             (sb_sched_entry),
      .sb_sched_seq               (sb_sched_seq),
      .sb_sched_stopped           (sb_sched_stopped),
      .simt_sched_active          (simt_sched_active),
      .simt_sched_pred            (simt_sched_pred),
      .simt_sched_wait            (simt_sched_wait),
      .simt_sched_wait_long       (simt_sched_wait_long),
      .wb_simt_pred_valid         (wb_simt_pred_valid),
      .wb_simt_pred_warp          (wb_simt_pred_warp),
      .wb_simt_pred_index         (wb_simt_pred_index),
      .wb_simt_pred_mask          (wb_simt_pred_mask),
      .wb_simt_pred_value         (wb_simt_pred_value),
      .collect_sched_free_count   (collect_sched_free_count),
      .arb_sched_grant            (arb_sched_grant),
      .arb_sched_last_grant       (arb_sched_last_grant),
      .collect_sched_credit_return(collect_arb_credit_return),
      .arb_sched_sfu_credit_turn  (arb_sched_sfu_credit_turn),
      .sched_arb_sfu_take         (sched_arb_sfu_take),
      .sched_arb_sfu_cancel       (sched_arb_sfu_cancel),
      .rfc_sched_slot_clean       (rfc_sched_slot_clean),
      .rfc_sched_slot_flushing    (rfc_sched_slot_flushing),
      .sched_slot_valid           (sched_slot_valid),
      .sched_slot_warp            (sched_slot_warp),
      .sched_warp_active          (sched_warp_active),
      .sched_warp_slot            (sched_warp_slot),
      .sched_rfc_bind_valid       (sched_rfc_bind_valid),
      .sched_rfc_bind_slot        (sched_rfc_bind_slot),
      .sched_rfc_bind_warp        (sched_rfc_bind_warp),
      .sched_rfc_flush_valid      (sched_rfc_flush_valid),
      .sched_rfc_flush_slot       (sched_rfc_flush_slot),
      .sched_rfc_flush_drop       (sched_rfc_flush_drop),
      .sched_issue_valid          (sched_issue_valid),
      .sched_issue                (sched_issue),
      .sched_collect_issue_valid  (sched_collect_issue_valid),
      .sched_collect_issue        (sched_collect_issue),
      .sched_collect_lookup_issue (sched_collect_lookup_issue),
      .sched_collect_read_issue   (sched_collect_read_issue),
      .sched_simt_issue_valid     (sched_simt_issue_valid),
      .sched_simt_issue           (sched_simt_issue),
      .sched_rfc_issue_valid      (sched_rfc_issue_valid),
      .sched_rfc_issue            (sched_rfc_issue),
      .sched_trace_issue_valid    (sched_trace_issue_valid),
      .sched_trace_issue          (sched_trace_issue),
      .sched_trace_stall_valid    (sched_trace_stall_valid),
      .sched_trace_stall          (sched_trace_stall),
      .sched_event_issued         (sched_event_issued)
  );

  orw_simt #(
      .PartitionId(PartitionId)
  ) u_simt (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .launch_valid                 (launch_valid),
      .launch                       (launch),
      .launch_yield_quantum         (launch_yield_quantum),
      .warp_kill                    (warp_kill),
      .sb_simt_stopped              (sb_sched_stopped),
      .sched_issue_valid            (sched_simt_issue_valid),
      .sched_issue                  (sched_simt_issue),
      .collect_simt_brx_valid       (collect_simt_brx_valid),
      .collect_simt_brx_warp        (collect_simt_brx_warp),
      .collect_simt_brx_entry       (collect_simt_brx_entry),
      .collect_simt_brx_mask        (collect_simt_brx_mask),
      .collect_simt_brx_target      (collect_simt_brx_target),
      .wb_simt_pred_valid           (wb_simt_pred_valid),
      .wb_simt_pred_warp            (wb_simt_pred_warp),
      .wb_simt_pred_index           (wb_simt_pred_index),
      .wb_simt_pred_mask            (wb_simt_pred_mask),
      .wb_simt_pred_value           (wb_simt_pred_value),
      .warpctl_simt_bar_release     (warpctl_simt_bar_release),
      .warpctl_simt_bar_timeout     (warpctl_simt_bar_timeout),
      .simt_warpctl_bar_arrive_valid(simt_warpctl_bar_arrive_valid),
      .simt_warpctl_bar_arrive_warp (simt_warpctl_bar_arrive_warp),
      .simt_warpctl_exit_valid      (simt_warpctl_exit_valid),
      .simt_warpctl_exit_warp       (simt_warpctl_exit_warp),
      .simt_fetch_redirect_valid    (simt_fetch_redirect_valid),
      .simt_fetch_redirect_warp     (simt_fetch_redirect_warp),
      .simt_fetch_redirect_pc       (simt_fetch_redirect_pc),
      .simt_sched_active            (simt_sched_active),
      .simt_sched_pred              (simt_sched_pred),
      .simt_sched_wait              (simt_sched_wait),
      .simt_sched_wait_long         (simt_sched_wait_long),
      .simt_sb_complete_valid       (simt_sb_complete_valid),
      .simt_sb_complete_warp        (simt_sb_complete_warp),
      .simt_sb_complete_entry       (simt_sb_complete_entry),
      .simt_sb_complete_fault       (simt_sb_complete_fault),
      .simt_sb_complete_cause       (simt_sb_complete_cause),
      .simt_part_idle               (simt_part_idle),
      .simt_event_switch            (simt_event_switch),
      .simt_event_yield             (simt_event_yield)
  );

  orw_collect #(
      .HalfRate   (HalfRate),
      .PartitionId(PartitionId)
  ) u_collect (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .sched_issue_valid          (sched_collect_issue_valid),
      .sched_issue                (sched_collect_issue),
      .sched_collect_lookup_issue (sched_collect_lookup_issue),
      .sched_collect_read_issue   (sched_collect_read_issue),
      .warp_info                  (warp_info),
      .sb_squash                  (sb_squash),
      .sb_collect_tail            (sb_sched_entry),
      .part_collect_fault_valid   (part_collect_fault_valid),
      .part_collect_fault_warp    (part_collect_fault_warp),
      .part_collect_fault_entry   (part_collect_fault_entry),
      .part_collect_stop          (part_collect_stop),
      .collect_rfc_lookup_valid   (collect_rfc_lookup_valid),
      .collect_rfc_lookup_slot    (collect_rfc_lookup_slot),
      .collect_rfc_lookup_reg     (collect_rfc_lookup_reg),
      .rfc_collect_hit_mask       (rfc_collect_hit_mask),
      .rfc_collect_data           (rfc_collect_data),
      .collect_rf_read_valid      (collect_rf_read_valid),
      .collect_rf_read_row        (collect_rf_read_row),
      .rf_collect_read_data       (rf_collect_read_data),
      .wb_collect_bank_busy       (wb_collect_bank_busy),
      .alu_dispatch_valid         (alu_dispatch_valid),
      .alu_dispatch_ready         (alu_dispatch_ready),
      .alu_dispatch               (alu_dispatch),
      .fma_dispatch_valid         (fma_dispatch_valid),
      .fma_dispatch_ready         (fma_dispatch_ready),
      .fma_dispatch               (fma_dispatch),
      .collect_arb_req_valid      (collect_arb_req_valid),
      .collect_arb_req            (collect_arb_req),
      .arb_collect_grant          (arb_collect_grant),
      .arb_collect_hold           (arb_collect_hold),
      .collect_simt_brx_valid     (collect_simt_brx_valid),
      .collect_simt_brx_warp      (collect_simt_brx_warp),
      .collect_simt_brx_entry     (collect_simt_brx_entry),
      .collect_simt_brx_mask      (collect_simt_brx_mask),
      .collect_simt_brx_target    (collect_simt_brx_target),
      .collect_sb_war_valid       (collect_sb_war_valid),
      .collect_sb_war_warp        (collect_sb_war_warp),
      .collect_sb_war_reg         (collect_sb_war_reg),
      .collect_sb_war_pending     (collect_sb_war_pending),
      .collect_sb_drop_valid      (collect_sb_drop_valid),
      .collect_sb_drop_warp       (collect_sb_drop_warp),
      .collect_sb_drop_entry      (collect_sb_drop_entry),
      .collect_arb_credit_return  (collect_arb_credit_return),
      .collect_sched_free_count   (collect_sched_free_count),
      .collect_event_bank_reads   (collect_event_bank_reads),
      .collect_event_rfc_hits     (collect_event_rfc_hits),
      .collect_event_bank_conflict(collect_event_bank_conflict)
  );

  orw_rf u_rf (
      .clk                  (clk),
      .rst_n                (rst_n),
      .wb_rf_write_valid    (wb_rf_write_valid),
      .wb_rf_write_row      (wb_rf_write_row),
      .wb_rf_write_mask     (wb_rf_write_mask),
      .wb_rf_write_data     (wb_rf_write_data),
      .collect_rf_read_valid(collect_rf_read_valid),
      .collect_rf_read_row  (collect_rf_read_row),
      .rf_collect_read_data (rf_collect_read_data)
  );

  orw_rfc u_rfc (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .ctrl                    (ctrl),
      .collect_rfc_lookup_valid(collect_rfc_lookup_valid),
      .collect_rfc_lookup_slot (collect_rfc_lookup_slot),
      .collect_rfc_lookup_reg  (collect_rfc_lookup_reg),
      .rfc_collect_hit_mask    (rfc_collect_hit_mask),
      .rfc_collect_data        (rfc_collect_data),
      .sched_rfc_bind_valid    (sched_rfc_bind_valid),
      .sched_rfc_bind_slot     (sched_rfc_bind_slot),
      .sched_rfc_bind_warp     (sched_rfc_bind_warp),
      .sched_rfc_flush_valid   (sched_rfc_flush_valid),
      .sched_rfc_flush_slot    (sched_rfc_flush_slot),
      .sched_rfc_flush_drop    (sched_rfc_flush_drop),
      .sched_slot_valid        (sched_slot_valid),
      .sched_slot_warp         (sched_slot_warp),
      .sched_issue_valid       (sched_rfc_issue_valid),
      .sched_issue             (sched_rfc_issue),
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
      .HalfRate(HalfRate)
  ) u_wb (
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
      .sb_squash                 (sb_squash),
      .wb_sb_release_valid       (wb_sb_release_valid),
      .wb_sb_release_tag         (wb_sb_release_tag),
      .wb_sb_release_poison      (wb_sb_release_poison),
      .wb_sb_wake_valid          (wb_sb_wake_valid),
      .wb_sb_wake_tag            (wb_sb_wake_tag),
      .wb_sb_stall_valid         (wb_sb_stall_valid),
      .wb_sb_stall_tag           (wb_sb_stall_tag),
      .sched_warp_active         (sched_warp_active),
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

  // two lsu or media instructions can hold credits, so a last grant and a drop are counted apart
  always_comb begin
    for (int p = 0; p < NumSharedPorts; p++) begin
      arb_sched_last_grant[p] = arb_collect_grant[p] & (~HalfRate | collect_arb_req[p].tag.half);
    end
  end

  // faults that the scoreboard sees in this cycle, for the collectors
  always_comb begin
    for (int b = 0; b < ResultBuses; b++) begin
      part_collect_fault_valid[b] = wb_sb_release_valid[b] & wb_sb_release_poison[b];
      part_collect_fault_warp[b]  = wb_sb_release_tag[b].warp;
      part_collect_fault_entry[b] = wb_sb_release_tag[b].entry;
    end
    part_collect_fault_valid[ResultBuses] = simt_sb_complete_valid & simt_sb_complete_fault;
    part_collect_fault_warp[ResultBuses]  = simt_sb_complete_warp;
    part_collect_fault_entry[ResultBuses] = simt_sb_complete_entry;
  end

  assign part_collect_stop = trap_sb_watchdog | warp_trapped;

  // a warp has drained when nothing of it is pending, in the SIMT unit or held in the cache
  logic [W-1:0] rfc_warp_held;

  always_comb begin
    rfc_warp_held = '0;
    for (int s = 0; s < ActiveSlots; s++) begin
      if (rfc_wb_slot_bound[s] || !rfc_sched_slot_clean[s]) begin
        rfc_warp_held[rfc_wb_slot_warp[s]] = 1'b1;
      end
    end
  end

  assign part_warpctl_drained = sb_part_drained & simt_part_idle & ~sched_warp_active & ~rfc_warp_held;

  // issue pulses for the watchdog
  always_comb begin
    part_trap_issued = '0;
    if (sched_issue_valid) begin
      part_trap_issued[sched_issue.warp] = 1'b1;
    end
  end

  // events
  always_comb begin
    part_events = '0;
    part_events.issued = sched_event_issued;
    part_events.bank_reads = collect_event_bank_reads;
    part_events.bank_writes = wb_event_bank_writes;
    part_events.rfc_read_hits = collect_event_rfc_hits;
    part_events.rfc_allocations = rfc_event_allocation;
    part_events.rfc_evictions = rfc_event_evictions;
    part_events.bank_conflict = collect_event_bank_conflict;
    part_events.switched = simt_event_switch;
    part_events.yielded = simt_event_yield;
    part_events.icache_miss = fetch_event_miss;
  end

  // trace records already carry the global warp number
  assign trace_issue_valid = sched_trace_issue_valid;
  assign trace_issue = sched_trace_issue;
  assign trace_stall_valid = sched_trace_stall_valid;
  assign trace_stall = sched_trace_stall;
  assign trace_retire_valid = sb_trace_retire_valid;
  assign trace_retire = sb_trace_retire;
endmodule
