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
    output lane_mask_t brx_resolve_mask,
    output lane_mask_t brx_resolve_same,
    output row_data_t  brx_resolve_row
);

  localparam lane_mask_t LaneMask = lane_mask_t'((64'(1) << Lanes) - 1);

  typedef logic [NumLanes-1:0][PcWidth-1:0] lane_pcs_t;

  lane_mask_t capture_mask;
  lane_mask_t capture_lowest;
  lane_mask_t unused_capture_above;

  // capture stage
  logic       capture_valid_q;
  warp_id_t   capture_warp_q;
  entry_id_t  capture_entry_q;
  lane_mask_t capture_mask_q;
  lane_mask_t capture_lowest_q;
  lane_pcs_t  capture_row_q;

  // select stage
  pc_t        select_target;
  logic       select_valid_q;
  warp_id_t   select_warp_q;
  entry_id_t  select_entry_q;
  lane_mask_t select_mask_q;
  pc_t        select_target_q;
  lane_pcs_t  select_row_q;

  // lowest lane of the lane mask
  assign capture_mask = collect_simt_brx_mask & LaneMask;

  orw_pick_lowest #(
      .Width(NumLanes)
  ) u_lowest (
      .request(capture_mask),
      .grant  (capture_lowest),
      .above  (unused_capture_above)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_valid_q <= 1'b0;
      select_valid_q  <= 1'b0;
    end else begin
      capture_valid_q <= collect_simt_brx_valid;
      select_valid_q  <= capture_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (collect_simt_brx_valid) begin
      capture_warp_q   <= collect_simt_brx_warp;
      capture_entry_q  <= collect_simt_brx_entry;
      capture_mask_q   <= capture_mask;
      capture_lowest_q <= capture_lowest;
      capture_row_q    <= collect_simt_brx_target;
    end
  end

  // target of the lowest lane
  always_comb begin
    select_target = '0;
    for (int l = 0; l < NumLanes; l++) begin
      select_target |= capture_row_q[l] & {PcWidth{capture_lowest_q[l]}};
    end
  end

  always_ff @(posedge clk) begin
    if (capture_valid_q) begin
      select_warp_q   <= capture_warp_q;
      select_entry_q  <= capture_entry_q;
      select_mask_q   <= capture_mask_q;
      select_target_q <= select_target;
      select_row_q    <= capture_row_q;
    end
  end

  // lanes that share the target
  always_comb begin
    for (int l = 0; l < NumLanes; l++) begin
      brx_resolve_same[l] = select_mask_q[l] && select_row_q[l] == select_target_q;
    end
  end

  assign brx_resolve_valid  = select_valid_q;
  assign brx_resolve_warp   = select_warp_q;
  assign brx_resolve_entry  = select_entry_q;
  assign brx_resolve_target = select_target_q;
  assign brx_resolve_mask   = select_mask_q;
  assign brx_resolve_row    = select_row_q;

endmodule
