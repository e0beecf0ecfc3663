module orw_simt_step
  import orw_pkg::*;
  import orw_simt_pkg::*;
#(
    parameter  int Depth      = StackEntries,
    localparam int CountWidth = $clog2(Depth + 1)
) (
    // execute-stage registers
    input logic                          x_valid_q,
    input simt_op_t                      x_op_q,
    input pc_t                           x_pc_next_q,
    input lane_mask_t                    x_active_q,
    input lane_mask_t                    x_exited_q,
    input lane_mask_t                    x_launch_mask_q,
    input stack_entry_t                  x_top_q,
    input logic         [CountWidth-1:0] x_count_q,
    input logic                          x_poisoned_q,
    input logic                          x_kill,
    input stack_entry_t                  x_below,
    input logic                          x_blocks,
    input logic                          x_room,

    // push and pop
    output logic         push_valid,
    output stack_entry_t push_entry,
    output logic         push_merge,
    output logic         pop_valid,
    output lane_mask_t   pop_exited,

    // outcome
    output logic                          x_state_we,
    output lane_mask_t                    x_active_d,
    output lane_mask_t                    x_exited_d,
    output stack_entry_t                  x_top_d,
    output logic         [CountWidth-1:0] x_count_d,
    output logic                          x_done,
    output logic                          x_rearm,
    output step_e                         x_next_step,
    output logic                          x_bar_wait,
    output logic                          x_complete,
    output cause_e                        x_cause,
    output logic                          x_redirect,
    output pc_t                           x_redirect_pc,
    output logic                          x_exit,
    output logic                          x_bar_arrive,
    output logic                          x_spill_request,
    output logic                          x_fill_request
);

  typedef logic [CountWidth-1:0] count_t;

  lane_mask_t push_active;
  logic       push_redirect;
  pc_t        push_redirect_pc;
  logic       push_complete;
  step_e      push_step;
  logic       push_full;
  logic       pop_check;
  lane_mask_t pop_active;
  logic       pop_mismatch;

  // fields the step does not use
  logic       unused_fields;

  assign unused_fields = ^{x_op_q.entry, x_op_q.wait_targets, x_op_q.wait_barrier};

  // what the step asks of the stack
  always_comb begin
    push_valid       = 1'b0;
    push_entry       = '0;
    push_active      = x_active_q;
    push_redirect    = 1'b0;
    push_redirect_pc = x_op_q.target;
    push_complete    = 1'b1;
    pop_valid        = 1'b0;
    pop_check        = 1'b0;
    pop_exited       = x_exited_q;
    push_step        = x_op_q.step;
    unique case (x_op_q.step)
      StepSsy: begin
        push_valid = 1'b1;
        push_entry = '{kind: StackReconv, pc_word: x_op_q.target[PcWidth-1:3], mask: x_active_q};
      end
      StepBra: begin
        push_valid = x_op_q.mask != '0 && x_op_q.mask != x_active_q;
        push_entry = '{
            kind: StackDiverge,
            pc_word: x_pc_next_q[PcWidth-1:3],
            mask: x_active_q & ~x_op_q.mask
        };
        push_active = x_op_q.mask;
        push_redirect = 1'b1;
      end
      StepBrxFirst, StepBrxSecond: begin
        if (x_op_q.step == StepBrxFirst && x_op_q.mask != x_active_q) begin
          push_valid = x_op_q.mask != '0;
          push_entry = '{
              kind: StackDiverge,
              pc_word: x_pc_next_q[PcWidth-1:3],
              mask: x_active_q & ~x_op_q.mask
          };
          push_active = x_op_q.mask;
          push_complete = 1'b0;
          push_step = StepBrxSecond;
        end else begin
          push_valid = x_op_q.brx_same != x_op_q.mask;
          push_entry = '{
              kind: StackDiverge,
              pc_word: x_op_q.pc[PcWidth-1:3],
              mask: x_op_q.mask & ~x_op_q.brx_same
          };
          push_active = x_op_q.brx_same;
          push_redirect = 1'b1;
          push_redirect_pc = x_op_q.brx_target;
        end
      end
      StepSync: begin
        pop_valid = 1'b1;
        pop_check = 1'b1;
      end
      StepPop: begin
        pop_valid = 1'b1;
      end
      StepExit: begin
        pop_exited = x_exited_q | x_op_q.mask;
        pop_valid  = (x_active_q & ~x_op_q.mask) == '0;
      end
      default: ;
    endcase
  end

  always_comb begin
    push_merge   = x_count_q != '0 && x_top_q.kind == StackDiverge &&
                   push_entry.kind == StackDiverge && x_top_q.pc_word == push_entry.pc_word;
    push_full = x_count_q == count_t'(Depth) && !push_merge;
    pop_active = x_top_q.mask & ~pop_exited;
    pop_mismatch = pop_check && x_top_q.kind == StackReconv &&
                   x_top_q.pc_word != x_op_q.target[PcWidth-1:3];
  end

  // outcome of the step
  always_comb begin
    x_state_we      = 1'b0;
    x_active_d      = x_active_q;
    x_exited_d      = x_exited_q;
    x_top_d         = x_top_q;
    x_count_d       = x_count_q;
    x_done          = 1'b0;
    x_rearm         = 1'b0;
    x_next_step     = push_step;
    x_bar_wait      = 1'b0;
    x_complete      = 1'b0;
    x_cause         = CauseNone;
    x_redirect      = 1'b0;
    x_redirect_pc   = x_pc_next_q;
    x_exit          = 1'b0;
    x_bar_arrive    = 1'b0;
    x_spill_request = 1'b0;
    x_fill_request  = 1'b0;

    if (x_valid_q) begin
      if (x_op_q.step == StepLaunch) begin
        x_done        = 1'b1;
        x_redirect    = 1'b1;
        x_redirect_pc = x_op_q.pc;
      end else if (x_kill) begin
        x_done     = 1'b1;
        x_complete = 1'b1;
      end else if (x_poisoned_q) begin
        x_done     = 1'b1;
        x_complete = 1'b1;
        x_cause    = CausePoison;
      end else if (push_valid) begin
        if (!push_full) begin
          x_state_we = 1'b1;
          x_active_d = push_active;
          if (push_merge) begin
            x_top_d.mask = x_top_q.mask | push_entry.mask;
          end else begin
            x_top_d   = push_entry;
            x_count_d = x_count_q + count_t'(1);
          end
          x_done        = push_complete;
          x_complete    = push_complete;
          x_rearm       = !push_complete;
          x_redirect    = push_redirect;
          x_redirect_pc = push_redirect_pc;
        end else if (x_room) begin
          x_spill_request = 1'b1;
        end else begin
          x_done     = 1'b1;
          x_complete = 1'b1;
          x_cause    = CauseSpillLimit;
        end
      end else if (pop_valid) begin
        x_exited_d = pop_exited;
        if (x_count_q == '0) begin
          x_done     = 1'b1;
          x_complete = 1'b1;
          if (pop_check) begin
            x_cause = CauseStackUnderflow;
          end else begin
            x_state_we = 1'b1;
            x_active_d = '0;
            x_exit     = 1'b1;
          end
        end else if (pop_mismatch) begin
          x_done     = 1'b1;
          x_complete = 1'b1;
          x_cause    = CauseReconvMismatch;
        end else begin
          x_state_we = 1'b1;
          x_count_d  = x_count_q - count_t'(1);
          x_top_d    = x_count_q > count_t'(1) ? x_below : '0;
          if (pop_active != '0) begin
            x_active_d     = pop_active;
            x_done         = 1'b1;
            x_complete     = 1'b1;
            x_redirect     = 1'b1;
            x_redirect_pc  = {x_top_q.pc_word, 3'b000};
            x_fill_request = x_count_q == count_t'(1) && x_blocks;
          end else if (x_count_q == count_t'(1) && !x_blocks) begin
            x_active_d = '0;
            x_done     = 1'b1;
            x_complete = 1'b1;
            x_exit     = 1'b1;
          end else begin
            x_active_d     = '0;
            x_rearm        = 1'b1;
            x_next_step    = StepPop;
            x_fill_request = x_count_q == count_t'(1);
          end
        end
      end else begin
        unique case (x_op_q.step)
          StepBra, StepBrxFirst, StepBrxSecond: begin
            x_state_we    = 1'b1;
            x_active_d    = x_op_q.mask == '0 ? x_active_q : push_active;
            x_done        = 1'b1;
            x_complete    = 1'b1;
            x_redirect    = 1'b1;
            x_redirect_pc = x_op_q.mask == '0 ? x_pc_next_q : push_redirect_pc;
          end
          StepExit: begin
            x_state_we = 1'b1;
            x_exited_d = x_exited_q | x_op_q.mask;
            x_active_d = x_active_q & ~x_op_q.mask;
            x_done     = 1'b1;
            x_complete = 1'b1;
            x_redirect = 1'b1;
          end
          StepBar: begin
            if (x_op_q.mask != (x_launch_mask_q & ~x_exited_q)) begin
              x_done     = 1'b1;
              x_complete = 1'b1;
              x_cause    = CauseBarrierPartial;
            end else begin
              x_bar_wait   = 1'b1;
              x_bar_arrive = 1'b1;
            end
          end
          StepBarDone: begin
            x_done     = 1'b1;
            x_complete = 1'b1;
            x_redirect = 1'b1;
          end
          StepBarTimeout: begin
            x_done     = 1'b1;
            x_complete = 1'b1;
            x_cause    = CauseBarrierTimeout;
          end
          default: begin
            x_done     = 1'b1;
            x_complete = 1'b1;
          end
        endcase
      end
    end
  end

endmodule
