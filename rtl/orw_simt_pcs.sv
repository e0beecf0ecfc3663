module orw_simt_pcs
  import orw_pkg::*;
#(
    parameter int Warps = WarpsPerPartition,
    parameter int Lanes = NumLanes
) (
    input logic clk,

    // lanes parked or waiting in the execute stage
    input logic       x_pc_we,
    input warp_id_t   x_warp_q,
    input lane_mask_t x_pc_lanes,
    input lane_mask_t x_pc_target_lanes,
    input pc_t        x_pc_target,
    input pc_t        x_pc_next,

    // BRX targets of the lane mask
    input logic       [Warps-1:0] brx_write,
    input lane_mask_t             brx_write_mask,
    input row_data_t              brx_write_row,

    // selection read
    input  warp_id_t             lead_warp_q,
    output pc_t      [Lanes-1:0] lead_pcs
);

  localparam warp_id_t LastWarp = warp_id_t'(Warps - 1);

  typedef logic [NumLanes-1:0][PcWidth-1:0] lane_pcs_t;

  // one array of warp PCs per lane
  pc_t       [Lanes-1:0][Warps-1:0] pc_q;
  lane_pcs_t                        brx_row;

  assign brx_row = brx_write_row;

  // The slot takes no target row for the warp in the execute stage, so the two writes never
  // meet in one warp.
  always_ff @(posedge clk) begin
    for (int l = 0; l < Lanes; l++) begin
      for (int w = 0; w < Warps; w++) begin
        if (x_pc_we && x_warp_q == warp_id_t'(w) && x_pc_lanes[l]) begin
          pc_q[l][w] <= x_pc_target_lanes[l] ? x_pc_target : x_pc_next;
        end else if (brx_write[w] && brx_write_mask[l]) begin
          pc_q[l][w] <= brx_row[l];
        end
      end
    end
  end

  // the PCs of every lane of one warp
  always_comb begin
    for (int l = 0; l < Lanes; l++) begin
      lead_pcs[l] = '0;
      if (lead_warp_q <= LastWarp) begin
        lead_pcs[l] = pc_q[l][lead_warp_q];
      end
    end
  end

endmodule
