module orw_simt_arb #(
    parameter  int Count      = 24,
    parameter  bit Registered = 1'b0,
    localparam int IndexWidth = $clog2(Count)
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic [     Count-1:0] arb_request,
    input  logic                  arb_advance,
    output logic                  arb_valid,
    output logic [IndexWidth-1:0] arb_index
);

  logic [     Count-1:0] above_q;
  logic [     Count-1:0] above_d;
  logic [     Count-1:0] above;
  logic [     Count-1:0] request_above;
  logic                  found_above;
  logic                  pick_valid;
  logic [IndexWidth-1:0] pick_index;

  always_comb begin
    for (int i = 0; i < Count; i++) begin
      above_d[i] = i > int'(arb_index);
    end
  end

  // lowest request above the last grant, else lowest request
  always_comb begin
    request_above = arb_request & above;
    found_above   = request_above != '0;
    pick_valid    = arb_request != '0;
    pick_index    = '0;
    for (int i = Count - 1; i >= 0; i--) begin
      if (found_above ? request_above[i] : arb_request[i]) begin
        pick_index = IndexWidth'(i);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      above_q <= '0;
    end else if (arb_advance && arb_valid) begin
      above_q <= above_d;
    end
  end

  // a registered pick is one cycle old, so the user checks that it still requests
  if (Registered) begin : g_registered
    logic                  valid_q;
    logic [IndexWidth-1:0] index_q;

    assign above = arb_advance && arb_valid ? above_d : above_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_q <= 1'b0;
        index_q <= '0;
      end else begin
        valid_q <= pick_valid;
        index_q <= pick_index;
      end
    end

    assign arb_valid = valid_q;
    assign arb_index = index_q;
  end else begin : g_direct
    assign above     = above_q;
    assign arb_valid = pick_valid;
    assign arb_index = pick_index;
  end

endmodule
