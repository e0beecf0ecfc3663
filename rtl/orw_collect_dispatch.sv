module orw_collect_dispatch
  import orw_pkg::*;
  import orw_collect_pkg::*;
#(
    parameter bit HalfRate  = 1'b0,
    parameter bit Partition = 1'b0
) (
    input logic clk,
    input logic rst_n,

    input logic            [NumCollectors-1:0]                    candidate,
    input logic            [NumCollectors-1:0]                    half_sent,
    input logic            [NumCollectors-1:0][NumCollectors-1:0] older,
    input collector_info_t [NumCollectors-1:0]                    info,
    input row_data_t       [NumCollectors-1:0][   NumSources-1:0] operand,

    input  logic      port_ready,
    input  logic      port_hold,
    input  logic      held_squash,
    output logic      port_valid,
    output dispatch_t port_payload,

    output logic [NumCollectors-1:0] send,
    output logic                     send_final,

    // withdrawal of a squashed instruction not yet presented
    output logic      [NumCollectors-1:0] withdraw_owner,
    output logic                          drop_request,
    output warp_id_t                      drop_warp,
    output entry_id_t                     drop_entry,
    input  logic                          drop_taken
);

  localparam int HalfLanes = NumLanes / 2;
  localparam int HalfBits = HalfLanes * DataWidth;

  logic      [NumCollectors-1:0] continuing;
  logic      [NumCollectors-1:0] eligible;
  logic      [NumCollectors-1:0] pick;
  logic                          load;
  logic                          pick_half;
  dispatch_t                     payload;
  logic                          valid_q;
  dispatch_t                     payload_q;
  logic      [NumCollectors-1:0] owner_q;
  logic                          withdraw;
  logic                          drop_q;
  warp_id_t                      drop_warp_q;
  entry_id_t                     drop_entry_q;

  // the second half of a split instruction goes ahead of older collectors
  assign continuing = candidate & half_sent;
  assign eligible   = (|continuing) ? continuing : candidate;

  always_comb begin
    for (int collector = 0; collector < NumCollectors; collector++) begin
      pick[collector] = eligible[collector];
      for (int other = 0; other < NumCollectors; other++) begin
        if (other != collector && eligible[other] && older[other][collector]) begin
          pick[collector] = 1'b0;
        end
      end
    end
  end

  assign load       = |candidate & ((~valid_q & ~drop_q) | port_ready);
  assign send       = pick & {NumCollectors{load}};
  assign pick_half  = HalfRate & |continuing;
  assign send_final = load & (~HalfRate | pick_half);

  // collector to port mux
  always_comb begin
    collector_info_t                  selected_info;
    row_data_t       [NumSources-1:0] selected_operand;

    selected_info    = '0;
    selected_operand = '0;
    for (int collector = 0; collector < NumCollectors; collector++) begin
      if (pick[collector]) begin
        selected_info |= info[collector];
        selected_operand |= operand[collector];
      end
    end

    payload               = '0;
    payload.tag.partition = Partition;
    payload.tag.warp      = selected_info.warp;
    payload.tag.entry     = selected_info.entry;
    payload.tag.half      = pick_half;
    payload.opcode        = selected_info.opcode;
    payload.func          = selected_info.func;
    payload.imm_valid     = selected_info.imm_valid;
    payload.imm           = selected_info.imm;
    if (HalfRate) begin
      payload.mask[HalfLanes-1:0] = pick_half ? selected_info.mask[NumLanes-1:HalfLanes] :
          selected_info.mask[HalfLanes-1:0];
      payload.pred_value[HalfLanes-1:0] = pick_half ?
          selected_info.pred_value[NumLanes-1:HalfLanes] :
          selected_info.pred_value[HalfLanes-1:0];
      for (int source = 0; source < NumSources; source++) begin
        payload.operand[source][HalfBits-1:0] = pick_half ?
            selected_operand[source][RowWidth-1:HalfBits] :
            selected_operand[source][HalfBits-1:0];
      end
    end else begin
      payload.mask       = selected_info.mask;
      payload.pred_value = selected_info.pred_value;
      payload.operand    = selected_operand;
    end
  end

  // a request falls only while the port does not show it, and never once a half went out
  assign withdraw = valid_q & held_squash & ~payload_q.tag.half & ~port_hold;
  assign withdraw_owner = owner_q & {NumCollectors{withdraw & HalfRate}};

  // dispatch register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
    end else if (withdraw) begin
      valid_q <= 1'b0;
    end else if ((~valid_q & ~drop_q) | port_ready) begin
      valid_q <= |candidate;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      payload_q <= payload;
      owner_q   <= pick;
    end
  end

  // the withdrawn instruction waits here until the drop channel takes it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_q <= 1'b0;
    end else if (withdraw | drop_taken) begin
      drop_q <= withdraw;
    end
  end

  always_ff @(posedge clk) begin
    if (withdraw) begin
      drop_warp_q  <= payload_q.tag.warp;
      drop_entry_q <= payload_q.tag.entry;
    end
  end

  assign drop_request = drop_q;
  assign drop_warp    = drop_warp_q;
  assign drop_entry   = drop_entry_q;

  assign port_valid   = valid_q;
  assign port_payload = payload_q;

endmodule
