module orw_simt_arb #(
    parameter  int Count      = 24,
    localparam int IndexWidth = $clog2(Count)
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic [     Count-1:0] arb_request,
    input  logic                  arb_advance,
    output logic                  arb_valid,
    output logic [IndexWidth-1:0] arb_index
);

  logic [Count-1:0] above_q;
  logic [Count-1:0] above_d;
  logic [Count-1:0] request_above;
  logic             found_above;

  // lowest request above the last grant, else lowest request
  always_comb begin
    request_above = arb_request & above_q;
    found_above   = request_above != '0;
    arb_valid     = arb_request != '0;
    arb_index     = '0;
    for (int i = Count - 1; i >= 0; i--) begin
      if (found_above ? request_above[i] : arb_request[i]) begin
        arb_index = IndexWidth'(i);
      end
    end
  end

  always_comb begin
    for (int i = 0; i < Count; i++) begin
      above_d[i] = i > int'(arb_index);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      above_q <= '0;
    end else if (arb_advance && arb_valid) begin
      above_q <= above_d;
    end
  end

endmodule
