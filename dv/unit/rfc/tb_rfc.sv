module tb_rfc;
  import orw_pkg::*;
  import orw_rfcwb_pkg::*;

  parameter bit HalfRate = 1'b0;

  localparam int W = WarpsPerPartition;
  localparam int Warps = 10;
  localparam int Regs = 12;
  localparam int RegStride = 16;
  localparam int Ports = 5;
  localparam int PortAluIndex = 0;
  localparam int PortFmaIndex = 1;
  localparam int PortSfuIndex = 2;
  localparam int PortMediaIndex = 3;
  localparam int PortLsuIndex = 4;
  localparam int Reads = 6;
  localparam int RandomCycles = 12000;
  localparam int CycleLimit = 60000;
  localparam int HalfLanes = NumLanes / 2;

  typedef enum int {
    WarpIdle,
    WarpActive,
    WarpFlushing
  } warp_state_e;

  typedef enum int {
    CmdPromote,
    CmdDemote,
    CmdWrite,
    CmdTouch,
    CmdWait,
    CmdQuiet,
    CmdReadAll,
    CmdIdleWait,
    CmdGap,
    CmdSquash,
    CmdWriteAgain
  } command_e;

  typedef struct {
    command_e kind;
    int warp;
    int register_index;
    int port;
    int hint;
  } command_t;

  // transfer on a result bus
  typedef struct packed {
    tag_t tag;
    int   accept;
    int   slot;
  } transfer_t;

  typedef enum int {
    ReadFree,
    ReadLookup,
    ReadBankWait,
    ReadBankData
  } read_phase_e;

  logic clk;
  logic rst_n;

  // design inputs
  ctrl_t ctrl;
  logic [Ports-1:0] port_valid;
  result_t [Ports-1:0] port_payload;
  logic [Ports-1:0] port_ready;
  logic [NumSources-1:0] collect_rfc_lookup_valid;
  slot_id_t [NumSources-1:0] collect_rfc_lookup_slot;
  reg_idx_t [NumSources-1:0] collect_rfc_lookup_reg;
  lane_mask_t [NumSources-1:0] rfc_collect_hit_mask;
  row_data_t [NumSources-1:0] rfc_collect_data;
  logic sched_rfc_bind_valid;
  slot_id_t sched_rfc_bind_slot;
  warp_id_t sched_rfc_bind_warp;
  logic sched_rfc_flush_valid;
  slot_id_t sched_rfc_flush_slot;
  logic sched_rfc_flush_drop;
  logic [ActiveSlots-1:0] sched_slot_valid;
  warp_id_t [ActiveSlots-1:0] sched_slot_warp;
  logic sched_issue_valid;
  issue_t sched_issue;
  logic [ActiveSlots-1:0] rfc_sched_slot_clean;
  logic [ActiveSlots-1:0] rfc_sched_slot_flushing;
  logic [W-1:0] sched_warp_active;
  slot_id_t [W-1:0] sched_warp_slot;
  warp_info_t [W-1:0] warp_info;
  tag_t [ResultPorts-1:0] wb_sb_lookup_tag;
  logic [ResultPorts-1:0] sb_wb_lookup_dst_valid;
  logic [ResultPorts-1:0] sb_wb_lookup_dst_predicate;
  reg_idx_t [ResultPorts-1:0] sb_wb_lookup_dst;
  hint_t [ResultPorts-1:0] sb_wb_lookup_hint;
  logic [W-1:0][PendingEntries-1:0] sb_squash;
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
  logic [2:0] rfc_event_allocation;
  logic [2:0] rfc_event_evictions;

  // between the pair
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

  // bank model
  row_data_t bank_memory[NumBanks][BankRows];
  logic [NumBanks-1:0] bank_read_valid;
  bank_row_t [NumBanks-1:0] bank_read_row;
  row_data_t [NumBanks-1:0] bank_read_data;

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
      .sched_issue_valid       (sched_issue_valid),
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
      .HalfRate(HalfRate)
  ) u_wb (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .alu_result_valid          (port_valid[PortAluIndex]),
      .alu_result_ready          (port_ready[PortAluIndex]),
      .alu_result                (port_payload[PortAluIndex]),
      .fma_result_valid          (port_valid[PortFmaIndex]),
      .fma_result_ready          (port_ready[PortFmaIndex]),
      .fma_result                (port_payload[PortFmaIndex]),
      .sfu_result_valid          (port_valid[PortSfuIndex]),
      .sfu_result_ready          (port_ready[PortSfuIndex]),
      .sfu_result                (port_payload[PortSfuIndex]),
      .media_result_valid        (port_valid[PortMediaIndex]),
      .media_result_ready        (port_ready[PortMediaIndex]),
      .media_result              (port_payload[PortMediaIndex]),
      .lsu_result_valid          (port_valid[PortLsuIndex]),
      .lsu_result_ready          (port_ready[PortLsuIndex]),
      .lsu_result                (port_payload[PortLsuIndex]),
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

  // banks, one read or one write per bank and cycle
  always @(posedge clk) begin
    for (int bank = 0; bank < NumBanks; bank++) begin
      if (rst_n && wb_rf_write_valid[bank][0] && bank_read_valid[bank]) begin
        $display("ERROR: bank %0d read and written in one cycle", bank);
        errors++;
      end
      if (wb_rf_write_valid[bank][0]) begin
        for (int lane = 0; lane < NumLanes; lane++) begin
          if (wb_rf_write_mask[bank][lane]) begin
            bank_memory[bank][wb_rf_write_row[bank][0]][lane*DataWidth+:DataWidth] <=
                wb_rf_write_data[bank][lane*DataWidth+:DataWidth];
          end
        end
      end
      if (bank_read_valid[bank]) begin
        bank_read_data[bank] <= bank_memory[bank][bank_read_row[bank]];
      end
    end
  end

  // scoreboard stub
  logic stub_valid[W][PendingEntries];
  logic stub_predicate[W][PendingEntries];
  logic stub_squashed[W][PendingEntries];
  int stub_dst[W][PendingEntries];
  int stub_hint[W][PendingEntries];
  int stub_port[W][PendingEntries];
  lane_mask_t stub_mask[W][PendingEntries];
  logic [DataWidth-1:0] stub_data[W][PendingEntries][NumLanes];
  lane_mask_t stub_pred[W][PendingEntries];
  logic [1:0] stub_poison[W][PendingEntries];
  int stub_accepted[W][PendingEntries];
  int stub_transfers[W][PendingEntries];

  // reference model of the registers
  logic [DataWidth-1:0] model_value[Warps][Regs][NumLanes];
  lane_mask_t model_known[Warps][Regs];
  logic reg_pending[Warps][Regs];
  logic pred_pending[Warps][NumPredicates];
  int reg_readers[Warps][Regs];
  int release_clear_warp[$];
  int release_clear_reg[$];

  // scheduler view
  warp_state_e warp_state[Warps];
  int warp_slot[Warps];
  int warp_flush_cycle[Warps];
  int warp_promote_cycle[Warps];
  int drop_epoch[Warps];
  int stub_epoch[W][PendingEntries];
  int drops;
  int slot_owner[ActiveSlots];

  // ports
  result_t port_queue[Ports][$];
  logic port_accept[Ports];
  int port_gap[Ports];
  int port_hold[Ports];

  // stage-1 timing, all buses but the shared sfu and media bus
  transfer_t bus_queue[ResultBuses][$];
  transfer_t bus_last[ResultBuses];
  int bus_leave[ResultBuses];
  int transfer_accept[W][PendingEntries][2];
  int transfer_leave[W][PendingEntries][2];
  int transfer_left[W][PendingEntries];
  int squash_cycle[W][PendingEntries];

  // cache events by cycle
  int install_cycle[ActiveSlots][Regs];
  int install_warp[ActiveSlots][Regs];
  int install_any_cycle[ActiveSlots];
  int install_any_bus[ActiveSlots];
  int evict_cycle[ActiveSlots][Regs];
  int evict_warp[ActiveSlots][Regs];
  int flush_end_cycle[ActiveSlots];
  logic [Regs-1:0] flush_end_regs[ActiveSlots];
  int flush_rise_cycle[ActiveSlots];
  int flush_rise_warp[ActiveSlots];
  int bind_cycle[ActiveSlots];
  int bind_warp[ActiveSlots];
  int flush_take[NumBanks][$];
  logic [RfcEntries-1:0] valid_last[ActiveSlots];
  logic [Regs-1:0] regs_last[ActiveSlots];
  logic flushing_last[ActiveSlots];
  logic bound_last[ActiveSlots];
  rfc_write_t write_last[ResultBuses];

  // aim counts of the scripted cases
  int aimed[string];
  int watched_register;
  string aim_names[] = '{
      "prep_install_before",
      "prep_evict_before",
      "prep_flush_end_before",
      "prep_head_install",
      "prep_alloc_then_hit",
      "prep_alloc_then_alloc",
      "prep_hit_then_alloc",
      "prep_flush_victim_bank",
      "prep_squash_late",
      "prep_demote_before",
      "prep_rebind_behind"
  };

  // reads in the manner of a collector
  read_phase_e read_phase[Reads];
  int read_warp[Reads];
  int read_reg[Reads];
  int read_port[Reads];
  int read_age[Reads];
  lane_mask_t read_need[Reads];
  lane_mask_t read_captured[Reads];
  logic [DataWidth-1:0] read_data[Reads][NumLanes];

  command_t script[$];
  int wait_cycles;
  bit random_traffic;
  bit drained;
  int cycle;
  int errors;
  int checks;
  int releases;
  int issued;
  int predicates_checked;
  int four_write_cycles;
  int evictions;
  int allocations;
  int max_bank_writes;
  bit first_after_reset;
  logic [NumSources-1:0] lookup_used;

  function automatic int pick(int limit);
    return int'($urandom_range(limit - 1, 0));
  endfunction

  function automatic bit chance(int percent);
    return pick(100) < percent;
  endfunction

  function automatic int port_bus(int port);
    case (port)
      PortAluIndex: return BusAlu;
      PortFmaIndex: return BusFma;
      PortSfuIndex, PortMediaIndex: return BusSfuMedia;
      default: return BusLsu;
    endcase
  endfunction

  function automatic row_data_t random_row();
    row_data_t row;
    for (int lane = 0; lane < NumLanes; lane++) begin
      row[lane*DataWidth+:DataWidth] = $urandom;
    end
    return row;
  endfunction

  function automatic int row_of(int warp, int register_index);
    return warp * RegStride + register_index;
  endfunction

  // clock and reset
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  task automatic clear_state();
    for (int warp = 0; warp < W; warp++) begin
      for (int entry = 0; entry < PendingEntries; entry++) begin
        stub_valid[warp][entry] = 1'b0;
      end
    end
    for (int warp = 0; warp < Warps; warp++) begin
      for (int register_index = 0; register_index < Regs; register_index++) begin
        model_known[warp][register_index] = '0;
        reg_pending[warp][register_index] = 1'b0;
        reg_readers[warp][register_index] = 0;
      end
      for (int predicate = 0; predicate < NumPredicates; predicate++) begin
        pred_pending[warp][predicate] = 1'b0;
      end
      warp_state[warp] = WarpIdle;
      warp_slot[warp]  = 0;
    end
    for (int slot = 0; slot < ActiveSlots; slot++) begin
      slot_owner[slot] = -1;
    end
    for (int port = 0; port < Ports; port++) begin
      port_queue[port].delete();
      port_accept[port] = 1'b0;
      port_gap[port] = 0;
      port_hold[port] = 0;
    end
    clear_watch();
    for (int read = 0; read < Reads; read++) begin
      read_phase[read] = ReadFree;
    end
    issued = releases;
    release_clear_warp.delete();
    release_clear_reg.delete();
    port_valid = '0;
    port_payload = '0;
    collect_rfc_lookup_valid = '0;
    collect_rfc_lookup_slot = '0;
    collect_rfc_lookup_reg = '0;
    sched_rfc_bind_valid = 1'b0;
    sched_rfc_bind_slot = '0;
    sched_rfc_bind_warp = '0;
    sched_rfc_flush_valid = 1'b0;
    sched_rfc_flush_drop = 1'b0;
    sched_rfc_flush_slot = '0;
    sched_slot_valid = '0;
    sched_slot_warp = '0;
    sched_issue_valid = 1'b0;
    sched_issue = '0;
    sched_warp_active = '0;
    sched_warp_slot = '0;
    bank_read_valid = '0;
    bank_read_row = '0;
  endtask

  task automatic clear_watch();
    for (int bus = 0; bus < ResultBuses; bus++) begin
      bus_queue[bus].delete();
      bus_last[bus]   = '0;
      bus_leave[bus]  = -1;
      write_last[bus] = '0;
    end
    for (int slot = 0; slot < ActiveSlots; slot++) begin
      for (int register_index = 0; register_index < Regs; register_index++) begin
        install_cycle[slot][register_index] = -1;
        install_warp[slot][register_index] = -1;
        evict_cycle[slot][register_index] = -1;
        evict_warp[slot][register_index] = -1;
      end
      install_any_cycle[slot] = -1;
      install_any_bus[slot] = -1;
      flush_end_cycle[slot] = -1;
      flush_end_regs[slot] = '0;
      flush_rise_cycle[slot] = -1;
      flush_rise_warp[slot] = -1;
      bind_cycle[slot] = -1;
      bind_warp[slot] = -1;
      valid_last[slot] = '0;
      regs_last[slot] = '0;
      flushing_last[slot] = 1'b0;
      bound_last[slot] = 1'b0;
    end
    for (int bank = 0; bank < NumBanks; bank++) begin
      flush_take[bank].delete();
    end
  endtask

  // scoreboard answers by tag, from the results offered at the ports
  task automatic answer_lookups();
    sb_squash = '0;
    for (int warp = 0; warp < W; warp++) begin
      for (int entry = 0; entry < PendingEntries; entry++) begin
        sb_squash[warp][entry] = stub_valid[warp][entry] && stub_squashed[warp][entry];
      end
    end
    for (int port = 0; port < Ports; port++) begin
      int warp;
      int entry;
      warp = int'(port_payload[port].tag.warp) % W;
      entry = int'(port_payload[port].tag.entry);
      sb_wb_lookup_dst_valid[port] = stub_valid[warp][entry];
      sb_wb_lookup_dst_predicate[port] = stub_predicate[warp][entry];
      sb_wb_lookup_dst[port] = reg_idx_t'(stub_dst[warp][entry]);
      sb_wb_lookup_hint[port] = hint_t'(stub_hint[warp][entry]);
    end
  endtask

  // one instruction into its port queue, as one or two transfers
  task automatic issue_write(int port, int warp, int register_index, int hint, bit predicate,
                             lane_mask_t mask, bit poison, bit squash);
    int entry;
    entry = -1;
    for (int candidate = 0; candidate < PendingEntries; candidate++) begin
      if (entry < 0 && !stub_valid[warp][candidate]) begin
        entry = candidate;
      end
    end
    if (entry < 0) begin
      return;
    end
    stub_valid[warp][entry] = 1'b1;
    stub_epoch[warp][entry] = drop_epoch[warp];
    stub_predicate[warp][entry] = predicate;
    stub_squashed[warp][entry] = squash;
    stub_dst[warp][entry] = register_index;
    stub_hint[warp][entry] = hint;
    stub_port[warp][entry] = port;
    stub_mask[warp][entry] = mask;
    for (int lane = 0; lane < NumLanes; lane++) begin
      stub_data[warp][entry][lane] = $urandom;
    end
    stub_pred[warp][entry] = $urandom;
    stub_poison[warp][entry] = '0;
    stub_accepted[warp][entry] = 0;
    stub_transfers[warp][entry] = HalfRate ? 2 : 1;
    transfer_accept[warp][entry] = '{-1, -1};
    transfer_leave[warp][entry] = '{-1, -1};
    transfer_left[warp][entry] = 0;
    squash_cycle[warp][entry] = -1;
    if (predicate) begin
      pred_pending[warp][register_index] = 1'b1;
    end else begin
      reg_pending[warp][register_index] = 1'b1;
    end
    for (int half = 0; half < stub_transfers[warp][entry]; half++) begin
      result_t result;
      result = '0;
      result.tag.partition = 1'b0;
      result.tag.warp = warp_id_t'(warp);
      result.tag.entry = entry_id_t'(entry);
      result.tag.half = half[0];
      result.poison = poison && (HalfRate ? pick(2) == half : 1'b1);
      stub_poison[warp][entry][half] = result.poison;
      if (HalfRate) begin
        result.mask[HalfLanes-1:0] = mask[half*HalfLanes+:HalfLanes];
        result.pred_value[HalfLanes-1:0] = stub_pred[warp][entry][half*HalfLanes+:HalfLanes];
        for (int lane = 0; lane < HalfLanes; lane++) begin
          result.data[lane*DataWidth+:DataWidth] = stub_data[warp][entry][half*HalfLanes+lane];
        end
      end else begin
        result.mask = mask;
        result.pred_value = stub_pred[warp][entry];
        for (int lane = 0; lane < NumLanes; lane++) begin
          result.data[lane*DataWidth+:DataWidth] = stub_data[warp][entry][lane];
        end
      end
      port_queue[port].push_back(result);
    end
    issued++;
  endtask

  // release of a finished result
  task automatic take_release(int bus);
    int warp;
    int entry;
    bit expected_poison;
    lane_mask_t written;
    warp  = int'(wb_sb_release_tag[bus].warp);
    entry = int'(wb_sb_release_tag[bus].entry);
    releases++;
    if (!stub_valid[warp][entry]) begin
      $display("ERROR: cycle %0d: release of unknown tag warp %0d entry %0d on bus %0d", cycle,
               warp, entry, bus);
      errors++;
      return;
    end
    if (port_bus(stub_port[warp][entry]) != bus) begin
      $display("ERROR: cycle %0d: warp %0d entry %0d released on bus %0d", cycle, warp, entry, bus);
      errors++;
    end
    if (stub_accepted[warp][entry] != stub_transfers[warp][entry]) begin
      $display("ERROR: cycle %0d: warp %0d entry %0d released before all halves arrived", cycle,
               warp, entry);
      errors++;
    end
    expected_poison = !stub_squashed[warp][entry] && |stub_poison[warp][entry];
    if (wb_sb_release_poison[bus] != expected_poison) begin
      $display("ERROR: cycle %0d: warp %0d entry %0d poison %0b, expected %0b", cycle, warp, entry,
               wb_sb_release_poison[bus], expected_poison);
      errors++;
    end
    if (stub_predicate[warp][entry]) begin
      pred_pending[warp][stub_dst[warp][entry]] = 1'b0;
    end else begin
      // a write issued before its warp's registers were dropped leaves nothing to check
      if (stub_epoch[warp][entry] == drop_epoch[warp]) begin
        written = stub_mask[warp][entry];
        if (HalfRate) begin
          for (int half = 0; half < 2; half++) begin
            if (stub_poison[warp][entry][half] || dropped(warp, entry, half)) begin
              written[half*HalfLanes+:HalfLanes] = '0;
            end
          end
        end else if (stub_poison[warp][entry][0] || dropped(warp, entry, 0)) begin
          written = '0;
        end
        for (int lane = 0; lane < NumLanes; lane++) begin
          if (written[lane]) begin
            model_value[warp][stub_dst[warp][entry]][lane] = stub_data[warp][entry][lane];
          end
        end
        model_known[warp][stub_dst[warp][entry]] |= written;
      end
      release_clear_warp.push_back(warp);
      release_clear_reg.push_back(stub_dst[warp][entry]);
    end
    stub_valid[warp][entry] = 1'b0;
  endtask

  // A squash that arrives after a transfer has left stage 1 does not drop it, so at half rate
  // a squash between the halves leaves the first half written.
  function automatic bit dropped(int warp, int entry, int half);
    return stub_squashed[warp][entry] &&
        (squash_cycle[warp][entry] < 0 || transfer_leave[warp][entry][half] < 0 ||
         squash_cycle[warp][entry] <= transfer_leave[warp][entry][half]);
  endfunction

  function automatic int slot_of(rfc_entry_mask_t mask);
    for (int slot = 0; slot < ActiveSlots; slot++) begin
      if (mask[slot] != '0) begin
        return slot;
      end
    end
    return -1;
  endfunction

  function automatic bit falls_within(int event_cycle, int first, int last);
    return event_cycle >= 0 && event_cycle >= first && event_cycle <= last;
  endfunction

  // head entered stage 1 last cycle
  task automatic enter_stage1(int bus, transfer_t head);
    int first;
    first = cycle - 1;
    if (head.slot >= 0 && bus_leave[bus] == first - 1 && bus_last[bus].tag.warp == head.tag.warp &&
        bus_last[bus].tag.entry != head.tag.entry && head.accept <= first - 2 &&
        install_any_cycle[head.slot] == first && install_any_bus[head.slot] != bus) begin
      aimed["prep_head_install"]++;
    end
  endtask

  // head left stage 1 last cycle
  task automatic leave_stage1(input int bus, input transfer_t head, input int first,
                              output bit released);
    int warp;
    int entry;
    int last;
    int slot;
    int register_index;
    warp = int'(head.tag.warp);
    entry = int'(head.tag.entry);
    last = cycle - 1;
    slot = head.slot;
    released = 1'b0;
    transfer_leave[warp][entry][head.tag.half] = last;
    transfer_left[warp][entry]++;
    if (stub_valid[warp][entry] && transfer_left[warp][entry] == stub_transfers[warp][entry]) begin
      released = 1'b1;
      if (!wb_sb_release_valid[bus] || wb_sb_release_tag[bus].warp != head.tag.warp ||
          wb_sb_release_tag[bus].entry != head.tag.entry) begin
        $display("ERROR: cycle %0d: warp %0d entry %0d left stage 1 on bus %0d, no release", cycle,
                 warp, entry, bus);
        errors++;
      end
    end
    if (falls_within(squash_cycle[warp][entry], head.accept + 1, last)) begin
      aimed["prep_squash_late"]++;
    end
    if (slot < 0 || !stub_valid[warp][entry] || stub_predicate[warp][entry]) begin
      return;
    end

    register_index = stub_dst[warp][entry];
    if (install_warp[slot][register_index] == warp && falls_within(
            install_cycle[slot][register_index] + 1, first, last
        )) begin
      aimed["prep_install_before"]++;
    end
    if (evict_warp[slot][register_index] == warp && falls_within(
            evict_cycle[slot][register_index] + 1, first, last
        )) begin
      aimed["prep_evict_before"]++;
    end
    if (flush_end_regs[slot][register_index] && falls_within(
            flush_end_cycle[slot] + 1, first, last
        )) begin
      aimed["prep_flush_end_before"]++;
    end
    if (flush_rise_warp[slot] == warp && falls_within(
            flush_rise_cycle[slot], head.accept + 1, first
        )) begin
      aimed["prep_demote_before"]++;
    end
    if (flush_rise_warp[slot] == warp && bind_warp[slot] != warp && falls_within(
            bind_cycle[slot], flush_rise_cycle[slot], last
        ) && first - bind_cycle[slot] <= 4) begin
      aimed["prep_rebind_behind"]++;
    end

    // victim bank taken by a flush
    if (|wb_rfc_write_s2[bus].install) begin
      for (int bank = 0; bank < NumBanks; bank++) begin
        if (wb_rfc_evict_s2[bank].valid &&
            |(wb_rfc_evict_s2[bank].entry & wb_rfc_write_s2[bus].install)) begin
          foreach (flush_take[bank][index]) begin
            if (falls_within(flush_take[bank][index], first, last - 1)) begin
              aimed["prep_flush_victim_bank"]++;
            end
          end
        end
      end
    end
  endtask

  // A head without a stall report has left stage 1, so its release is due in this cycle.
  task automatic watch_stage1();
    for (int bus = 0; bus < ResultBuses; bus++) begin
      bit released;
      released = 1'b0;
      if (bus == BusSfuMedia) begin
        continue;
      end
      if (bus_queue[bus].size() != 0) begin
        transfer_t head;
        int first;
        head  = bus_queue[bus][0];
        first = head.accept + 1 > bus_leave[bus] + 1 ? head.accept + 1 : bus_leave[bus] + 1;
        if (first == cycle - 1) begin
          enter_stage1(bus, head);
        end
        if (first <= cycle - 1 && !wb_sb_stall_valid[bus]) begin
          leave_stage1(bus, head, first, released);
          void'(bus_queue[bus].pop_front());
          bus_leave[bus] = cycle - 1;
          bus_last[bus]  = head;
        end else if (wb_sb_stall_valid[bus] &&
                     (first > cycle - 1 || wb_sb_stall_tag[bus] != head.tag)) begin
          $display("ERROR: cycle %0d: stall report on bus %0d is not for its stage-1 head", cycle,
                   bus);
          errors++;
        end
      end else if (wb_sb_stall_valid[bus]) begin
        $display("ERROR: cycle %0d: stall report on bus %0d with no result", cycle, bus);
        errors++;
      end
      if (wb_sb_release_valid[bus] && !released) begin
        $display("ERROR: cycle %0d: release on bus %0d with no result leaving stage 1", cycle, bus);
        errors++;
      end
    end
  endtask

  // cache events of this cycle
  task automatic watch_cache();
    rfc_entry_mask_t installed;
    installed = '0;
    for (int bus = 0; bus < ResultBuses; bus++) begin
      if (|wb_rfc_write_s2[bus].install) begin
        installed |= wb_rfc_write_s2[bus].install;
      end
    end

    // installs and two-bus pairs
    for (int bus = 0; bus < ResultBuses; bus++) begin
      rfc_write_t write;
      int slot;
      write = wb_rfc_write_s2[bus];
      if (write.entry == '0) begin
        continue;
      end
      slot = slot_of(write.entry);
      if (write.install != '0) begin
        if (int'(write.register_index) < Regs) begin
          install_cycle[slot][write.register_index] = cycle;
          install_warp[slot][write.register_index]  = bind_warp[slot];
        end
        install_any_cycle[slot] = cycle;
        install_any_bus[slot]   = bus;
      end
      for (int other = 0; other < ResultBuses; other++) begin
        if ((other != bus || HalfRate) && write_last[other].install != '0 &&
            write.install == '0 && write_last[other].install == write.entry &&
            write_last[other].register_index == write.register_index &&
            int'(write.register_index) == watched_register) begin
          aimed["prep_alloc_then_hit"]++;
        end
        if (other != bus && write_last[other].entry != '0 && slot_of(
                write_last[other].entry
            ) == slot) begin
          if (write_last[other].install != '0 && write.install != '0) begin
            aimed["prep_alloc_then_alloc"]++;
          end
          if (write_last[other].install == '0 && write.install != '0) begin
            aimed["prep_hit_then_alloc"]++;
          end
        end
      end
    end
    for (int bus = 0; bus < ResultBuses; bus++) begin
      write_last[bus] = wb_rfc_write_s2[bus];
    end

    // victim and flush evictions
    for (int bank = 0; bank < NumBanks; bank++) begin
      if (wb_rfc_evict_s2[bank].valid) begin
        int slot;
        int way;
        slot = 0;
        way  = 0;
        for (int entry_slot = 0; entry_slot < ActiveSlots; entry_slot++) begin
          for (int entry_way = 0; entry_way < RfcEntries; entry_way++) begin
            if (wb_rfc_evict_s2[bank].entry[entry_slot][entry_way]) begin
              slot = entry_slot;
              way  = entry_way;
            end
          end
        end
        if (installed[slot][way]) begin
          if (int'(rfc_wb_entry[slot][way].register_index) < Regs) begin
            evict_cycle[slot][rfc_wb_entry[slot][way].register_index] = cycle;
            evict_warp[slot][rfc_wb_entry[slot][way].register_index]  = bind_warp[slot];
          end
        end else begin
          flush_take[bank].push_back(cycle - 1);
          if (flush_take[bank].size() > 16) begin
            void'(flush_take[bank].pop_front());
          end
        end
      end
    end

    for (int slot = 0; slot < ActiveSlots; slot++) begin
      logic [RfcEntries-1:0] valid;
      logic [Regs-1:0] regs;
      regs = '0;
      for (int way = 0; way < RfcEntries; way++) begin
        valid[way] = rfc_wb_entry[slot][way].valid;
        if (valid[way] && int'(rfc_wb_entry[slot][way].register_index) < Regs) begin
          regs[rfc_wb_entry[slot][way].register_index] = 1'b1;
        end
      end
      if (valid_last[slot] != '0 && valid == '0) begin
        flush_end_cycle[slot] = cycle - 1;
        flush_end_regs[slot]  = regs_last[slot];
      end
      if (rfc_sched_slot_flushing[slot] && !flushing_last[slot]) begin
        flush_rise_cycle[slot] = cycle;
        flush_rise_warp[slot]  = bind_warp[slot];
      end
      if (rfc_wb_slot_bound[slot] &&
          (!bound_last[slot] || int'(rfc_wb_slot_warp[slot]) != bind_warp[slot])) begin
        bind_cycle[slot] = cycle;
        bind_warp[slot]  = int'(rfc_wb_slot_warp[slot]);
      end
      valid_last[slot] = valid;
      regs_last[slot] = regs;
      flushing_last[slot] = rfc_sched_slot_flushing[slot];
      bound_last[slot] = rfc_wb_slot_bound[slot];
    end
  endtask

  task automatic take_predicate(int port);
    int warp;
    int index;
    bit found;
    warp  = int'(wb_simt_pred_warp[port]);
    index = int'(wb_simt_pred_index[port]);
    found = 1'b0;
    for (int entry = 0; entry < PendingEntries; entry++) begin
      if (stub_valid[warp][entry] && stub_predicate[warp][entry] && stub_dst[warp][entry] == index &&
          !stub_squashed[warp][entry] && port_bus(
              stub_port[warp][entry]
          ) == port) begin
        lane_mask_t expected;
        expected = stub_mask[warp][entry];
        if (HalfRate) begin
          expected = wb_simt_pred_mask[port][HalfLanes-1:0] != '0 ?
              {{HalfLanes{1'b0}}, expected[HalfLanes-1:0]} : {expected[NumLanes-1:HalfLanes], {HalfLanes{1'b0}}};
        end
        found = 1'b1;
        if (wb_simt_pred_mask[port] != expected ||
            ((wb_simt_pred_value[port] ^ stub_pred[warp][entry]) & wb_simt_pred_mask[port]) != '0) begin
          $display("ERROR: cycle %0d: predicate write of warp %0d P%0d wrong", cycle, warp, index);
          errors++;
        end
        predicates_checked++;
      end
    end
    if (!found) begin
      $display("ERROR: cycle %0d: predicate write of warp %0d P%0d not expected", cycle, warp,
               index);
      errors++;
    end
  endtask

  task automatic check_read(int read, int bank);
    int warp;
    int register_index;
    warp = read_warp[read];
    register_index = read_reg[read];
    for (int lane = 0; lane < NumLanes; lane++) begin
      logic [DataWidth-1:0] value;
      value = read_captured[read][lane] ? read_data[read][lane] :
          bank_read_data[bank][lane*DataWidth+:DataWidth];
      if (read_need[read][lane] && model_known[warp][register_index][lane]) begin
        checks++;
        if (value != model_value[warp][register_index][lane]) begin
          $display(
              "ERROR: cycle %0d: warp %0d r%0d lane %0d read %08x, last written %08x (rfc %0b)",
              cycle, warp, register_index, lane, value, model_value[warp][register_index][lane],
              read_captured[read][lane]);
          errors++;
        end
      end
    end
    reg_readers[warp][register_index]--;
    read_phase[read] = ReadFree;
  endtask

  function automatic bit readable(int warp, int register_index);
    return warp_state[warp] != WarpFlushing && !reg_pending[warp][register_index];
  endfunction

  function automatic int free_read();
    for (int read = 0; read < Reads; read++) begin
      if (read_phase[read] == ReadFree) begin
        return read;
      end
    end
    return -1;
  endfunction

  function automatic bit start_read(int warp, int register_index, lane_mask_t need, int port);
    int read;
    read = free_read();
    if (read < 0 || !readable(warp, register_index)) begin
      return 1'b0;
    end
    if (warp_state[warp] == WarpActive) begin
      port = -1;
      for (int candidate = 0; candidate < NumSources; candidate++) begin
        if (port < 0 && !lookup_used[candidate]) begin
          port = candidate;
        end
      end
      if (port < 0) begin
        return 1'b0;
      end
      lookup_used[port] = 1'b1;
    end
    read_phase[read] = ReadLookup;
    read_warp[read] = warp;
    read_reg[read] = register_index;
    read_need[read] = need;
    read_port[read] = port;
    read_age[read] = cycle;
    read_captured[read] = '0;
    reg_readers[warp][register_index]++;
    if (warp_state[warp] == WarpActive && port >= 0) begin
      collect_rfc_lookup_valid[port] = 1'b1;
      collect_rfc_lookup_slot[port]  = slot_id_t'(warp_slot[warp]);
      collect_rfc_lookup_reg[port]   = reg_idx_t'(register_index);
    end else begin
      read_port[read] = -1;
    end
    return 1'b1;
  endfunction

  task automatic promote(int warp);
    for (int slot = 0; slot < ActiveSlots; slot++) begin
      if (warp_state[warp] == WarpIdle && slot_owner[slot] < 0 && rfc_sched_slot_clean[slot] &&
          !sched_rfc_bind_valid) begin
        slot_owner[slot] = warp;
        warp_state[warp] = WarpActive;
        warp_slot[warp] = slot;
        warp_promote_cycle[warp] = cycle;
        sched_rfc_bind_valid = 1'b1;
        sched_rfc_bind_slot = slot_id_t'(slot);
        sched_rfc_bind_warp = warp_id_t'(warp);
        sched_slot_valid[slot] = 1'b1;
        sched_slot_warp[slot] = warp_id_t'(warp);
        sched_warp_active[warp] = 1'b1;
        sched_warp_slot[warp] = slot_id_t'(slot);
      end
    end
  endtask

  // a drop stands for a warp whose lanes have all exited, so its values are gone
  task automatic demote(int warp, bit drop = 1'b0);
    if (warp_state[warp] != WarpActive || sched_rfc_flush_valid || warp_promote_cycle[warp] == cycle) begin
      return;
    end
    warp_state[warp] = WarpFlushing;
    warp_flush_cycle[warp] = cycle;
    sched_rfc_flush_valid = 1'b1;
    sched_rfc_flush_slot = slot_id_t'(warp_slot[warp]);
    sched_rfc_flush_drop = drop;
    if (drop) begin
      drops++;
      drop_epoch[warp]++;
      for (int register_index = 0; register_index < Regs; register_index++) begin
        model_known[warp][register_index] = '0;
      end
    end
    sched_slot_valid[warp_slot[warp]] = 1'b0;
    sched_warp_active[warp] = 1'b0;
  endtask

  task automatic touch(int warp, bit with_sources);
    if (warp_state[warp] != WarpActive) begin
      return;
    end
    sched_issue_valid = 1'b1;
    sched_issue = '0;
    sched_issue.warp = warp_id_t'(warp);
    sched_issue.slot = slot_id_t'(warp_slot[warp]);
    sched_issue.slot_valid = 1'b1;
    if (with_sources) begin
      for (int source = 0; source < NumSources; source++) begin
        sched_issue.inst.src_valid[source] = chance(50);
        sched_issue.inst.src[source] = reg_idx_t'(pick(Regs));
        sched_issue.inst.src_hint[source] = hint_t'(pick(8));
      end
    end
  endtask

  function automatic bit quiet();
    for (int warp = 0; warp < W; warp++) begin
      for (int entry = 0; entry < PendingEntries; entry++) begin
        if (stub_valid[warp][entry]) begin
          return 1'b0;
        end
      end
    end
    for (int port = 0; port < Ports; port++) begin
      if (port_queue[port].size() != 0 || port_valid[port]) begin
        return 1'b0;
      end
    end
    for (int read = 0; read < Reads; read++) begin
      if (read_phase[read] != ReadFree) begin
        return 1'b0;
      end
    end
    return release_clear_warp.size() == 0;
  endfunction

  function automatic bit any_flushing();
    for (int warp = 0; warp < Warps; warp++) begin
      if (warp_state[warp] == WarpFlushing) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // random traffic of one cycle
  task automatic random_cycle();
    int hot;
    hot = pick(Warps);
    if (chance(6)) begin
      promote(pick(Warps));
    end
    if (chance(2)) begin
      int victim;
      victim = pick(Warps);
      demote(victim, chance(25));
    end
    if (ctrl.rfc_enable ? chance(0) || (cycle % 2500 == 1200) : chance(4)) begin
      ctrl.rfc_enable = !ctrl.rfc_enable;
    end
    if (chance(60)) begin
      touch(pick(Warps), 1'b1);
    end
    for (int attempt = 0; attempt < 3; attempt++) begin
      if (chance(55)) begin
        int warp;
        int port;
        int register_index;
        bit predicate;
        lane_mask_t mask;
        int hint;
        warp = chance(50) ? hot : pick(Warps);
        port = pick(Ports);
        predicate = port <= PortFmaIndex && chance(10);
        register_index = predicate ? pick(NumPredicates - 1) : pick(Regs);
        case (pick(
            20
        ))
          0: mask = '0;
          1, 2, 3, 4: mask = $urandom;
          5: mask = {{HalfLanes{1'b0}}, {HalfLanes{1'b1}}};
          default: mask = '1;
        endcase
        hint = chance(15) ? 0 : (chance(20) ? 7 : pick(8));
        if (warp_state[warp] == WarpActive && !rfc_sched_slot_flushing[warp_slot[warp]] &&
            (predicate ? !pred_pending[warp][register_index] :
             !reg_pending[warp][register_index] && reg_readers[warp][register_index] == 0) &&
            port_queue[port].size() < 4) begin
          issue_write(port, warp, register_index, hint, predicate, mask, chance(3), chance(4));
        end
      end
    end
    for (int port = 0; port < NumSources; port++) begin
      if (chance(45)) begin
        lane_mask_t need;
        need = chance(70) ? '1 : $urandom;
        void'(start_read(chance(50) ? hot : pick(Warps), pick(Regs), need, port));
      end
    end
  endtask

  // scripted steps, run until a wait
  task automatic script_cycle();
    while (script.size() != 0) begin
      command_t command;
      command = script[0];
      case (command.kind)
        CmdPromote: begin
          promote(command.warp);
          if (warp_state[command.warp] != WarpActive) begin
            return;
          end
        end
        CmdDemote: begin
          if (sched_rfc_flush_valid) begin
            return;
          end
          demote(command.warp);
        end
        CmdWrite: begin
          if (reg_pending[command.warp][command.register_index] ||
              reg_readers[command.warp][command.register_index] != 0) begin
            return;
          end
          issue_write(command.port, command.warp, command.register_index, command.hint, 1'b0, '1,
                      1'b0, 1'b0);
        end
        CmdWriteAgain: begin
          if (reg_readers[command.warp][command.register_index] != 0) begin
            return;
          end
          issue_write(command.port, command.warp, command.register_index, command.hint, 1'b0, '1,
                      1'b0, 1'b0);
        end
        CmdGap:  port_gap[command.port] = command.hint;
        CmdSquash: begin
          int entry;
          entry = -1;
          for (int candidate = 0; candidate < PendingEntries; candidate++) begin
            if (stub_valid[command.warp][candidate] && !stub_predicate[command.warp][candidate] &&
                stub_dst[command.warp][candidate] == command.register_index) begin
              entry = candidate;
            end
          end
          if (entry >= 0) begin
            if (transfer_accept[command.warp][entry][0] < 0 ||
                cycle < transfer_accept[command.warp][entry][0] + command.hint) begin
              return;
            end
            stub_squashed[command.warp][entry] = 1'b1;
            squash_cycle[command.warp][entry]  = cycle;
          end
        end
        CmdTouch: begin
          if (sched_issue_valid) begin
            return;
          end
          touch(command.warp, 1'b0);
        end
        CmdWait: begin
          if (wait_cycles == 0) begin
            wait_cycles = command.hint;
          end
          wait_cycles--;
          if (wait_cycles > 0) begin
            return;
          end
        end
        CmdQuiet: begin
          if (!quiet()) begin
            return;
          end
        end
        CmdIdleWait: begin
          if (any_flushing()) begin
            return;
          end
        end
        CmdReadAll: begin
          bit pending;
          pending = 1'b0;
          for (int register_index = 0; register_index < Regs; register_index++) begin
            if (model_known[command.warp][register_index] != '0 &&
                reg_readers[command.warp][register_index] == 0 && command.port >= 0 &&
                (command.port & (1 << register_index)) != 0) begin
              pending = 1'b1;
              if (start_read(command.warp, register_index, '1, 0)) begin
                script[0].port = script[0].port & ~(1 << register_index);
              end
            end
          end
          if (pending) begin
            return;
          end
        end
        default: ;
      endcase
      void'(script.pop_front());
    end
  endtask

  // one cycle of the testbench, between two rising edges
  task automatic step();
    // pulses and lookups of the last cycle
    sched_rfc_bind_valid = 1'b0;
    sched_rfc_flush_valid = 1'b0;
    sched_rfc_flush_drop = 1'b0;
    sched_issue_valid = 1'b0;
    collect_rfc_lookup_valid = '0;
    lookup_used = '0;
    bank_read_valid = '0;

    // registers released last cycle become readable
    while (release_clear_warp.size() != 0) begin
      reg_pending[release_clear_warp[0]][release_clear_reg[0]] = 1'b0;
      void'(release_clear_warp.pop_front());
      void'(release_clear_reg.pop_front());
    end

    // outputs of this cycle
    watch_stage1();
    watch_cache();
    for (int port = 0; port < PredPorts; port++) begin
      if (wb_simt_pred_valid[port]) begin
        take_predicate(port);
      end
    end
    for (int bus = 0; bus < ResultBuses; bus++) begin
      if (wb_sb_release_valid[bus]) begin
        take_release(bus);
      end
    end
    if (int'(wb_event_bank_writes) == NumBanks) begin
      four_write_cycles++;
    end
    if (int'(wb_event_bank_writes) > max_bank_writes) begin
      max_bank_writes = int'(wb_event_bank_writes);
    end
    evictions += int'(rfc_event_evictions);
    allocations += int'(rfc_event_allocation);

    // bank data of reads issued last cycle
    for (int read = 0; read < Reads; read++) begin
      if (read_phase[read] == ReadBankData) begin
        check_read(read, row_of(read_warp[read], read_reg[read]) % NumBanks);
      end
    end

    // flushes that have ended
    for (int warp = 0; warp < Warps; warp++) begin
      if (warp_state[warp] == WarpFlushing && cycle > warp_flush_cycle[warp] &&
          rfc_sched_slot_clean[warp_slot[warp]]) begin
        warp_state[warp] = WarpIdle;
        slot_owner[warp_slot[warp]] = -1;
      end
    end

    // accepted transfers leave the ports
    for (int port = 0; port < Ports; port++) begin
      if (port_accept[port]) begin
        result_t   sent;
        transfer_t transfer;
        sent = port_payload[port];
        transfer.tag = sent.tag;
        transfer.accept = cycle - 1;
        transfer.slot = -1;
        stub_accepted[sent.tag.warp][sent.tag.entry]++;
        transfer_accept[sent.tag.warp][sent.tag.entry][sent.tag.half] = cycle - 1;
        if (warp_state[sent.tag.warp] == WarpActive ||
            flush_rise_warp[warp_slot[sent.tag.warp]] == int'(sent.tag.warp)) begin
          transfer.slot = warp_slot[sent.tag.warp];
        end
        if (port_bus(port) != BusSfuMedia) begin
          bus_queue[port_bus(port)].push_back(transfer);
        end
        if (port_gap[port] != 0) begin
          port_hold[port] = port_gap[port];
          port_gap[port]  = 0;
        end
        port_valid[port] = 1'b0;
      end
    end

    // new stimulus, with a result and a lookup in the first cycle after a reset
    if (first_after_reset) begin
      first_after_reset = 1'b0;
      promote(0);
      issue_write(PortAluIndex, 0, 1, 2, 1'b0, '1, 1'b0, 1'b0);
      void'(start_read(0, 2, '1, 0));
    end
    if (random_traffic) begin
      random_cycle();
    end else begin
      script_cycle();
    end

    for (int port = 0; port < Ports; port++) begin
      if (port_hold[port] != 0) begin
        port_hold[port]--;
      end else if (!port_valid[port] && port_queue[port].size() != 0 && (!random_traffic || chance(
              70
          ))) begin
        port_valid[port]   = 1'b1;
        port_payload[port] = port_queue[port].pop_front();
      end
      port_accept[port] = port_valid[port] && port_ready[port];
    end

    // bank reads, oldest first per bank, never into a written bank
    for (int bank = 0; bank < NumBanks; bank++) begin
      int oldest;
      oldest = -1;
      for (int read = 0; read < Reads; read++) begin
        if (read_phase[read] == ReadBankWait && row_of(
                read_warp[read], read_reg[read]
            ) % NumBanks == bank && (oldest < 0 || read_age[read] < read_age[oldest])) begin
          oldest = read;
        end
      end
      if (oldest >= 0 && !wb_collect_bank_busy[bank]) begin
        bank_read_valid[bank] = 1'b1;
        bank_read_row[bank] = bank_row_t'(row_of(read_warp[oldest], read_reg[oldest]) / NumBanks);
        read_phase[oldest] = ReadBankData;
      end
    end

    answer_lookups();
    #1;

    // capture of the lookups of this cycle
    for (int read = 0; read < Reads; read++) begin
      if (read_phase[read] == ReadLookup) begin
        if (read_port[read] >= 0) begin
          read_captured[read] = rfc_collect_hit_mask[read_port[read]];
          for (int lane = 0; lane < NumLanes; lane++) begin
            read_data[read][lane] = rfc_collect_data[read_port[read]][lane*DataWidth+:DataWidth];
          end
        end
        if ((read_need[read] & ~read_captured[read]) == '0) begin
          check_read(read, 0);
        end else begin
          read_phase[read] = ReadBankWait;
        end
      end
    end
  endtask

  task automatic apply_reset(int cycles);
    rst_n = 1'b0;
    clear_state();
    for (int count = 0; count < cycles; count++) begin
      @(negedge clk);
      cycle++;
      if (port_ready != '0) begin
        $display("ERROR: ready asserted in reset");
        errors++;
      end
    end
    rst_n = 1'b1;
  endtask

  task automatic add(command_e kind, int warp = 0, int register_index = 0, int port = 0,
                     int hint = 0);
    command_t command;
    command.kind = kind;
    command.warp = warp;
    command.register_index = register_index;
    command.port = port;
    command.hint = hint;
    script.push_back(command);
  endtask

  task automatic add_fill(int warp, int dead_register, int first_register);
    for (
        int register_index = first_register;
        register_index < first_register + RfcEntries;
        register_index++
    ) begin
      add(CmdWrite, warp, register_index, PortAluIndex, register_index == dead_register ? 1 : 7);
    end
    add(CmdQuiet);
    add(CmdTouch, warp);
    add(CmdWait, 0, 0, 0, 1);
  endtask

  task automatic run_script(string name);
    int start;
    start = cycle;
    while (script.size() != 0) begin
      @(negedge clk);
      cycle++;
      step();
      if (cycle - start > 5000) begin
        $display("ERROR: scenario %s stuck at command %0d", name, script[0].kind);
        errors++;
        script.delete();
      end
    end
    $display("tb_rfc: scenario %s done at cycle %0d, %0d results, %0d lane checks, %0d evictions",
             name, cycle, issued, checks, evictions);
  endtask

  task automatic add_delay(int cycles);
    if (cycles > 0) begin
      add(CmdWait, 0, 0, 0, cycles + 1);
    end
  endtask

  // cache, then bank readback
  task automatic add_readback(int warp);
    add(CmdQuiet);
    add(CmdReadAll, warp, 0, 12'hfff);
    add(CmdQuiet);
    add(CmdDemote, warp);
    add(CmdIdleWait);
    add(CmdReadAll, warp, 0, 12'hfff);
    add(CmdQuiet);
  endtask

  task automatic run_aimed(string name, string aim = "");
    int start_count;
    if (aim == "") begin
      aim = name;
    end
    start_count = aimed[aim];
    run_script(name);
    $display("tb_rfc: %s reached its aim %0d times", aim, aimed[aim] - start_count);
    if (aimed[aim] == start_count) begin
      $display("ERROR: %s never reached the timing it aims at", aim);
      errors++;
    end
  endtask

  // The halves of r2 are held apart at half rate. At full rate a second write of r2 is issued
  // while the first is pending, which the scoreboard never allows, because one transfer cannot
  // follow its own install.
  task automatic case_install_before();
    for (int gap = 0; gap < 3; gap++) begin
      add(CmdPromote, 0);
      add(CmdGap, 0, 0, PortAluIndex, gap);
      add(CmdWrite, 0, 2, PortAluIndex, 3);
      if (!HalfRate) begin
        add(CmdWriteAgain, 0, 2, PortAluIndex, 3);
      end
      add_readback(0);
    end
    run_aimed("prep_install_before");
  endtask

  // result behind its register's eviction
  task automatic case_evict_before();
    for (int delay = 0; delay < 4; delay++) begin
      add(CmdPromote, 1);
      add_fill(1, 5, 0);
      add(CmdWrite, 1, 9, PortAluIndex, 3);
      add_delay(delay);
      add(CmdWrite, 1, 5, PortFmaIndex, delay % 2 == 0 ? 3 : 0);
      add_readback(1);
    end
    run_aimed("prep_evict_before");
  endtask

  // late result across a flush end
  task automatic case_flush_end_before();
    for (int delay = 0; delay < 12; delay++) begin
      add(CmdPromote, 2);
      add_fill(2, -1, 0);
      add(CmdDemote, 2);
      add_delay(delay);
      add(CmdWrite, 2, 1, PortAluIndex, 3);
      add(CmdIdleWait);
      add(CmdQuiet);
      add(CmdReadAll, 2, 0, 12'hfff);
      add(CmdQuiet);
    end
    run_aimed("prep_flush_end_before");
  endtask

  // Bank-0 writes on the lsu and sfu buses hold the first alu write, so the second waits in the
  // skid buffer while the fma bus installs r9 over r5.
  task automatic case_head_install();
    for (int delay = 0; delay < 24; delay++) begin
      add(CmdPromote, 3);
      add_fill(3, 5, 0);
      add(CmdWrite, 3, 8, PortAluIndex, 0);
      add(CmdWrite, 3, delay % 2 == 0 ? 5 : 10, PortAluIndex, 3);
      add(CmdWrite, 8, 0, PortLsuIndex, 0);
      if (delay < 12) begin
        add(CmdWrite, 9, 4, PortSfuIndex, 0);
      end
      add_delay(delay % 12 / 2);
      add(CmdWrite, 3, 9, PortFmaIndex, 3);
      add(CmdQuiet);
      add(CmdReadAll, 8, 0, 12'hfff);
      add(CmdReadAll, 9, 0, 12'hfff);
      add_readback(3);
    end
    run_aimed("prep_head_install");
  endtask

  // For the allocation and hit of r9, full rate issues a second write while the first is
  // pending, outside the scoreboard's rules, because one register reaches two buses in no other
  // way. Half rate uses the halves of one write on one bus instead, since halves on two buses
  // would write one entry in the same cycle.
  task automatic case_two_buses();
    for (int delay = 0; delay < 3; delay++) begin
      add(CmdPromote, 4);
      add_fill(4, 5, 0);
      if (HalfRate) begin
        add(CmdGap, 0, 0, PortAluIndex, delay);
        add(CmdWrite, 4, 9, PortAluIndex, 3);
      end else begin
        add(CmdWrite, 4, 9, PortAluIndex, 3);
        add_delay(delay);
        add(CmdWriteAgain, 4, 9, PortFmaIndex, 3);
      end
      add_readback(4);
    end
    watched_register = 9;
    run_aimed("prep_alloc_then_hit");
    watched_register = -1;
    for (int delay = 0; delay < 3; delay++) begin
      add(CmdPromote, 4);
      add_fill(4, 5, 0);
      add(CmdWrite, 4, 10, PortAluIndex, 3);
      add_delay(delay);
      add(CmdWrite, 4, 11, PortFmaIndex, 3);
      add_readback(4);
    end
    run_aimed("prep_alloc_then_alloc");
    for (int delay = 0; delay < 6; delay++) begin
      add(CmdPromote, 4);
      add_fill(4, 0, 0);
      add(CmdWrite, 4, delay < 3 ? 1 : 0, PortAluIndex, delay < 3 ? 3 : 0);
      add_delay(delay % 3);
      add(CmdWrite, 4, 8, PortFmaIndex, 3);
      add_readback(4);
    end
    run_aimed("prep_hit_then_alloc");
  endtask

  // Unbound warps keep bank 0 busy, so the flush of warp 5 takes it only after its wait, against
  // the dirty victim r4 of warp 6.
  task automatic case_flush_victim_bank();
    for (int delay = 0; delay < 12; delay++) begin
      add(CmdPromote, 5);
      add_fill(5, -1, 0);
      add(CmdPromote, 6);
      add_fill(6, 4, 0);
      add(CmdDemote, 5);
      for (int warp = 8; warp < 10; warp++) begin
        for (int register_index = 0; register_index < Regs; register_index += NumBanks) begin
          add(CmdWrite, warp, register_index, PortAluIndex, 0);
        end
      end
      add_delay(delay);
      add(CmdWrite, 6, 9, PortFmaIndex, 3);
      add(CmdIdleWait);
      add(CmdQuiet);
      for (int warp = 5; warp < 10; warp++) begin
        add(CmdReadAll, warp, 0, 12'hfff);
      end
      add_readback(6);
    end
    run_aimed("prep_flush_victim_bank");
  endtask

  // squash after acceptance
  task automatic case_squash_late();
    for (int kind = 0; kind < 3; kind++) begin
      for (int delay = 1; delay < 4; delay++) begin
        int register_index;
        register_index = kind == 0 ? 1 : (kind == 1 ? 9 : 8);
        add(CmdPromote, 7);
        add(CmdWrite, 7, 8, PortAluIndex, 0);
        add(CmdWrite, 7, 9, PortAluIndex, 0);
        add(CmdQuiet);
        add_fill(7, 5, 0);
        add(CmdWrite, 7, register_index, PortAluIndex, kind == 2 ? 0 : 3);
        add(CmdSquash, 7, register_index, 0, delay);
        add_readback(7);
      end
    end
    run_aimed("prep_squash_late");
  endtask

  // demotion behind an accepted result, then a rebind
  task automatic case_demote_rebind();
    int rebind_start;
    add(CmdWrite, 1, 2, PortAluIndex, 0);
    add(CmdQuiet);
    for (int delay = 0; delay < 6; delay++) begin
      add(CmdPromote, 0);
      add_fill(0, -1, 0);
      add(CmdWrite, 0, 1, PortAluIndex, 3);
      add(CmdDemote, 0);
      add(CmdIdleWait);
      add(CmdPromote, 1);
      add(CmdWrite, 1, 2, PortFmaIndex, 3);
      add_delay(delay);
      add(CmdWrite, 0, 2, PortAluIndex, 3);
      add(CmdQuiet);
      add(CmdReadAll, 0, 0, 12'hfff);
      add_readback(1);
    end
    rebind_start = aimed["prep_rebind_behind"];
    run_aimed("prep_demote_rebind", "prep_demote_before");
    $display("tb_rfc: prep_rebind_behind reached its aim %0d times",
             aimed["prep_rebind_behind"] - rebind_start);
    if (aimed["prep_rebind_behind"] == rebind_start) begin
      $display("ERROR: prep_rebind_behind never reached the timing it aims at");
      errors++;
    end
  endtask

  initial begin
    int seed;
    int four_before;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    errors = 0;
    checks = 0;
    cycle = 0;
    wait_cycles = 0;
    random_traffic = 1'b0;
    first_after_reset = 1'b0;
    ctrl = '0;
    ctrl.rfc_enable = 1'b1;
    foreach (aim_names[index]) begin
      aimed[aim_names[index]] = 0;
    end
    watched_register = -1;
    for (int warp = 0; warp < W; warp++) begin
      warp_info[warp] = '0;
      warp_info[warp].reg_base = row_addr_t'(warp * RegStride);
      warp_info[warp].reg_count = RegStride;
    end
    for (int bank = 0; bank < NumBanks; bank++) begin
      for (int row = 0; row < BankRows; row++) begin
        bank_memory[bank][row] = random_row();
      end
    end
    apply_reset(4);

    // two misses of one warp in one cycle, then a hit beside a miss
    add(CmdPromote, 0);
    add_fill(0, -1, 0);
    add(CmdWrite, 0, 6, PortAluIndex, 3);
    add(CmdWrite, 0, 7, PortFmaIndex, 3);
    add(CmdQuiet);
    add(CmdWrite, 0, 0, PortAluIndex, 3);
    add(CmdWrite, 0, 8, PortFmaIndex, 3);
    add(CmdQuiet);
    add(CmdReadAll, 0, 0, 12'hfff);
    add(CmdQuiet);
    run_script("two misses in one cycle");

    // demotion while a hit or an allocation of the warp is in flight
    for (int delay = 0; delay < 5; delay++) begin
      add(CmdPromote, 1);
      add_fill(1, 5, 0);
      add(CmdWrite, 1, 2, PortAluIndex, 4);
      add(CmdWrite, 1, 9, PortFmaIndex, 4);
      add(CmdWait, 0, 0, 0, delay + 1);
      add(CmdDemote, 1);
      add(CmdIdleWait);
      add(CmdQuiet);
      add(CmdReadAll, 1, 0, 12'hfff);
      add(CmdQuiet);
    end
    run_script("demotion with results in flight");

    // an in-place write one cycle ahead of a miss that picks the same entry
    for (int delay = 0; delay < 3; delay++) begin
      add(CmdPromote, 2);
      add_fill(2, 5, 0);
      add(CmdWrite, 2, 5, PortAluIndex, 3);
      add(CmdWait, 0, 0, 0, delay + 1);
      add(CmdWrite, 2, 9, PortFmaIndex, 3);
      add(CmdQuiet);
      add(CmdReadAll, 2, 0, 12'hfff);
      add(CmdQuiet);
      add(CmdDemote, 2);
      add(CmdIdleWait);
      add(CmdReadAll, 2, 0, 12'hfff);
      add(CmdQuiet);
    end
    run_script("write behind an in-place write");

    // four dirty victims in four banks in one cycle, with reads on every bank
    add(CmdPromote, 7);
    add_fill(7, -1, 0);
    add(CmdDemote, 7);
    add(CmdIdleWait);
    for (int warp = 3; warp < 7; warp++) begin
      add(CmdPromote, warp);
      add_fill(warp, warp - 3, 0);
    end
    add(CmdReadAll, 7, 0, 12'h00f);
    add(CmdWrite, 3, 8, PortAluIndex, 3);
    add(CmdWrite, 4, 9, PortFmaIndex, 3);
    add(CmdWrite, 5, 10, PortSfuIndex, 3);
    add(CmdWrite, 6, 11, PortLsuIndex, 3);
    add(CmdQuiet);
    for (int warp = 3; warp < 8; warp++) begin
      add(CmdReadAll, warp, 0, 12'hfff);
    end
    add(CmdQuiet);
    four_before = four_write_cycles;
    run_script("four victims in one cycle");
    if (four_write_cycles == four_before) begin
      $display("ERROR: no cycle with four bank writes in the four-victim scenario");
      errors++;
    end
    for (int warp = 0; warp < Warps; warp++) begin
      add(CmdDemote, warp);
    end
    add(CmdIdleWait);
    add(CmdQuiet);
    run_script("demote all");

    // prepared-compare cases
    case_install_before();
    case_evict_before();
    case_flush_end_before();
    case_head_install();
    case_two_buses();
    case_flush_victim_bank();
    case_squash_late();
    case_demote_rebind();

    // random traffic with two resets in mid-traffic
    random_traffic = 1'b1;
    for (int count = 0; count < RandomCycles; count++) begin
      @(negedge clk);
      cycle++;
      if (count == RandomCycles / 3 || count == 2 * RandomCycles / 3) begin
        apply_reset(3);
        ctrl.rfc_enable   = 1'b1;
        first_after_reset = 1'b1;
      end
      step();
    end

    // drain, flush every slot and read every register from the banks
    random_traffic  = 1'b0;
    ctrl.rfc_enable = 1'b1;
    add(CmdQuiet);
    for (int warp = 0; warp < Warps; warp++) begin
      add(CmdDemote, warp);
    end
    add(CmdIdleWait);
    add(CmdQuiet);
    for (int warp = 0; warp < Warps; warp++) begin
      add(CmdReadAll, warp, 0, 12'hfff);
    end
    add(CmdQuiet);
    run_script("final drain");
    drained = 1'b1;

    $display("tb_rfc: half rate %0b, %0d cycles, %0d results, %0d releases, %0d lane checks",
             HalfRate, cycle, issued, releases, checks);
    $display("tb_rfc: %0d allocations, %0d evictions, %0d predicate writes", allocations,
             evictions, predicates_checked);
    $display("tb_rfc: %0d cycles with four bank writes, %0d dropping flushes", four_write_cycles,
             drops);
    if (errors != 0 || checks == 0 || releases != issued || drops == 0) begin
      $fatal(1, "tb_rfc: FAIL with %0d errors", errors);
    end
    $display("tb_rfc: PASS");
    $finish;
  end

  // optional trace of write-back decisions
  bit trace;
  initial trace = $test$plusargs("trace");
  always @(posedge clk) begin
    if (trace && rst_n) begin
      for (int bus = 0; bus < ResultBuses; bus++) begin
        if (u_wb.head_valid_s1[bus]) begin
          $display(
              "%0d bus %0d warp %0d dst %0d go %0b action %0d entry %h victim %h ready %0b dirty %0b",
              cycle, bus, u_wb.head_s1[bus].tag.warp, u_wb.control_s1[bus].dst, u_wb.go_s1[bus],
              u_wb.action_s1[bus], u_wb.write_entry_s1[bus], u_wb.u_decide.victim_entry_s1[bus],
              u_wb.u_decide.alloc_ready_s1[bus], u_wb.u_decide.victim_dirty_s1[bus]);
        end
      end
    end
  end

  // cycle watchdog
  always @(posedge clk) begin
    if (cycle > CycleLimit) begin
      $fatal(1, "tb_rfc: cycle limit reached");
    end
  end

endmodule
