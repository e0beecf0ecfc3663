module fakeram_256x128 #(
    parameter int BITS = 128,
    parameter int WORD_DEPTH = 256,
    parameter int ADDR_WIDTH = 8
) (
    output logic [      BITS-1:0] rd_out,
    input  logic [ADDR_WIDTH-1:0] addr_in,
    input  logic                  we_in,
    input  logic [      BITS-1:0] wd_in,
    input  logic                  clk,
    input  logic                  ce_in
);

  logic [BITS-1:0] mem[WORD_DEPTH];

  // rd_out changes only on a read and holds through writes and idle cycles
  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end else begin
        rd_out <= mem[addr_in];
      end
    end
  end

endmodule
