module orw_rf
  import orw_pkg::*;
#(
    parameter int Banks = NumBanks,
    parameter int Rows = BankRows,
    parameter int Lanes = NumLanes,
    localparam int RowBits = $clog2(Rows)
) (
    input logic clk,
    input logic rst_n,

    input logic [Banks-1:0]                             wb_rf_write_valid,
    input logic [Banks-1:0][RowBits-1:0]                wb_rf_write_row,
    input logic [Banks-1:0][  Lanes-1:0]                wb_rf_write_mask,
    input logic [Banks-1:0][  Lanes-1:0][DataWidth-1:0] wb_rf_write_data,

    input logic [Banks-1:0]              collect_rf_read_valid,
    input logic [Banks-1:0][RowBits-1:0] collect_rf_read_row,

    output logic [Banks-1:0][Lanes-1:0][DataWidth-1:0] rf_collect_read_data
);

  // rst_n only qualifies the bound checker, as the banks hold no control state
  logic unused_reset;
  assign unused_reset = rst_n;

  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
    logic [RowBits-1:0] bank_addr;

    // a write wins over a read of the same bank
    assign bank_addr = wb_rf_write_valid[bank] ? wb_rf_write_row[bank] : collect_rf_read_row[bank];

    for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
      logic lane_write;
      logic lane_enable;

      assign lane_write  = wb_rf_write_valid[bank] & wb_rf_write_mask[bank][lane];
      assign lane_enable = wb_rf_write_valid[bank] ? lane_write : collect_rf_read_valid[bank];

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
