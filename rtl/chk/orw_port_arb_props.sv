module orw_port_arb_props
  import orw_pkg::*;
#(
    parameter int Requesters = 2
) (
    input logic clk,
    input logic rst_n,

    input logic      [Requesters-1:0] request_valid,
    input dispatch_t [Requesters-1:0] request,
    input logic                       port_ready,
    input logic                       port_valid,
    input dispatch_t                  port_payload,
    input logic      [Requesters-1:0] grant,

    // arbiter state
    input logic [Requesters-1:0] lock_q,
    input logic [Requesters-1:0] pending_q
);

  localparam int WaitWidth = $clog2(SharedPortBound + 1);

  logic                                 stall_q;
  dispatch_t                            stall_payload_q;
  logic      [Requesters-1:0][WaitWidth-1:0] wait_q;

  // one grant per transfer, and only to a valid request
  port_grant_onehot_a :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & (grant - 1'b1)) == '0);

  port_grant_transfer_a :
  assert property (@(posedge clk) disable iff (!rst_n) (|grant) == (port_valid && port_ready));

  port_grant_valid_a :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~request_valid) == '0);

  // the port carries the granted request
  for (genvar requester = 0; requester < Requesters; requester++) begin : g_payload
    port_payload_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        !grant[requester] || port_payload == request[requester]);
  end

  // a locked choice is one request still waiting
  port_lock_onehot_a :
  assert property (@(posedge clk) disable iff (!rst_n) (lock_q & (lock_q - 1'b1)) == '0);

  port_lock_pending_a :
  assert property (@(posedge clk) disable iff (!rst_n) (lock_q & ~pending_q) == '0);

  // a stalled transfer stays on the port
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stall_q <= 1'b0;
    end else begin
      stall_q <= port_valid && !port_ready;
    end
  end

  always_ff @(posedge clk) begin
    if (port_valid && !port_ready) begin
      stall_payload_q <= port_payload;
    end
  end

  port_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      !stall_q || (port_valid && port_payload == stall_payload_q));

  // the grant comes in one of the first SharedPortBound cycles the port is ready
  for (genvar requester = 0; requester < Requesters; requester++) begin : g_bound
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wait_q[requester] <= '0;
      end else if (!request_valid[requester] || grant[requester]) begin
        wait_q[requester] <= '0;
      end else if (port_ready && 32'(wait_q[requester]) < SharedPortBound) begin
        wait_q[requester] <= wait_q[requester] + 1'b1;
      end
    end

    port_bound_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        32'(wait_q[requester]) < SharedPortBound);
  end

endmodule

bind orw_port_arb_port orw_port_arb_props #(
    .Requesters(Requesters)
) u_orw_port_arb_props (
    .clk          (clk),
    .rst_n        (rst_n),
    .request_valid(request_valid),
    .request      (request),
    .port_ready   (port_ready),
    .port_valid   (port_valid),
    .port_payload (port_payload),
    .grant        (grant),
    .lock_q       (lock_q),
    .pending_q    (pending_q)
);
