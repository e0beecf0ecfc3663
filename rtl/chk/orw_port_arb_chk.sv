module orw_port_arb_chk
  import orw_pkg::*;
#(
    parameter bit HalfRate = 1'b0
) (
    input logic clk,
    input logic rst_n,

    input logic      [NumPartitions-1:0][NumSharedPorts-1:0] collect_arb_req_valid,
    input dispatch_t [NumPartitions-1:0][NumSharedPorts-1:0] collect_arb_req,
    input logic      [NumPartitions-1:0][NumSharedPorts-1:0] arb_collect_grant,
    input logic      [NumPartitions-1:0][NumSharedPorts-1:0] arb_collect_hold,

    input logic      sfu_dispatch_valid,
    input logic      sfu_dispatch_ready,
    input dispatch_t sfu_dispatch,
    input logic      lsu_dispatch_valid,
    input logic      lsu_dispatch_ready,
    input dispatch_t lsu_dispatch,
    input logic      media_dispatch_valid,
    input logic      media_dispatch_ready,
    input dispatch_t media_dispatch,

    input logic [NumPartitions-1:0][NumSharedPorts-1:0] collect_arb_credit_return,
    input logic [NumPartitions-1:0]                     sched_arb_sfu_issue,
    input logic [NumPartitions-1:0]                     arb_sched_sfu_credit_turn,

    input logic         [NumPartitions-1:0] trace_issue_valid,
    input trace_issue_t [NumPartitions-1:0] trace_issue
);

  localparam int WaitWidth = 8;

  logic      [NumSharedPorts-1:0]                    port_valid;
  logic      [NumSharedPorts-1:0]                    port_ready;
  dispatch_t [NumSharedPorts-1:0]                    port_payload;
  logic      [NumSharedPorts-1:0][NumPartitions-1:0] collect_grant;

  assign port_valid   = {media_dispatch_valid, lsu_dispatch_valid, sfu_dispatch_valid};
  assign port_ready   = {media_dispatch_ready, lsu_dispatch_ready, sfu_dispatch_ready};
  assign port_payload = {media_dispatch, lsu_dispatch, sfu_dispatch};

  // A granted tag stays marked until its entry issues again, because a request that returns after
  // its grant looks the same at the arbiter as the next instruction on that entry.
  logic     [NumPartitions-1:0][WarpsPerPartition-1:0][PendingEntries-1:0][1:0] granted_q;
  logic     [NumPartitions-1:0][WarpsPerPartition-1:0][PendingEntries-1:0]      reissued_q;
  warp_id_t [NumPartitions-1:0]                                                 issue_warp;

  for (genvar partition = 0; partition < NumPartitions; partition++) begin : g_issue_warp
    assign issue_warp[partition] = warp_id_t'(trace_issue[partition].warp -
                                              GlobalWarpWidth'(partition * WarpsPerPartition));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      granted_q  <= '0;
      reissued_q <= '0;
    end else begin
      for (int partition = 0; partition < NumPartitions; partition++) begin
        if (trace_issue_valid[partition]) begin
          granted_q[partition][issue_warp[partition]][trace_issue[partition].entry] <= '0;
          if (|granted_q[partition][issue_warp[partition]][trace_issue[partition].entry]) begin
            reissued_q[partition][issue_warp[partition]][trace_issue[partition].entry] <= 1'b1;
          end
        end
        for (int port = 0; port < NumSharedPorts; port++) begin
          if (arb_collect_grant[partition][port]) begin
            granted_q[partition][collect_arb_req[partition][port].tag.warp][
                collect_arb_req[partition][port].tag.entry][
                collect_arb_req[partition][port].tag.half] <= 1'b1;
            reissued_q[partition][collect_arb_req[partition][port].tag.warp][
                collect_arb_req[partition][port].tag.entry] <= 1'b0;
          end
        end
      end
    end
  end

  for (genvar port = 0; port < NumSharedPorts; port++) begin : g_port
    for (genvar partition = 0; partition < NumPartitions; partition++) begin : g_partition
      assign collect_grant[port][partition] = arb_collect_grant[partition][port];
    end

    // one grant per port and cycle, and only with the port taking it
    arb_grant_onehot_a :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
        collect_grant[port]
    ) && ((|collect_grant[port]) == (port_valid[port] && port_ready[port])));

    arb_port_hold_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        port_valid[port] && !port_ready[port] |=>
        port_valid[port] && $stable(
        port_payload[port]
    ));

    arb_port_known_a :
    assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(port_valid[port]));

    arb_port_stall_c :
    cover property (@(posedge clk) disable iff (!rst_n) port_valid[port] && !port_ready[port]);

    // grant within the bound, not counting cycles the port holds ready low
    for (genvar partition = 0; partition < NumPartitions; partition++) begin : g_bound
      logic [WaitWidth-1:0] wait_q;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          wait_q <= '0;
        end else if (!collect_arb_req_valid[partition][port] ||
                     arb_collect_grant[partition][port]) begin
          wait_q <= '0;
        end else if (port_ready[port] && wait_q != '1) begin
          wait_q <= wait_q + 1'b1;
        end
      end

      arb_bound_a :
      assert property (@(posedge clk) disable iff (!rst_n) 32'(wait_q) <= SharedPortBound);

      // a request on the port stays until its grant, any other may be withdrawn but not changed
      arb_request_hold_a :
      assert property (@(posedge clk) disable iff (!rst_n)
          arb_collect_hold[partition][port] && !arb_collect_grant[partition][port] |=>
          collect_arb_req_valid[partition][port] &&
          $stable(
          collect_arb_req[partition][port]
      ));

      arb_request_stable_a :
      assert property (@(posedge clk) disable iff (!rst_n)
          collect_arb_req_valid[partition][port] && !arb_collect_grant[partition][port] |=>
          !collect_arb_req_valid[partition][port] ||
          $stable(
          collect_arb_req[partition][port]
      ));

      arb_hold_valid_a :
      assert property (@(posedge clk) disable iff (!rst_n)
          arb_collect_hold[partition][port] |-> collect_arb_req_valid[partition][port] &&
          port_valid[port] && port_payload[port] == collect_arb_req[partition][port]);

      arb_withdraw_c :
      cover property (@(posedge clk) disable iff (!rst_n)
          collect_arb_req_valid[partition][port] && !arb_collect_hold[partition][port] ##1
          !collect_arb_req_valid[partition][port]);

      // no request is granted twice
      arb_grant_valid_a :
      assert property (@(posedge clk) disable iff (!rst_n)
          arb_collect_grant[partition][port] |-> collect_arb_req_valid[partition][port] &&
          arb_collect_hold[partition][port]);

      arb_request_after_grant_a :
      assert property (@(posedge clk) disable iff (!rst_n)
          arb_collect_grant[partition][port] |=>
          !(collect_arb_req_valid[partition][port] &&
            collect_arb_req[partition][port].tag == $past(
          collect_arb_req[partition][port].tag
      )));

      warp_id_t  grant_warp;
      entry_id_t grant_entry;
      logic      grant_half;

      assign grant_warp  = collect_arb_req[partition][port].tag.warp;
      assign grant_entry = collect_arb_req[partition][port].tag.entry;
      assign grant_half  = collect_arb_req[partition][port].tag.half;

      arb_grant_once_a :
      assert property (@(posedge clk) disable iff (!rst_n)
          arb_collect_grant[partition][port] |->
          !granted_q[partition][grant_warp][grant_entry][grant_half]);

      arb_grant_again_c :
      cover property (@(posedge clk) disable iff (!rst_n)
          arb_collect_grant[partition][port] &&
          reissued_q[partition][grant_warp][grant_entry]);
    end
  end

  // the shared sfu credit is offered to one partition at a time and taken only when offered
  if (HalfRate) begin : g_turn
    logic [NumPartitions-1:0] sfu_request_valid;

    for (genvar partition = 0; partition < NumPartitions; partition++) begin : g_sfu
      assign sfu_request_valid[partition] = collect_arb_req_valid[partition][SharedSfu];
    end

    arb_turn_onehot_a :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(arb_sched_sfu_credit_turn));

    arb_turn_take_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(|(sched_arb_sfu_issue & ~arb_sched_sfu_credit_turn)));

    // one sfu instruction in both partitions, and its credit is free only once it has left
    arb_sfu_single_a :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(sfu_request_valid));

    arb_turn_idle_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        |arb_sched_sfu_credit_turn |-> !(|sfu_request_valid));

    arb_sfu_return_held_c :
    cover property (@(posedge clk) disable iff (!rst_n)
        (collect_arb_credit_return[0][SharedSfu] || collect_arb_credit_return[1][SharedSfu]) &&
        |sfu_request_valid);
  end else begin : g_no_turn
    logic unused_inputs;
    assign unused_inputs = |sched_arb_sfu_issue | (|collect_arb_credit_return);

    arb_turn_full_a :
    assert property (@(posedge clk) disable iff (!rst_n) &arb_sched_sfu_credit_turn);
  end

endmodule
