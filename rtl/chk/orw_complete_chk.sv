module orw_complete_chk
  import orw_pkg::*;
  import orw_sched_pkg::*;
#(
    parameter bit PartitionId = 1'b0,
    parameter int LostBound   = 16384
) (
    input logic clk,
    input logic rst_n,

    input logic         launch_valid,
    input global_warp_t launch_warp,

    input logic      sched_issue_valid,
    input warp_id_t  issue_warp,
    input entry_id_t issue_entry,
    input logic      issue_fault,
    input opcode_e   issue_opcode,

    input logic      [ResultBuses-1:0] wb_sb_release_valid,
    input tag_t      [ResultBuses-1:0] wb_sb_release_tag,
    input logic                        simt_sb_complete_valid,
    input warp_id_t                    simt_sb_complete_warp,
    input entry_id_t                   simt_sb_complete_entry,
    input logic                        collect_sb_drop_valid,
    input warp_id_t                    collect_sb_drop_warp,
    input entry_id_t                   collect_sb_drop_entry,

    input logic          sb_trace_retire_valid,
    // verilator lint_off UNUSEDSIGNAL
    // retires follow the warp's own order, so the sequence number is not needed
    input trace_retire_t sb_trace_retire
    // verilator lint_on UNUSEDSIGNAL
);

  localparam int W = WarpsPerPartition;
  localparam int E = PendingEntries;
  localparam int AgeWidth = $clog2(LostBound + 1);

  // life of every entry from issue to retire
  logic      [          W-1:0][E-1:0]               in_use_q;
  logic      [          W-1:0][E-1:0]               done_q;
  logic      [          W-1:0][E-1:0]               barrier_q;
  logic      [          W-1:0][E-1:0][AgeWidth-1:0] age_q;
  entry_id_t [          W-1:0]                      head_q;

  logic      [          W-1:0]                      launch_hit;
  logic      [          W-1:0][E-1:0]               issue_hit;
  logic      [          W-1:0][E-1:0]               retire_hit;
  logic      [          W-1:0][E-1:0]               complete_hit;
  logic      [ResultBuses-1:0]                      complete_release;
  logic                                             complete_again;
  logic      [          W-1:0][E-1:0]               in_use_now;
  logic      [          W-1:0][E-1:0]               outstanding;
  logic      [          W-1:0][E-1:0]               lost;
  warp_id_t                                         retire_warp;

  // events of the cycle
  assign retire_warp = local_warp(sb_trace_retire.warp, PartitionId);

  always_comb begin
    launch_hit = '0;
    issue_hit  = '0;
    retire_hit = '0;
    if (launch_valid && warp_in_partition(launch_warp, PartitionId)) begin
      launch_hit[local_warp(launch_warp, PartitionId)] = 1'b1;
    end
    if (sched_issue_valid) begin
      issue_hit[issue_warp][issue_entry] = 1'b1;
    end

    // the retire record comes one cycle after the retire, for the entry at the warp's head
    if (sb_trace_retire_valid && warp_in_partition(sb_trace_retire.warp, PartitionId)) begin
      retire_hit[retire_warp][head_q[retire_warp]] = 1'b1;
    end
  end

  // completions by release, by the SIMT unit and by a drop
  always_comb begin
    complete_hit   = '0;
    complete_again = 1'b0;
    for (int b = 0; b < ResultBuses; b++) begin
      complete_release[b] = wb_sb_release_valid[b];
      if (complete_release[b]) begin
        complete_again |= complete_hit[wb_sb_release_tag[b].warp][wb_sb_release_tag[b].entry];
        complete_hit[wb_sb_release_tag[b].warp][wb_sb_release_tag[b].entry] = 1'b1;
      end
    end
    if (simt_sb_complete_valid) begin
      complete_again |= complete_hit[simt_sb_complete_warp][simt_sb_complete_entry];
      complete_hit[simt_sb_complete_warp][simt_sb_complete_entry] = 1'b1;
    end
    if (collect_sb_drop_valid) begin
      complete_again |= complete_hit[collect_sb_drop_warp][collect_sb_drop_entry];
      complete_hit[collect_sb_drop_warp][collect_sb_drop_entry] = 1'b1;
    end
  end

  assign in_use_now  = in_use_q & ~retire_hit;
  assign outstanding = in_use_q & ~done_q;

  // a bar waits for its cta up to BAR_TIMEOUT, which can be set far past any bound a test
  // could wait for, so bar entries are left out of the bound
  always_comb begin
    for (int w = 0; w < W; w++) begin
      for (int e = 0; e < E; e++) begin
        lost[w][e] = in_use_q[w][e] && !barrier_q[w][e] && 32'(age_q[w][e]) >= LostBound;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_use_q  <= '0;
      done_q    <= '0;
      barrier_q <= '0;
      age_q     <= '0;
      head_q    <= '0;
    end else begin
      for (int w = 0; w < W; w++) begin
        if (launch_hit[w]) begin
          in_use_q[w] <= '0;
          done_q[w]   <= '0;
          head_q[w]   <= '0;
        end else begin
          if (|retire_hit[w]) begin
            head_q[w] <= head_q[w] + 1'b1;
          end
          for (int e = 0; e < E; e++) begin
            if (issue_hit[w][e]) begin
              in_use_q[w][e]  <= 1'b1;
              done_q[w][e]    <= issue_fault;
              barrier_q[w][e] <= !issue_fault && issue_opcode == OpBar;
              age_q[w][e]     <= '0;
            end else begin
              if (retire_hit[w][e]) begin
                in_use_q[w][e] <= 1'b0;
                done_q[w][e]   <= 1'b0;
              end else if (complete_hit[w][e]) begin
                done_q[w][e] <= 1'b1;
              end
              if (in_use_q[w][e] && 32'(age_q[w][e]) < LostBound) begin
                age_q[w][e] <= age_q[w][e] + 1'b1;
              end
            end
          end
        end
      end
    end
  end

  // an issue takes a free entry, so no earlier instruction is overwritten
  entry_issue_free_a :
  assert property (@(posedge clk) disable iff (!rst_n) (issue_hit & in_use_now) == '0);

  // every completion belongs to an issued instruction that has not completed
  entry_complete_issued_a :
  assert property (@(posedge clk) disable iff (!rst_n) (complete_hit & ~in_use_now) == '0);

  entry_complete_once_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    !complete_again && (complete_hit & in_use_now & done_q) == '0);

  // an entry retires only after its completion
  entry_retire_done_a :
  assert property (@(posedge clk) disable iff (!rst_n) (retire_hit & ~(in_use_q & done_q)) == '0);

  // no entry is lost: none is left at a relaunch, and every one but a bar retires in the bound
  for (genvar w = 0; w < W; w++) begin : g_warp
    entry_launch_drained_a :
    assert property (@(posedge clk) disable iff (!rst_n) launch_hit[w] |-> in_use_now[w] == '0);
  end

  entry_lost_a :
  assert property (@(posedge clk) disable iff (!rst_n) lost == '0);

  final begin
    if (rst_n === 1'b1 && in_use_q != '0) begin
      $error(
          "orw_complete_chk: partition %0d ends with %0d entries not retired, %0d of them not complete",
          PartitionId, $countones(in_use_q), $countones(outstanding));
    end
  end

  entry_complete_release_c :
  cover property (@(posedge clk) disable iff (!rst_n) |complete_release);

  entry_complete_control_c :
  cover property (@(posedge clk) disable iff (!rst_n) simt_sb_complete_valid);

  entry_complete_drop_c :
  cover property (@(posedge clk) disable iff (!rst_n) collect_sb_drop_valid);

endmodule

bind orw_scoreboard orw_complete_chk #(
    .PartitionId(PartitionId)
) u_orw_complete_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .launch_valid          (launch_valid),
    .launch_warp           (launch.warp),
    .sched_issue_valid     (sched_issue_valid),
    .issue_warp            (sched_issue.warp),
    .issue_entry           (sched_issue.entry),
    .issue_fault           (sched_issue.inst.fault),
    .issue_opcode          (sched_issue.inst.opcode),
    .wb_sb_release_valid   (wb_sb_release_valid),
    .wb_sb_release_tag     (wb_sb_release_tag),
    .simt_sb_complete_valid(simt_sb_complete_valid),
    .simt_sb_complete_warp (simt_sb_complete_warp),
    .simt_sb_complete_entry(simt_sb_complete_entry),
    .collect_sb_drop_valid (collect_sb_drop_valid),
    .collect_sb_drop_warp  (collect_sb_drop_warp),
    .collect_sb_drop_entry (collect_sb_drop_entry),
    .sb_trace_retire_valid (sb_trace_retire_valid),
    .sb_trace_retire       (sb_trace_retire)
);
