module orw_sched_issue
  import orw_pkg::*;
  import orw_sched_pkg::*;
#(
    parameter bit PartitionId = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // select stage
    input logic          select_ok,
    input issue_t        select_issue,
    input logic          pick_valid_q,
    input stall_reason_e pick_stall_q,
    input logic          pick_collector_q,

    // issue register, and the state the pick reads back
    output logic     sched_issue_valid,
    output issue_t   sched_issue,
    output logic     issue_collector_q,
    output logic     post_valid_q,
    output warp_id_t post_warp_q,
    output logic     post_control_q,

    // copies for the readers
    output logic          sched_collect_issue_valid,
    output issue_t        sched_collect_issue,
    output issue_t        sched_collect_lookup_issue,
    output issue_t        sched_collect_read_issue,
    output logic          sched_simt_issue_valid,
    output issue_t        sched_simt_issue,
    output logic          sched_rfc_issue_valid,
    output issue_t        sched_rfc_issue,
    output logic          sched_trace_issue_valid,
    output trace_issue_t  sched_trace_issue,
    output logic          sched_trace_stall_valid,
    output stall_reason_e sched_trace_stall,
    output logic          sched_event_issued
);

  // issue register copies, one per group of readers
  typedef struct packed {
    warp_id_t  warp;
    entry_id_t entry;
    logic      fault;
    opcode_e   opcode;
    port_e     port;
  } collect_copy_t;

  typedef struct packed {
    slot_id_t                  slot;
    logic                      slot_valid;
    logic [NumSources-1:0]     src_valid;
    reg_idx_t [NumSources-1:0] src;
  } collect_lookup_copy_t;

  typedef struct packed {
    warp_id_t                  warp;
    lane_mask_t                mask;
    logic [NumSources-1:0]     src_valid;
    reg_idx_t [NumSources-1:0] src;
  } collect_read_copy_t;

  typedef struct packed {
    warp_id_t warp;
    logic     fault;
    opcode_e  opcode;
    port_e    port;
  } simt_copy_t;

  typedef struct packed {
    warp_id_t                  warp;
    slot_id_t                  slot;
    logic                      slot_valid;
    logic [NumSources-1:0]     src_valid;
    reg_idx_t [NumSources-1:0] src;
  } rfc_copy_t;

  logic                 issue_copy_collect_valid_q;
  collect_copy_t        issue_copy_collect_q;
  collect_lookup_copy_t issue_copy_collect_lookup_q;
  collect_read_copy_t   issue_copy_collect_read_q;
  logic                 issue_copy_simt_valid_q;
  simt_copy_t           issue_copy_simt_q;
  logic                 issue_copy_rfc_valid_q;
  rfc_copy_t            issue_copy_rfc_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_issue_valid <= 1'b0;
      sched_issue <= '0;
      issue_collector_q <= 1'b0;
      sched_trace_issue_valid <= 1'b0;
      sched_trace_issue <= '0;
      sched_trace_stall_valid <= 1'b0;
      sched_trace_stall <= StallNoWarp;
      sched_event_issued <= 1'b0;
      post_valid_q <= 1'b0;
      post_warp_q <= '0;
      post_control_q <= 1'b0;
      issue_copy_collect_valid_q <= 1'b0;
      issue_copy_collect_q <= '0;
      issue_copy_collect_lookup_q <= '0;
      issue_copy_collect_read_q <= '0;
      issue_copy_simt_valid_q <= 1'b0;
      issue_copy_simt_q <= '0;
      issue_copy_rfc_valid_q <= 1'b0;
      issue_copy_rfc_q <= '0;
    end else begin
      sched_issue_valid <= select_ok;
      issue_copy_collect_valid_q <= select_ok;
      issue_copy_simt_valid_q <= select_ok;
      issue_copy_rfc_valid_q <= select_ok;
      sched_trace_issue_valid <= select_ok;
      sched_trace_stall_valid <= !select_ok;
      sched_trace_stall <= pick_valid_q ? StallCancel : pick_stall_q;
      sched_event_issued <= select_ok;
      issue_collector_q <= select_ok & pick_collector_q;
      if (select_ok) begin
        sched_issue <= select_issue;

        issue_copy_collect_q.warp <= select_issue.warp;
        issue_copy_collect_q.entry <= select_issue.entry;
        issue_copy_collect_q.fault <= select_issue.inst.fault;
        issue_copy_collect_q.opcode <= select_issue.inst.opcode;
        issue_copy_collect_q.port <= select_issue.inst.port;

        issue_copy_collect_lookup_q.slot <= select_issue.slot;
        issue_copy_collect_lookup_q.slot_valid <= select_issue.slot_valid;
        issue_copy_collect_lookup_q.src_valid <= select_issue.inst.src_valid;
        issue_copy_collect_lookup_q.src <= select_issue.inst.src;

        issue_copy_collect_read_q.warp <= select_issue.warp;
        issue_copy_collect_read_q.mask <= select_issue.mask;
        issue_copy_collect_read_q.src_valid <= select_issue.inst.src_valid;
        issue_copy_collect_read_q.src <= select_issue.inst.src;

        issue_copy_simt_q.warp <= select_issue.warp;
        issue_copy_simt_q.fault <= select_issue.inst.fault;
        issue_copy_simt_q.opcode <= select_issue.inst.opcode;
        issue_copy_simt_q.port <= select_issue.inst.port;

        issue_copy_rfc_q.warp <= select_issue.warp;
        issue_copy_rfc_q.slot <= select_issue.slot;
        issue_copy_rfc_q.slot_valid <= select_issue.slot_valid;
        issue_copy_rfc_q.src_valid <= select_issue.inst.src_valid;
        issue_copy_rfc_q.src <= select_issue.inst.src;

        sched_trace_issue.warp <= global_warp(select_issue.warp, PartitionId);
        sched_trace_issue.entry <= select_issue.entry;
        sched_trace_issue.seq <= select_issue.seq;
        sched_trace_issue.pc <= select_issue.inst.pc;
        sched_trace_issue.mask <= select_issue.mask;
        sched_trace_issue.opcode <= select_issue.inst.opcode;
      end

      post_valid_q <= sched_issue_valid;
      post_warp_q <= sched_issue.warp;
      post_control_q <= sched_issue.inst.port == PortCtrl;
    end
  end

  // A copy holds only the fields that its readers decode and takes the others from sched_issue,
  // because synthesis keeps every copy flop, read or not.
  always_comb begin
    sched_collect_issue = sched_issue;
    sched_collect_issue.warp = issue_copy_collect_q.warp;
    sched_collect_issue.entry = issue_copy_collect_q.entry;
    sched_collect_issue.inst.fault = issue_copy_collect_q.fault;
    sched_collect_issue.inst.opcode = issue_copy_collect_q.opcode;
    sched_collect_issue.inst.port = issue_copy_collect_q.port;

    sched_collect_lookup_issue = sched_issue;
    sched_collect_lookup_issue.slot = issue_copy_collect_lookup_q.slot;
    sched_collect_lookup_issue.slot_valid = issue_copy_collect_lookup_q.slot_valid;
    sched_collect_lookup_issue.inst.src_valid = issue_copy_collect_lookup_q.src_valid;
    sched_collect_lookup_issue.inst.src = issue_copy_collect_lookup_q.src;

    sched_collect_read_issue = sched_issue;
    sched_collect_read_issue.warp = issue_copy_collect_read_q.warp;
    sched_collect_read_issue.mask = issue_copy_collect_read_q.mask;
    sched_collect_read_issue.inst.src_valid = issue_copy_collect_read_q.src_valid;
    sched_collect_read_issue.inst.src = issue_copy_collect_read_q.src;

    sched_simt_issue = sched_issue;
    sched_simt_issue.warp = issue_copy_simt_q.warp;
    sched_simt_issue.inst.fault = issue_copy_simt_q.fault;
    sched_simt_issue.inst.opcode = issue_copy_simt_q.opcode;
    sched_simt_issue.inst.port = issue_copy_simt_q.port;

    sched_rfc_issue = sched_issue;
    sched_rfc_issue.warp = issue_copy_rfc_q.warp;
    sched_rfc_issue.slot = issue_copy_rfc_q.slot;
    sched_rfc_issue.slot_valid = issue_copy_rfc_q.slot_valid;
    sched_rfc_issue.inst.src_valid = issue_copy_rfc_q.src_valid;
    sched_rfc_issue.inst.src = issue_copy_rfc_q.src;
  end

  assign sched_collect_issue_valid = issue_copy_collect_valid_q;
  assign sched_simt_issue_valid = issue_copy_simt_valid_q;
  assign sched_rfc_issue_valid = issue_copy_rfc_valid_q;

endmodule
