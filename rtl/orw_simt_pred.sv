module orw_simt_pred
  import orw_pkg::*;
#(
    parameter  int Warps        = WarpsPerPartition,
    parameter  int Lanes        = NumLanes,
    localparam int PredRegs     = NumPredicates - 1,
    localparam int PredChannels = 2
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic                                         launch_here,
    input  warp_id_t                                     launch_warp,
    input  logic       [PredChannels-1:0]                wb_simt_pred_valid,
    input  warp_id_t   [PredChannels-1:0]                wb_simt_pred_warp,
    input  logic       [PredChannels-1:0][PredWidth-1:0] wb_simt_pred_index,
    input  lane_mask_t [PredChannels-1:0]                wb_simt_pred_mask,
    input  lane_mask_t [PredChannels-1:0]                wb_simt_pred_value,
    output lane_mask_t [       Warps-1:0][ PredRegs-1:0] simt_sched_pred
);

  localparam lane_mask_t LaneMask = lane_mask_t'((64'(1) << Lanes) - 1);

  lane_mask_t [Warps-1:0][PredRegs-1:0] pred_q;
  lane_mask_t [Warps-1:0][PredRegs-1:0] pred_d;
  logic       [Warps-1:0][PredRegs-1:0] pred_en;

  // channel 1 is applied after channel 0, and P7 is never written
  always_comb begin
    for (int w = 0; w < Warps; w++) begin
      for (int p = 0; p < PredRegs; p++) begin
        pred_d[w][p]  = pred_q[w][p];
        pred_en[w][p] = 1'b0;
        for (int c = 0; c < PredChannels; c++) begin
          if (wb_simt_pred_valid[c] && wb_simt_pred_warp[c] == warp_id_t'(w) &&
              wb_simt_pred_index[c] == PredWidth'(p)) begin
            pred_d[w][p]  = (pred_d[w][p] & ~wb_simt_pred_mask[c]) |
                            (wb_simt_pred_value[c] & wb_simt_pred_mask[c] & LaneMask);
            pred_en[w][p] = 1'b1;
          end
        end
        if (launch_here && launch_warp == warp_id_t'(w)) begin
          pred_d[w][p]  = '0;
          pred_en[w][p] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pred_q <= '0;
    end else begin
      for (int w = 0; w < Warps; w++) begin
        for (int p = 0; p < PredRegs; p++) begin
          if (pred_en[w][p]) begin
            pred_q[w][p] <= pred_d[w][p];
          end
        end
      end
    end
  end

  assign simt_sched_pred = pred_q;

endmodule
