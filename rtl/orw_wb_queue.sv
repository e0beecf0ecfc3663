module orw_wb_queue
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

    // scoreboard lookup at acceptance and early wake-up
    output tag_t       [ResultPorts-1:0] wb_sb_lookup_tag,
    input  logic       [ResultPorts-1:0] sb_wb_lookup_dst_valid,
    input  logic       [ResultPorts-1:0] sb_wb_lookup_dst_predicate,
    input  reg_idx_t   [ResultPorts-1:0] sb_wb_lookup_dst,
    input  hint_t      [ResultPorts-1:0] sb_wb_lookup_hint,
    input  warp_info_t [      Warps-1:0] warp_info,
    input  logic       [     Queues-1:0] queue_completes,
    output logic       [ResultBuses-1:0] wb_sb_wake_valid,
    output tag_t       [ResultBuses-1:0] wb_sb_wake_tag,

    // cache entries and stage-2 destinations after this cycle, for the prepared compares
    input rfc_entry_next_t [      Slots-1:0][Ways-1:0] rfc_wb_entry_next,
    input warp_id_t        [      Slots-1:0]           rfc_wb_slot_warp_next,
    input reg_idx_t        [ResultBuses-1:0]           dst_s2,

    // bus heads in stage 1
    output logic        [ResultBuses-1:0]                            head_valid_s1,
    output wb_control_t [ResultBuses-1:0]                            control_s1,
    output result_t     [ResultBuses-1:0]                            head_s1,
    output lane_mask_t  [ResultBuses-1:0]                            mask_s1,
    output lane_mask_t  [ResultBuses-1:0]                            pred_s1,
    output row_data_t   [ResultBuses-1:0]                            data_s1,
    output logic        [ResultBuses-1:0][      Slots-1:0][Ways-1:0] match_s1,
    output logic        [ResultBuses-1:0][      Slots-1:0][Ways-1:0] fits_s1,
    output logic        [ResultBuses-1:0][ResultBuses-1:0]           install_match_s1,
    output logic        [ResultBuses-1:0][      Slots-1:0]           warp_match_s1,
    input  logic        [ResultBuses-1:0]                            go_s1
);

  localparam int HalfLanes = Lanes / 2;
  localparam int HalfBits = HalfLanes * DataWidth;

  // compares of a result with every cache entry and every stage-2 destination
  typedef struct packed {
    logic [Slots-1:0][Ways-1:0] match;
    logic [Slots-1:0][Ways-1:0] fits;
    logic [ResultBuses-1:0]     install_match;
    logic [Slots-1:0]           warp_match;
  } compare_t;

  localparam int CompareBits = $bits(compare_t);
  localparam int CompareCopies = (CompareBits + CompareSlice - 1) / CompareSlice;
  localparam int CompareSliceBits = (CompareBits + CompareCopies - 1) / CompareCopies;

  // The entry's register and distance after this cycle are compared with the result's
  // destination and hint. A distance of 0 (last use passed) ranks farthest.
  function automatic compare_t prepare(input reg_idx_t dst, input hint_t hint, input warp_id_t warp,
                                       input rfc_entry_next_t [Slots-1:0][Ways-1:0] entry,
                                       input warp_id_t [Slots-1:0] slot_warp,
                                       input reg_idx_t [ResultBuses-1:0] stage2_dst);
    compare_t compare;
    for (int slot = 0; slot < Slots; slot++) begin
      for (int way = 0; way < Ways; way++) begin
        logic [HintWidth:0] distance;
        if (entry[slot][way].distance == DistanceDead) begin
          distance = {1'b1, {HintWidth{1'b0}}};
        end else begin
          distance = {1'b0, entry[slot][way].distance};
        end
        compare.match[slot][way] = entry[slot][way].register_index == dst;
        compare.fits[slot][way]  = {1'b0, hint} <= distance;
      end
      compare.warp_match[slot] = slot_warp[slot] == warp;
    end
    for (int bus = 0; bus < ResultBuses; bus++) begin
      compare.install_match[bus] = stage2_dst[bus] == dst;
    end
    return compare;
  endfunction

  logic        [     Queues-1:0]                    queue_in_valid;
  logic        [     Queues-1:0]                    queue_in_ready;
  result_t     [     Queues-1:0]                    queue_in;
  logic        [     Queues-1:0]                    queue_out_valid;
  logic        [     Queues-1:0][ControlCopies-1:0] queue_out_valid_copy;
  logic        [     Queues-1:0]                    queue_accept;
  logic        [     Queues-1:0]                    queue_wake;
  logic        [     Queues-1:0]                    queue_pop;
  wb_control_t [     Queues-1:0]                    queue_control;
  wb_lanes_t   [     Queues-1:0]                    queue_lanes;
  wb_control_t                                      control_sfu_media;
  wb_lanes_t   [ResultBuses-1:0]                    lanes_s1;
  logic        [     Queues-1:0][CompareCopies-1:0] queue_compare_valid_copy;
  compare_t    [     Queues-1:0]                    queue_compare;
  compare_t                                         compare_sfu_media;
  compare_t    [ResultBuses-1:0]                    compare_s1;
  reg_idx_t    [ResultBuses-1:0]                    dst_s2_next;

  // stage-2 destinations load on every valid head
  always_comb begin
    for (int bus = 0; bus < ResultBuses; bus++) begin
      dst_s2_next[bus] = head_valid_s1[bus] ? control_s1[bus].dst : dst_s2[bus];
    end
  end

  // skid buffers
  assign queue_in_valid = {
    lsu_result_valid, media_result_valid, sfu_result_valid, fma_result_valid, alu_result_valid
  };
  assign queue_in = {lsu_result, media_result, sfu_result, fma_result, alu_result};

  for (genvar queue = 0; queue < Queues; queue++) begin : g_queue
    wb_control_t       in_control;
    wb_lanes_t         in_lanes;
    compare_t          in_compare;
    wb_control_t [1:0] held_control;
    compare_t    [1:0] held_compare;

    assign wb_sb_lookup_tag[queue] = queue_in[queue].tag;

    // destination class and row of the accepted result
    always_comb begin
      logic lanes;
      row_addr_t reg_base;
      lanes = HalfRate ? |queue_in[queue].mask[HalfLanes-1:0] : |queue_in[queue].mask;
      in_control = '0;
      in_control.tag = queue_in[queue].tag;
      in_control.poison = queue_in[queue].poison;
      in_lanes.mask = queue_in[queue].mask;
      in_lanes.pred_value = queue_in[queue].pred_value;
      in_lanes.data = queue_in[queue].data;
      in_control.warp_onehot[Warps-1:0] = Warps'(1) << queue_in[queue].tag.warp;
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
      in_control.writes_register = !queue_in[queue].poison &&
          sb_wb_lookup_dst_valid[queue] && !sb_wb_lookup_dst_predicate[queue] && lanes;
      in_control.writes_predicate = !queue_in[queue].poison &&
          sb_wb_lookup_dst_valid[queue] && sb_wb_lookup_dst_predicate[queue] &&
          (queue == QueueAlu || queue == QueueFma);
    end

    // compares of the accepted result and of the held ones, against the cache after this cycle
    always_comb begin
      in_compare = prepare(sb_wb_lookup_dst[queue], sb_wb_lookup_hint[queue],
                           queue_in[queue].tag.warp, rfc_wb_entry_next, rfc_wb_slot_warp_next,
                           dst_s2_next);
      for (int entry = 0; entry < 2; entry++) begin
        held_compare[entry] = prepare(held_control[entry].dst, held_control[entry].hint,
                                      held_control[entry].tag.warp, rfc_wb_entry_next,
                                      rfc_wb_slot_warp_next, dst_s2_next);
      end
    end

    orw_skid #(
        .payload_t    (wb_control_t),
        .data_t       (wb_lanes_t),
        .record_t     (compare_t),
        .PayloadCopies(ControlCopies),
        .RecordCopies (CompareCopies),
        .CopyValid    (queue == QueueSfu)
    ) u_skid (
        .clk                  (clk),
        .rst_n                (rst_n),
        .in_valid             (queue_in_valid[queue]),
        .in_ready             (queue_in_ready[queue]),
        .in_payload           (in_control),
        .in_data              (in_lanes),
        .in_record            (in_compare),
        .held_payload         (held_control),
        .held_record          (held_compare),
        .out_valid            (queue_out_valid[queue]),
        .out_valid_copy       (queue_out_valid_copy[queue]),
        .out_record_valid_copy(queue_compare_valid_copy[queue]),
        .out_ready            (queue_pop[queue]),
        .out_payload          (queue_control[queue]),
        .out_data             (queue_lanes[queue]),
        .out_record           (queue_compare[queue])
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
    logic [$bits(wb_control_t)-1:0] sfu_bits;
    logic [$bits(wb_control_t)-1:0] media_bits;
    logic [$bits(wb_control_t)-1:0] chosen_bits;
    sfu_bits   = queue_control[QueueSfu];
    media_bits = queue_control[QueueMedia];
    for (int bit_index = 0; bit_index < $bits(wb_control_t); bit_index++) begin
      chosen_bits[bit_index] = queue_out_valid_copy[QueueSfu][bit_index/ControlSlice] ?
          sfu_bits[bit_index] : media_bits[bit_index];
    end
    control_sfu_media = wb_control_t'(chosen_bits);
  end

  always_comb begin
    logic [CompareBits-1:0] sfu_bits;
    logic [CompareBits-1:0] media_bits;
    logic [CompareBits-1:0] chosen_bits;
    sfu_bits   = queue_compare[QueueSfu];
    media_bits = queue_compare[QueueMedia];
    for (int bit_index = 0; bit_index < CompareBits; bit_index++) begin
      chosen_bits[bit_index] = queue_compare_valid_copy[QueueSfu][bit_index/CompareSliceBits] ?
          sfu_bits[bit_index] : media_bits[bit_index];
    end
    compare_sfu_media = compare_t'(chosen_bits);
  end

  always_comb begin
    head_valid_s1[BusAlu] = queue_out_valid[QueueAlu];
    control_s1[BusAlu] = queue_control[QueueAlu];
    compare_s1[BusAlu] = queue_compare[QueueAlu];
    lanes_s1[BusAlu] = queue_lanes[QueueAlu];
    head_valid_s1[BusFma] = queue_out_valid[QueueFma];
    control_s1[BusFma] = queue_control[QueueFma];
    compare_s1[BusFma] = queue_compare[QueueFma];
    lanes_s1[BusFma] = queue_lanes[QueueFma];
    head_valid_s1[BusSfuMedia] = queue_out_valid[QueueSfu] || queue_out_valid[QueueMedia];
    control_s1[BusSfuMedia] = control_sfu_media;
    compare_s1[BusSfuMedia] = compare_sfu_media;
    lanes_s1[BusSfuMedia] = queue_out_valid[QueueSfu] ? queue_lanes[QueueSfu] :
        queue_lanes[QueueMedia];
    head_valid_s1[BusLsu] = queue_out_valid[QueueLsu];
    control_s1[BusLsu] = queue_control[QueueLsu];
    compare_s1[BusLsu] = queue_compare[QueueLsu];
    lanes_s1[BusLsu] = queue_lanes[QueueLsu];

    for (int bus = 0; bus < ResultBuses; bus++) begin
      head_s1[bus].tag        = control_s1[bus].tag;
      head_s1[bus].mask       = lanes_s1[bus].mask;
      head_s1[bus].data       = lanes_s1[bus].data;
      head_s1[bus].pred_value = lanes_s1[bus].pred_value;
      head_s1[bus].poison     = control_s1[bus].poison;
      match_s1[bus]           = compare_s1[bus].match;
      fits_s1[bus]            = compare_s1[bus].fits;
      install_match_s1[bus]   = compare_s1[bus].install_match;
      warp_match_s1[bus]      = compare_s1[bus].warp_match;
    end

    queue_pop[QueueAlu]   = go_s1[BusAlu];
    queue_pop[QueueFma]   = go_s1[BusFma];
    queue_pop[QueueSfu]   = go_s1[BusSfuMedia] && queue_out_valid[QueueSfu];
    queue_pop[QueueMedia] = go_s1[BusSfuMedia] && !queue_out_valid[QueueSfu];
    queue_pop[QueueLsu]   = go_s1[BusLsu];
  end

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

  // early wake-up of a result that is the head of its bus next cycle and completes its entry
  always_comb begin
    for (int queue = 0; queue < Queues; queue++) begin
      queue_accept[queue] = queue_in_valid[queue] && queue_in_ready[queue];
      queue_wake[queue] = queue_accept[queue] && !queue_out_valid[queue] && queue_completes[queue];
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

endmodule
