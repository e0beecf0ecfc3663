module orw_simt_props
  import orw_pkg::*;
#(
    parameter  int Warps          = WarpsPerPartition,
    parameter  int Depth          = StackEntries,
    localparam int CountWidth     = $clog2(Depth + 1),
    localparam int WarpIndexWidth = $clog2(Warps)
) (
    input logic clk,
    input logic rst_n,

    input logic                   launch_here,
    input warp_id_t               launch_warp,
    input logic       [Warps-1:0] warp_kill,
    input logic       [Warps-1:0] sb_simt_stopped,
    input lane_mask_t [Warps-1:0] simt_sched_active,
    input logic       [Warps-1:0] simt_sched_wait,
    input logic                   simt_warpctl_exit_valid,
    input warp_id_t               simt_warpctl_exit_warp,

    // execute stage
    input logic                          x_valid_q,
    input warp_id_t                      x_warp_q,
    input logic                          x_kill,
    input logic                          x_poisoned_q,
    input logic                          x_state_we,
    input logic         [CountWidth-1:0] x_count_q,
    input logic         [CountWidth-1:0] x_count_d,
    input lane_mask_t                    x_active_q,
    input lane_mask_t                    x_active_d,
    input stack_entry_t                  x_top_q,
    input logic                          push_valid,
    input logic                          push_merge,
    input stack_entry_t                  push_entry,
    input logic                          pop_valid,
    input lane_mask_t                    pop_exited,
    input logic         [     Warps-1:0] spill_busy,
    input logic         [     Warps-1:0] fill_busy
);

  localparam int HeightWidth = 8;

  logic         [WarpIndexWidth-1:0] track_warp;
  logic         [   HeightWidth-1:0] track_push;
  logic                              track_valid_q;
  logic         [   HeightWidth-1:0] track_height_q;
  stack_entry_t                      track_entry_q;
  lane_mask_t                        track_active_q;
  logic         [   HeightWidth-1:0] height_q;
  logic         [   HeightWidth-1:0] pushes_q;
  logic                              step_here;
  logic                              step_push;
  logic                              step_pop;
  logic                              step_merge;
  logic                              track_pop;
  logic         [         Warps-1:0] live_q;
  logic                              track_spilled_q;
  logic                              track_filled_q;

  // the followed warp and push come from the proof's wrapper, where both are free constants;
  // simulation follows warp 0 and, after each checked pop, its next push
`ifdef FORMAL
  assign track_warp = orw_simt_formal.track_warp;
  assign track_push = orw_simt_formal.track_push;
`else
  assign track_warp = '0;
  assign track_push = pushes_q;
`endif

  // stack height of the followed warp, on chip and spilled, from the execute stage alone
  assign step_here  = x_valid_q && x_warp_q[WarpIndexWidth-1:0] == track_warp && x_state_we;
  assign step_push  = step_here && x_count_d == x_count_q + 1'b1;
  assign step_pop   = step_here && x_count_d == x_count_q - 1'b1;
  assign step_merge = step_here && push_valid && push_merge;
  assign track_pop  = step_pop && track_valid_q && height_q == track_height_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      height_q       <= '0;
      pushes_q       <= '0;
      track_valid_q  <= 1'b0;
      track_height_q <= '0;
      track_entry_q  <= '0;
      track_active_q <= '0;
    end else if (launch_here && launch_warp[WarpIndexWidth-1:0] == track_warp) begin
      height_q      <= '0;
      pushes_q      <= '0;
      track_valid_q <= 1'b0;
    end else begin
      if (step_push) begin
        height_q <= height_q + 1'b1;
        pushes_q <= pushes_q + 1'b1;
      end else if (step_pop) begin
        height_q <= height_q - 1'b1;
      end

      if (step_push && !track_valid_q && pushes_q == track_push) begin
        track_valid_q  <= 1'b1;
        track_height_q <= height_q + 1'b1;
        track_entry_q  <= push_entry;
        track_active_q <= x_active_q;
      end else if (step_merge && track_valid_q && height_q == track_height_q) begin
        track_entry_q.mask <= track_entry_q.mask | push_entry.mask;
      end else if (track_pop) begin
        track_valid_q <= 1'b0;
      end
    end
  end

  // spills and fills the followed entry lived through
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_spilled_q <= 1'b0;
      track_filled_q  <= 1'b0;
    end else if (!track_valid_q) begin
      track_spilled_q <= 1'b0;
      track_filled_q  <= 1'b0;
    end else begin
      track_spilled_q <= track_spilled_q || spill_busy[track_warp];
      track_filled_q  <= track_filled_q || fill_busy[track_warp];
    end
  end

  simt_pop_after_spill_c :
  cover property (@(posedge clk) disable iff (!rst_n) track_pop && track_spilled_q);

  simt_pop_after_fill_c :
  cover property (@(posedge clk) disable iff (!rst_n) track_pop && track_filled_q);

  // a popped entry is the one pushed at that height, whatever spills and fills came between
  simt_pop_entry_a :
  assert property (@(posedge clk) disable iff (!rst_n) !track_pop || x_top_q == track_entry_q);

  simt_reconv_mask_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      !track_pop || x_active_d == (track_entry_q.mask & ~pop_exited));

  // reconvergence restores the active mask of the divergence point, less the lanes that exited
  simt_reconv_active_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(track_pop && track_entry_q.kind == StackReconv) ||
      x_active_d == (track_active_q & ~pop_exited));

  // an empty on-chip stack is an empty stack
  simt_no_lost_entry_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(x_valid_q && x_warp_q[WarpIndexWidth-1:0] == track_warp && pop_valid && !push_valid &&
        !x_kill && !x_poisoned_q && x_count_q == '0) || height_q == '0);

  // no stack step of a warp while its spill or fill is outstanding
  simt_no_step_in_spill_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(x_valid_q && (spill_busy[x_warp_q[WarpIndexWidth-1:0]] ||
                      fill_busy[x_warp_q[WarpIndexWidth-1:0]])));

  // a live warp that may issue has an active lane
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= '0;
    end else begin
      for (int w = 0; w < Warps; w++) begin
        if (launch_here && launch_warp == warp_id_t'(w)) begin
          live_q[w] <= 1'b1;
        end else if (warp_kill[w] || sb_simt_stopped[w] ||
                     (simt_warpctl_exit_valid && simt_warpctl_exit_warp == warp_id_t'(w))) begin
          live_q[w] <= 1'b0;
        end
      end
    end
  end

  for (genvar w = 0; w < Warps; w++) begin : g_warp
    simt_active_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(live_q[w] && !simt_sched_wait[w] && !warp_kill[w] && !sb_simt_stopped[w] &&
          !(simt_warpctl_exit_valid && simt_warpctl_exit_warp == warp_id_t'(w))) ||
        simt_sched_active[w] != '0);
  end

endmodule

bind orw_simt orw_simt_props #(
    .Warps(Warps),
    .Depth(Depth)
) u_orw_simt_props (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .launch_here            (launch_here),
    .launch_warp            (launch_warp),
    .warp_kill              (warp_kill),
    .sb_simt_stopped        (sb_simt_stopped),
    .simt_sched_active      (simt_sched_active),
    .simt_sched_wait        (simt_sched_wait),
    .simt_warpctl_exit_valid(simt_warpctl_exit_valid),
    .simt_warpctl_exit_warp (simt_warpctl_exit_warp),
    .x_valid_q              (x_valid_q),
    .x_warp_q               (x_warp_q),
    .x_kill                 (x_kill),
    .x_poisoned_q           (x_poisoned_q),
    .x_state_we             (x_state_we),
    .x_count_q              (x_count_q),
    .x_count_d              (x_count_d),
    .x_active_q             (x_active_q),
    .x_active_d             (x_active_d),
    .x_top_q                (x_top_q),
    .push_valid             (push_valid),
    .push_merge             (push_merge),
    .push_entry             (push_entry),
    .pop_valid              (pop_valid),
    .pop_exited             (pop_exited),
    .spill_busy             (spill_busy),
    .fill_busy              (fill_busy)
);
