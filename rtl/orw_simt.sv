module orw_simt
  import orw_pkg::*;
  import orw_simt_pkg::*;
#(
    parameter  bit PartitionId   = 1'b0,
    parameter  int Warps         = WarpsPerPartition,
    parameter  int Lanes         = NumLanes,
    parameter  int Depth         = StackEntries,
    parameter  int BlockEntries  = SpillEntries,
    parameter  int FillSlots     = 2,
    parameter  int StoresPerWarp = 3,
    localparam int PredRegs      = NumPredicates - 1,
    localparam int PredChannels  = 2
) (
    input logic clk,
    input logic rst_n,

    // warps
    input logic                   launch_valid,
    input launch_t                launch,
    input warp_info_t [Warps-1:0] warp_info,
    input logic       [Warps-1:0] warp_kill,
    input logic       [Warps-1:0] sb_simt_stopped,

    // control instructions
    input logic       sched_issue_valid,
    input issue_t     sched_issue,
    input logic       collect_simt_brx_valid,
    input warp_id_t   collect_simt_brx_warp,
    input entry_id_t  collect_simt_brx_entry,
    input lane_mask_t collect_simt_brx_mask,
    input row_data_t  collect_simt_brx_target,

    // predicate writes
    input logic       [PredChannels-1:0]                wb_simt_pred_valid,
    input warp_id_t   [PredChannels-1:0]                wb_simt_pred_warp,
    input logic       [PredChannels-1:0][PredWidth-1:0] wb_simt_pred_index,
    input lane_mask_t [PredChannels-1:0]                wb_simt_pred_mask,
    input lane_mask_t [PredChannels-1:0]                wb_simt_pred_value,

    // spill and fill
    output logic      simt_arb_req_valid,
    output dispatch_t simt_arb_req,
    input  logic      arb_simt_grant,
    input  logic      wb_simt_fill_valid,
    input  result_t   wb_simt_fill,

    // barriers and exit
    input  logic     [Warps-1:0] warpctl_simt_bar_release,
    input  logic     [Warps-1:0] warpctl_simt_bar_timeout,
    output logic                 simt_warpctl_bar_arrive_valid,
    output warp_id_t             simt_warpctl_bar_arrive_warp,
    output logic                 simt_warpctl_exit_valid,
    output warp_id_t             simt_warpctl_exit_warp,

    // fetch, scheduler and scoreboard
    output logic                                 simt_fetch_redirect_valid,
    output warp_id_t                             simt_fetch_redirect_warp,
    output pc_t                                  simt_fetch_redirect_pc,
    output lane_mask_t [Warps-1:0]               simt_sched_active,
    output lane_mask_t [Warps-1:0][PredRegs-1:0] simt_sched_pred,
    output logic       [Warps-1:0]               simt_sched_wait,
    output logic       [Warps-1:0]               simt_sched_wait_long,
    output logic                                 simt_sb_complete_valid,
    output warp_id_t                             simt_sb_complete_warp,
    output entry_id_t                            simt_sb_complete_entry,
    output logic                                 simt_sb_complete_fault,
    output cause_e                               simt_sb_complete_cause,

    // status and events
    output logic [Warps-1:0] simt_part_idle,
    output logic             simt_event_spill,
    output logic             simt_event_fill
);

  localparam int CountWidth = $clog2(Depth + 1);
  localparam int LevelWidth = $clog2(Depth);
  localparam int WarpIndexWidth = $clog2(Warps);
  localparam warp_id_t LastWarp = warp_id_t'(Warps - 1);
  localparam int RamDepth = 2 ** $clog2(Warps * Depth);
  localparam int RamAddrWidth = $clog2(RamDepth);
  localparam int RamWidth = 64;
  localparam int BlockBytes = 8 * BlockEntries;
  localparam int GlobalBase = int'(PartitionId) * WarpsPerPartition;
  localparam lane_mask_t LaneMask = lane_mask_t'((64'(1) << Lanes) - 1);

  typedef logic [CountWidth-1:0] count_t;
  typedef logic [LevelWidth-1:0] level_t;

  function automatic level_t level_add(level_t base, count_t offset);
    logic [CountWidth:0] sum;
    sum = (CountWidth + 1)'(base) + (CountWidth + 1)'(offset);
    if (sum >= (CountWidth + 1)'(Depth)) begin
      sum = sum - (CountWidth + 1)'(Depth);
    end
    return sum[LevelWidth-1:0];
  endfunction

  function automatic logic [RamAddrWidth-1:0] ram_address(warp_id_t warp, level_t level);
    return RamAddrWidth'(int'(warp) * Depth) + RamAddrWidth'(level);
  endfunction

  // per-warp state
  simt_op_t     [         Warps-1:0] slot_q;
  logic         [         Warps-1:0] slot_valid_q;
  lane_mask_t   [         Warps-1:0] active_q;
  lane_mask_t   [         Warps-1:0] exited_q;
  lane_mask_t   [         Warps-1:0] launch_mask_q;
  stack_entry_t [         Warps-1:0] top_q;
  count_t       [         Warps-1:0] count_q;
  level_t       [         Warps-1:0] bottom_q;
  pc_t          [         Warps-1:0] spill_addr_q;
  logic         [         Warps-1:0] poisoned_q;
  logic         [         Warps-1:0] warp_halted;

  // launch and issue capture
  logic                              launch_here;
  warp_id_t                          launch_warp;
  logic                              issue_control;

  // pick stage
  logic         [         Warps-1:0] pickable;
  logic                              pick_valid;
  logic         [WarpIndexWidth-1:0] pick_index;
  logic         [         Warps-1:0] pick_grant;

  // read stage
  logic                              r_valid_q;
  logic         [         Warps-1:0] r_grant_q;
  warp_id_t                          r_warp_q;
  simt_op_t                          r_op;
  count_t                            r_count;
  level_t                            r_bottom;
  lane_mask_t                        r_active;
  lane_mask_t                        r_exited;
  lane_mask_t                        r_launch_mask;
  stack_entry_t                      r_top;
  pc_t                               r_spill_addr;
  pc_t                               r_stack_base;
  pc_t                               r_stack_limit;
  logic                              r_poisoned;
  logic                              r_push;
  logic                              r_pop;
  logic                              r_ram_ce;
  level_t                            r_level;

  // execute stage
  logic                              x_valid_q;
  logic         [         Warps-1:0] x_grant_q;
  warp_id_t                          x_warp_q;
  simt_op_t                          x_op_q;
  pc_t                               x_pc_next_q;
  lane_mask_t                        x_active_q;
  lane_mask_t                        x_exited_q;
  lane_mask_t                        x_launch_mask_q;
  stack_entry_t                      x_top_q;
  count_t                            x_count_q;
  pc_t                               x_spill_addr_q;
  pc_t                               x_stack_base_q;
  pc_t                               x_stack_limit_q;
  logic                              x_poisoned_q;
  logic                              x_kill;
  stack_entry_t                      x_below;
  logic                              x_blocks;
  logic                              x_room;

  // execute results
  logic                              x_state_we;
  lane_mask_t                        x_active_d;
  lane_mask_t                        x_exited_d;
  stack_entry_t                      x_top_d;
  count_t                            x_count_d;
  logic                              x_done;
  logic                              x_rearm;
  step_e                             x_next_step;
  logic                              x_bar_wait;
  logic                              x_complete;
  cause_e                            x_cause;
  logic                              x_redirect;
  pc_t                               x_redirect_pc;
  logic                              x_exit;
  logic                              x_bar_arrive;
  logic                              x_spill_request;
  logic                              x_fill_request;

  // push and pop of the execute stage
  logic                              push_valid;
  stack_entry_t                      push_entry;
  logic                              push_merge;
  logic                              pop_valid;
  lane_mask_t                        pop_exited;

  // stack ram
  logic                              ram_ce;
  logic                              ram_we;
  logic         [  RamAddrWidth-1:0] ram_addr;
  logic         [      RamWidth-1:0] ram_wdata;
  logic         [      RamWidth-1:0] ram_rdata;

  // spill and fill engine
  logic                              spill_ram_claim;
  logic                              spill_ram_use;
  logic                              spill_ram_wdata_use;
  logic                              spill_ram_we;
  logic         [  RamAddrWidth-1:0] spill_ram_addr;
  logic         [      RamWidth-1:0] spill_ram_wdata;
  logic                              spill_done_valid;
  warp_id_t                          spill_done_warp;
  level_t                            spill_done_bottom;
  pc_t                               spill_done_addr;
  logic                              fill_done_valid;
  warp_id_t                          fill_done_warp;
  stack_entry_t                      fill_done_top;
  pc_t                               fill_done_addr;
  logic         [         Warps-1:0] spill_poison;
  logic         [         Warps-1:0] spill_busy;
  logic         [         Warps-1:0] fill_busy;
  logic         [         Warps-1:0] spill_idle;

  // fields the unit does not use
  logic                              unused_inputs;

  assign unused_inputs = ^{launch.cta, launch.barrier, launch.cta_warps, launch.reg_base,
                           launch.reg_count, launch.stack_limit, warp_info};

  // launch into this partition
  always_comb begin
    launch_here = launch_valid && int'(launch.warp) >= GlobalBase &&
                  int'(launch.warp) < GlobalBase + Warps;
    launch_warp = warp_id_t'(int'(launch.warp) - GlobalBase);
  end

  // pending control operation of each warp
  orw_simt_slot #(
      .Warps(Warps),
      .Lanes(Lanes)
  ) u_slot (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .launch_here             (launch_here),
      .launch_warp             (launch_warp),
      .launch_start_pc         (launch.start_pc),
      .sched_issue_valid       (sched_issue_valid),
      .sched_issue             (sched_issue),
      .collect_simt_brx_valid  (collect_simt_brx_valid),
      .collect_simt_brx_warp   (collect_simt_brx_warp),
      .collect_simt_brx_entry  (collect_simt_brx_entry),
      .collect_simt_brx_mask   (collect_simt_brx_mask),
      .collect_simt_brx_target (collect_simt_brx_target),
      .warpctl_simt_bar_release(warpctl_simt_bar_release),
      .warpctl_simt_bar_timeout(warpctl_simt_bar_timeout),
      .x_valid_q               (x_valid_q),
      .x_warp_q                (x_warp_q),
      .x_done                  (x_done),
      .x_rearm                 (x_rearm),
      .x_next_step             (x_next_step),
      .x_bar_wait              (x_bar_wait),
      .issue_control           (issue_control),
      .slot_q                  (slot_q),
      .slot_valid_q            (slot_valid_q)
  );

  // An operation of a stopped warp is younger than the fault and is squashed. It is completed
  // without effect, as for a killed warp.
  assign warp_halted = warp_kill | sb_simt_stopped;

  // A halted warp is picked even while it waits for targets or a barrier, so that its
  // instruction still completes. The warps in the read and execute stages are kept out by
  // one-hot copies of their stage registers, away from the wide read muxes.
  always_comb begin
    for (int w = 0; w < Warps; w++) begin
      pickable[w] = slot_valid_q[w] && !spill_busy[w] && !fill_busy[w] &&
                    (!slot_q[w].wait_targets && !slot_q[w].wait_barrier || warp_halted[w]) &&
                    !r_grant_q[w] && !x_grant_q[w] && !spill_ram_claim;
    end
  end

  orw_simt_arb #(
      .Count(Warps)
  ) u_pick_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .arb_request(pickable),
      .arb_advance(pick_valid),
      .arb_valid  (pick_valid),
      .arb_index  (pick_index),
      .arb_grant  (pick_grant)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_valid_q <= 1'b0;
      r_warp_q  <= '0;
      r_grant_q <= '0;
      x_grant_q <= '0;
    end else begin
      r_valid_q <= pick_valid;
      r_grant_q <= pick_grant;
      x_grant_q <= r_grant_q;
      if (pick_valid) begin
        r_warp_q <= warp_id_t'(pick_index);
      end
    end
  end

  // state of the warp in the read stage, zero past the last warp
  always_comb begin
    r_op          = '0;
    r_count       = '0;
    r_bottom      = '0;
    r_active      = '0;
    r_exited      = '0;
    r_launch_mask = '0;
    r_top         = '0;
    r_spill_addr  = '0;
    r_stack_base  = '0;
    r_stack_limit = '0;
    r_poisoned    = 1'b0;
    if (r_warp_q <= LastWarp) begin
      r_op          = slot_q[r_warp_q];
      r_count       = count_q[r_warp_q];
      r_bottom      = bottom_q[r_warp_q];
      r_active      = active_q[r_warp_q];
      r_exited      = exited_q[r_warp_q];
      r_launch_mask = launch_mask_q[r_warp_q];
      r_top         = top_q[r_warp_q];
      r_spill_addr  = spill_addr_q[r_warp_q];
      r_stack_base  = warp_info[r_warp_q].stack_base;
      r_stack_limit = warp_info[r_warp_q].stack_limit;
      r_poisoned    = poisoned_q[r_warp_q];
    end
  end

  // read stage: every push step writes the old top into its own level before
  // the outcome is known, which is safe because that level holds nothing else.
  // A pop step reads the entry below the top.
  always_comb begin
    r_push = r_op.step inside {StepSsy, StepBra, StepBrxFirst, StepBrxSecond};
    r_pop = r_op.step inside {StepSync, StepPop, StepExit};
    r_ram_ce = r_valid_q && (r_push && r_count != '0 || r_pop && r_count > count_t'(1));
    r_level = r_push ? level_add(r_bottom, r_count - count_t'(1)) :
        level_add(r_bottom, r_count - count_t'(2));
  end

  // the write data has a select of its own, a copy of the sequencer's use
  always_comb begin
    if (spill_ram_use) begin
      ram_ce   = 1'b1;
      ram_we   = spill_ram_we;
      ram_addr = spill_ram_addr;
    end else begin
      ram_ce   = r_ram_ce;
      ram_we   = r_push;
      ram_addr = ram_address(r_warp_q, r_level);
    end
    ram_wdata = spill_ram_wdata_use ? spill_ram_wdata : RamWidth'(r_top);
  end

  orw_ram_sp #(
      .Width(RamWidth),
      .Depth(RamDepth)
  ) u_stack_ram (
      .clk      (clk),
      .ram_ce   (ram_ce),
      .ram_we   (ram_we),
      .ram_addr (ram_addr),
      .ram_wdata(ram_wdata),
      .ram_rdata(ram_rdata)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      x_valid_q <= 1'b0;
      x_warp_q  <= '0;
    end else begin
      x_valid_q <= r_valid_q;
      if (r_valid_q) begin
        x_warp_q <= r_warp_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (r_valid_q) begin
      x_op_q          <= r_op;
      x_pc_next_q     <= r_op.pc + 32'd8;
      x_active_q      <= r_active;
      x_exited_q      <= r_exited;
      x_launch_mask_q <= r_launch_mask;
      x_top_q         <= r_top;
      x_count_q       <= r_count;
      x_spill_addr_q  <= r_spill_addr;
      x_stack_base_q  <= r_stack_base;
      x_stack_limit_q <= r_stack_limit;
      x_poisoned_q    <= r_poisoned;
    end
  end

  // execute stage
  always_comb begin
    x_kill   = x_warp_q <= LastWarp ? warp_halted[x_warp_q] : 1'b0;
    x_below  = ram_rdata[StackEntryWidth-1:0];
    x_blocks = x_spill_addr_q != x_stack_base_q;
    x_room   = {1'b0, x_spill_addr_q} + (PcWidth + 1)'(BlockBytes) <= {1'b0, x_stack_limit_q};
  end

  // outcome of the step
  orw_simt_step #(
      .Depth(Depth)
  ) u_step (
      .x_valid_q      (x_valid_q),
      .x_op_q         (x_op_q),
      .x_pc_next_q    (x_pc_next_q),
      .x_active_q     (x_active_q),
      .x_exited_q     (x_exited_q),
      .x_launch_mask_q(x_launch_mask_q),
      .x_top_q        (x_top_q),
      .x_count_q      (x_count_q),
      .x_poisoned_q   (x_poisoned_q),
      .x_kill         (x_kill),
      .x_below        (x_below),
      .x_blocks       (x_blocks),
      .x_room         (x_room),
      .push_valid     (push_valid),
      .push_entry     (push_entry),
      .push_merge     (push_merge),
      .pop_valid      (pop_valid),
      .pop_exited     (pop_exited),
      .x_state_we     (x_state_we),
      .x_active_d     (x_active_d),
      .x_exited_d     (x_exited_d),
      .x_top_d        (x_top_d),
      .x_count_d      (x_count_d),
      .x_done         (x_done),
      .x_rearm        (x_rearm),
      .x_next_step    (x_next_step),
      .x_bar_wait     (x_bar_wait),
      .x_complete     (x_complete),
      .x_cause        (x_cause),
      .x_redirect     (x_redirect),
      .x_redirect_pc  (x_redirect_pc),
      .x_exit         (x_exit),
      .x_bar_arrive   (x_bar_arrive),
      .x_spill_request(x_spill_request),
      .x_fill_request (x_fill_request)
  );

  // warp state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q      <= '0;
      exited_q      <= '0;
      launch_mask_q <= '0;
      top_q         <= '0;
      count_q       <= '0;
      bottom_q      <= '0;
      spill_addr_q  <= '0;
      poisoned_q    <= '0;
    end else begin
      for (int w = 0; w < Warps; w++) begin
        if (launch_here && launch_warp == warp_id_t'(w)) begin
          active_q[w]      <= launch.mask & LaneMask;
          exited_q[w]      <= '0;
          launch_mask_q[w] <= launch.mask & LaneMask;
          top_q[w]         <= '0;
          count_q[w]       <= '0;
          bottom_q[w]      <= '0;
          spill_addr_q[w]  <= launch.stack_base;
          poisoned_q[w]    <= 1'b0;
        end else begin
          if (x_valid_q && x_warp_q == warp_id_t'(w) && x_state_we) begin
            active_q[w] <= x_active_d;
            exited_q[w] <= x_exited_d;
            top_q[w]    <= x_top_d;
            count_q[w]  <= x_count_d;
          end else if (spill_done_valid && spill_done_warp == warp_id_t'(w)) begin
            count_q[w]      <= count_t'(Depth - BlockEntries);
            bottom_q[w]     <= spill_done_bottom;
            spill_addr_q[w] <= spill_done_addr;
          end else if (fill_done_valid && fill_done_warp == warp_id_t'(w)) begin
            top_q[w]        <= fill_done_top;
            count_q[w]      <= count_t'(BlockEntries);
            bottom_q[w]     <= '0;
            spill_addr_q[w] <= fill_done_addr;
          end
          if (spill_poison[w]) begin
            poisoned_q[w] <= 1'b1;
          end
        end
      end
    end
  end

  orw_simt_spill #(
      .PartitionId  (PartitionId),
      .Warps        (Warps),
      .Depth        (Depth),
      .BlockEntries (BlockEntries),
      .FillSlots    (FillSlots),
      .StoresPerWarp(StoresPerWarp)
  ) u_spill (
      .clk                (clk),
      .rst_n              (rst_n),
      .warp_kill          (warp_kill),
      .stack_spill_valid  (x_spill_request),
      .stack_spill_warp   (x_warp_q),
      .stack_fill_valid   (x_fill_request),
      .stack_fill_warp    (x_warp_q),
      .stack_bottom       (bottom_q),
      .stack_spill_addr   (spill_addr_q),
      .spill_ram_claim    (spill_ram_claim),
      .spill_ram_use      (spill_ram_use),
      .spill_ram_wdata_use(spill_ram_wdata_use),
      .spill_ram_we       (spill_ram_we),
      .spill_ram_addr     (spill_ram_addr),
      .spill_ram_wdata    (spill_ram_wdata),
      .ram_rdata          (ram_rdata),
      .spill_done_valid   (spill_done_valid),
      .spill_done_warp    (spill_done_warp),
      .spill_done_bottom  (spill_done_bottom),
      .spill_done_addr    (spill_done_addr),
      .fill_done_valid    (fill_done_valid),
      .fill_done_warp     (fill_done_warp),
      .fill_done_top      (fill_done_top),
      .fill_done_addr     (fill_done_addr),
      .spill_poison       (spill_poison),
      .spill_busy         (spill_busy),
      .fill_busy          (fill_busy),
      .spill_idle         (spill_idle),
      .simt_arb_req_valid (simt_arb_req_valid),
      .simt_arb_req       (simt_arb_req),
      .arb_simt_grant     (arb_simt_grant),
      .wb_simt_fill_valid (wb_simt_fill_valid),
      .wb_simt_fill       (wb_simt_fill),
      .simt_event_spill   (simt_event_spill),
      .simt_event_fill    (simt_event_fill)
  );

  orw_simt_pred #(
      .Warps(Warps),
      .Lanes(Lanes)
  ) u_pred (
      .clk               (clk),
      .rst_n             (rst_n),
      .launch_here       (launch_here),
      .launch_warp       (launch_warp),
      .wb_simt_pred_valid(wb_simt_pred_valid),
      .wb_simt_pred_warp (wb_simt_pred_warp),
      .wb_simt_pred_index(wb_simt_pred_index),
      .wb_simt_pred_mask (wb_simt_pred_mask),
      .wb_simt_pred_value(wb_simt_pred_value),
      .simt_sched_pred   (simt_sched_pred)
  );

  // registered outputs of the execute stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      simt_fetch_redirect_valid     <= 1'b0;
      simt_sb_complete_valid        <= 1'b0;
      simt_warpctl_bar_arrive_valid <= 1'b0;
      simt_warpctl_exit_valid       <= 1'b0;
    end else begin
      simt_fetch_redirect_valid     <= x_redirect;
      simt_sb_complete_valid        <= x_complete;
      simt_warpctl_bar_arrive_valid <= x_bar_arrive;
      simt_warpctl_exit_valid       <= x_exit;
    end
  end

  always_ff @(posedge clk) begin
    if (x_redirect) begin
      simt_fetch_redirect_warp <= x_warp_q;
      simt_fetch_redirect_pc   <= x_redirect_pc;
    end
    if (x_complete) begin
      simt_sb_complete_warp  <= x_warp_q;
      simt_sb_complete_entry <= x_op_q.entry;
      simt_sb_complete_fault <= x_cause != CauseNone;
      simt_sb_complete_cause <= x_cause;
    end
    if (x_bar_arrive) begin
      simt_warpctl_bar_arrive_warp <= x_warp_q;
    end
    if (x_exit) begin
      simt_warpctl_exit_warp <= x_warp_q;
    end
  end

  assign simt_sched_active = active_q;
  assign simt_sched_wait   = slot_valid_q | spill_busy | fill_busy;

  // a fill or a barrier is a long wait, which demotes the warp
  always_comb begin
    for (int w = 0; w < Warps; w++) begin
      simt_sched_wait_long[w] = fill_busy[w] | (slot_valid_q[w] & slot_q[w].wait_barrier);
    end
  end
  assign simt_part_idle = ~slot_valid_q & spill_idle;

endmodule
