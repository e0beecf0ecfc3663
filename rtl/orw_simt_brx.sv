module orw_simt_brx
  import orw_pkg::*;
#(
    parameter int Lanes = NumLanes
) (
    input  logic       clk,
    input  logic       rst_n,
    input  logic       collect_simt_brx_valid,
    input  warp_id_t   collect_simt_brx_warp,
    input  entry_id_t  collect_simt_brx_entry,
    input  lane_mask_t collect_simt_brx_mask,
    input  row_data_t  collect_simt_brx_target,
    output logic       brx_resolve_valid,
    output warp_id_t   brx_resolve_warp,
    output entry_id_t  brx_resolve_entry,
    output pc_t        brx_resolve_target,
    output lane_mask_t brx_resolve_same
);

  localparam lane_mask_t LaneMask = lane_mask_t'((64'(1) << Lanes) - 1);

  logic                            valid_q;
  warp_id_t                        warp_q;
  entry_id_t                       entry_q;
  lane_mask_t                      mask_q;
  logic       [NumLanes-1:0][31:0] target_q;
  lane_mask_t                      lowest_q;
  lane_mask_t                      capture_mask;
  lane_mask_t                      capture_below;
  lane_mask_t                      capture_lowest;

  // The lowest lane is found at capture, so that the resolve cycle starts from a one-hot select.
  always_comb begin
    capture_mask  = collect_simt_brx_mask & LaneMask;
    capture_below = capture_mask << 1;
    for (int step = 1; step < NumLanes; step = step * 2) begin
      capture_below = capture_below | (capture_below << step);
    end
    capture_lowest = capture_mask & ~capture_below;
  end

  // capture
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= collect_simt_brx_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (collect_simt_brx_valid) begin
      warp_q   <= collect_simt_brx_warp;
      entry_q  <= collect_simt_brx_entry;
      mask_q   <= capture_mask;
      lowest_q <= capture_lowest;
      target_q <= collect_simt_brx_target;
    end
  end

  // target of the lowest lane, and the lanes that share it
  always_comb begin
    brx_resolve_target = '0;
    for (int l = 0; l < NumLanes; l++) begin
      brx_resolve_target |= target_q[l] & {32{lowest_q[l]}};
    end
    for (int l = 0; l < NumLanes; l++) begin
      brx_resolve_same[l] = mask_q[l] && target_q[l] == brx_resolve_target;
    end
  end

  assign brx_resolve_valid = valid_q;
  assign brx_resolve_warp  = warp_q;
  assign brx_resolve_entry = entry_q;

endmodule
