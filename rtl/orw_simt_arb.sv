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
    output logic [IndexWidth-1:0] arb_index,
    output logic [     Count-1:0] arb_grant
);

  typedef logic [Count-1:0] vector_t;

  localparam vector_t AboveFirst = ~vector_t'(1);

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
  logic [Count-1:0] pick_stay;
  logic [Count-1:0] pick_stay_above;

  assign pick_valid = arb_request != '0;

  orw_pick_rotate #(
      .Width(Count)
  ) u_stay (
      .request    (arb_request),
      .above      (above_q),
      .grant      (pick_stay),
      .grant_above(pick_stay_above)
  );

  // A registered pick is one cycle old, so the user checks that it still requests. The picks
  // for the old and for the advanced pointer are both made ahead, and the advance only
  // chooses between them, to keep it off the priority logic.
  if (Registered) begin : g_registered
    logic                  valid_q;
    logic [IndexWidth-1:0] index_q;
    logic [     Count-1:0] grant_q;
    logic [     Count-1:0] grant_above_q;
    logic [     Count-1:0] pick_moved;
    logic [     Count-1:0] pick_moved_above;
    logic                  moved;

    orw_pick_rotate #(
        .Width(Count)
    ) u_moved (
        .request    (arb_request),
        .above      (grant_above_q),
        .grant      (pick_moved),
        .grant_above(pick_moved_above)
    );

    assign moved      = arb_advance && valid_q;
    assign pick_grant = moved ? pick_moved : pick_stay;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        above_q       <= '0;
        valid_q       <= 1'b0;
        index_q       <= '0;
        grant_q       <= '0;
        grant_above_q <= AboveFirst;
      end else begin
        if (moved) begin
          above_q <= grant_above_q;
        end
        valid_q <= pick_valid;
        index_q <= moved ? encode(pick_moved) : encode(pick_stay);
        grant_q <= pick_grant;
        if (!pick_valid) begin
          grant_above_q <= AboveFirst;
        end else if (moved) begin
          grant_above_q <= pick_moved_above;
        end else begin
          grant_above_q <= pick_stay_above;
        end
      end
    end

    assign arb_valid = valid_q;
    assign arb_index = index_q;
    assign arb_grant = grant_q;
  end else begin : g_direct
    assign pick_grant = pick_stay;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        above_q <= '0;
      end else if (arb_advance && pick_valid) begin
        above_q <= pick_stay_above;
      end
    end

    assign arb_valid = pick_valid;
    assign arb_index = encode(pick_grant);
    assign arb_grant = pick_grant;
  end

endmodule
