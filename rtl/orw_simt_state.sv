module orw_simt_state
  import orw_pkg::*;
#(
    parameter  int Warps        = WarpsPerPartition,
    parameter  int Lanes        = NumLanes,
    parameter  int Barriers     = NumConvergenceBarriers,
    localparam int BarrierIndex = Barriers > 1 ? $clog2(Barriers) : 1,
    localparam int LaneIndex    = Lanes > 1 ? $clog2(Lanes) : 1
) (
    input logic clk,
    input logic rst_n,

    // launch
    input logic                               launch_here,
    input warp_id_t                           launch_warp,
    input lane_mask_t                         launch_mask,
    input logic       [YieldQuantumWidth-1:0] launch_quantum,

    // execute write
    input logic                               x_state_we,
    input warp_id_t                           x_warp_q,
    input lane_mask_t                         x_running_d,
    input lane_mask_t                         x_runnable_d,
    input lane_mask_t                         x_waiting_d,
    input lane_mask_t                         x_exited_d,
    input lane_mask_t [         Barriers-1:0] x_barrier_d,
    input lane_mask_t                         x_arrive,
    input logic       [     BarrierIndex-1:0] x_arrive_barrier,
    input logic       [YieldQuantumWidth-1:0] x_count_d,

    // commit of a selection
    input logic                       commit_valid,
    input warp_id_t                   commit_warp,
    input lane_mask_t                 commit_group,
    input logic       [LaneIndex-1:0] commit_pointer,
    input logic                       commit_restore_valid,
    input lane_mask_t                 commit_restore,

    // read stage
    input  warp_id_t                                             r_warp_q,
    output lane_mask_t                                           r_running,
    output lane_mask_t                                           r_runnable,
    output lane_mask_t                                           r_waiting,
    output lane_mask_t                                           r_exited,
    output lane_mask_t [         Barriers-1:0]                   r_barrier,
    output logic       [            Lanes-1:0][BarrierIndex-1:0] r_wait_barrier,
    output logic       [        LaneIndex-1:0]                   r_pointer,
    output logic       [YieldQuantumWidth-1:0]                   r_count,
    output logic       [YieldQuantumWidth-1:0]                   r_quantum,

    // thread state
    output lane_mask_t [Warps-1:0]               running_q,
    output lane_mask_t [Warps-1:0]               runnable_q,
    output lane_mask_t [Warps-1:0]               waiting_q,
    output lane_mask_t [Warps-1:0]               exited_q,
    output lane_mask_t [Warps-1:0][Barriers-1:0] barrier_q
);

  localparam lane_mask_t LaneMask = lane_mask_t'((64'(1) << Lanes) - 1);
  localparam warp_id_t LastWarp = warp_id_t'(Warps - 1);

  typedef logic [YieldQuantumWidth-1:0] count_t;

  logic   [Warps-1:0][    Lanes-1:0][BarrierIndex-1:0] wait_barrier_q;
  logic   [Warps-1:0][LaneIndex-1:0]                   pointer_q;
  count_t [Warps-1:0]                                  count_q;
  count_t [Warps-1:0]                                  quantum_q;

  // masks, barriers, pointer and counts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int w = 0; w < Warps; w++) begin
        running_q[w]  <= '0;
        runnable_q[w] <= '0;
        waiting_q[w]  <= '0;
        exited_q[w]   <= '0;
        barrier_q[w]  <= '0;
        pointer_q[w]  <= '0;
        count_q[w]    <= '0;
        quantum_q[w]  <= '0;
      end
    end else begin
      for (int w = 0; w < Warps; w++) begin
        if (launch_here && launch_warp == warp_id_t'(w)) begin
          running_q[w]  <= launch_mask & LaneMask;
          runnable_q[w] <= '0;
          waiting_q[w]  <= '0;
          exited_q[w]   <= ~launch_mask & LaneMask;
          barrier_q[w]  <= '0;
          pointer_q[w]  <= '0;
          count_q[w]    <= '0;
          quantum_q[w]  <= launch_quantum == '0 ? count_t'(1) : launch_quantum;
        end else if (x_state_we && x_warp_q == warp_id_t'(w)) begin
          running_q[w]  <= x_running_d;
          runnable_q[w] <= x_runnable_d;
          waiting_q[w]  <= x_waiting_d;
          exited_q[w]   <= x_exited_d;
          barrier_q[w]  <= x_barrier_d;
          count_q[w]    <= x_count_d;
        end else if (commit_valid && commit_warp == warp_id_t'(w) && commit_group != '0) begin
          running_q[w]  <= commit_group;
          runnable_q[w] <= runnable_q[w] & ~commit_group;
          pointer_q[w]  <= commit_pointer;
          count_q[w]    <= '0;
        end else if (commit_restore_valid && commit_warp == warp_id_t'(w)) begin
          running_q[w]  <= commit_restore;
          runnable_q[w] <= runnable_q[w] & ~commit_restore;
          waiting_q[w]  <= waiting_q[w] & ~commit_restore;
          exited_q[w]   <= exited_q[w] & ~commit_restore;
        end
      end
    end
  end

  // barrier of each waiting lane
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_barrier_q <= '0;
    end else begin
      for (int w = 0; w < Warps; w++) begin
        for (int l = 0; l < Lanes; l++) begin
          if (launch_here && launch_warp == warp_id_t'(w)) begin
            wait_barrier_q[w][l] <= '0;
          end else if (x_state_we && x_warp_q == warp_id_t'(w) && x_arrive[l]) begin
            wait_barrier_q[w][l] <= x_arrive_barrier;
          end
        end
      end
    end
  end

  // read stage, zero past the last warp
  always_comb begin
    r_running      = '0;
    r_runnable     = '0;
    r_waiting      = '0;
    r_exited       = '0;
    r_barrier      = '0;
    r_wait_barrier = '0;
    r_pointer      = '0;
    r_count        = '0;
    r_quantum      = '0;
    if (r_warp_q <= LastWarp) begin
      r_running      = running_q[r_warp_q];
      r_runnable     = runnable_q[r_warp_q];
      r_waiting      = waiting_q[r_warp_q];
      r_exited       = exited_q[r_warp_q];
      r_barrier      = barrier_q[r_warp_q];
      r_wait_barrier = wait_barrier_q[r_warp_q];
      r_pointer      = pointer_q[r_warp_q];
      r_count        = count_q[r_warp_q];
      r_quantum      = quantum_q[r_warp_q];
    end
  end

endmodule
