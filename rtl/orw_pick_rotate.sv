module orw_pick_rotate #(
    parameter int Width  = 8,
    parameter int Levels = 1
) (
    input  logic [Levels-1:0][Width-1:0] request,
    input  logic [ Width-1:0]            above,
    output logic [ Width-1:0]            grant,
    output logic [ Width-1:0]            grant_above
);

  localparam int Parts = 2 * Levels;

  logic [Parts-1:0][Width-1:0] ordered;
  logic [Parts-1:0][Width-1:0] ordered_grant;
  // verilator lint_off UNUSEDSIGNAL
  // only the ordered grant and the positions above the final grant are read
  logic [Parts-1:0][Width-1:0] unused_above;
  logic [Width-1:0]            unused_grant;
  // verilator lint_on UNUSEDSIGNAL

  // level 0 first, and in each level the requests above the last grant before the others
  always_comb begin
    for (int level = 0; level < Levels; level++) begin
      ordered[2*level]   = request[level] & above;
      ordered[2*level+1] = request[level];
    end
  end

  orw_pick_lowest #(
      .Width(Parts * Width)
  ) u_ordered (
      .request(ordered),
      .grant  (ordered_grant),
      .above  (unused_above)
  );

  always_comb begin
    grant = '0;
    for (int part = 0; part < Parts; part++) begin
      grant = grant | ordered_grant[part];
    end
  end

  orw_pick_lowest #(
      .Width(Width)
  ) u_grant (
      .request(grant),
      .grant  (unused_grant),
      .above  (grant_above)
  );

endmodule
