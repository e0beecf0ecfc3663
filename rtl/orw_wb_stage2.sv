module orw_wb_stage2
  import orw_pkg::*;
  import orw_rfcwb_pkg::*;
#(
    parameter bit HalfRate = 1'b0,
    parameter int Lanes    = NumLanes,
    parameter int Slots    = ActiveSlots,
    parameter int Ways     = RfcEntries
) (
    input logic clk,
    input logic rst_n,

    // stage-1 heads and decision
    input logic        [ResultBuses-1:0]                            head_valid_s1,
    input wb_control_t [ResultBuses-1:0]                            control_s1,
    input result_t     [ResultBuses-1:0]                            head_s1,
    input lane_mask_t  [ResultBuses-1:0]                            mask_s1,
    input lane_mask_t  [ResultBuses-1:0]                            pred_s1,
    input logic        [ResultBuses-1:0]                            go_s1,
    input wb_action_e  [ResultBuses-1:0]                            action_s1,
    input logic        [ResultBuses-1:0][      Slots-1:0][Ways-1:0] write_entry_s1,
    input logic        [ResultBuses-1:0][      Slots-1:0][Ways-1:0] install_entry_s1,
    input logic        [ResultBuses-1:0]                            release_s1,
    input logic        [ResultBuses-1:0]                            poison_s1,
    input bank_write_t [   NumBanks-1:0]                            bank_write_s1,
    input logic        [   NumBanks-1:0][ResultBuses-1:0]           bank_bus_s1,
    input rfc_evict_t  [   NumBanks-1:0]                            evict_s1,

    // stage 2 as registered, for stage 1 and the halves seen
    output logic     [ResultBuses-1:0] valid_s2,
    output reg_idx_t [ResultBuses-1:0] dst_s2,
    output tag_t     [ResultBuses-1:0] tag_s2,
    output logic     [ResultBuses-1:0] release_s2,
    output logic     [ResultBuses-1:0] poison_s2,

    // cache entries that stage 2 writes or installs on any bus, and the slots it installs into
    output logic [      Slots-1:0][ Ways-1:0] written_s2,
    output logic [      Slots-1:0][ Ways-1:0] installed_s2,
    output logic [ResultBuses-1:0][Slots-1:0] install_slot_s2,
    output logic [      Slots-1:0]            wb_rfc_install_slot_s2,

    // register-file cache
    output rfc_evict_t [   NumBanks-1:0] wb_rfc_evict_s2,
    input  lane_mask_t [   NumBanks-1:0] rfc_wb_evict_mask_s2,
    input  row_data_t  [   NumBanks-1:0] rfc_wb_evict_data_s2,
    output rfc_write_t [ResultBuses-1:0] wb_rfc_write_s2,
    output row_data_t  [ResultBuses-1:0] wb_rfc_write_data_s2,

    // register banks
    output logic       [NumBanks-1:0][BankGroups-1:0] wb_rf_write_valid,
    output bank_row_t  [NumBanks-1:0][BankGroups-1:0] wb_rf_write_row,
    output lane_mask_t [NumBanks-1:0]                 wb_rf_write_mask,
    output row_data_t  [NumBanks-1:0]                 wb_rf_write_data,
    output logic       [NumBanks-1:0]                 wb_collect_bank_busy,

    // scoreboard release and predicates
    output logic       [ResultBuses-1:0]                wb_sb_release_valid,
    output tag_t       [ResultBuses-1:0]                wb_sb_release_tag,
    output logic       [ResultBuses-1:0]                wb_sb_release_poison,
    output logic       [  PredPorts-1:0]                wb_simt_pred_valid,
    output warp_id_t   [  PredPorts-1:0]                wb_simt_pred_warp,
    output logic       [  PredPorts-1:0][PredWidth-1:0] wb_simt_pred_index,
    output lane_mask_t [  PredPorts-1:0]                wb_simt_pred_mask,
    output lane_mask_t [  PredPorts-1:0]                wb_simt_pred_value,

    output logic [2:0] wb_event_bank_writes
);

  localparam int HalfLanes = Lanes / 2;
  localparam int HalfBits = HalfLanes * DataWidth;

  logic       [ResultBuses-1:0]                  valid_s2_q;
  wb_action_e [ResultBuses-1:0]                  action_s2_q;
  logic       [ResultBuses-1:0]                  release_s2_q;
  logic       [ResultBuses-1:0]                  poison_s2_q;
  tag_t       [ResultBuses-1:0]                  tag_s2_q;
  reg_idx_t   [ResultBuses-1:0]                  dst_s2_q;
  row_addr_t  [ResultBuses-1:0]                  row_s2_q;
  hint_t      [ResultBuses-1:0]                  hint_s2_q;
  lane_mask_t [ResultBuses-1:0]                  mask_s2_q;
  lane_mask_t [ResultBuses-1:0]                  pred_s2_q;
  result_t    [ResultBuses-1:0]                  result_s2_q;
  row_data_t  [ResultBuses-1:0]                  data_s2;
  logic       [   NumBanks-1:0]                  bank_busy_q;
  logic       [   NumBanks-1:0][ResultBuses-1:0] bank_bus_q;
  logic       [   NumBanks-1:0][ BankGroups-1:0] write_copy_valid_q;
  bank_row_t  [   NumBanks-1:0][ BankGroups-1:0] write_copy_row_q;
  logic       [   NumBanks-1:0]                  bank_evict_q;

  typedef logic [Slots-1:0][Ways-1:0] entry_mask_t;
  entry_mask_t [   NumBanks-1:0]            evict_entry_q;
  entry_mask_t [ResultBuses-1:0]            write_entry_s2_q;
  entry_mask_t [ResultBuses-1:0]            install_entry_s2_q;
  entry_mask_t [ResultBuses-1:0]            write_entry_s2;
  entry_mask_t [ResultBuses-1:0]            install_entry_s2;
  logic        [ResultBuses-1:0]            valid_copy_s2_q;
  entry_mask_t                              written_s1;
  entry_mask_t                              installed_s1;
  logic        [ResultBuses-1:0][Slots-1:0] install_slot_s1;
  logic        [      Slots-1:0]            install_slot_union_s1;
  entry_mask_t                              written_s2_q;
  entry_mask_t                              installed_s2_q;
  logic        [ResultBuses-1:0][Slots-1:0] install_slot_s2_q;
  logic        [      Slots-1:0]            install_slot_union_s2_q;

  // stage 2 control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2_q   <= '0;
      action_s2_q  <= '{default: ActionRelease};
      release_s2_q <= '0;
      poison_s2_q  <= '0;
      tag_s2_q     <= '0;
      dst_s2_q     <= '0;
      row_s2_q     <= '0;
      hint_s2_q    <= '0;
      mask_s2_q    <= '0;
      pred_s2_q    <= '0;
    end else begin
      valid_s2_q <= go_s1;
      for (int bus = 0; bus < ResultBuses; bus++) begin
        if (head_valid_s1[bus]) begin
          action_s2_q[bus]  <= action_s1[bus];
          release_s2_q[bus] <= release_s1[bus];
          poison_s2_q[bus]  <= poison_s1[bus];
          tag_s2_q[bus]     <= control_s1[bus].tag;
          dst_s2_q[bus]     <= control_s1[bus].dst;
          row_s2_q[bus]     <= control_s1[bus].row;
          hint_s2_q[bus]    <= control_s1[bus].hint;
          mask_s2_q[bus]    <= mask_s1[bus];
          pred_s2_q[bus]    <= pred_s1[bus];
        end
      end
    end
  end

  // Stage 2 loads on a valid head rather than on go_s1, which is too late in the cycle to enable
  // its flops. A stage-2 register is read only while its valid is set.
  always_ff @(posedge clk) begin
    for (int bus = 0; bus < ResultBuses; bus++) begin
      if (head_valid_s1[bus]) begin
        result_s2_q[bus] <= head_s1[bus];
      end
    end
  end

  assign valid_s2   = valid_s2_q;
  assign dst_s2     = dst_s2_q;
  assign tag_s2     = tag_s2_q;
  assign release_s2 = release_s2_q;
  assign poison_s2  = poison_s2_q;

  // The entry of each bus's cache write or install is registered one-hot with a copy of the
  // valid, for the fields and data of the write ports.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_copy_s2_q    <= '0;
      write_entry_s2_q   <= '0;
      install_entry_s2_q <= '0;
    end else begin
      valid_copy_s2_q <= go_s1;
      for (int bus = 0; bus < ResultBuses; bus++) begin
        if (head_valid_s1[bus]) begin
          write_entry_s2_q[bus]   <= write_entry_s1[bus];
          install_entry_s2_q[bus] <= install_entry_s1[bus];
        end
      end
    end
  end

  always_comb begin
    for (int bus = 0; bus < ResultBuses; bus++) begin
      write_entry_s2[bus]   = write_entry_s2_q[bus] & {(Slots * Ways) {valid_copy_s2_q[bus]}};
      install_entry_s2[bus] = install_entry_s2_q[bus] & {(Slots * Ways) {valid_copy_s2_q[bus]}};
    end
  end

  // The union over the buses of the written and installed entries, and the slots installed into,
  // are registered with go_s1 at their inputs, so the locks, dirty bits and victims that the next
  // stage 1 reads start from these flops.
  always_comb begin
    written_s1            = '0;
    installed_s1          = '0;
    install_slot_union_s1 = '0;
    for (int bus = 0; bus < ResultBuses; bus++) begin
      for (int slot = 0; slot < Slots; slot++) begin
        install_slot_s1[bus][slot] = go_s1[bus] && |install_entry_s1[bus][slot];
      end
      if (go_s1[bus]) begin
        written_s1   = written_s1 | write_entry_s1[bus];
        installed_s1 = installed_s1 | install_entry_s1[bus];
      end
      install_slot_union_s1 = install_slot_union_s1 | install_slot_s1[bus];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_s2_q            <= '0;
      installed_s2_q          <= '0;
      install_slot_s2_q       <= '0;
      install_slot_union_s2_q <= '0;
    end else begin
      written_s2_q            <= written_s1;
      installed_s2_q          <= installed_s1;
      install_slot_s2_q       <= install_slot_s1;
      install_slot_union_s2_q <= install_slot_union_s1;
    end
  end

  assign written_s2             = written_s2_q;
  assign installed_s2           = installed_s2_q;
  assign install_slot_s2        = install_slot_s2_q;
  assign wb_rfc_install_slot_s2 = install_slot_union_s2_q;

  // bank writes and evictions
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_busy_q   <= '0;
      bank_bus_q    <= '0;
      bank_evict_q  <= '0;
      evict_entry_q <= '0;
    end else begin
      bank_bus_q <= bank_bus_s1;
      for (int bank = 0; bank < NumBanks; bank++) begin
        bank_busy_q[bank]  <= bank_write_s1[bank].valid;
        bank_evict_q[bank] <= evict_s1[bank].valid;
        for (int slot = 0; slot < Slots; slot++) begin
          evict_entry_q[bank][slot] <= evict_s1[bank].entry[slot][Ways-1:0];
        end
      end
    end
  end

  always_comb begin
    for (int bank = 0; bank < NumBanks; bank++) begin
      wb_rfc_evict_s2[bank] = '0;
      wb_rfc_evict_s2[bank].valid = bank_evict_q[bank];
      for (int slot = 0; slot < Slots; slot++) begin
        wb_rfc_evict_s2[bank].entry[slot][Ways-1:0] = evict_entry_q[bank][slot];
      end
    end
  end

  // the macro address and write enable, one copy per group of macros to keep the fan-out low
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_copy_valid_q <= '0;
    end else begin
      for (int bank = 0; bank < NumBanks; bank++) begin
        write_copy_valid_q[bank] <= {BankGroups{bank_write_s1[bank].valid}};
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int bank = 0; bank < NumBanks; bank++) begin
      write_copy_row_q[bank] <= {BankGroups{bank_write_s1[bank].row}};
    end
  end

  // stage 2 row data
  always_comb begin
    for (int bus = 0; bus < ResultBuses; bus++) begin
      if (HalfRate) begin
        data_s2[bus] = {2{result_s2_q[bus].data[HalfBits-1:0]}};
      end else begin
        data_s2[bus] = result_s2_q[bus].data;
      end
    end
  end

  // An eviction reads its lanes and data through the eviction port in stage 2, its entry and row
  // having been registered in stage 1. A result's lanes and data are chosen in stage 2 by the
  // registered bus grant. A locked victim keeps its data until its install at the end of stage 2,
  // and a flushed entry written in place meanwhile is dirty again and flushed once more.
  always_comb begin
    wb_event_bank_writes = '0;
    for (int bank = 0; bank < NumBanks; bank++) begin
      wb_rf_write_valid[bank] = write_copy_valid_q[bank];
      wb_rf_write_row[bank]   = write_copy_row_q[bank];
      if (bank_evict_q[bank]) begin
        wb_rf_write_mask[bank] = rfc_wb_evict_mask_s2[bank];
        wb_rf_write_data[bank] = rfc_wb_evict_data_s2[bank];
      end else begin
        wb_rf_write_mask[bank] = '0;
        wb_rf_write_data[bank] = '0;
        for (int bus = 0; bus < ResultBuses; bus++) begin
          if (bank_bus_q[bank][bus]) begin
            wb_rf_write_mask[bank] = wb_rf_write_mask[bank] | mask_s2_q[bus];
            wb_rf_write_data[bank] = wb_rf_write_data[bank] | data_s2[bus];
          end
        end
      end
      wb_collect_bank_busy[bank] = bank_busy_q[bank];
      wb_event_bank_writes = wb_event_bank_writes + 3'(bank_busy_q[bank]);
    end
  end

  // cache writes
  always_comb begin
    for (int bus = 0; bus < ResultBuses; bus++) begin
      wb_rfc_write_s2[bus].entry   = '0;
      wb_rfc_write_s2[bus].install = '0;
      for (int slot = 0; slot < Slots; slot++) begin
        wb_rfc_write_s2[bus].entry[slot][Ways-1:0]   = write_entry_s2[bus][slot];
        wb_rfc_write_s2[bus].install[slot][Ways-1:0] = install_entry_s2[bus][slot];
      end
      wb_rfc_write_s2[bus].register_index = dst_s2_q[bus];
      wb_rfc_write_s2[bus].row = row_s2_q[bus];
      wb_rfc_write_s2[bus].hint = hint_s2_q[bus];
      wb_rfc_write_s2[bus].mask = mask_s2_q[bus];
      wb_rfc_write_data_s2[bus] = data_s2[bus];
    end
  end

  // scoreboard release in the cycle of the write
  always_comb begin
    for (int bus = 0; bus < ResultBuses; bus++) begin
      wb_sb_release_valid[bus]  = valid_s2_q[bus] && release_s2_q[bus];
      wb_sb_release_tag[bus]    = tag_s2_q[bus];
      wb_sb_release_poison[bus] = poison_s2_q[bus];
    end
  end

  // predicate writes of the alu and fma buses
  always_comb begin
    for (int port = 0; port < PredPorts; port++) begin
      wb_simt_pred_valid[port] = valid_s2_q[port] && action_s2_q[port] == ActionPred;
      wb_simt_pred_warp[port]  = tag_s2_q[port].warp;
      wb_simt_pred_index[port] = dst_s2_q[port][PredWidth-1:0];
      wb_simt_pred_mask[port]  = mask_s2_q[port];
      wb_simt_pred_value[port] = pred_s2_q[port];
    end
  end

endmodule
