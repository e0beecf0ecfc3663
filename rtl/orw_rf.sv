module orw_rf
  import orw_pkg::*;
  import orw_rfcwb_pkg::*;
#(
    parameter int Banks = NumBanks,
    parameter int Rows = BankRows,
    parameter int Lanes = NumLanes,
    parameter int Groups = BankGroups,
    localparam int RowBits = $clog2(Rows)
) (
    input logic clk,
    input logic rst_n,

    input logic [Banks-1:0][Groups-1:0]                wb_rf_write_valid,
    input logic [Banks-1:0][Groups-1:0][  RowBits-1:0] wb_rf_write_row,
    input logic [Banks-1:0][ Lanes-1:0]                wb_rf_write_mask,
    input logic [Banks-1:0][ Lanes-1:0][DataWidth-1:0] wb_rf_write_data,

    input logic [Banks-1:0]              collect_rf_read_valid,
    input logic [Banks-1:0][RowBits-1:0] collect_rf_read_row,

    output logic [Banks-1:0][Lanes-1:0][DataWidth-1:0] rf_collect_read_data
);

  localparam int GroupLanes = (Lanes + Groups - 1) / Groups;

  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
    logic [Groups-1:0]              read_copy_valid_q;
    logic [Groups-1:0][RowBits-1:0] read_copy_row_q;

    // the read address of the next cycle, one copy per group of macros to keep the fan-out low
    for (genvar group = 0; group < Groups; group++) begin : g_group
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          read_copy_valid_q[group] <= 1'b0;
        end else begin
          read_copy_valid_q[group] <= collect_rf_read_valid[bank];
        end
      end

      always_ff @(posedge clk) begin
        if (collect_rf_read_valid[bank]) begin
          read_copy_row_q[group] <= collect_rf_read_row[bank];
        end
      end
    end

    for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
      logic               lane_write;
      logic               lane_enable;
      logic [RowBits-1:0] bank_addr;

      // a write wins over the read of the same bank, which is then void
      assign lane_write = wb_rf_write_valid[bank][lane/GroupLanes] & wb_rf_write_mask[bank][lane];
      assign lane_enable = wb_rf_write_valid[bank][lane/GroupLanes] ? lane_write :
          read_copy_valid_q[lane/GroupLanes];
      assign bank_addr = wb_rf_write_valid[bank][lane/GroupLanes] ?
          wb_rf_write_row[bank][lane/GroupLanes] : read_copy_row_q[lane/GroupLanes];

      orw_ram_sp #(
          .Width(DataWidth),
          .Depth(Rows)
      ) u_lane (
          .clk      (clk),
          .ram_ce   (lane_enable),
          .ram_we   (lane_write),
          .ram_addr (bank_addr),
          .ram_wdata(wb_rf_write_data[bank][lane]),
          .ram_rdata(rf_collect_read_data[bank][lane])
      );
    end
  end

endmodule
