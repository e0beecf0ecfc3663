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
    input  logic             [      Slots-1:0]           rfc_wb_slot_bound,
    input  warp_id_t         [      Slots-1:0]           rfc_wb_slot_warp,
    input  logic             [      Slots-1:0]           rfc_wb_slot_alloc_ok,
    input  rfc_entry_state_t [      Slots-1:0][Ways-1:0] rfc_wb_entry,
    input  way_t             [      Slots-1:0]           rfc_wb_victim,
    input  logic             [   NumBanks-1:0]           rfc_wb_flush_valid_s1,
    input  rfc_index_t       [   NumBanks-1:0]           rfc_wb_flush_index_s1,
    input  row_addr_t        [   NumBanks-1:0]           rfc_wb_flush_row_s1,
    output rfc_evict_t       [   NumBanks-1:0]           wb_rfc_evict_s2,
    input  lane_mask_t       [   NumBanks-1:0]           rfc_wb_evict_mask_s2,
    input  row_data_t        [   NumBanks-1:0]           rfc_wb_evict_data_s2,
    output logic             [      Slots-1:0][Ways-1:0] wb_rfc_hit_s1,
    output rfc_write_t       [ResultBuses-1:0]           wb_rfc_write_s2,
    output row_data_t        [ResultBuses-1:0]           wb_rfc_write_data_s2,

    // register banks
    output logic       [NumBanks-1:0][BankGroups-1:0] wb_rf_write_valid,
    output bank_row_t  [NumBanks-1:0][BankGroups-1:0] wb_rf_write_row,
    output lane_mask_t [NumBanks-1:0]                 wb_rf_write_mask,
    output row_data_t  [NumBanks-1:0]                 wb_rf_write_data,
    output logic       [NumBanks-1:0]                 wb_collect_bank_busy,

    // predicates and stack fills
    output logic       [PredPorts-1:0]                wb_simt_pred_valid,
    output warp_id_t   [PredPorts-1:0]                wb_simt_pred_warp,
    output logic       [PredPorts-1:0][PredWidth-1:0] wb_simt_pred_index,
    output lane_mask_t [PredPorts-1:0]                wb_simt_pred_mask,
    output lane_mask_t [PredPorts-1:0]                wb_simt_pred_value,
    output logic                                      wb_simt_fill_valid,
    output result_t                                   wb_simt_fill,

    output logic [2:0] wb_event_bank_writes
);

  localparam int HalfLanes = Lanes / 2;
  localparam int HalfBits = HalfLanes * DataWidth;

  typedef logic [Ways-1:0] way_mask_t;

  // Control fields of a result, held apart from its lanes in the skid buffers. The destination
  // is looked up in the scoreboard as the result is accepted, which is safe because an entry keeps
  // its destination until its release, so stage 1 starts from registers.
  typedef struct packed {
    tag_t             tag;
    logic             poison;
    logic [Warps-1:0] warp_onehot;
    logic             dst_valid;
    logic             dst_predicate;
    reg_idx_t         dst;
    hint_t            hint;
    row_addr_t        row;
    logic             writes_register;
    logic             writes_predicate;
  } result_control_t;

  // lanes of a result, read from the skid buffers in stage 1 only for stage 2
  typedef struct packed {
    lane_mask_t               mask;
    lane_mask_t               pred_value;
    logic [PortDataWidth-1:0] data;
  } result_lanes_t;

  // copies of the skid read pointer for the control fields
  localparam int ControlCopies = 16;
  localparam int ControlSlice = ($bits(result_control_t) + ControlCopies - 1) / ControlCopies;

  // input queues, the sfu and media queues share one bus
  localparam int Queues = ResultPorts;
  localparam int QueueAlu = 0;
  localparam int QueueFma = 1;
  localparam int QueueSfu = 2;
  localparam int QueueMedia = 3;
  localparam int QueueLsu = 4;

  logic             [     Queues-1:0]                     queue_in_valid;
  logic             [     Queues-1:0]                     queue_in_ready;
  result_t          [     Queues-1:0]                     queue_in;
  logic             [     Queues-1:0]                     queue_out_valid;
  logic             [     Queues-1:0][ ControlCopies-1:0] queue_out_valid_copy;
  logic             [     Queues-1:0]                     queue_accept;
  logic             [     Queues-1:0]                     queue_wake;
  logic             [     Queues-1:0]                     queue_completes;
  logic             [     Queues-1:0]                     queue_pop;
  result_control_t  [     Queues-1:0]                     queue_control;
  result_lanes_t    [     Queues-1:0]                     queue_lanes;

  // stage 1
  logic             [ResultBuses-1:0]                     head_valid_s1;
  result_t          [ResultBuses-1:0]                     head_s1;
  // the head control fields, kept as nets so that the skid selects are not copied into the logic
  // behind them
  (* keep *)
  result_control_t  [ResultBuses-1:0]                     control_s1;
  result_lanes_t    [ResultBuses-1:0]                     lanes_s1;
  result_control_t                                        control_sfu_media;
  logic             [ResultBuses-1:0][         Warps-1:0] warp_s1;
  logic             [ResultBuses-1:0]                     dst_valid_s1;
  logic             [ResultBuses-1:0]                     dst_predicate_s1;
  reg_idx_t         [ResultBuses-1:0]                     dst_s1;
  hint_t            [ResultBuses-1:0]                     hint_s1;
  logic             [ResultBuses-1:0][PendingEntries-1:0] squash_row_s1;
  slot_id_t         [ResultBuses-1:0]                     warp_slot_s1;
  logic             [ResultBuses-1:0]                     warp_active_s1;
  lane_mask_t       [ResultBuses-1:0]                     mask_s1;
  lane_mask_t       [ResultBuses-1:0]                     pred_s1;
  row_data_t        [ResultBuses-1:0]                     data_s1;
  logic             [ResultBuses-1:0]                     fill_s1;
  logic             [ResultBuses-1:0]                     drop_s1;
  logic             [ResultBuses-1:0]                     predicate_s1;
  logic             [ResultBuses-1:0]                     register_s1;
  logic             [ResultBuses-1:0]                     candidate_s1;
  logic             [ResultBuses-1:0]                     writing_s1;
  slot_id_t         [ResultBuses-1:0]                     slot_s1;
  row_addr_t        [ResultBuses-1:0]                     row_s1;
  logic             [ResultBuses-1:0][          Ways-1:0] hit_way_s1;
  logic             [ResultBuses-1:0]                     hit_s1;
  way_t             [ResultBuses-1:0]                     hit_index_s1;
  way_t             [ResultBuses-1:0]                     victim_s1;
  rfc_entry_state_t [ResultBuses-1:0]                     victim_state_s1;
  logic             [ResultBuses-1:0]                     victim_dirty_s1;
  logic             [ResultBuses-1:0][     BankWidth-1:0] victim_bank_s1;
  logic             [ResultBuses-1:0]                     alloc_ready_s1;
  logic             [      Slots-1:0][          Ways-1:0] hit_entries_s1;
  logic             [      Slots-1:0][          Ways-1:0] lock_s1;
  logic             [ResultBuses-1:0]                     victim_open_s1;
  logic             [ResultBuses-1:0][   ResultBuses-1:0] same_warp_s1;
  logic             [ResultBuses-1:0][   ResultBuses-1:0] ahead_s1;
  logic             [ResultBuses-1:0]                     alloc_s1;
  logic             [ResultBuses-1:0]                     evict_request_s1;
  logic             [ResultBuses-1:0][      NumBanks-1:0] bank_request_s1;
  logic             [   NumBanks-1:0][   ResultBuses-1:0] bank_grant_s1;
  logic             [ResultBuses-1:0]                     go_s1;
  wb_action_e       [ResultBuses-1:0]                     action_s1;
  rfc_index_t       [ResultBuses-1:0]                     target_s1;
  logic             [   NumBanks-1:0]                     evict_load_s1;
  rfc_index_t       [   NumBanks-1:0]                     evict_index_s1;
  logic             [   NumBanks-1:0][   ResultBuses-1:0] bank_bus_s1;
  logic             [ResultBuses-1:0]                     release_s1;
  logic             [ResultBuses-1:0]                     poison_s1;
  logic             [   BusWidth-1:0]                     rotate_q;
  logic             [   NumBanks-1:0]                     result_bank_request_s1;
  logic             [   NumBanks-1:0]                     flush_take_s1;
  logic             [   NumBanks-1:0][FlushWaitWidth-1:0] flush_wait_q;
  logic             [ResultBuses-1:0]                     stall_valid_q;
  tag_t             [ResultBuses-1:0]                     stall_tag_q;

  // terms of each slot, formed before the slot of a result is known
  way_mask_t        [      Slots-1:0]                     slot_victim_way;
  rfc_entry_state_t [      Slots-1:0]                     slot_victim_state;
  way_mask_t        [      Slots-1:0]                     slot_written_s2;
  way_mask_t        [      Slots-1:0]                     slot_install_s2;
  way_mask_t        [ResultBuses-1:0][         Slots-1:0] install_bus_s2;

  // Compares of the destination with the tags and of the warp with the slots, kept as nets so
  // that synthesis does not copy them into every select behind them, which loaded each
  // destination bit with some 800 gates.
  (* keep *)
  way_mask_t        [ResultBuses-1:0][         Slots-1:0] entry_hit_way_s1;
  (* keep *)
  logic             [ResultBuses-1:0][   ResultBuses-1:0] install_match_s1;
  (* keep *)
  logic             [ResultBuses-1:0][         Slots-1:0] slot_match_s1;
  logic             [ResultBuses-1:0][   ResultBuses-1:0] forward_s1;
  logic             [ResultBuses-1:0][         Slots-1:0] slot_hit_s1;
  logic             [ResultBuses-1:0][         Slots-1:0] slot_alloc_open_s1;

  // stage 2
  logic             [ResultBuses-1:0]                     valid_s2_q;
  wb_action_e       [ResultBuses-1:0]                     action_s2_q;
  logic             [ResultBuses-1:0]                     release_s2_q;
  logic             [ResultBuses-1:0]                     poison_s2_q;
  tag_t             [ResultBuses-1:0]                     tag_s2_q;
  rfc_index_t       [ResultBuses-1:0]                     target_s2_q;
  reg_idx_t         [ResultBuses-1:0]                     dst_s2_q;
  row_addr_t        [ResultBuses-1:0]                     row_s2_q;
  hint_t            [ResultBuses-1:0]                     hint_s2_q;
  lane_mask_t       [ResultBuses-1:0]                     mask_s2_q;
  lane_mask_t       [ResultBuses-1:0]                     pred_s2_q;
  result_t          [ResultBuses-1:0]                     result_s2_q;
  bank_write_t      [   NumBanks-1:0]                     bank_write_s1;
  logic             [   NumBanks-1:0]                     bank_busy_q;
  logic             [   NumBanks-1:0][   ResultBuses-1:0] bank_bus_q;
  logic             [   NumBanks-1:0][    BankGroups-1:0] write_copy_valid_q;
  bank_row_t        [   NumBanks-1:0][    BankGroups-1:0] write_copy_row_q;
  logic             [   NumBanks-1:0]                     bank_evict_q;
  rfc_index_t       [   NumBanks-1:0]                     evict_index_q;
  row_data_t        [ResultBuses-1:0]                     data_s2;

  // skid buffers
  assign queue_in_valid = {
    lsu_result_valid, media_result_valid, sfu_result_valid, fma_result_valid, alu_result_valid
  };
  assign queue_in = {lsu_result, media_result, sfu_result, fma_result, alu_result};

  for (genvar queue = 0; queue < Queues; queue++) begin : g_queue
    result_control_t in_control;
    result_lanes_t   in_lanes;

    assign wb_sb_lookup_tag[queue] = queue_in[queue].tag;

    // destination class and row of the accepted result
    always_comb begin
      logic fill;
      logic lanes;
      row_addr_t reg_base;
      fill = queue == QueueLsu && queue_in[queue].tag.simt;
      lanes = HalfRate ? |queue_in[queue].mask[HalfLanes-1:0] : |queue_in[queue].mask;
      in_control.tag = queue_in[queue].tag;
      in_control.poison = queue_in[queue].poison;
      in_lanes.mask = queue_in[queue].mask;
      in_lanes.pred_value = queue_in[queue].pred_value;
      in_lanes.data = queue_in[queue].data;
      in_control.warp_onehot = Warps'(1) << queue_in[queue].tag.warp;
      in_control.dst_valid = sb_wb_lookup_dst_valid[queue];
      in_control.dst_predicate = sb_wb_lookup_dst_predicate[queue];
      in_control.dst = sb_wb_lookup_dst[queue];
      in_control.hint = sb_wb_lookup_hint[queue];
      reg_base = '0;
      for (int warp = 0; warp < Warps; warp++) begin
        if (in_control.warp_onehot[warp]) begin
          reg_base = reg_base | warp_info[warp].reg_base;
        end
      end
      in_control.row = reg_base + RowAddrWidth'(sb_wb_lookup_dst[queue]);
      in_control.writes_register = !fill && !queue_in[queue].poison &&
          sb_wb_lookup_dst_valid[queue] && !sb_wb_lookup_dst_predicate[queue] && lanes;
      in_control.writes_predicate = !fill && !queue_in[queue].poison &&
          sb_wb_lookup_dst_valid[queue] && sb_wb_lookup_dst_predicate[queue] &&
          (queue == QueueAlu || queue == QueueFma);
    end

    orw_skid #(
        .payload_t    (result_control_t),
        .data_t       (result_lanes_t),
        .PayloadCopies(ControlCopies)
    ) u_skid (
        .clk           (clk),
        .rst_n         (rst_n),
        .in_valid      (queue_in_valid[queue]),
        .in_ready      (queue_in_ready[queue]),
        .in_payload    (in_control),
        .in_data       (in_lanes),
        .out_valid     (queue_out_valid[queue]),
        .out_valid_copy(queue_out_valid_copy[queue]),
        .out_ready     (queue_pop[queue]),
        .out_payload   (queue_control[queue]),
        .out_data      (queue_lanes[queue])
    );
  end

  assign alu_result_ready   = queue_in_ready[QueueAlu];
  assign fma_result_ready   = queue_in_ready[QueueFma];
  assign sfu_result_ready   = queue_in_ready[QueueSfu];
  assign media_result_ready = queue_in_ready[QueueMedia];
  assign lsu_result_ready   = queue_in_ready[QueueLsu];

  // Bus heads. Each slice of the SFU and media control fields is chosen by its own copy of the
  // SFU valid, so the select of the lanes does not load it.
  always_comb begin
    logic [$bits(result_control_t)-1:0] sfu_bits;
    logic [$bits(result_control_t)-1:0] media_bits;
    logic [$bits(result_control_t)-1:0] chosen_bits;
    sfu_bits   = queue_control[QueueSfu];
    media_bits = queue_control[QueueMedia];
    for (int bit_index = 0; bit_index < $bits(result_control_t); bit_index++) begin
      chosen_bits[bit_index] = queue_out_valid_copy[QueueSfu][bit_index/ControlSlice] ?
          sfu_bits[bit_index] : media_bits[bit_index];
    end
    control_sfu_media = result_control_t'(chosen_bits);
  end

  always_comb begin
    head_valid_s1[BusAlu] = queue_out_valid[QueueAlu];
    control_s1[BusAlu] = queue_control[QueueAlu];
    lanes_s1[BusAlu] = queue_lanes[QueueAlu];
    head_valid_s1[BusFma] = queue_out_valid[QueueFma];
    control_s1[BusFma] = queue_control[QueueFma];
    lanes_s1[BusFma] = queue_lanes[QueueFma];
    head_valid_s1[BusSfuMedia] = queue_out_valid[QueueSfu] || queue_out_valid[QueueMedia];
    control_s1[BusSfuMedia] = control_sfu_media;
    lanes_s1[BusSfuMedia] = queue_out_valid[QueueSfu] ? queue_lanes[QueueSfu] :
        queue_lanes[QueueMedia];
    head_valid_s1[BusLsu] = queue_out_valid[QueueLsu];
    control_s1[BusLsu] = queue_control[QueueLsu];
    lanes_s1[BusLsu] = queue_lanes[QueueLsu];

    for (int bus = 0; bus < ResultBuses; bus++) begin
      head_s1[bus].tag        = control_s1[bus].tag;
      head_s1[bus].mask       = lanes_s1[bus].mask;
      head_s1[bus].data       = lanes_s1[bus].data;
      head_s1[bus].pred_value = lanes_s1[bus].pred_value;
      head_s1[bus].poison     = control_s1[bus].poison;
    end

    queue_pop[QueueAlu]   = go_s1[BusAlu];
    queue_pop[QueueFma]   = go_s1[BusFma];
    queue_pop[QueueSfu]   = go_s1[BusSfuMedia] && queue_out_valid[QueueSfu];
    queue_pop[QueueMedia] = go_s1[BusSfuMedia] && !queue_out_valid[QueueSfu];
    queue_pop[QueueLsu]   = go_s1[BusLsu];
  end

  always_comb begin
    for (int bus = 0; bus < ResultBuses; bus++) begin
      warp_s1[bus] = control_s1[bus].warp_onehot;
      dst_valid_s1[bus] = control_s1[bus].dst_valid;
      dst_predicate_s1[bus] = control_s1[bus].dst_predicate;
      dst_s1[bus] = control_s1[bus].dst;
      hint_s1[bus] = control_s1[bus].hint;
      row_s1[bus] = control_s1[bus].row;
    end
  end

  // early wake-up of a result that is the head of its bus next cycle and completes its entry
  always_comb begin
    for (int queue = 0; queue < Queues; queue++) begin
      queue_accept[queue] = queue_in_valid[queue] && queue_in_ready[queue];
      queue_wake[queue] = queue_accept[queue] && !queue_out_valid[queue] &&
          !queue_in[queue].tag.simt && queue_completes[queue];
    end
    queue_wake[QueueMedia] = queue_wake[QueueMedia] && !queue_out_valid[QueueSfu] &&
        !queue_accept[QueueSfu];

    wb_sb_wake_valid[BusAlu] = queue_wake[QueueAlu];
    wb_sb_wake_tag[BusAlu] = queue_in[QueueAlu].tag;
    wb_sb_wake_valid[BusFma] = queue_wake[QueueFma];
    wb_sb_wake_tag[BusFma] = queue_in[QueueFma].tag;
    wb_sb_wake_valid[BusSfuMedia] = queue_wake[QueueSfu] || queue_wake[QueueMedia];
    wb_sb_wake_tag[BusSfuMedia] = queue_wake[QueueSfu] ? queue_in[QueueSfu].tag :
        queue_in[QueueMedia].tag;
    wb_sb_wake_valid[BusLsu] = queue_wake[QueueLsu];
    wb_sb_wake_tag[BusLsu] = queue_in[QueueLsu].tag;
  end

  // a head that stays in stage 1 is reported, so its woken entry sleeps again
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stall_valid_q <= '0;
    end else begin
      for (int bus = 0; bus < ResultBuses; bus++) begin
        stall_valid_q[bus] <= head_valid_s1[bus] && !go_s1[bus] && !head_s1[bus].tag.simt;
      end
    end
  end

  // the tag is read only with a stall, so it loads on every head
  always_ff @(posedge clk) begin
    for (int bus = 0; bus < ResultBuses; bus++) begin
      if (head_valid_s1[bus]) begin
        stall_tag_q[bus] <= head_s1[bus].tag;
      end
    end
  end

  assign wb_sb_stall_valid = stall_valid_q;
  assign wb_sb_stall_tag   = stall_tag_q;

  // lanes of a half-rate result move to their half of the row
  always_comb begin
    for (int bus = 0; bus < ResultBuses; bus++) begin
      if (HalfRate) begin
        data_s1[bus] = {2{head_s1[bus].data[HalfBits-1:0]}};
        if (head_s1[bus].tag.half) begin
          mask_s1[bus] = {head_s1[bus].mask[HalfLanes-1:0], {HalfLanes{1'b0}}};
          pred_s1[bus] = {head_s1[bus].pred_value[HalfLanes-1:0], {HalfLanes{1'b0}}};
        end else begin
          mask_s1[bus] = {{HalfLanes{1'b0}}, head_s1[bus].mask[HalfLanes-1:0]};
          pred_s1[bus] = {{HalfLanes{1'b0}}, head_s1[bus].pred_value[HalfLanes-1:0]};
        end
      end else begin
        data_s1[bus] = head_s1[bus].data;
        mask_s1[bus] = head_s1[bus].mask;
        pred_s1[bus] = head_s1[bus].pred_value;
      end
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
      entry = head_s1[bus].tag.entry;
      fill_s1[bus] = bus == BusLsu && head_s1[bus].tag.simt;
      drop_s1[bus] = !fill_s1[bus] && squash_row_s1[bus][entry];
      predicate_s1[bus] = control_s1[bus].writes_predicate && !drop_s1[bus];
      register_s1[bus] = control_s1[bus].writes_register && !drop_s1[bus];
      candidate_s1[bus] = head_valid_s1[bus] && register_s1[bus];
      writing_s1[bus] = head_valid_s1[bus] && control_s1[bus].writes_register;
    end
  end

  // entries that stage 2 writes or installs
  always_comb begin
    slot_written_s2 = '0;
    slot_install_s2 = '0;
    for (int bus = 0; bus < ResultBuses; bus++) begin
      for (int slot = 0; slot < Slots; slot++) begin
        for (int way = 0; way < Ways; way++) begin
          logic target;
          target = valid_s2_q[bus] && target_s2_q[bus].slot == SlotWidth'(slot) &&
              target_s2_q[bus].way == WayWidth'(way);
          install_bus_s2[bus][slot][way] = target && action_s2_q[bus] == ActionAlloc;
          if (target && (action_s2_q[bus] == ActionHit || action_s2_q[bus] == ActionAlloc)) begin
            slot_written_s2[slot][way] = 1'b1;
          end
        end
      end
      slot_install_s2 = slot_install_s2 | install_bus_s2[bus];
    end
  end

  // victim of each slot from the background order, selected one-hot
  always_comb begin
    for (int slot = 0; slot < Slots; slot++) begin
      slot_victim_state[slot] = '0;
      for (int way = 0; way < Ways; way++) begin
        slot_victim_way[slot][way] = rfc_wb_victim[slot] == WayWidth'(way);
        if (slot_victim_way[slot][way]) begin
          slot_victim_state[slot] = slot_victim_state[slot] | rfc_wb_entry[slot][way];
        end
      end
    end
  end

  // Every entry of every slot is compared with each destination before the slot of the result is
  // known, and the allocation checks are made per slot as well, so the slot match only selects.
  // An entry installed in stage 2 matches its new register only, which is compared once per bus.
  always_comb begin
    for (int bus = 0; bus < ResultBuses; bus++) begin
      for (int other = 0; other < ResultBuses; other++) begin
        install_match_s1[bus][other] = dst_s2_q[other] == dst_s1[bus];
      end
    end
  end

  // Hits of the entries, and of an install in stage 2 into the slot of the result. The victim
  // checks take the hits of the entries only, because an entry installed in stage 2 is refused
  // as written whatever matches it.
  always_comb begin
    for (int bus = 0; bus < ResultBuses; bus++) begin
      for (int slot = 0; slot < Slots; slot++) begin
        for (int way = 0; way < Ways; way++) begin
          entry_hit_way_s1[bus][slot][way] = rfc_wb_entry[slot][way].valid &&
              !slot_install_s2[slot][way] &&
              rfc_wb_entry[slot][way].register_index == dst_s1[bus];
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
          same_slot = same_slot || (slot_match_s1[bus][slot] && |install_bus_s2[other][slot]);
        end
        forward_s1[bus][other] = same_slot && install_match_s1[bus][other];
      end
    end
  end

  // Each way is checked as a victim and the victim index selects last. A victim must not be
  // locked, written in stage 2 or hit by a result of the warp on any bus. An installed entry is
  // refused as written. The hits of the other buses are taken before the squash check, which keeps
  // the late squash off this wide fan-out and only refuses a victim that a squashed result would
  // have hit.
  always_comb begin
    for (int bus = 0; bus < ResultBuses; bus++) begin
      for (int slot = 0; slot < Slots; slot++) begin
        logic victim_open;
        victim_open = 1'b0;
        for (int way = 0; way < Ways; way++) begin
          logic [HintWidth:0] distance;
          logic way_open;
          if (rfc_wb_entry[slot][way].distance == DistanceDead) begin
            distance = {1'b1, {HintWidth{1'b0}}};
          end else begin
            distance = {1'b0, rfc_wb_entry[slot][way].distance};
          end
          way_open = !slot_written_s2[slot][way] &&
              (!rfc_wb_entry[slot][way].valid || {1'b0, hint_s1[bus]} <= distance);
          for (int other = 0; other < ResultBuses; other++) begin
            if (same_warp_s1[bus][other] && writing_s1[other] &&
                entry_hit_way_s1[other][slot][way]) begin
              way_open = 1'b0;
            end
          end
          victim_open = victim_open | (slot_victim_way[slot][way] && way_open);
        end
        slot_alloc_open_s1[bus][slot] = rfc_wb_slot_alloc_ok[slot] &&
            warp_slot_s1[bus] == SlotWidth'(slot) && !slot_hit_s1[bus][slot] && victim_open;
      end
    end
  end

  // slot of the result warp, bound from promotion to the end of its flush
  always_comb begin
    for (int bus = 0; bus < ResultBuses; bus++) begin
      for (int slot = 0; slot < Slots; slot++) begin
        slot_match_s1[bus][slot] = rfc_wb_slot_bound[slot] &&
            rfc_wb_slot_warp[slot] == head_s1[bus].tag.warp;
      end
    end
  end

  always_comb begin
    for (int bus = 0; bus < ResultBuses; bus++) begin
      slot_s1[bus] = '0;
      victim_s1[bus] = '0;
      victim_state_s1[bus] = '0;
      victim_open_s1[bus] = 1'b0;
      for (int slot = 0; slot < Slots; slot++) begin
        if (slot_match_s1[bus][slot]) begin
          slot_s1[bus] = slot_s1[bus] | SlotWidth'(slot);
          victim_s1[bus] = victim_s1[bus] | rfc_wb_victim[slot];
          victim_state_s1[bus] = victim_state_s1[bus] | slot_victim_state[slot];
          victim_open_s1[bus] = victim_open_s1[bus] | slot_alloc_open_s1[bus][slot];
        end
      end
    end
  end

  // hits, including an allocation of the same register still in stage 2
  always_comb begin
    for (int bus = 0; bus < ResultBuses; bus++) begin
      hit_s1[bus] = candidate_s1[bus] && (|(slot_match_s1[bus] & slot_hit_s1[bus]) ||
          |forward_s1[bus]);
      hit_way_s1[bus] = '0;
      for (int slot = 0; slot < Slots; slot++) begin
        if (slot_match_s1[bus][slot]) begin
          hit_way_s1[bus] = hit_way_s1[bus] | entry_hit_way_s1[bus][slot];
        end
        for (int other = 0; other < ResultBuses; other++) begin
          if (forward_s1[bus][other]) begin
            hit_way_s1[bus] = hit_way_s1[bus] | install_bus_s2[other][slot];
          end
        end
      end
      hit_way_s1[bus]   = hit_way_s1[bus] & {Ways{hit_s1[bus]}};
      hit_index_s1[bus] = '0;
      for (int way = 0; way < Ways; way++) begin
        if (hit_way_s1[bus][way]) begin
          hit_index_s1[bus] = hit_index_s1[bus] | WayWidth'(way);
        end
      end
    end
  end

  // results of one warp share its slot
  always_comb begin
    for (int bus = 0; bus < ResultBuses; bus++) begin
      for (int other = 0; other < ResultBuses; other++) begin
        same_warp_s1[bus][other] = head_s1[bus].tag.warp == head_s1[other].tag.warp;
      end
    end
  end

  always_comb begin
    hit_entries_s1 = '0;
    for (int bus = 0; bus < ResultBuses; bus++) begin
      for (int slot = 0; slot < Slots; slot++) begin
        if (candidate_s1[bus] && slot_match_s1[bus][slot]) begin
          hit_entries_s1[slot] = hit_entries_s1[slot] | entry_hit_way_s1[bus][slot];
        end
        for (int other = 0; other < ResultBuses; other++) begin
          if (candidate_s1[bus] && forward_s1[bus][other]) begin
            hit_entries_s1[slot] = hit_entries_s1[slot] | install_bus_s2[other][slot];
          end
        end
      end
    end
  end

  assign wb_rfc_hit_s1 = hit_entries_s1;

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
      evict_load_s1[bank]  = 1'b0;
      evict_index_s1[bank] = '0;
      for (int bus = 0; bus < ResultBuses; bus++) begin
        bank_bus_s1[bank][bus] = bank_grant_s1[bank][bus] && !evict_request_s1[bus];
        if (bank_grant_s1[bank][bus] && evict_request_s1[bus]) begin
          evict_load_s1[bank] = 1'b1;
          evict_index_s1[bank].slot = evict_index_s1[bank].slot | slot_s1[bus];
          evict_index_s1[bank].way = evict_index_s1[bank].way | victim_s1[bus];
        end
      end
      if (flush_take_s1[bank]) begin
        evict_index_s1[bank] = rfc_wb_flush_index_s1[bank];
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
      target_s1[bus] = '0;
      if (head_valid_s1[bus]) begin
        if (fill_s1[bus]) begin
          go_s1[bus] = 1'b1;
          action_s1[bus] = ActionFill;
        end else if (predicate_s1[bus]) begin
          go_s1[bus] = 1'b1;
          action_s1[bus] = ActionPred;
        end else if (!register_s1[bus]) begin
          go_s1[bus] = 1'b1;
        end else if (hit_s1[bus]) begin
          go_s1[bus] = 1'b1;
          action_s1[bus] = ActionHit;
          target_s1[bus].slot = slot_s1[bus];
          target_s1[bus].way = hit_index_s1[bus];
        end else if (alloc_s1[bus]) begin
          go_s1[bus] = !victim_dirty_s1[bus] || granted;
          action_s1[bus] = ActionAlloc;
          target_s1[bus].slot = slot_s1[bus];
          target_s1[bus].way = victim_s1[bus];
        end else begin
          go_s1[bus] = granted;
          action_s1[bus] = ActionBank;
        end
      end
    end
  end

  // the entry that an allocation locks, for the checkers, since the cache takes the lock from
  // the stage-2 install
  always_comb begin
    lock_s1 = '0;
    for (int bus = 0; bus < ResultBuses; bus++) begin
      for (int slot = 0; slot < Slots; slot++) begin
        if (go_s1[bus] && action_s1[bus] == ActionAlloc && slot_match_s1[bus][slot]) begin
          lock_s1[slot] = lock_s1[slot] | slot_victim_way[slot];
        end
      end
    end
  end

  // Release after both halves in half rate. A half that leaves stage 1 is recorded from its
  // stage-2 registers, and a record still in stage 2 is forwarded to the readers, so no register
  // of the record loads from the decision of stage 1.
  if (HalfRate) begin : g_half
    logic [      Warps-1:0][PendingEntries-1:0] half_seen_q;
    logic [      Warps-1:0][PendingEntries-1:0] half_poison_q;
    logic [ResultBuses-1:0]                     half_record_s2;

    always_comb begin
      for (int bus = 0; bus < ResultBuses; bus++) begin
        half_record_s2[bus] = valid_s2_q[bus] && action_s2_q[bus] != ActionFill;
      end
    end

    // a half completes its entry when the other half has already left stage 1
    always_comb begin
      for (int queue = 0; queue < Queues; queue++) begin
        logic [PendingEntries-1:0] seen_row;
        seen_row = '0;
        for (int warp = 0; warp < Warps; warp++) begin
          if (queue_in[queue].tag.warp == WarpIdWidth'(warp)) begin
            seen_row = seen_row | half_seen_q[warp];
          end
        end
        queue_completes[queue] = seen_row[queue_in[queue].tag.entry];
        for (int bus = 0; bus < ResultBuses; bus++) begin
          if (half_record_s2[bus] && tag_s2_q[bus].warp == queue_in[queue].tag.warp &&
              tag_s2_q[bus].entry == queue_in[queue].tag.entry) begin
            queue_completes[queue] = !release_s2_q[bus];
          end
        end
      end
    end

    always_comb begin
      for (int bus = 0; bus < ResultBuses; bus++) begin
        logic [PendingEntries-1:0] seen_row;
        logic [PendingEntries-1:0] poison_row;
        logic seen;
        logic poison;
        entry_id_t entry;
        entry = head_s1[bus].tag.entry;
        seen_row = '0;
        poison_row = '0;
        for (int warp = 0; warp < Warps; warp++) begin
          if (warp_s1[bus][warp]) begin
            seen_row   = seen_row | half_seen_q[warp];
            poison_row = poison_row | half_poison_q[warp];
          end
        end
        seen   = seen_row[entry];
        poison = poison_row[entry];
        for (int other = 0; other < ResultBuses; other++) begin
          if (half_record_s2[other] && tag_s2_q[other].warp == head_s1[bus].tag.warp &&
              tag_s2_q[other].entry == entry) begin
            seen   = !release_s2_q[other];
            poison = !release_s2_q[other] && poison_s2_q[other];
          end
        end
        release_s1[bus] = !fill_s1[bus] && seen;
        poison_s1[bus]  = !drop_s1[bus] && (head_s1[bus].poison || poison);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        half_seen_q   <= '0;
        half_poison_q <= '0;
      end else begin
        for (int bus = 0; bus < ResultBuses; bus++) begin
          for (int warp = 0; warp < Warps; warp++) begin
            if (half_record_s2[bus] && tag_s2_q[bus].warp == WarpIdWidth'(warp)) begin
              half_seen_q[warp][tag_s2_q[bus].entry]   <= !release_s2_q[bus];
              half_poison_q[warp][tag_s2_q[bus].entry] <= !release_s2_q[bus] && poison_s2_q[bus];
            end
          end
        end
      end
    end
  end else begin : g_full
    assign queue_completes = '1;

    always_comb begin
      for (int bus = 0; bus < ResultBuses; bus++) begin
        release_s1[bus] = !fill_s1[bus];
        poison_s1[bus]  = !drop_s1[bus] && head_s1[bus].poison;
      end
    end
  end

  // stage 2 control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rotate_q     <= '0;
      valid_s2_q   <= '0;
      action_s2_q  <= '{default: ActionRelease};
      release_s2_q <= '0;
      poison_s2_q  <= '0;
      tag_s2_q     <= '0;
      target_s2_q  <= '0;
      dst_s2_q     <= '0;
      row_s2_q     <= '0;
      hint_s2_q    <= '0;
      mask_s2_q    <= '0;
      pred_s2_q    <= '0;
    end else begin
      rotate_q   <= rotate_q + 1'b1;
      valid_s2_q <= go_s1;
      for (int bus = 0; bus < ResultBuses; bus++) begin
        if (head_valid_s1[bus]) begin
          action_s2_q[bus]  <= action_s1[bus];
          release_s2_q[bus] <= release_s1[bus];
          poison_s2_q[bus]  <= poison_s1[bus];
          tag_s2_q[bus]     <= head_s1[bus].tag;
          target_s2_q[bus]  <= target_s1[bus];
          dst_s2_q[bus]     <= dst_s1[bus];
          row_s2_q[bus]     <= row_s1[bus];
          hint_s2_q[bus]    <= hint_s1[bus];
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

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_busy_q   <= '0;
      bank_bus_q    <= '0;
      bank_evict_q  <= '0;
      evict_index_q <= '0;
    end else begin
      bank_bus_q    <= bank_bus_s1;
      evict_index_q <= evict_index_s1;
      for (int bank = 0; bank < NumBanks; bank++) begin
        bank_busy_q[bank]  <= bank_write_s1[bank].valid;
        bank_evict_q[bank] <= flush_take_s1[bank] || evict_load_s1[bank];
      end
    end
  end

  always_comb begin
    for (int bank = 0; bank < NumBanks; bank++) begin
      wb_rfc_evict_s2[bank].valid = bank_evict_q[bank];
      wb_rfc_evict_s2[bank].index = evict_index_q[bank];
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
      wb_rfc_write_s2[bus].valid = valid_s2_q[bus] &&
          (action_s2_q[bus] == ActionHit || action_s2_q[bus] == ActionAlloc);
      wb_rfc_write_s2[bus].alloc = action_s2_q[bus] == ActionAlloc;
      wb_rfc_write_s2[bus].target = target_s2_q[bus];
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

  assign wb_simt_fill_valid = valid_s2_q[BusLsu] && action_s2_q[BusLsu] == ActionFill;
  assign wb_simt_fill = result_s2_q[BusLsu];

endmodule
