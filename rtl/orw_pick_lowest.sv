module orw_pick_lowest #(
    parameter int Width = 8
) (
    input  logic [Width-1:0] request,
    output logic [Width-1:0] grant,
    output logic [Width-1:0] above
);

  // or of the lower bits by a log-depth prefix
  always_comb begin
    above = request << 1;
    for (int step = 1; step < Width; step = step * 2) begin
      above = above | (above << step);
    end
  end

  assign grant = request & ~above;

endmodule
