module orw_simt_select
  import orw_pkg::*;
#(
    parameter  int Warps     = WarpsPerPartition,
    parameter  int Lanes     = NumLanes,
    localparam int LaneIndex = Lanes > 1 ? $clog2(Lanes) : 1,
    localparam int WarpIndex = Warps > 1 ? $clog2(Warps) : 1
) (
    input logic             clk,
    input logic             rst_n,
    input logic [Warps-1:0] warp_halted,

    // switch decided by the execute stage
    input logic                       x_switch,
    input warp_id_t                   x_warp_q,
    input entry_id_t                  x_entry,
    input lane_mask_t                 x_runnable_d,
    input lane_mask_t                 x_switch_parked,
    input logic                       x_switch_yield,
    input logic                       x_switch_waiting,
    input lane_mask_t                 x_switch_group,
    input logic       [LaneIndex-1:0] x_pointer_q,

    // thread PCs of the warp in the lead stage
    output logic                 lead_valid_q,
    output warp_id_t             lead_warp_q,
    input  pc_t      [Lanes-1:0] lead_pcs,

    // outcome, registered into the outputs at the end of the compare stage
    output logic      select_redirect,
    output pc_t       select_redirect_pc,
    output logic      select_complete,
    output cause_e    select_cause,
    output logic      select_exit,
    output logic      select_switch,
    output logic      select_yield,
    output warp_id_t  select_warp,
    output entry_id_t select_entry,

    // commit stage
    output logic       [    Warps-1:0] switching_q,
    output logic                       commit_valid,
    output warp_id_t                   commit_warp,
    output lane_mask_t                 commit_group,
    output pc_t                        commit_pc,
    output logic       [LaneIndex-1:0] commit_pointer,
    output logic                       commit_halted,
    output logic                       commit_restore_valid,
    output lane_mask_t                 commit_restore
);

  localparam lane_mask_t LaneMask = lane_mask_t'((64'(1) << Lanes) - 1);

  typedef logic [LaneIndex-1:0] pointer_t;
  typedef pc_t [Lanes-1:0] lane_pcs_t;
  typedef logic [Lanes-1:0] lanes_t;

  function automatic logic halted(logic [Warps-1:0] warps, warp_id_t warp);
    return 32'(warp) < Warps ? warps[warp[WarpIndex-1:0]] : 1'b0;
  endfunction

  // lead stage
  entry_id_t              lead_entry_q;
  lane_mask_t             lead_runnable_q;
  lane_mask_t             lead_parked_q;
  logic                   lead_yield_q;
  logic                   lead_waiting_q;
  lane_mask_t             lead_switch_group_q;
  pointer_t               lead_pointer_q;
  lane_mask_t             lead_others;
  lanes_t                 lead_candidates;
  lanes_t                 lead_above;
  lanes_t                 lead_leader;
  lanes_t                 unused_lead_leader_above;
  logic                   lead_drop;

  // select stage
  logic                   select_valid_q;
  logic                   select_dropped_q;
  warp_id_t               select_warp_q;
  entry_id_t              select_entry_q;
  lane_mask_t             select_runnable_q;
  lanes_t                 select_leader_q;
  lane_pcs_t              select_pcs_q;
  logic                   select_yield_q;
  logic                   select_waiting_q;
  lane_mask_t             select_switch_group_q;
  pc_t                    select_leader_pc;
  pointer_t               select_pointer;
  logic                   select_drop;

  // compare stage
  logic                   compare_valid_q;
  logic                   compare_dropped_q;
  warp_id_t               compare_warp_q;
  entry_id_t              compare_entry_q;
  lane_mask_t             compare_runnable_q;
  lane_pcs_t              compare_pcs_q;
  pc_t                    compare_leader_pc_q;
  pointer_t               compare_pointer_q;
  logic                   compare_yield_q;
  logic                   compare_waiting_q;
  lane_mask_t             compare_switch_group_q;
  lane_mask_t             compare_group;
  logic                   compare_drop;

  // commit stage
  logic                   commit_valid_q;
  logic                   commit_dropped_q;
  logic       [Warps-1:0] commit_grant_q;
  logic                   commit_deadlock_q;
  lane_mask_t             commit_switch_group_q;

  // stage valids
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lead_valid_q      <= 1'b0;
      select_valid_q    <= 1'b0;
      compare_valid_q   <= 1'b0;
      commit_valid_q    <= 1'b0;
      select_dropped_q  <= 1'b0;
      compare_dropped_q <= 1'b0;
      commit_dropped_q  <= 1'b0;
    end else begin
      lead_valid_q      <= x_switch;
      select_valid_q    <= lead_valid_q;
      compare_valid_q   <= select_valid_q;
      commit_valid_q    <= compare_valid_q;
      select_dropped_q  <= lead_valid_q && lead_drop;
      compare_dropped_q <= select_valid_q && select_drop;
      commit_dropped_q  <= compare_valid_q && compare_drop;
    end
  end

  // lead: candidates and the leader by rotation from the lane pointer
  always_ff @(posedge clk) begin
    if (x_switch) begin
      lead_warp_q         <= x_warp_q;
      lead_entry_q        <= x_entry;
      lead_runnable_q     <= x_runnable_d & LaneMask;
      lead_parked_q       <= x_switch_parked;
      lead_yield_q        <= x_switch_yield;
      lead_waiting_q      <= x_switch_waiting;
      lead_pointer_q      <= x_pointer_q;
      lead_switch_group_q <= x_switch_group & LaneMask;
    end
  end

  always_comb begin
    lead_drop   = halted(warp_halted, lead_warp_q);
    lead_others = lead_runnable_q & ~lead_parked_q;
    for (int l = 0; l < Lanes; l++) begin
      lead_candidates[l] = lead_others != '0 ? lead_others[l] : lead_runnable_q[l];
      lead_above[l]      = pointer_t'(l) >= lead_pointer_q;
    end
  end

  orw_pick_rotate #(
      .Width(Lanes)
  ) u_leader (
      .request    (lead_candidates),
      .above      (lead_above),
      .grant      (lead_leader),
      .grant_above(unused_lead_leader_above)
  );

  always_ff @(posedge clk) begin
    if (lead_valid_q) begin
      select_warp_q         <= lead_warp_q;
      select_entry_q        <= lead_entry_q;
      select_runnable_q     <= lead_runnable_q;
      select_leader_q       <= lead_leader;
      select_pcs_q          <= lead_pcs;
      select_yield_q        <= lead_yield_q;
      select_waiting_q      <= lead_waiting_q;
      select_switch_group_q <= lead_switch_group_q;
    end
  end

  // select: the leader's PC and the lane after the leader
  always_comb begin
    select_drop      = select_dropped_q || halted(warp_halted, select_warp_q);
    select_leader_pc = '0;
    select_pointer   = '0;
    for (int l = 0; l < Lanes; l++) begin
      select_leader_pc |= select_pcs_q[l] & {PcWidth{select_leader_q[l]}};
      if (select_leader_q[l]) begin
        select_pointer |= l == Lanes - 1 ? pointer_t'(0) : pointer_t'(l + 1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (select_valid_q) begin
      compare_warp_q         <= select_warp_q;
      compare_entry_q        <= select_entry_q;
      compare_runnable_q     <= select_runnable_q;
      compare_pcs_q          <= select_pcs_q;
      compare_leader_pc_q    <= select_leader_pc;
      compare_pointer_q      <= select_pointer;
      compare_yield_q        <= select_yield_q;
      compare_waiting_q      <= select_waiting_q;
      compare_switch_group_q <= select_switch_group_q;
    end
  end

  // compare: every runnable lane at the leader's PC
  always_comb begin
    compare_drop  = compare_dropped_q || halted(warp_halted, compare_warp_q);
    compare_group = '0;
    for (int l = 0; l < Lanes; l++) begin
      compare_group[l] = compare_runnable_q[l] && compare_pcs_q[l] == compare_leader_pc_q;
    end
  end

  always_comb begin
    select_redirect    = compare_valid_q && !compare_drop && compare_group != '0;
    select_redirect_pc = compare_leader_pc_q;
    select_complete    = compare_valid_q;
    select_cause       = CauseNone;
    if (!compare_drop && compare_group == '0 && compare_waiting_q) begin
      select_cause = CauseDeadlock;
    end
    select_exit   = compare_valid_q && !compare_drop && compare_group == '0 && !compare_waiting_q;
    select_switch = select_redirect;
    select_yield  = select_redirect && compare_yield_q;
    select_warp   = compare_warp_q;
    select_entry  = compare_entry_q;
  end

  always_ff @(posedge clk) begin
    if (compare_valid_q) begin
      commit_warp           <= compare_warp_q;
      commit_group          <= compare_group;
      commit_pc             <= compare_leader_pc_q;
      commit_pointer        <= compare_pointer_q;
      commit_deadlock_q     <= compare_group == '0 && compare_waiting_q;
      commit_switch_group_q <= compare_switch_group_q;
      for (int w = 0; w < Warps; w++) begin
        commit_grant_q[w] <= compare_warp_q == warp_id_t'(w);
      end
    end
  end

  // A commit that deadlocks or is dropped gives the warp back the group that switched, so a
  // trapped warp keeps a running group and its RFC entries are written back.
  always_comb begin
    commit_halted = commit_valid_q && (commit_grant_q & warp_halted) != '0;
    commit_valid = commit_valid_q && !commit_dropped_q && !commit_halted;
    commit_restore_valid = commit_valid_q &&
                           (commit_dropped_q || commit_halted || commit_deadlock_q);
    commit_restore = commit_switch_group_q;
  end

  // from the cycle after the switch to the commit, dropped or not
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      switching_q <= '0;
    end else begin
      for (int w = 0; w < Warps; w++) begin
        if (x_switch && x_warp_q == warp_id_t'(w)) begin
          switching_q[w] <= 1'b1;
        end else if (commit_valid_q && commit_warp == warp_id_t'(w)) begin
          switching_q[w] <= 1'b0;
        end
      end
    end
  end

endmodule
