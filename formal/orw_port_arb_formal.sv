module orw_port_arb_formal
  import orw_pkg::*;
#(
    parameter bit HalfRate    = 1'b0,
    parameter int PayloadBits = 8
) (
    input logic clk,
    input logic rst_n,

    input logic [NumPartitions-1:0][NumSharedPorts-1:0]               collect_arb_req_valid,
    input logic [NumPartitions-1:0][NumSharedPorts-1:0][PayloadBits-1:0] collect_arb_req_bits,
    input logic [NumPartitions-1:0]                                   simt_arb_req_valid,
    input logic [NumPartitions-1:0][PayloadBits-1:0]                  simt_arb_req_bits,
    input logic                                              sfu_dispatch_ready,
    input logic                                              lsu_dispatch_ready,
    input logic                                              media_dispatch_ready,
    input logic      [NumPartitions-1:0][NumSharedPorts-1:0] collect_arb_credit_return,
    input logic      [NumPartitions-1:0]                     sched_arb_sfu_issue
);

  logic      [NumPartitions-1:0][NumSharedPorts-1:0] arb_collect_grant;
  logic      [NumPartitions-1:0]                     arb_simt_grant;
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
  dispatch_t [NumPartitions-1:0]                     simt_arb_req;

  logic                                              started = 1'b0;
  logic      [NumPartitions-1:0][NumSharedPorts-1:0] collect_wait_q;
  dispatch_t [NumPartitions-1:0][NumSharedPorts-1:0] collect_req_q;
  logic      [NumPartitions-1:0]                     simt_wait_q;
  dispatch_t [NumPartitions-1:0]                     simt_req_q;

  // the arbiter passes the payload through untouched, so a few distinct bits stand for it
  for (genvar partition = 0; partition < NumPartitions; partition++) begin : g_payload
    for (genvar port = 0; port < NumSharedPorts; port++) begin : g_port
      assign collect_arb_req[partition][port] = dispatch_t'(collect_arb_req_bits[partition][port]);
    end
    assign simt_arb_req[partition] = dispatch_t'(simt_arb_req_bits[partition]);
  end

  // a select is never cancelled here, so the shared credit returns only at grant
  logic [NumPartitions-1:0] sched_arb_sfu_cancel;

  assign sched_arb_sfu_cancel = '0;

  orw_port_arb #(
      .HalfRate(HalfRate)
  ) u_port_arb (
      .*
  );

  // reset in the first cycle only
  always @(posedge clk) begin
    started <= 1'b1;
    assume (rst_n == started);
  end

  // a request holds its payload until granted
  always @(posedge clk) begin
    collect_wait_q <= collect_arb_req_valid & ~arb_collect_grant;
    collect_req_q  <= collect_arb_req;
    simt_wait_q    <= simt_arb_req_valid & ~arb_simt_grant;
    simt_req_q     <= simt_arb_req;
  end

  always @(posedge clk) begin
    if (started) begin
      // the half-rate sfu credit lets one instruction at a time, both halves, reach the port
      if (HalfRate) begin
        assume (!(collect_arb_req_valid[0][SharedSfu] && collect_arb_req_valid[1][SharedSfu]));
      end
      for (int partition = 0; partition < NumPartitions; partition++) begin
        for (int port = 0; port < NumSharedPorts; port++) begin
          if (collect_wait_q[partition][port]) begin
            assume (collect_arb_req_valid[partition][port]);
            assume (collect_arb_req[partition][port] == collect_req_q[partition][port]);
          end
        end
        if (simt_wait_q[partition]) begin
          assume (simt_arb_req_valid[partition]);
          assume (simt_arb_req[partition] == simt_req_q[partition]);
        end
      end
    end
  end

endmodule
