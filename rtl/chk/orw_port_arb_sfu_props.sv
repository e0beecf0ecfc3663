module orw_port_arb_sfu_props
  import orw_pkg::*;
#(
    parameter bit HalfRate = 1'b0
) (
    // the full-rate variant checks nothing here
    /* verilator lint_off UNUSEDSIGNAL */
    input logic clk,
    input logic rst_n,

    input logic [NumPartitions-1:0] sfu_valid
    /* verilator lint_on UNUSEDSIGNAL */
);

  // at half rate the shared credit lets exactly one instruction at a time reach the sfu port
  if (HalfRate) begin : g_half
    arb_sfu_one_request_a :
    assert property (@(posedge clk) disable iff (!rst_n) (sfu_valid & (sfu_valid - 1'b1)) == '0);
  end

endmodule

bind orw_port_arb orw_port_arb_sfu_props #(
    .HalfRate(HalfRate)
) u_orw_port_arb_sfu_props (
    .clk      (clk),
    .rst_n    (rst_n),
    .sfu_valid(sfu_valid)
);
