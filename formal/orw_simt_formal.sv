module orw_simt_formal
  import orw_pkg::*;
  import orw_simt_pkg::*;
#(
    parameter  int Warps          = 4,
    parameter  int Lanes          = 4,
    parameter  int Barriers       = 3,
    localparam int WarpIndexWidth = $clog2(Warps),
    localparam int PcWordWidth    = 4
) (
    input logic clk,
    input logic rst_n,

    // warps
    input logic                         launch_valid,
    input logic [   WarpIndexWidth-1:0] launch_warp,
    input logic [            Lanes-1:0] launch_mask,
    input logic [      PcWordWidth-1:0] launch_pc_word,
    input logic [YieldQuantumWidth-1:0] yield_quantum,
    input logic [            Warps-1:0] warp_kill,
    input logic [            Warps-1:0] warp_stop,

    // issue
    input logic                           issue_valid,
    input logic                           issue_other,
    input logic                           issue_fault,
    input logic      [WarpIndexWidth-1:0] issue_warp,
    input entry_id_t                      issue_entry,
    input logic      [               2:0] issue_kind,
    input logic      [   PcWordWidth-1:0] issue_pc_word,
    input logic      [               3:0] issue_offset,
    input logic      [         Lanes-1:0] issue_mask,
    input logic      [               1:0] issue_barrier,

    // branch targets, bytes below 64
    input logic                           brx_valid,
    input logic [WarpIndexWidth-1:0]      brx_warp,
    input logic [         Lanes-1:0][5:0] brx_target_byte,

    // barriers
    input logic [Warps-1:0] bar_release,
    input logic [Warps-1:0] bar_timeout
);

  launch_t launch;
  issue_t sched_issue;
  opcode_e issue_opcode;
  row_data_t collect_simt_brx_target;
  logic simt_warpctl_bar_arrive_valid;
  warp_id_t simt_warpctl_bar_arrive_warp;
  logic simt_warpctl_exit_valid;
  warp_id_t simt_warpctl_exit_warp;
  logic simt_fetch_redirect_valid;
  warp_id_t simt_fetch_redirect_warp;
  pc_t simt_fetch_redirect_pc;
  lane_mask_t [Warps-1:0] simt_sched_active;
  lane_mask_t [Warps-1:0][NumPredicates-2:0] simt_sched_pred;
  logic [Warps-1:0] simt_sched_wait;
  logic [Warps-1:0] simt_sched_wait_long;
  logic simt_sb_complete_valid;
  warp_id_t simt_sb_complete_warp;
  entry_id_t simt_sb_complete_entry;
  logic simt_sb_complete_fault;
  cause_e simt_sb_complete_cause;
  logic [Warps-1:0] simt_part_idle;
  logic simt_event_switch;
  logic simt_event_yield;

  logic started = 1'b0;
  logic [Warps-1:0] kill_q;
  logic [Warps-1:0] kill_done_q;
  logic [Warps-1:0] stopped_q;
  logic [Warps-1:0] ended_q;
  logic [Warps-1:0] arrived_q;
  logic [Warps-1:0] row_owed_q;
  entry_id_t [Warps-1:0] row_entry_q;
  lane_mask_t [Warps-1:0] row_mask_q;
  logic [Warps-1:0] issuable;

  // stimulus into the unit's types
  always_comb begin
    launch           = '0;
    launch.warp      = global_warp_t'(launch_warp);
    launch.mask      = lane_mask_t'(launch_mask);
    launch.start_pc  = pc_t'({launch_pc_word, 3'b000});
    launch.cta_warps = CtaWarpsWidth'(1);
    launch.reg_count = RegCountWidth'(1);

    unique case (issue_kind)
      3'd0: issue_opcode = OpNop;
      3'd1: issue_opcode = OpBssy;
      3'd2: issue_opcode = OpBra;
      3'd3: issue_opcode = OpBrx;
      3'd4: issue_opcode = OpBsync;
      3'd5: issue_opcode = OpBar;
      3'd6: issue_opcode = OpExit;
      default: issue_opcode = OpYield;
    endcase

    sched_issue                 = '0;
    sched_issue.warp            = warp_id_t'(issue_warp);
    sched_issue.entry           = issue_entry;
    sched_issue.mask            = lane_mask_t'(issue_mask);
    sched_issue.inst.fault      = issue_fault;
    sched_issue.inst.pc         = pc_t'({issue_pc_word, 3'b000});
    sched_issue.inst.opcode     = issue_other ? OpIadd : issue_opcode;
    sched_issue.inst.port       = issue_other ? PortAlu : PortCtrl;
    sched_issue.inst.is_control = !issue_other;
    sched_issue.inst.guard      = PredTrue;
    sched_issue.inst.imm        = ImmWidth'($signed(issue_offset));
    sched_issue.inst.imm_valid  = issue_opcode == OpBra;
    sched_issue.inst.barrier    = ConvergenceBarrierWidth'(issue_barrier);

    collect_simt_brx_target     = '0;
    for (int lane = 0; lane < Lanes; lane++) begin
      collect_simt_brx_target[32*lane+:32] = 32'(brx_target_byte[lane]);
    end

    for (int w = 0; w < Warps; w++) begin
      issuable[w] = u_simt.u_orw_simt_props.alive_q[w] && !ended_q[w] && !kill_q[w] &&
          !warp_kill[w] && !stopped_q[w] && !simt_sched_wait[w] &&
          !u_simt.u_orw_simt_props.op_valid_q[w];
    end
  end

  orw_simt #(
      .Warps   (Warps),
      .Lanes   (Lanes),
      .Barriers(Barriers)
  ) u_simt (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .launch_valid                 (launch_valid),
      .launch                       (launch),
      .launch_yield_quantum         (yield_quantum),
      .warp_kill                    (warp_kill),
      .sb_simt_stopped              (stopped_q),
      .sched_issue_valid            (issue_valid),
      .sched_issue                  (sched_issue),
      .collect_simt_brx_valid       (brx_valid),
      .collect_simt_brx_warp        (warp_id_t'(brx_warp)),
      .collect_simt_brx_entry       (row_entry_q[brx_warp]),
      .collect_simt_brx_mask        (row_mask_q[brx_warp]),
      .collect_simt_brx_target      (collect_simt_brx_target),
      .wb_simt_pred_valid           ('0),
      .wb_simt_pred_warp            ('0),
      .wb_simt_pred_index           ('0),
      .wb_simt_pred_mask            ('0),
      .wb_simt_pred_value           ('0),
      .warpctl_simt_bar_release     (bar_release),
      .warpctl_simt_bar_timeout     (bar_timeout),
      .simt_warpctl_bar_arrive_valid(simt_warpctl_bar_arrive_valid),
      .simt_warpctl_bar_arrive_warp (simt_warpctl_bar_arrive_warp),
      .simt_warpctl_exit_valid      (simt_warpctl_exit_valid),
      .simt_warpctl_exit_warp       (simt_warpctl_exit_warp),
      .simt_fetch_redirect_valid    (simt_fetch_redirect_valid),
      .simt_fetch_redirect_warp     (simt_fetch_redirect_warp),
      .simt_fetch_redirect_pc       (simt_fetch_redirect_pc),
      .simt_sched_active            (simt_sched_active),
      .simt_sched_pred              (simt_sched_pred),
      .simt_sched_wait              (simt_sched_wait),
      .simt_sched_wait_long         (simt_sched_wait_long),
      .simt_sb_complete_valid       (simt_sb_complete_valid),
      .simt_sb_complete_warp        (simt_sb_complete_warp),
      .simt_sb_complete_entry       (simt_sb_complete_entry),
      .simt_sb_complete_fault       (simt_sb_complete_fault),
      .simt_sb_complete_cause       (simt_sb_complete_cause),
      .simt_part_idle               (simt_part_idle),
      .simt_event_switch            (simt_event_switch),
      .simt_event_yield             (simt_event_yield)
  );

  // neighbours: kills, the scoreboard's stop, the end of a warp, barrier arrivals, owed targets
  always @(posedge clk) begin
    started <= 1'b1;
    if (!rst_n) begin
      kill_q      <= '0;
      kill_done_q <= '0;
      stopped_q   <= '0;
      ended_q     <= '0;
      arrived_q   <= '0;
      row_owed_q  <= '0;
    end else begin
      for (int w = 0; w < Warps; w++) begin
        if (launch_valid && launch_warp == WarpIndexWidth'(w)) begin
          kill_q[w]      <= 1'b0;
          kill_done_q[w] <= 1'b0;
          stopped_q[w]   <= 1'b0;
          ended_q[w]     <= 1'b0;
          arrived_q[w]   <= 1'b0;
        end else begin
          if (warp_kill[w]) begin
            kill_q[w] <= 1'b1;
          end
          if (kill_q[w] && !warp_kill[w]) begin
            kill_done_q[w] <= 1'b1;
          end
          if (warp_stop[w] || warp_kill[w] ||
              (simt_sb_complete_valid && simt_sb_complete_fault &&
               simt_sb_complete_warp == warp_id_t'(w)) ||
              (issue_valid && issue_fault && issue_warp == WarpIndexWidth'(w))) begin
            stopped_q[w] <= 1'b1;
          end
          if (simt_warpctl_exit_valid && simt_warpctl_exit_warp == warp_id_t'(w)) begin
            ended_q[w] <= 1'b1;
          end
          if (simt_warpctl_bar_arrive_valid && simt_warpctl_bar_arrive_warp == warp_id_t'(w)) begin
            arrived_q[w] <= 1'b1;
          end else if (bar_release[w] || bar_timeout[w] || warp_kill[w] ||
                       (simt_sb_complete_valid && simt_sb_complete_warp == warp_id_t'(w))) begin
            arrived_q[w] <= 1'b0;
          end
        end

        if (launch_valid && launch_warp == WarpIndexWidth'(w)) begin
          row_owed_q[w] <= 1'b0;
        end else if (issue_valid && !issue_other && !issue_fault &&
                     issue_warp == WarpIndexWidth'(w) && issue_opcode == OpBrx) begin
          row_owed_q[w]  <= 1'b1;
          row_entry_q[w] <= issue_entry;
          row_mask_q[w]  <= lane_mask_t'(issue_mask);
        end else if (brx_valid && brx_warp == WarpIndexWidth'(w)) begin
          row_owed_q[w] <= 1'b0;
        end
      end
    end
  end

  // The cover task runs one warp without kills, stops or barrier answers and with a quantum of
  // one, so that each cover point is reached within the depth. Its traces are traces of the full
  // environment too.
`ifdef SIMT_COVER
  always @(posedge clk) begin
    if (started) begin
      assume (!launch_valid || launch_warp == '0 && !u_simt.u_orw_simt_props.launched_q[0]);
      assume (!issue_valid || issue_warp == '0 && !issue_other && !issue_fault);
      assume (warp_kill == '0 && warp_stop == '0 && bar_release == '0 && bar_timeout == '0);
      assume (yield_quantum == 8'd1);
    end
  end
`endif

  always @(posedge clk) begin
    assume (rst_n == started);
    if (started) begin
      for (int w = 0; w < Warps; w++) begin
        // a kill holds until the warp has drained, then stays low until its next launch
        if (kill_q[w] && !kill_done_q[w] && !(simt_part_idle[w] &&
                                              !u_simt.u_orw_simt_props.op_valid_q[w])) begin
          assume (warp_kill[w]);
        end
        if (kill_done_q[w]) begin
          assume (!warp_kill[w]);
        end
        if (warp_kill[w] || warp_stop[w]) begin
          assume (u_simt.u_orw_simt_props.launched_q[w]);
        end
        if (bar_release[w] || bar_timeout[w]) begin
          assume (arrived_q[w] && !warp_kill[w] && !kill_q[w]);
        end
      end

      // a launch into a slot whose warp has ended or was killed, and has drained
      if (launch_valid) begin
        assume (!warp_kill[launch_warp] && simt_part_idle[launch_warp] &&
                !u_simt.u_orw_simt_props.op_valid_q[launch_warp] &&
                (!u_simt.u_orw_simt_props.launched_q[launch_warp] || ended_q[launch_warp] ||
                 kill_q[launch_warp]));
        assume (launch_mask != '0);
      end

      // the scheduler issues to a warp that may issue, within its active mask
      if (issue_valid) begin
        assume (issuable[issue_warp]);
        assume (!(launch_valid && launch_warp == issue_warp));
        assume ((lane_mask_t'(issue_mask) & ~simt_sched_active[issue_warp]) == '0);
        assume (int'(issue_barrier) < Barriers);
      end

      // Targets follow their BRX by at least a cycle. A late row may follow a kill, until the
      // warp has drained and is launched again.
      if (brx_valid) begin
        assume (row_owed_q[brx_warp]);
      end
    end
  end

  // the environment's records agree with the checker's, which k-induction needs
  always_comb begin
    if (started && rst_n) begin
      simt_formal_ended_a : assert (ended_q == u_simt.u_orw_simt_props.ended_q);
      simt_formal_trapped_a : assert ((u_simt.u_orw_simt_props.trapped_q & ~stopped_q) == '0);
      for (int w = 0; w < Warps; w++) begin
        if (row_owed_q[w] && u_simt.u_orw_simt_props.op_valid_q[w]) begin
          assert (u_simt.u_orw_simt_props.op_q[w].opcode == OpBrx &&
                  u_simt.u_orw_simt_props.row_wait_q[w] &&
                  u_simt.u_orw_simt_props.op_q[w].entry == row_entry_q[w] &&
                  u_simt.u_orw_simt_props.op_q[w].mask == row_mask_q[w]);
        end
        if (row_owed_q[w] && !u_simt.u_orw_simt_props.op_valid_q[w]) begin
          assert (kill_q[w] || stopped_q[w]);
        end
        if (u_simt.u_orw_simt_props.row_wait_q[w]) begin
          assert (row_owed_q[w]);
        end
        if (arrived_q[w]) begin
          assert (u_simt.u_orw_simt_props.op_valid_q[w] &&
                  u_simt.u_orw_simt_props.op_q[w].opcode == OpBar &&
                  u_simt.u_orw_simt_props.op_reported_q[w] &&
                  !u_simt.u_orw_simt_props.op_released_q[w] &&
                  !u_simt.u_orw_simt_props.op_timed_out_q[w]);
        end
      end
    end
  end

endmodule
