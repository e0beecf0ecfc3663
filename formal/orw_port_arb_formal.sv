module orw_port_arb_formal
  import orw_pkg::*;
#(
    parameter bit HalfRate    = 1'b0,
    parameter int PayloadBits = 8
) (
    input logic clk,
    input logic rst_n,

    input logic [NumPartitions-1:0][NumSharedPorts-1:0]                  collect_arb_req_valid,
    input logic [NumPartitions-1:0][NumSharedPorts-1:0][PayloadBits-1:0] collect_arb_req_bits,
    input logic                                                          sfu_dispatch_ready,
    input logic                                                          lsu_dispatch_ready,
    input logic                                                          media_dispatch_ready,
    input logic [NumPartitions-1:0][NumSharedPorts-1:0]                  collect_arb_credit_return,
    input logic [NumPartitions-1:0]                                      sched_arb_sfu_issue
);

  logic      [NumPartitions-1:0][NumSharedPorts-1:0] arb_collect_grant;
  logic      [NumPartitions-1:0][NumSharedPorts-1:0] arb_collect_hold;
  logic                                              sfu_dispatch_valid;
  dispatch_t                                         sfu_dispatch;
  logic                                              lsu_dispatch_valid;
  dispatch_t                                         lsu_dispatch;
  logic                                              media_dispatch_valid;
  dispatch_t                                         media_dispatch;
  logic      [NumPartitions-1:0][NumSharedPorts-1:0] arb_sched_grant;
  logic      [NumPartitions-1:0]                     arb_sched_sfu_credit_turn;
  logic                                              arb_event_wait;

  dispatch_t [NumPartitions-1:0][NumSharedPorts-1:0] collect_arb_req;

  logic                                              started = 1'b0;
  logic      [NumPartitions-1:0][NumSharedPorts-1:0] collect_wait_q;
  logic      [NumPartitions-1:0][NumSharedPorts-1:0] collect_hold_q;
  dispatch_t [NumPartitions-1:0][NumSharedPorts-1:0] collect_req_q;

  // The arbiter passes the payload through untouched, so a few distinct bits stand for it. At
  // half rate the sfu model sets which half a request carries.
  logic      [NumPartitions-1:0]                     own_q;
  logic      [NumPartitions-1:0]                     low_sent_q;
  logic      [NumPartitions-1:0]                     dropped_q;
  logic      [NumPartitions-1:0]                     sfu_valid_q;

  always_comb begin
    for (int partition = 0; partition < NumPartitions; partition++) begin
      for (int port = 0; port < NumSharedPorts; port++) begin
        collect_arb_req[partition][port] = dispatch_t'(collect_arb_req_bits[partition][port]);
      end
      collect_arb_req[partition][SharedSfu].tag.half = HalfRate && low_sent_q[partition];
    end
  end

  // a select is never cancelled here, so the shared credit returns only at grant
  logic [NumPartitions-1:0] sched_arb_sfu_cancel;

  assign sched_arb_sfu_cancel = '0;

  orw_port_arb #(.HalfRate(HalfRate)) u_port_arb (.*);

  // reset in the first cycle only
  always @(posedge clk) begin
    started <= 1'b1;
    assume (rst_n == started);
  end

  // a request the port has shown holds its payload until granted, and any other waiting request
  // either keeps its payload or falls
  always @(posedge clk) begin
    collect_wait_q <= collect_arb_req_valid & ~arb_collect_grant;
    collect_hold_q <= arb_collect_hold & ~arb_collect_grant;
    collect_req_q  <= collect_arb_req;
  end

  // half-rate sfu instructions: the partition that takes the shared credit presents the low half,
  // then the high half, or withdraws the low half before it is shown and returns the credit after
  always @(posedge clk) begin
    if (!rst_n) begin
      own_q       <= '0;
      low_sent_q  <= '0;
      dropped_q   <= '0;
      sfu_valid_q <= '0;
    end else begin
      for (int partition = 0; partition < NumPartitions; partition++) begin
        sfu_valid_q[partition] <= collect_arb_req_valid[partition][SharedSfu];
        if (sched_arb_sfu_issue[partition]) begin
          own_q[partition] <= 1'b1;
        end else if (collect_arb_credit_return[partition][SharedSfu] ||
                     (arb_collect_grant[partition][SharedSfu] && low_sent_q[partition])) begin
          own_q[partition]      <= 1'b0;
          low_sent_q[partition] <= 1'b0;
          dropped_q[partition]  <= 1'b0;
        end else if (arb_collect_grant[partition][SharedSfu]) begin
          low_sent_q[partition] <= 1'b1;
        end else if (sfu_valid_q[partition] && !collect_arb_req_valid[partition][SharedSfu] &&
                     own_q[partition]) begin
          dropped_q[partition] <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (started) begin
      for (int partition = 0; partition < NumPartitions; partition++) begin
        for (int port = 0; port < NumSharedPorts; port++) begin
          if (collect_hold_q[partition][port]) begin
            assume (collect_arb_req_valid[partition][port]);
          end
          if (collect_wait_q[partition][port] && collect_arb_req_valid[partition][port]) begin
            assume (collect_arb_req[partition][port] == collect_req_q[partition][port]);
          end
        end
        if (HalfRate) begin
          // the credit is taken only on the partition's turn, and a credit comes back only for
          // a withdrawn instruction, after its request fell
          if (sched_arb_sfu_issue[partition]) begin
            assume (arb_sched_sfu_credit_turn[partition] && !own_q[partition]);
          end
          assume (!collect_arb_credit_return[partition][SharedSfu] || dropped_q[partition]);
          if (collect_arb_req_valid[partition][SharedSfu]) begin
            assume (own_q[partition] && !dropped_q[partition]);
          end
          if (low_sent_q[partition]) begin
            assume (collect_arb_req_valid[partition][SharedSfu]);
          end
        end
      end
    end
  end

  // the model holds at most one credit, and none while the arbiter offers or holds it back
  if (HalfRate) begin : g_half_model
    always @(posedge clk) begin
      if (started && rst_n) begin
        assert (!(own_q[0] && own_q[1]));
        assert (((dropped_q | low_sent_q) & ~own_q) == '0);
        assert ((dropped_q & low_sent_q) == '0);
        assert (own_q == '0 || !u_port_arb.g_sfu_turn.credit_free_q);
        assert (own_q == '0 || !u_port_arb.g_sfu_turn.return_held_q);
      end
    end
  end

endmodule
