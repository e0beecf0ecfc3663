module orw_simt_formal
  import orw_pkg::*;
  import orw_simt_pkg::*;
#(
    parameter  int Warps          = 4,
    parameter  int Lanes          = 4,
    parameter  int Depth          = 3,
    parameter  int BlockEntries   = 2,
    parameter  int Blocks         = 2,
    localparam int WarpIndexWidth = $clog2(Warps),
    localparam int BlockWords     = 2 * BlockEntries,
    localparam int BlockBytes     = 4 * BlockWords
) (
    input logic clk,
    input logic rst_n,

    // the warp and push the checker follows
    input logic [WarpIndexWidth-1:0] track_warp,
    input logic [               7:0] track_push,

    // launch
    input logic                      launch_valid,
    input logic [WarpIndexWidth-1:0] launch_warp,
    input logic [         Lanes-1:0] launch_mask,
    input logic [               5:0] launch_pc_word,
    input logic [         Warps-1:0] warp_kill,
    input logic [         Warps-1:0] warp_stop,

    // control issue
    input logic                           issue_valid,
    input logic      [WarpIndexWidth-1:0] issue_warp,
    input entry_id_t                      issue_entry,
    input logic      [               2:0] issue_kind,
    input logic      [               5:0] issue_pc_word,
    input logic      [               3:0] issue_offset,
    input logic      [         Lanes-1:0] issue_mask,

    // branch targets
    input logic                           brx_valid,
    input logic [WarpIndexWidth-1:0]      brx_warp,
    input logic [         Lanes-1:0][5:0] brx_target_word,

    // barriers
    input logic [Warps-1:0] bar_release,
    input logic [Warps-1:0] bar_timeout,

    // load-store port
    input logic                            arb_simt_grant,
    input logic                            fill_valid,
    input logic [WarpIndexWidth-1:0]       fill_warp,
    input logic                            fill_poison,
    input logic [    BlockWords-1:0][31:0] fill_junk
);

  localparam logic [31:0] StackBase = 32'h100;
  localparam logic [31:0] StackLimit = StackBase + 32'(Blocks * BlockBytes);

  launch_t launch;
  warp_info_t [Warps-1:0] warp_info;
  issue_t sched_issue;
  row_data_t collect_simt_brx_target;
  result_t wb_simt_fill;
  logic simt_arb_req_valid;
  dispatch_t simt_arb_req;
  logic simt_fetch_redirect_valid;
  warp_id_t simt_fetch_redirect_warp;
  pc_t simt_fetch_redirect_pc;
  lane_mask_t [Warps-1:0] simt_sched_active;
  lane_mask_t [Warps-1:0][NumPredicates-2:0] simt_sched_pred;
  logic [Warps-1:0] simt_sched_wait;
  logic simt_sb_complete_valid;
  warp_id_t simt_sb_complete_warp;
  entry_id_t simt_sb_complete_entry;
  logic simt_sb_complete_fault;
  cause_e simt_sb_complete_cause;
  logic simt_warpctl_bar_arrive_valid;
  warp_id_t simt_warpctl_bar_arrive_warp;
  logic simt_warpctl_exit_valid;
  warp_id_t simt_warpctl_exit_warp;
  logic [Warps-1:0] simt_part_idle;
  logic simt_event_spill;
  logic simt_event_fill;

  logic started = 1'b0;
  logic [WarpIndexWidth-1:0] track_warp_q;
  logic [7:0] track_push_q;
  logic [Warps-1:0] live_q;
  logic [Warps-1:0] kill_q;
  logic [Warps-1:0] brx_wait_q;
  entry_id_t [Warps-1:0] brx_entry_q;
  lane_mask_t [Warps-1:0] brx_mask_q;
  logic [Warps-1:0][2:0] out_q;
  logic [Warps-1:0][31:0] load_addr_q;
  logic [Warps-1:0][Blocks-1:0][32*BlockWords-1:0] memory_q;
  logic [Warps-1:0] lost_q;
  logic [Warps-1:0] junk_q;
  logic [Warps-1:0] stopped_q;
  logic [WarpIndexWidth-1:0] request_warp;
  logic [31:0] request_addr;
  logic [31:0] load_index;
  opcode_e issue_opcode;

  // stimulus into the unit's types
  always_comb begin
    launch             = '0;
    launch.warp        = global_warp_t'(launch_warp);
    launch.mask        = lane_mask_t'(launch_mask);
    launch.start_pc    = pc_t'({launch_pc_word, 3'b000});
    launch.stack_base  = StackBase;
    launch.stack_limit = StackLimit;
    launch.reg_count   = 9'd1;

    for (int w = 0; w < Warps; w++) begin
      warp_info[w]             = '0;
      warp_info[w].stack_base  = StackBase;
      warp_info[w].stack_limit = StackLimit;
    end

    unique case (issue_kind)
      3'd0: issue_opcode = OpSsy;
      3'd1: issue_opcode = OpBra;
      3'd2: issue_opcode = OpBrx;
      3'd3: issue_opcode = OpSync;
      3'd4: issue_opcode = OpExit;
      3'd5: issue_opcode = OpBar;
      default: issue_opcode = OpNop;
    endcase

    sched_issue                 = '0;
    sched_issue.warp            = warp_id_t'(issue_warp);
    sched_issue.entry           = issue_entry;
    sched_issue.mask            = lane_mask_t'(issue_mask);
    sched_issue.inst.pc         = pc_t'({issue_pc_word, 3'b000});
    sched_issue.inst.opcode     = issue_opcode;
    sched_issue.inst.port       = PortCtrl;
    sched_issue.inst.is_control = 1'b1;
    sched_issue.inst.imm        = ImmWidth'($signed(issue_offset));
    sched_issue.inst.imm_valid  = 1'b1;

    collect_simt_brx_target     = '0;
    for (int lane = 0; lane < Lanes; lane++) begin
      collect_simt_brx_target[32*lane+:32] = {23'd0, brx_target_word[lane], 3'b000};
    end

    request_warp                         = simt_arb_req.tag.warp[WarpIndexWidth-1:0];
    request_addr                         = simt_arb_req.operand[0][31:0];

    // A fill reads back what its warp stored. A poisoned answer, and every answer to a warp
    // after one, carries any data, because the memory system may have lost the block.
    load_index                           = (load_addr_q[fill_warp] - StackBase) / BlockBytes;
    wb_simt_fill                         = '0;
    wb_simt_fill.tag.simt                = 1'b1;
    wb_simt_fill.tag.warp                = warp_id_t'(fill_warp);
    wb_simt_fill.mask                    = lane_mask_t'((64'(1) << BlockWords) - 1);
    wb_simt_fill.poison                  = fill_poison;
    wb_simt_fill.data[32*BlockWords-1:0] = memory_q[fill_warp][load_index];
    if (fill_poison || lost_q[fill_warp]) begin
      wb_simt_fill.data[32*BlockWords-1:0] = fill_junk;
    end
  end

  orw_simt #(
      .Warps       (Warps),
      .Lanes       (Lanes),
      .Depth       (Depth),
      .BlockEntries(BlockEntries)
  ) u_simt (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .launch_valid                 (launch_valid),
      .launch                       (launch),
      .warp_info                    (warp_info),
      .warp_kill                    (warp_kill),
      .sb_simt_stopped              (stopped_q),
      .sched_issue_valid            (issue_valid),
      .sched_issue                  (sched_issue),
      .collect_simt_brx_valid       (brx_valid),
      .collect_simt_brx_warp        (warp_id_t'(brx_warp)),
      .collect_simt_brx_entry       (brx_entry_q[brx_warp]),
      .collect_simt_brx_mask        (brx_mask_q[brx_warp]),
      .collect_simt_brx_target      (collect_simt_brx_target),
      .wb_simt_pred_valid           ('0),
      .wb_simt_pred_warp            ('0),
      .wb_simt_pred_index           ('0),
      .wb_simt_pred_mask            ('0),
      .wb_simt_pred_value           ('0),
      .simt_arb_req_valid           (simt_arb_req_valid),
      .simt_arb_req                 (simt_arb_req),
      .arb_simt_grant               (arb_simt_grant),
      .wb_simt_fill_valid           (fill_valid),
      .wb_simt_fill                 (wb_simt_fill),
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
      .simt_sb_complete_valid       (simt_sb_complete_valid),
      .simt_sb_complete_warp        (simt_sb_complete_warp),
      .simt_sb_complete_entry       (simt_sb_complete_entry),
      .simt_sb_complete_fault       (simt_sb_complete_fault),
      .simt_sb_complete_cause       (simt_sb_complete_cause),
      .simt_part_idle               (simt_part_idle),
      .simt_event_spill             (simt_event_spill),
      .simt_event_fill              (simt_event_fill)
  );

  // environment state: live warps, kills, targets owed, poisoned answers and the backing store
  always @(posedge clk) begin
    started <= 1'b1;
    kill_q  <= warp_kill;
    if (!rst_n) begin
      live_q     <= '0;
      brx_wait_q <= '0;
      out_q      <= '0;
      lost_q     <= '0;
      junk_q     <= '0;
      stopped_q  <= '0;
    end else begin
      for (int w = 0; w < Warps; w++) begin
        if (launch_valid && launch_warp == WarpIndexWidth'(w)) begin
          lost_q[w] <= 1'b0;
        end else if (fill_valid && fill_poison && fill_warp == WarpIndexWidth'(w)) begin
          lost_q[w] <= 1'b1;
        end

        // a load answered with other data than was stored
        if (launch_valid && launch_warp == WarpIndexWidth'(w)) begin
          junk_q[w] <= 1'b0;
        end else if (u_simt.u_spill.load_response && (fill_poison || lost_q[w]) &&
                     fill_warp == WarpIndexWidth'(w)) begin
          junk_q[w] <= 1'b1;
        end

        // the scoreboard stops a warp after a fault of any unit, until its next launch
        if (launch_valid && launch_warp == WarpIndexWidth'(w)) begin
          stopped_q[w] <= 1'b0;
        end else if (warp_stop[w] || (simt_sb_complete_valid && simt_sb_complete_fault &&
                                      simt_sb_complete_warp == warp_id_t'(w))) begin
          stopped_q[w] <= 1'b1;
        end

        if (launch_valid && launch_warp == WarpIndexWidth'(w)) begin
          live_q[w] <= 1'b1;
        end else if (warp_kill[w] || stopped_q[w] ||
                     (simt_warpctl_exit_valid && simt_warpctl_exit_warp == warp_id_t'(w))) begin
          live_q[w] <= 1'b0;
        end

        if (issue_valid && issue_warp == WarpIndexWidth'(w) && issue_opcode == OpBrx) begin
          brx_wait_q[w]  <= 1'b1;
          brx_entry_q[w] <= issue_entry;
          brx_mask_q[w]  <= lane_mask_t'(issue_mask);
        end else if ((brx_valid && brx_warp == WarpIndexWidth'(w)) || warp_kill[w] ||
                     stopped_q[w]) begin
          brx_wait_q[w] <= 1'b0;
        end

        out_q[w] <= out_q[w] +
            3'(arb_simt_grant && request_warp == WarpIndexWidth'(w)) -
            3'(fill_valid && fill_warp == WarpIndexWidth'(w));
      end

      if (arb_simt_grant && simt_arb_req.opcode == OpSt) begin
        memory_q[request_warp][(request_addr-StackBase)/BlockBytes] <=
            simt_arb_req.operand[1][32*BlockWords-1:0];
      end
      if (arb_simt_grant && simt_arb_req.opcode == OpLd) begin
        load_addr_q[request_warp] <= request_addr;
      end
    end
  end

  // the proof reaches a spill and a fill, a poisoned answer to each, and the fault it raises
  always @(posedge clk) begin
    if (started && rst_n) begin
      cover (u_simt.x_spill_request);
      cover (u_simt.x_fill_request);
      cover (u_simt.u_spill.store_response && fill_poison);
      cover (u_simt.u_spill.load_response && fill_poison);
      cover (simt_sb_complete_valid && simt_sb_complete_cause == CausePoison);
    end
  end

  // The cover task runs one warp through four SSY and then SYNC, issued as soon as the warp may
  // issue, against a port that answers at once, so that the search reaches a pop after a fill
  // within its depth. Its traces are traces of the full environment too.
`ifdef STACK_COVER
  logic       cover_launched_q;
  logic [2:0] cover_issued_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      cover_launched_q <= 1'b0;
      cover_issued_q   <= '0;
    end else begin
      cover_launched_q <= cover_launched_q || launch_valid;
      if (issue_valid && cover_issued_q != '1) begin
        cover_issued_q <= cover_issued_q + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (started) begin
      assume (track_warp == '0);
      assume (!launch_valid || (launch_warp == '0 && !cover_launched_q));
      assume (warp_kill == '0 && warp_stop == '0 && bar_release == '0 && bar_timeout == '0);
      assume (!brx_valid);
      assume (issue_valid == (live_q[0] && !simt_sched_wait[0] && !stopped_q[0]));
      assume (!issue_valid || (issue_warp == '0 && issue_kind == (cover_issued_q < 3'd4 ? 3'd0 : 3'd3)));
      assume (launch_pc_word == '0 && launch_mask == '1 && issue_pc_word == '0 && issue_offset == '0);
      assume (issue_mask == '1);
      assume (arb_simt_grant == simt_arb_req_valid);
      assume (fill_valid == (out_q[fill_warp] != '0));
    end
  end
`endif

  // assumptions on the neighbours
  always @(posedge clk) begin
    assume (rst_n == started);
    track_warp_q <= track_warp;
    track_push_q <= track_push;
    if (started) begin
      assume (track_warp == track_warp_q);
      assume (track_push == track_push_q);

      for (int w = 0; w < Warps; w++) begin
        // a kill holds until the next launch of the warp
        if (kill_q[w] && !(launch_valid && launch_warp == WarpIndexWidth'(w))) begin
          assume (warp_kill[w]);
        end
        if (warp_kill[w] && !kill_q[w]) begin
          assume (live_q[w]);
        end
        if (warp_stop[w]) begin
          assume (live_q[w]);
        end
      end

      // launch into a drained slot
      if (launch_valid) begin
        assume (!live_q[launch_warp] && simt_part_idle[launch_warp]);
        assume (out_q[launch_warp] == '0);
        assume (!warp_kill[launch_warp]);
        assume (launch_mask != '0);
      end

      // issue to a live warp that neither waits nor is stopped, within its active mask
      if (issue_valid) begin
        assume (live_q[issue_warp] && !simt_sched_wait[issue_warp] && !warp_kill[issue_warp] &&
                !stopped_q[issue_warp]);
        assume ((lane_mask_t'(issue_mask) & ~simt_sched_active[issue_warp]) == '0);
        assume (!(launch_valid && launch_warp == issue_warp));
      end

      if (brx_valid) begin
        assume (brx_wait_q[brx_warp] && !warp_kill[brx_warp] && !stopped_q[brx_warp]);
      end

      // the port takes a request, and answers only what it took
      if (arb_simt_grant) begin
        assume (simt_arb_req_valid);
      end
      if (fill_valid) begin
        assume (out_q[fill_warp] != '0);
      end
    end
  end

endmodule
