module orw_collect_unit
  import orw_pkg::*;
  import orw_collect_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                                             alloc_valid,
    input collector_info_t                                  alloc_info,
    input reg_idx_t        [NumSources-1:0]                 alloc_src,
    input logic                                             alloc_squash,
    input lane_mask_t      [NumSources-1:0]                 alloc_hit_mask,
    input row_data_t       [NumSources-1:0]                 alloc_data,
    input logic            [NumSources-1:0]                 alloc_request,
    input logic            [NumSources-1:0]                 alloc_grant,
    input logic            [NumSources-1:0][NumSources-1:0] alloc_follow,
    input logic            [NumSources-1:0][ BankWidth-1:0] alloc_bank,
    input bank_row_t       [NumSources-1:0]                 alloc_row,

    input logic      [NumSources-1:0] read_grant,
    input logic      [  NumBanks-1:0] bank_busy,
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
    output logic            [NumSources-1:0]                unread,
    output logic            [NumSources-1:0]                read_now,
    output logic            [NumSources-1:0]                read_request,
    output logic            [NumSources-1:0][BankWidth-1:0] read_bank,
    output bank_row_t       [NumSources-1:0]                read_row,
    output row_data_t       [NumSources-1:0]                operand
);

  logic                                             valid_q;
  logic                                             squashed_q;
  logic                                             half_sent_q;
  collector_info_t                                  info_q;
  reg_idx_t        [NumSources-1:0]                 src_q;
  logic            [NumSources-1:0]                 pending_q;
  logic            [NumSources-1:0]                 issued_q;
  logic            [NumSources-1:0]                 returning_q;
  logic            [NumSources-1:0][NumSources-1:0] follow_q;
  lane_mask_t      [NumSources-1:0]                 hit_mask_q;
  logic            [NumSources-1:0][ BankWidth-1:0] bank_q;
  bank_row_t       [NumSources-1:0]                 row_q;
  row_data_t       [NumSources-1:0]                 data_q;
  logic            [NumSources-1:0]                 void_read;
  logic            [NumSources-1:0]                 merge;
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
    // a read granted last cycle is lost when write-back takes the bank in this cycle
    assign void_read[source] = issued_q[source] & bank_busy[bank_q[source]];

    // pending, then issued to the address flops, then returning from the macros
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pending_q[source]   <= 1'b0;
        issued_q[source]    <= 1'b0;
        returning_q[source] <= 1'b0;
      end else if (alloc_valid) begin
        pending_q[source]   <= alloc_request[source] & ~alloc_grant[source];
        issued_q[source]    <= alloc_grant[source];
        returning_q[source] <= 1'b0;
      end else begin
        pending_q[source]   <= (pending_q[source] & ~read_grant[source]) | void_read[source];
        issued_q[source]    <= read_grant[source];
        returning_q[source] <= issued_q[source] & ~void_read[source];
      end
    end

    always_ff @(posedge clk) begin
      if (alloc_valid) begin
        hit_mask_q[source] <= alloc_hit_mask[source];
        follow_q[source]   <= alloc_follow[source];
        bank_q[source]     <= alloc_bank[source];
        row_q[source]      <= alloc_row[source];
      end
    end

    // bank lanes of this source, or of the first source naming the same register
    assign merge[source] = returning_q[source] | (|(follow_q[source] & returning_q));

    for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane
      logic bank_lane;

      assign bank_lane = merge[source] & ~hit_mask_q[source][lane];

      assign operand[source][lane*DataWidth+:DataWidth] = bank_lane ?
          read_data[bank_q[source]][lane*DataWidth+:DataWidth] :
          data_q[source][lane*DataWidth+:DataWidth];

      always_ff @(posedge clk) begin
        if (alloc_valid) begin
          data_q[source][lane*DataWidth+:DataWidth] <=
              alloc_data[source][lane*DataWidth+:DataWidth];
        end else if (bank_lane) begin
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
  assign unread = pending_q | issued_q | returning_q;
  assign read_now = issued_q & ~void_read;
  assign read_bank = bank_q;
  assign read_row = row_q;
  assign read_request = {NumSources{valid_q & ~squashed_q}} & pending_q;
  // a unit is ready while its last bank lanes return, and they are merged on the way out
  assign operands_ready = valid_q & (~squashed_q | half_sent_q) & ~|pending_q & ~|issued_q;
  // a squash after the low half went out still lets the high half follow
  assign droppable = valid_q & squashed_q & ~half_sent_q & ~|issued_q & ~|returning_q;

endmodule
