module orw_rf_chk
  import orw_pkg::*;
  import orw_rfcwb_pkg::*;
#(
    parameter int Banks = NumBanks,
    parameter int Rows = BankRows,
    parameter int Groups = BankGroups,
    localparam int RowBits = $clog2(Rows)
) (
    input logic                                       clk,
    input logic                                       rst_n,
    input logic [Banks-1:0][ Groups-1:0]              wb_rf_write_valid,
    input logic [Banks-1:0][ Groups-1:0][RowBits-1:0] wb_rf_write_row,
    input logic [Banks-1:0]                           collect_rf_read_valid,
    input logic [Banks-1:0][RowBits-1:0]              collect_rf_read_row
);

  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
    // every group of macros sees the same write
    rf_write_copies_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        wb_rf_write_valid[bank] == {Groups{wb_rf_write_valid[bank][0]}} &&
        (!wb_rf_write_valid[bank][0] || wb_rf_write_row[bank] == {Groups{wb_rf_write_row[bank][0]}}));

    // a read granted for a cycle in which the bank is written is void
    rf_void_read_c :
    cover property (@(posedge clk) disable iff (!rst_n)
        collect_rf_read_valid[bank] ##1 wb_rf_write_valid[bank][0]);

    rf_control_known_a :
    assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
        {wb_rf_write_valid[bank][0], collect_rf_read_valid[bank]}
    ));

    rf_write_row_known_a :
    assert property (@(posedge clk) disable iff (!rst_n) wb_rf_write_valid[bank][0] |-> !$isunknown(
        wb_rf_write_row[bank][0]
    ));

    rf_read_row_known_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        collect_rf_read_valid[bank] |-> !$isunknown(
        collect_rf_read_row[bank]
    ));

    // a row read right after its write
    rf_write_then_read_c :
    cover property (@(posedge clk) disable iff (!rst_n)
        wb_rf_write_valid[bank][0] && collect_rf_read_valid[bank] &&
        collect_rf_read_row[bank] == wb_rf_write_row[bank][0] ##1 !wb_rf_write_valid[bank][0]);
  end

endmodule

bind orw_rf orw_rf_chk #(
    .Banks (Banks),
    .Rows  (Rows),
    .Groups(Groups)
) u_orw_rf_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .wb_rf_write_valid    (wb_rf_write_valid),
    .wb_rf_write_row      (wb_rf_write_row),
    .collect_rf_read_valid(collect_rf_read_valid),
    .collect_rf_read_row  (collect_rf_read_row)
);
