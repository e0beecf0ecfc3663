module orw_simt_arb #(
    parameter  int Count      = 24,
    localparam int IndexWidth = $clog2(Count)
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic [     Count-1:0] arb_request,
    input  logic                  arb_advance,
    output logic                  arb_valid,
    output logic [IndexWidth-1:0] arb_index,
    output logic [     Count-1:0] arb_grant
);

  typedef logic [Count-1:0] vector_t;

  function automatic logic [IndexWidth-1:0] encode(vector_t grant);
    logic [IndexWidth-1:0] index;
    index = '0;
    for (int i = 0; i < Count; i++) begin
      index = index | (grant[i] ? IndexWidth'(i) : '0);
    end
    return index;
  endfunction

  logic [Count-1:0] above_q;
  logic             pick_valid;
  logic [Count-1:0] pick_grant;
  logic [Count-1:0] pick_grant_above;

  assign pick_valid = arb_request != '0;

  orw_pick_rotate #(
      .Width(Count)
  ) u_pick (
      .request    (arb_request),
      .above      (above_q),
      .grant      (pick_grant),
      .grant_above(pick_grant_above)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      above_q <= '0;
    end else if (arb_advance && pick_valid) begin
      above_q <= pick_grant_above;
    end
  end

  assign arb_valid = pick_valid;
  assign arb_index = encode(pick_grant);
  assign arb_grant = pick_grant;

endmodule
