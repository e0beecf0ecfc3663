module orw_simt_slot
  import orw_pkg::*;
  import orw_simt_pkg::*;
#(
    parameter int Warps = WarpsPerPartition,
    parameter int Lanes = NumLanes
) (
    input logic clk,
    input logic rst_n,

    // launch and issue
    input logic     launch_here,
    input warp_id_t launch_warp,
    input pc_t      launch_start_pc,
    input logic     sched_issue_valid,
    input issue_t   sched_issue,

    // branch targets and barriers
    input logic                   collect_simt_brx_valid,
    input warp_id_t               collect_simt_brx_warp,
    input entry_id_t              collect_simt_brx_entry,
    input lane_mask_t             collect_simt_brx_mask,
    input row_data_t              collect_simt_brx_target,
    input logic       [Warps-1:0] warpctl_simt_bar_release,
    input logic       [Warps-1:0] warpctl_simt_bar_timeout,

    // outcome of the execute stage
    input logic     x_valid_q,
    input warp_id_t x_warp_q,
    input logic     x_done,
    input logic     x_bar_wait,

    output logic                   issue_control,
    output simt_op_t   [Warps-1:0] slot_q,
    output logic       [Warps-1:0] slot_valid_q,
    output logic       [Warps-1:0] brx_write,
    output lane_mask_t             brx_write_mask,
    output row_data_t              brx_write_row
);

  localparam lane_mask_t LaneMask = lane_mask_t'((64'(1) << Lanes) - 1);

  step_e                     issue_step;
  logic                      target_valid_q;
  warp_id_t                  target_warp_q;
  pc_t                       target_pc_q;
  logic       [ImmWidth-1:0] target_imm_q;
  pc_t                       target_sum;

  // branch targets from the collectors
  logic                      brx_resolve_valid;
  warp_id_t                  brx_resolve_warp;
  entry_id_t                 brx_resolve_entry;
  pc_t                       brx_resolve_target;
  lane_mask_t                brx_resolve_mask;
  lane_mask_t                brx_resolve_same;
  row_data_t                 brx_resolve_row;

  // fields the unit does not use
  logic                      unused_inputs;

  assign unused_inputs = ^{sched_issue.slot, sched_issue.slot_valid, sched_issue.seq,
                           sched_issue.pred_value, sched_issue.inst.cause,
                           sched_issue.inst.func, sched_issue.inst.guard,
                           sched_issue.inst.guard_negate, sched_issue.inst.dst_valid,
                           sched_issue.inst.dst_predicate, sched_issue.inst.dst,
                           sched_issue.inst.dst_hint, sched_issue.inst.src_valid,
                           sched_issue.inst.src, sched_issue.inst.src_hint,
                           sched_issue.inst.pred_src_valid, sched_issue.inst.pred_src,
                           sched_issue.inst.imm_valid, sched_issue.inst.is_load,
                           sched_issue.inst.is_store, sched_issue.inst.is_control};

  // control issue capture, BRX included so that its warp waits for the targets
  always_comb begin
    issue_control = sched_issue_valid && sched_issue.inst.port == PortCtrl &&
                    !sched_issue.inst.fault;
    unique case (sched_issue.inst.opcode)
      OpBssy:  issue_step = StepBssy;
      OpBra:   issue_step = StepBra;
      OpBrx:   issue_step = StepBrx;
      OpBsync: issue_step = StepBsync;
      OpBar:   issue_step = StepBar;
      OpExit:  issue_step = StepExit;
      OpYield: issue_step = StepYield;
      default: issue_step = StepNop;
    endcase
  end

  // The branch target is added in the cycle after capture, off the issue path. The operation
  // reaches the read stage no earlier than the cycle after that. A BRX takes its target from
  // the collector instead.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      target_valid_q <= 1'b0;
    end else begin
      target_valid_q <= issue_control && issue_step != StepBrx;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_control) begin
      target_warp_q <= sched_issue.warp;
      target_pc_q   <= sched_issue.inst.pc;
      target_imm_q  <= sched_issue.inst.imm;
    end
  end

  assign target_sum = target_pc_q + 32'd8 +
                      {{(PcWidth - ImmWidth - 3) {target_imm_q[ImmWidth-1]}}, target_imm_q, 3'b000};

  orw_simt_brx #(
      .Lanes(Lanes)
  ) u_brx (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .collect_simt_brx_valid (collect_simt_brx_valid),
      .collect_simt_brx_warp  (collect_simt_brx_warp),
      .collect_simt_brx_entry (collect_simt_brx_entry),
      .collect_simt_brx_mask  (collect_simt_brx_mask),
      .collect_simt_brx_target(collect_simt_brx_target),
      .brx_resolve_valid      (brx_resolve_valid),
      .brx_resolve_warp       (brx_resolve_warp),
      .brx_resolve_entry      (brx_resolve_entry),
      .brx_resolve_target     (brx_resolve_target),
      .brx_resolve_mask       (brx_resolve_mask),
      .brx_resolve_same       (brx_resolve_same),
      .brx_resolve_row        (brx_resolve_row)
  );

  // Targets count only for an operation that still waits for them, and not for one that a
  // halted warp has taken into the execute stage. The row goes into the thread PCs in the same
  // cycle.
  always_comb begin
    for (int w = 0; w < Warps; w++) begin
      brx_write[w] = brx_resolve_valid && brx_resolve_warp == warp_id_t'(w) && slot_valid_q[w] &&
                     slot_q[w].wait_targets && slot_q[w].entry == brx_resolve_entry &&
                     !(x_valid_q && x_warp_q == warp_id_t'(w));
    end
  end

  assign brx_write_mask = brx_resolve_mask;
  assign brx_write_row  = brx_resolve_row;

  // pending operation of each warp
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_q <= '0;
      slot_q       <= '0;
    end else begin
      for (int w = 0; w < Warps; w++) begin
        if (launch_here && launch_warp == warp_id_t'(w)) begin
          slot_valid_q[w] <= 1'b1;
          slot_q[w]       <= '0;
          slot_q[w].step  <= StepLaunch;
          slot_q[w].pc    <= launch_start_pc;
        end else if (issue_control && sched_issue.warp == warp_id_t'(w)) begin
          slot_valid_q[w]        <= 1'b1;
          slot_q[w]              <= '0;
          slot_q[w].step         <= issue_step;
          slot_q[w].wait_targets <= issue_step == StepBrx;
          slot_q[w].entry        <= sched_issue.entry;
          slot_q[w].pc           <= sched_issue.inst.pc;
          slot_q[w].mask         <= sched_issue.mask & LaneMask;
          slot_q[w].barrier      <= sched_issue.inst.barrier;
        end else if (x_valid_q && x_warp_q == warp_id_t'(w)) begin
          if (x_done) begin
            slot_valid_q[w]        <= 1'b0;
            slot_q[w].wait_targets <= 1'b0;
            slot_q[w].wait_barrier <= 1'b0;
          end
          if (x_bar_wait) begin
            slot_q[w].wait_barrier <= 1'b1;
          end
        end else if (slot_valid_q[w]) begin
          if (brx_write[w]) begin
            slot_q[w].wait_targets <= 1'b0;
            slot_q[w].target       <= brx_resolve_target;
            slot_q[w].brx_same     <= brx_resolve_same;
          end
          if (slot_q[w].wait_barrier && warpctl_simt_bar_release[w]) begin
            slot_q[w].wait_barrier <= 1'b0;
            slot_q[w].step         <= StepBarDone;
          end else if (slot_q[w].wait_barrier && warpctl_simt_bar_timeout[w]) begin
            slot_q[w].wait_barrier <= 1'b0;
            slot_q[w].step         <= StepBarTimeout;
          end
        end
        if (target_valid_q && target_warp_q == warp_id_t'(w)) begin
          slot_q[w].target <= target_sum;
        end
      end
    end
  end

endmodule
