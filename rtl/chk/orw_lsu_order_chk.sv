module orw_lsu_order_chk
  import orw_pkg::*;
#(
    parameter bit HalfRate = 1'b0
) (
    input logic clk,
    input logic rst_n,

    input logic          [NumPartitions-1:0] trace_issue_valid,
    input trace_issue_t  [NumPartitions-1:0] trace_issue,
    input logic          [NumPartitions-1:0] trace_retire_valid,
    input trace_retire_t [NumPartitions-1:0] trace_retire,

    input logic      [NumPartitions-1:0][NumSharedPorts-1:0] arb_collect_grant,
    input dispatch_t [NumPartitions-1:0][NumSharedPorts-1:0] collect_arb_req,

    input logic         exit_valid,
    input logic         exit_ready,
    input global_warp_t exit_warp,
    input logic         warpctl_launch_valid,
    input global_warp_t warpctl_launch_warp,

    input logic     [NumPartitions-1:0] lsu_warp_done_valid,
    input warp_id_t [NumPartitions-1:0] lsu_warp_done
);

  localparam int Depth = PendingEntries;
  localparam int PointerWidth = $clog2(Depth);

  // loads and stores of each warp from issue until their grant or their retire, oldest first
  entry_id_t [NumWarps-1:0][       Depth-1:0] list_entry_q;
  seq_t      [NumWarps-1:0][       Depth-1:0] list_seq_q;
  logic      [NumWarps-1:0][PointerWidth-1:0] head_q;
  logic      [NumWarps-1:0][  PointerWidth:0] count_q;
  logic      [NumWarps-1:0]                   low_sent_q;
  logic      [NumWarps-1:0]                   done_q;

  logic      [NumWarps-1:0]                   push;
  entry_id_t [NumWarps-1:0]                   push_entry;
  seq_t      [NumWarps-1:0]                   push_seq;
  logic      [NumWarps-1:0]                   retire_pop;
  logic      [NumWarps-1:0]                   grant;
  logic      [NumWarps-1:0]                   grant_half;
  entry_id_t [NumWarps-1:0]                   grant_entry;
  logic      [NumWarps-1:0]                   grant_in_order;
  logic      [NumWarps-1:0]                   grant_pop;
  logic      [NumWarps-1:0]                   done_pulse;

  function automatic int global_warp(int partition, warp_id_t warp);
    return partition * WarpsPerPartition + int'(warp);
  endfunction

  // events of the cycle per warp
  always_comb begin
    push        = '0;
    push_entry  = '0;
    push_seq    = '0;
    retire_pop  = '0;
    grant       = '0;
    grant_half  = '0;
    grant_entry = '0;
    done_pulse  = '0;
    for (int partition = 0; partition < NumPartitions; partition++) begin
      int warp;

      warp = int'(trace_issue[partition].warp);
      if (trace_issue_valid[partition] && warp < NumWarps &&
          (trace_issue[partition].opcode == OpLd || trace_issue[partition].opcode == OpSt)) begin
        push[warp]       = 1'b1;
        push_entry[warp] = trace_issue[partition].entry;
        push_seq[warp]   = trace_issue[partition].seq;
      end

      warp = int'(trace_retire[partition].warp);
      if (trace_retire_valid[partition] && warp < NumWarps && count_q[warp] != '0 &&
          list_seq_q[warp][head_q[warp]] == trace_retire[partition].seq) begin
        retire_pop[warp] = 1'b1;
      end

      warp = global_warp(partition, collect_arb_req[partition][SharedLsu].tag.warp);
      if (arb_collect_grant[partition][SharedLsu] && warp < NumWarps) begin
        grant[warp]       = 1'b1;
        grant_half[warp]  = collect_arb_req[partition][SharedLsu].tag.half;
        grant_entry[warp] = collect_arb_req[partition][SharedLsu].tag.entry;
      end

      warp = global_warp(partition, lsu_warp_done[partition]);
      if (lsu_warp_done_valid[partition] && warp < NumWarps) begin
        done_pulse[warp] = 1'b1;
      end
    end

    // a grant must name the oldest access still listed, its low half first at half rate
    for (int warp = 0; warp < NumWarps; warp++) begin
      logic [PointerWidth-1:0] oldest;
      logic                    listed;

      oldest = head_q[warp] + PointerWidth'(retire_pop[warp]);
      listed = count_q[warp] > (PointerWidth + 1)'(retire_pop[warp]);
      grant_in_order[warp] = listed && list_entry_q[warp][oldest] == grant_entry[warp] &&
          grant_half[warp] == (HalfRate && low_sent_q[warp]);
      grant_pop[warp] = grant[warp] && listed && (!HalfRate || grant_half[warp]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_entry_q <= '0;
      list_seq_q   <= '0;
      head_q       <= '0;
      count_q      <= '0;
      low_sent_q   <= '0;
      done_q       <= '0;
    end else begin
      for (int warp = 0; warp < NumWarps; warp++) begin
        logic [PointerWidth-1:0] tail;
        logic [  PointerWidth:0] pops;

        tail = head_q[warp] + count_q[warp][PointerWidth-1:0];
        pops = (PointerWidth + 1)'(retire_pop[warp]) + (PointerWidth + 1)'(grant_pop[warp]);
        if (done_pulse[warp]) begin
          head_q[warp]     <= '0;
          count_q[warp]    <= '0;
          low_sent_q[warp] <= 1'b0;
        end else begin
          if (push[warp]) begin
            list_entry_q[warp][tail] <= push_entry[warp];
            list_seq_q[warp][tail]   <= push_seq[warp];
          end
          head_q[warp]  <= head_q[warp] + pops[PointerWidth-1:0];
          count_q[warp] <= count_q[warp] + (PointerWidth + 1)'(push[warp]) - pops;
          if (grant[warp]) begin
            low_sent_q[warp] <= HalfRate && !grant_half[warp];
          end else if (retire_pop[warp]) begin
            low_sent_q[warp] <= 1'b0;
          end
        end

        if (done_pulse[warp]) begin
          done_q[warp] <= 1'b1;
        end else if (warpctl_launch_valid && int'(warpctl_launch_warp) == warp) begin
          done_q[warp] <= 1'b0;
        end
      end
    end
  end

  for (genvar warp = 0; warp < NumWarps; warp++) begin : g_warp
    arb_lsu_order_a :
    assert property (@(posedge clk) disable iff (!rst_n) grant[warp] |-> grant_in_order[warp]);

    arb_lsu_after_done_a :
    assert property (@(posedge clk) disable iff (!rst_n) grant[warp] |-> !done_q[warp]);

    lsu_list_room_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        push[warp] |-> 32'(count_q[warp]) < Depth || grant_pop[warp] || retire_pop[warp]);
  end

  // the pulse follows each accepted exit record by one cycle, with the record's warp
  logic                         exit_partition;
  logic     [NumPartitions-1:0] expect_done_q;
  warp_id_t                     expect_warp_q;

  assign exit_partition = exit_warp >= GlobalWarpWidth'(WarpsPerPartition);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_done_q <= '0;
      expect_warp_q <= '0;
    end else begin
      expect_done_q <= '0;
      expect_done_q[exit_partition] <= exit_valid && exit_ready;
      expect_warp_q <= warp_id_t'(exit_warp - (exit_partition ?
          GlobalWarpWidth'(WarpsPerPartition) : '0));
    end
  end

  for (genvar partition = 0; partition < NumPartitions; partition++) begin : g_done
    lsu_done_after_exit_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        lsu_warp_done_valid[partition] == expect_done_q[partition] &&
        (!lsu_warp_done_valid[partition] || lsu_warp_done[partition] == expect_warp_q));
  end

  // a load or store granted while a younger one of its warp is already issued
  logic [NumWarps-1:0] grant_deep;

  always_comb begin
    for (int warp = 0; warp < NumWarps; warp++) begin
      grant_deep[warp] = grant[warp] && count_q[warp] > 1;
    end
  end

  lsu_order_deep_c :
  cover property (@(posedge clk) disable iff (!rst_n) |grant_deep);

endmodule
