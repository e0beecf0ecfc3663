module orw_collect_issue_chk
  import orw_pkg::*;
  import orw_collect_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                                        issue_take,
    input logic [NumCollectors-1:0]                    alloc,
    input logic [NumCollectors-1:0]                    unit_valid,
    input logic [NumCollectors-1:0][NumCollectors-1:0] older_q
);

  // allocation only into a free collector, one per cycle
  collect_alloc_free_a :
  assert property (@(posedge clk) disable iff (!rst_n) issue_take |-> |(~unit_valid));

  collect_alloc_onehot_a :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(alloc) && (|alloc == issue_take));

  // age order is total over held collectors
  for (genvar row = 0; row < NumCollectors; row++) begin : g_row
    for (genvar column = row + 1; column < NumCollectors; column++) begin : g_column
      collect_age_order_a :
      assert property (@(posedge clk) disable iff (!rst_n)
          unit_valid[row] && unit_valid[column] |->
          older_q[row][column] != older_q[column][row]);
    end
  end

endmodule

bind orw_collect_issue orw_collect_issue_chk u_orw_collect_issue_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .issue_take(issue_take),
    .alloc     (alloc),
    .unit_valid(unit_valid),
    .older_q   (older_q)
);
