module orw_partition_chk
  import orw_pkg::*;
  import orw_sched_pkg::*;
#(
    parameter bit PartitionId = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // only the warp of a tag, record or result is read
    /* verilator lint_off UNUSEDSIGNAL */

    // results into write-back and the scoreboard lookups they make
    input logic    [ResultPorts-1:0] result_valid,
    input logic    [ResultPorts-1:0] result_ready,
    input result_t [ResultPorts-1:0] result,
    input tag_t    [ResultPorts-1:0] wb_sb_lookup_tag,

    // dispatches on the own ports and the shared ports
    input logic                           alu_dispatch_valid,
    input logic                           alu_dispatch_ready,
    input dispatch_t                      alu_dispatch,
    input logic                           fma_dispatch_valid,
    input logic                           fma_dispatch_ready,
    input dispatch_t                      fma_dispatch,
    input logic      [NumSharedPorts-1:0] collect_arb_req_valid,
    input dispatch_t [NumSharedPorts-1:0] collect_arb_req,
    input logic      [NumSharedPorts-1:0] arb_collect_grant,

    // issue and retire records and the drain report
    input logic                                  trace_issue_valid,
    input trace_issue_t                          trace_issue,
    input logic                                  trace_retire_valid,
    input trace_retire_t                         trace_retire,
    input logic          [WarpsPerPartition-1:0] part_warpctl_drained,
    /* verilator lint_on UNUSEDSIGNAL */

    // rfc slots seen by write-back
    input logic     [ActiveSlots-1:0] rfc_wb_slot_bound,
    input logic     [ActiveSlots-1:0] rfc_sched_slot_clean,
    input warp_id_t [ActiveSlots-1:0] rfc_wb_slot_warp
);

  localparam int W = WarpsPerPartition;
  localparam int CountWidth = 6;
  localparam int Dispatches = 2 + NumSharedPorts;

  // the lint tool counts the reset in disable iff as a synchronous use of the async reset
  /* verilator lint_off SYNCASYNCNET */

  // warp numbers of the scoreboard lookups, taken with the result that makes them
  for (genvar port = 0; port < ResultPorts; port++) begin : g_lookup
    lookup_warp_range_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        result_valid[port] |-> 32'(wb_sb_lookup_tag[port].warp) < W);
  end

  // a slot that is bound or not yet clean names a warp of the partition
  for (genvar slot = 0; slot < ActiveSlots; slot++) begin : g_slot
    rfc_slot_warp_range_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        rfc_wb_slot_bound[slot] || !rfc_sched_slot_clean[slot] |->
        32'(rfc_wb_slot_warp[slot]) < W);
  end

  // dispatches sent and results accepted, per warp
  logic     [Dispatches-1:0]                 sent;
  warp_id_t [Dispatches-1:0]                 sent_warp;
  logic     [         W-1:0][CountWidth-1:0] sent_add;
  logic     [         W-1:0][CountWidth-1:0] answer_sub;

  always_comb begin
    sent = {
      collect_arb_req_valid & arb_collect_grant,
      fma_dispatch_valid && fma_dispatch_ready,
      alu_dispatch_valid && alu_dispatch_ready
    };
    sent_warp[0] = alu_dispatch.tag.warp;
    sent_warp[1] = fma_dispatch.tag.warp;
    for (int port = 0; port < NumSharedPorts; port++) begin
      sent_warp[2+port] = collect_arb_req[port].tag.warp;
    end

    sent_add   = '0;
    answer_sub = '0;
    for (int dispatch = 0; dispatch < Dispatches; dispatch++) begin
      if (sent[dispatch] && 32'(sent_warp[dispatch]) < W) begin
        sent_add[sent_warp[dispatch]] += CountWidth'(1);
      end
    end
    for (int port = 0; port < ResultPorts; port++) begin
      if (result_valid[port] && result_ready[port] && 32'(result[port].tag.warp) < W) begin
        answer_sub[result[port].tag.warp] += CountWidth'(1);
      end
    end
  end

  // issued instructions not yet retired, per warp
  logic [W-1:0] issue_hit;
  logic [W-1:0] retire_hit;

  always_comb begin
    issue_hit  = '0;
    retire_hit = '0;
    if (trace_issue_valid && warp_in_partition(trace_issue.warp, PartitionId)) begin
      issue_hit[local_warp(trace_issue.warp, PartitionId)] = 1'b1;
    end
    if (trace_retire_valid && warp_in_partition(trace_retire.warp, PartitionId)) begin
      retire_hit[local_warp(trace_retire.warp, PartitionId)] = 1'b1;
    end
  end

  logic [W-1:0][CountWidth-1:0] unanswered_q;
  logic [W-1:0][CountWidth-1:0] unretired_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unanswered_q <= '0;
      unretired_q  <= '0;
    end else begin
      for (int w = 0; w < W; w++) begin
        unanswered_q[w] <= unanswered_q[w] + sent_add[w] - answer_sub[w];
        unretired_q[w]  <= unretired_q[w] + CountWidth'(issue_hit[w]) - CountWidth'(retire_hit[w]);
      end
    end
  end

  // a warp is reported drained only with every instruction retired and every dispatch answered
  for (genvar w = 0; w < W; w++) begin : g_warp
    drained_retired_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        part_warpctl_drained[w] |-> unretired_q[w] == '0);

    drained_answered_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        part_warpctl_drained[w] |-> unanswered_q[w] == '0);
  end

endmodule

bind orw_partition orw_partition_chk #(
    .PartitionId(PartitionId)
) u_orw_partition_chk (
    .clk(clk),
    .rst_n(rst_n),
    .result_valid({
      lsu_result_valid, media_result_valid, sfu_result_valid, fma_result_valid, alu_result_valid
    }),
    .result_ready({
      lsu_result_ready, media_result_ready, sfu_result_ready, fma_result_ready, alu_result_ready
    }),
    .result({lsu_result, media_result, sfu_result, fma_result, alu_result}),
    .wb_sb_lookup_tag(wb_sb_lookup_tag),
    .alu_dispatch_valid(alu_dispatch_valid),
    .alu_dispatch_ready(alu_dispatch_ready),
    .alu_dispatch(alu_dispatch),
    .fma_dispatch_valid(fma_dispatch_valid),
    .fma_dispatch_ready(fma_dispatch_ready),
    .fma_dispatch(fma_dispatch),
    .collect_arb_req_valid(collect_arb_req_valid),
    .collect_arb_req(collect_arb_req),
    .arb_collect_grant(arb_collect_grant),
    .trace_issue_valid(trace_issue_valid),
    .trace_issue(trace_issue),
    .trace_retire_valid(trace_retire_valid),
    .trace_retire(trace_retire),
    .part_warpctl_drained(part_warpctl_drained),
    .rfc_wb_slot_bound(rfc_wb_slot_bound),
    .rfc_sched_slot_clean(rfc_sched_slot_clean),
    .rfc_wb_slot_warp(rfc_wb_slot_warp)
);
