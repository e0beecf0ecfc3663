module orw_collect_unit
  import orw_pkg::*;
  import orw_collect_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                             alloc_valid,
    input collector_info_t                  alloc_info,
    input logic            [NumSources-1:0] alloc_src_valid,
    input reg_idx_t        [NumSources-1:0] alloc_src,
    input logic                             alloc_squash,

    input lane_mask_t [NumSources-1:0]                 lookup_hit_mask,
    input row_data_t  [NumSources-1:0]                 lookup_data,
    input logic       [NumSources-1:0]                 lookup_request,
    input logic       [NumSources-1:0][NumSources-1:0] lookup_follow,
    input logic       [NumSources-1:0][ BankWidth-1:0] lookup_bank,
    input bank_row_t  [NumSources-1:0]                 lookup_row,

    input logic      [NumSources-1:0] read_grant,
    input row_data_t [  NumBanks-1:0] read_data,

    input logic squash,
    input logic send,
    input logic send_final,
    input logic drop,
    input logic withdraw,

    output logic                                            valid,
    output logic                                            operands_ready,
    output logic                                            half_sent,
    output logic                                            droppable,
    output collector_info_t                                 info,
    output reg_idx_t        [NumSources-1:0]                src,
    output logic            [NumSources-1:0]                read_pending,
    output logic            [NumSources-1:0]                read_request,
    output logic            [NumSources-1:0][BankWidth-1:0] read_bank,
    output bank_row_t       [NumSources-1:0]                read_row,
    output row_data_t       [NumSources-1:0]                operand
);

  logic                                             valid_q;
  logic                                             squashed_q;
  logic                                             lookup_q;
  logic                                             half_sent_q;
  collector_info_t                                  info_q;
  reg_idx_t        [NumSources-1:0]                 src_q;
  logic            [NumSources-1:0]                 pending_q;
  logic            [NumSources-1:0]                 inflight_q;
  logic            [NumSources-1:0][NumSources-1:0] follow_q;
  lane_mask_t      [NumSources-1:0]                 hit_mask_q;
  logic            [NumSources-1:0][ BankWidth-1:0] bank_q;
  bank_row_t       [NumSources-1:0]                 row_q;
  row_data_t       [NumSources-1:0]                 data_q;
  logic                                             release_en;

  assign release_en = send_final | drop | withdraw;

  // occupancy and phase
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
    end else if (alloc_valid | release_en) begin
      valid_q <= alloc_valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_q <= 1'b0;
    end else if (alloc_valid | lookup_q) begin
      lookup_q <= alloc_valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      squashed_q <= 1'b0;
    end else if (alloc_valid) begin
      squashed_q <= alloc_squash;
    end else if (valid_q & squash) begin
      squashed_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      half_sent_q <= 1'b0;
    end else if (alloc_valid | send | withdraw) begin
      half_sent_q <= ~alloc_valid & ~send_final & ~withdraw;
    end
  end

  // instruction fields
  always_ff @(posedge clk) begin
    if (alloc_valid) begin
      info_q <= alloc_info;
      src_q  <= alloc_src;
    end
  end

  for (genvar source = 0; source < NumSources; source++) begin : g_source
    // every valid source counts as unread until the lookup decides
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pending_q[source] <= 1'b0;
      end else if (alloc_valid) begin
        pending_q[source] <= alloc_src_valid[source];
      end else if (lookup_q) begin
        pending_q[source] <= lookup_request[source];
      end else if (read_grant[source]) begin
        pending_q[source] <= 1'b0;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        inflight_q[source] <= 1'b0;
      end else if (read_grant[source] | inflight_q[source]) begin
        inflight_q[source] <= read_grant[source];
      end
    end

    // lookup result
    always_ff @(posedge clk) begin
      if (lookup_q) begin
        hit_mask_q[source] <= lookup_hit_mask[source];
        follow_q[source]   <= lookup_follow[source];
        bank_q[source]     <= lookup_bank[source];
        row_q[source]      <= lookup_row[source];
      end
    end

    // rfc capture, then bank lanes merged under the rfc lane mask
    for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane
      logic bank_en;

      assign bank_en = (inflight_q[source] | (|(follow_q[source] & inflight_q))) &
          ~hit_mask_q[source][lane];

      always_ff @(posedge clk) begin
        if (lookup_q) begin
          data_q[source][lane*DataWidth+:DataWidth] <=
              lookup_data[source][lane*DataWidth+:DataWidth];
        end else if (bank_en) begin
          data_q[source][lane*DataWidth+:DataWidth] <=
              read_data[bank_q[source]][lane*DataWidth+:DataWidth];
        end
      end
    end
  end

  // outputs
  assign valid = valid_q;
  assign half_sent = half_sent_q;
  assign info = info_q;
  assign src = src_q;
  assign read_pending = pending_q;
  assign read_bank = bank_q;
  assign read_row = row_q;
  assign operand = data_q;
  assign read_request = {NumSources{valid_q & ~lookup_q & ~squashed_q}} & pending_q;
  // a squash after the low half went out still lets the high half follow
  assign operands_ready = valid_q & ~lookup_q & (~squashed_q | half_sent_q) & ~|pending_q &
      ~|inflight_q;
  assign droppable = valid_q & ~lookup_q & squashed_q & ~half_sent_q & ~|inflight_q;

endmodule
