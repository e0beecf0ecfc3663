module orw_ram_sp #(
    parameter int Width = 32,
    parameter int Depth = 256,
    localparam int AddrWidth = $clog2(Depth)
) (
    input  logic                 clk,
    input  logic                 ram_ce,
    input  logic                 ram_we,
    input  logic [AddrWidth-1:0] ram_addr,
    input  logic [    Width-1:0] ram_wdata,
    output logic [    Width-1:0] ram_rdata
);

  localparam int FlopBitsMax = 4096;

  if (Width == 32 && Depth == 256) begin : g_256x32
    fakeram7_256x32 u_macro (
        .clk    (clk),
        .ce_in  (ram_ce),
        .we_in  (ram_we),
        .addr_in(ram_addr),
        .wd_in  (ram_wdata),
        .rd_out (ram_rdata)
    );
  end else if (Width == 128 && Depth == 256) begin : g_256x128
    fakeram_256x128 u_macro (
        .clk    (clk),
        .ce_in  (ram_ce),
        .we_in  (ram_we),
        .addr_in(ram_addr),
        .wd_in  (ram_wdata),
        .rd_out (ram_rdata)
    );
  end else if (Width * Depth <= FlopBitsMax) begin : g_flops
    logic [Width-1:0] mem_q    [Depth];
    logic             write_en;
    logic             read_en;

    assign write_en = ram_ce & ram_we;
    assign read_en  = ram_ce & ~ram_we;

    // storage
    always_ff @(posedge clk) begin
      if (write_en) begin
        mem_q[ram_addr] <= ram_wdata;
      end
    end

    // registered read
    always_ff @(posedge clk) begin
      if (read_en) begin
        ram_rdata <= mem_q[ram_addr];
      end
    end
  end else begin : g_unmapped
    $error(
        "orw_ram_sp: no macro for %0d x %0d and over %0d bits for flops", Depth, Width, FlopBitsMax
    );
  end

endmodule
