module orw_ram_sp_chk #(
    parameter int Depth = 256,
    localparam int AddrWidth = $clog2(Depth)
) (
    input logic                 clk,
    input logic                 ram_ce,
    input logic                 ram_we,
    input logic [AddrWidth-1:0] ram_addr
);

  // control known
  ram_ce_known_a :
  assert property (@(posedge clk) !$isunknown(ram_ce));

  ram_we_known_a :
  assert property (@(posedge clk) ram_ce |-> !$isunknown(ram_we));

  ram_addr_known_a :
  assert property (@(posedge clk) ram_ce |-> !$isunknown(ram_addr));

  // address in range
  ram_addr_range_a :
  assert property (@(posedge clk) ram_ce |-> 32'(ram_addr) < Depth);

  // accesses seen
  ram_read_c :
  cover property (@(posedge clk) ram_ce && !ram_we);

  ram_write_c :
  cover property (@(posedge clk) ram_ce && ram_we);

  ram_write_then_read_c :
  cover property (@(posedge clk) ram_ce && ram_we ##1 ram_ce && !ram_we && $stable(ram_addr));

endmodule
