module orw_simt_chk
  import orw_pkg::*;
#(
    parameter  int Warps          = WarpsPerPartition,
    parameter  int Depth          = StackEntries,
    parameter  int Heights        = 16,
    localparam int CountWidth     = $clog2(Depth + 1),
    localparam int WarpIndexWidth = $clog2(Warps)
) (
    input logic                                            clk,
    input logic                                            rst_n,
    input logic                                            launch_here,
    input warp_id_t                                        launch_warp,
    input logic       [         Warps-1:0]                 warp_kill,
    input logic       [         Warps-1:0]                 sb_simt_stopped,
    input logic                                            issue_control,
    input logic       [WarpIndexWidth-1:0]                 issue_warp,
    input logic       [         Warps-1:0]                 slot_valid_q,
    input logic                                            r_valid_q,
    input warp_id_t                                        r_warp_q,
    input logic       [         Warps-1:0]                 r_grant_q,
    input logic                                            r_ram_ce,
    input logic                                            x_valid_q,
    input warp_id_t                                        x_warp_q,
    input logic       [         Warps-1:0]                 x_grant_q,
    input logic                                            x_kill,
    input logic                                            x_launch,
    input logic                                            x_poisoned_q,
    input logic                                            x_complete,
    input logic                                            x_redirect,
    input logic                                            x_exit,
    input logic                                            x_bar_arrive,
    input logic                                            pop_valid,
    input logic                                            push_valid,
    input logic                                            push_merge,
    input logic                                            x_blocks,
    input logic       [    CountWidth-1:0]                 x_count_q,
    input logic       [    CountWidth-1:0]                 x_count_d,
    input logic                                            x_state_we,
    input lane_mask_t                                      x_active_q,
    input lane_mask_t                                      x_active_d,
    input logic                                            push_reconv,
    input lane_mask_t                                      pop_exited,
    input logic                                            x_spill_request,
    input logic                                            x_fill_request,
    input cause_e                                          x_cause,
    input logic       [         Warps-1:0][CountWidth-1:0] count_q,
    input lane_mask_t [         Warps-1:0]                 active_q,
    input logic                                            spill_ram_use,
    input logic                                            spill_done_valid,
    input logic                                            fill_done_valid,
    input warp_id_t                                        fill_done_warp,
    input logic       [         Warps-1:0]                 spill_idle,
    input logic                                            simt_arb_req_valid,
    input dispatch_t                                       simt_arb_req,
    input logic                                            arb_simt_grant,
    input logic                                            wb_simt_fill_valid,
    input logic       [WarpIndexWidth-1:0]                 fill_warp,
    input logic                                            fill_simt,
    input logic                                            simt_fetch_redirect_valid,
    input warp_id_t                                        simt_fetch_redirect_warp,
    input logic                                            simt_sb_complete_valid,
    input warp_id_t                                        simt_sb_complete_warp,
    input entry_id_t                                       simt_sb_complete_entry,
    input logic                                            simt_sb_complete_fault,
    input cause_e                                          simt_sb_complete_cause,
    input logic                                            simt_warpctl_bar_arrive_valid,
    input warp_id_t                                        simt_warpctl_bar_arrive_warp,
    input logic                                            simt_warpctl_exit_valid,
    input warp_id_t                                        simt_warpctl_exit_warp
);

  default clocking cb @(posedge clk);
  endclocking

  // the checker samples the reset synchronously to mask its assertions
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  // neighbours keep the one-instruction rule
  control_issue_one_pending_a :
  assert property (issue_control |-> !slot_valid_q[issue_warp]);

  // one-hot copies of the stage registers
  read_grant_copy_a :
  assert property (r_grant_q == (r_valid_q ? Warps'(1) << r_warp_q : '0));

  execute_grant_copy_a :
  assert property (x_grant_q == (x_valid_q ? Warps'(1) << x_warp_q : '0));

  // one owner of the stack ram port
  ram_port_one_owner_a :
  assert property (!(spill_ram_use && r_ram_ce));

  // a warp is never in two stages at once
  pipeline_warp_distinct_a :
  assert property (r_valid_q && x_valid_q |-> r_warp_q != x_warp_q);

  // on-chip depth
  for (genvar w = 0; w < Warps; w++) begin : g_warp
    stack_count_range_a :
    assert property (int'(count_q[w]) <= Depth);
  end

  // a pop never finds spilled blocks below an empty on-chip stack
  pop_empty_no_blocks_a :
  assert property (x_valid_q && pop_valid && !push_valid && !x_kill && !x_poisoned_q &&
                   x_count_q == '0 |-> !x_blocks);

  // an operation of a killed or stopped warp completes and changes nothing
  halted_op_no_effect_a :
  assert property (x_valid_q && !x_launch &&
                   (warp_kill[x_warp_q[WarpIndexWidth-1:0]] ||
                    sb_simt_stopped[x_warp_q[WarpIndexWidth-1:0]]) |->
                   x_complete && x_cause == CauseNone && !x_state_we && !x_redirect && !x_exit &&
                   !x_bar_arrive && !x_spill_request && !x_fill_request);

  // spill only from a full stack, fill only from the last on-chip entry
  spill_from_full_a :
  assert property (x_spill_request |-> int'(x_count_q) == Depth);

  fill_from_last_a :
  assert property (x_fill_request |-> x_count_q == CountWidth'(1));

  fill_lands_on_empty_a :
  assert property (fill_done_valid |-> count_q[fill_done_warp] == '0);

  // a warp never runs on with an empty mask
  redirect_mask_live_a :
  assert property (simt_fetch_redirect_valid |-> active_q[simt_fetch_redirect_warp] != '0);

  // request held until granted
  arb_request_stable_a :
  assert property (simt_arb_req_valid && !arb_simt_grant |=> simt_arb_req_valid && $stable(
      simt_arb_req
  ));

  arb_grant_requested_a :
  assert property (arb_simt_grant |-> simt_arb_req_valid);

  // every stack response was asked for
  fill_response_expected_a :
  assert property (wb_simt_fill_valid |-> !spill_idle[fill_warp]);

  fill_response_tag_a :
  assert property (wb_simt_fill_valid |-> fill_simt);

  // completion fields known and consistent
  complete_known_a :
  assert property (simt_sb_complete_valid |-> !$isunknown(
      {simt_sb_complete_warp, simt_sb_complete_entry, simt_sb_complete_fault}
  ));

  complete_fault_cause_a :
  assert property (simt_sb_complete_valid |->
                   simt_sb_complete_fault == (simt_sb_complete_cause != CauseNone));

  // warp numbers to fetch, the scoreboard and warp control
  redirect_warp_range_a :
  assert property (simt_fetch_redirect_valid |-> 32'(simt_fetch_redirect_warp) < Warps);

  complete_warp_range_a :
  assert property (simt_sb_complete_valid |-> 32'(simt_sb_complete_warp) < Warps);

  arrive_warp_range_a :
  assert property (simt_warpctl_bar_arrive_valid |-> 32'(simt_warpctl_bar_arrive_warp) < Warps);

  exit_warp_range_a :
  assert property (simt_warpctl_exit_valid |-> 32'(simt_warpctl_exit_warp) < Warps);

  // Stack height and divergence masks of every warp, up to Heights entries. A mask is read only
  // where its reconvergence bit was written with it, so the masks are not reset.
  localparam int HeightIndexWidth = $clog2(Heights);

  logic       [         Warps-1:0][        7:0] height_q;
  logic       [         Warps-1:0][Heights-1:0] reconv_q;
  lane_mask_t [         Warps-1:0][Heights-1:0] diverge_mask_q;
  logic       [WarpIndexWidth-1:0]              x_warp;
  logic                                         step_push;
  logic                                         step_pop;
  logic                                         pop_reconv;
  lane_mask_t                                   pop_diverge_mask;

  assign x_warp = x_warp_q[WarpIndexWidth-1:0];
  assign step_push = x_valid_q && x_state_we && x_count_d == x_count_q + 1'b1;
  assign step_pop = x_valid_q && x_state_we && x_count_d == x_count_q - 1'b1;

  always_comb begin
    pop_reconv = 1'b0;
    pop_diverge_mask = '0;
    if (height_q[x_warp] != '0 && int'(height_q[x_warp]) <= Heights) begin
      pop_reconv = reconv_q[x_warp][HeightIndexWidth'(height_q[x_warp]-1'b1)];
      pop_diverge_mask = diverge_mask_q[x_warp][HeightIndexWidth'(height_q[x_warp]-1'b1)];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      height_q <= '0;
      reconv_q <= '0;
    end else begin
      if (launch_here) begin
        height_q[launch_warp[WarpIndexWidth-1:0]] <= '0;
      end
      if (step_push) begin
        height_q[x_warp] <= height_q[x_warp] + 1'b1;
        if (int'(height_q[x_warp]) < Heights) begin
          reconv_q[x_warp][HeightIndexWidth'(height_q[x_warp])] <= push_reconv;
          diverge_mask_q[x_warp][HeightIndexWidth'(height_q[x_warp])] <= x_active_q;
        end
      end else if (step_pop) begin
        height_q[x_warp] <= height_q[x_warp] - 1'b1;
      end
    end
  end

  // reconvergence restores the divergence mask, less the lanes that exited
  reconv_mask_restored_a :
  assert property (step_pop && pop_reconv |-> x_active_d == (pop_diverge_mask & ~pop_exited));

  // interesting cases
  spill_c :
  cover property (spill_done_valid);

  fill_c :
  cover property (fill_done_valid);

  merge_c :
  cover property (x_valid_q && push_valid && push_merge && !x_kill);

  spill_limit_c :
  cover property (x_valid_q && x_cause == CauseSpillLimit);

  underflow_c :
  cover property (x_valid_q && x_cause == CauseStackUnderflow);

  mismatch_c :
  cover property (x_valid_q && x_cause == CauseReconvMismatch);

  barrier_timeout_c :
  cover property (x_valid_q && x_cause == CauseBarrierTimeout);

  kill_in_flight_c :
  cover property (x_valid_q && x_kill);

  stopped_in_flight_c :
  cover property (x_valid_q && !x_launch && sb_simt_stopped[x_warp_q[WarpIndexWidth-1:0]] &&
                  !warp_kill[x_warp_q[WarpIndexWidth-1:0]]);

endmodule

bind orw_simt orw_simt_chk #(
    .Warps(Warps),
    .Depth(Depth)
) u_orw_simt_chk (
    .clk                          (clk),
    .rst_n                        (rst_n),
    .launch_here                  (launch_here),
    .launch_warp                  (launch_warp),
    .warp_kill                    (warp_kill),
    .sb_simt_stopped              (sb_simt_stopped),
    .issue_control                (issue_control),
    .issue_warp                   (sched_issue.warp[WarpIndexWidth-1:0]),
    .slot_valid_q                 (slot_valid_q),
    .r_valid_q                    (r_valid_q),
    .r_warp_q                     (r_warp_q),
    .r_grant_q                    (r_grant_q),
    .r_ram_ce                     (r_ram_ce),
    .x_valid_q                    (x_valid_q),
    .x_warp_q                     (x_warp_q),
    .x_grant_q                    (x_grant_q),
    .x_kill                       (x_kill),
    .x_launch                     (x_op_q.step == StepLaunch),
    .x_poisoned_q                 (x_poisoned_q),
    .x_complete                   (x_complete),
    .x_redirect                   (x_redirect),
    .x_exit                       (x_exit),
    .x_bar_arrive                 (x_bar_arrive),
    .pop_valid                    (pop_valid),
    .push_valid                   (push_valid),
    .push_merge                   (push_merge),
    .x_blocks                     (x_blocks),
    .x_count_q                    (x_count_q),
    .x_count_d                    (x_count_d),
    .x_state_we                   (x_state_we),
    .x_active_q                   (x_active_q),
    .x_active_d                   (x_active_d),
    .push_reconv                  (push_entry.kind == StackReconv),
    .pop_exited                   (pop_exited),
    .x_spill_request              (x_spill_request),
    .x_fill_request               (x_fill_request),
    .x_cause                      (x_cause),
    .count_q                      (count_q),
    .active_q                     (active_q),
    .spill_ram_use                (spill_ram_use),
    .spill_done_valid             (spill_done_valid),
    .fill_done_valid              (fill_done_valid),
    .fill_done_warp               (fill_done_warp),
    .spill_idle                   (spill_idle),
    .simt_arb_req_valid           (simt_arb_req_valid),
    .simt_arb_req                 (simt_arb_req),
    .arb_simt_grant               (arb_simt_grant),
    .wb_simt_fill_valid           (wb_simt_fill_valid),
    .fill_warp                    (wb_simt_fill.tag.warp[WarpIndexWidth-1:0]),
    .fill_simt                    (wb_simt_fill.tag.simt),
    .simt_fetch_redirect_valid    (simt_fetch_redirect_valid),
    .simt_fetch_redirect_warp     (simt_fetch_redirect_warp),
    .simt_sb_complete_valid       (simt_sb_complete_valid),
    .simt_sb_complete_warp        (simt_sb_complete_warp),
    .simt_sb_complete_entry       (simt_sb_complete_entry),
    .simt_sb_complete_fault       (simt_sb_complete_fault),
    .simt_sb_complete_cause       (simt_sb_complete_cause),
    .simt_warpctl_bar_arrive_valid(simt_warpctl_bar_arrive_valid),
    .simt_warpctl_bar_arrive_warp (simt_warpctl_bar_arrive_warp),
    .simt_warpctl_exit_valid      (simt_warpctl_exit_valid),
    .simt_warpctl_exit_warp       (simt_warpctl_exit_warp)
);
