module orw_port_arb_props
  import orw_pkg::*;
#(
    parameter  int Requesters = 2,
    parameter  int Occupancy  = 1,
    localparam int TableDepth = (Occupancy > 1) ? Occupancy - 1 : 1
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
    input logic [Requesters-1:0]                                  lock_q,
    input logic [Requesters-1:0]                                  pending_q,
    input logic [Requesters-1:0][                 Requesters-1:0] older_q,
    input logic [Requesters-1:0][$clog2(StarvationBound + 1)-1:0] starve_wait_q,
    input logic [TableDepth-1:0]                                  table_q
);

  localparam int WaitWidth = $clog2(SharedPortBound + 1);

  logic                                      stall_q;
  dispatch_t                                 stall_payload_q;
  logic      [Requesters-1:0][WaitWidth-1:0] wait_q;
  logic                                      order_broken;
  logic                                      table_broken;
  int                                        table_cycles;
  int                                        older_waiting   [Requesters];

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

  // the age order is a strict total order of the pending requests, an older request has waited
  // at least as long, and the locked request is the oldest
  always_comb begin
    order_broken = 1'b0;
    for (int row = 0; row < Requesters; row++) begin
      order_broken |= older_q[row][row];
      for (int column = 0; column < Requesters; column++) begin
        if (row != column && pending_q[row] && pending_q[column]) begin
          order_broken |= older_q[row][column] == older_q[column][row];
          order_broken |= older_q[row][column] &&
              (wait_q[row] < wait_q[column] || starve_wait_q[row] < starve_wait_q[column]);
          order_broken |= lock_q[row] && older_q[column][row];
          for (int third = 0; third < Requesters; third++) begin
            if (third != row && third != column && pending_q[third]) begin
              order_broken |= older_q[row][column] && older_q[column][third] &&
                  !older_q[row][third];
            end
          end
        end
      end
    end
  end

  port_age_order_a :
  assert property (@(posedge clk) disable iff (!rst_n) !order_broken);

  // The reservation table holds the busy cycles left by the last grant as a run of ones from
  // bit 0. A waiting request sees each older request served in at most Occupancy ready cycles,
  // so its ready cycles plus the work still ahead of it stay below Occupancy * Requesters.
  always_comb begin
    table_broken = 1'b0;
    table_cycles = 0;
    for (int cycle = 0; cycle < TableDepth; cycle++) begin
      if (Occupancy > 1 && table_q[cycle]) begin
        table_cycles++;
        if (cycle > 0 && !table_q[cycle-1]) begin
          table_broken = 1'b1;
        end
      end
    end
    for (int requester = 0; requester < Requesters; requester++) begin
      older_waiting[requester] = 0;
      for (int other = 0; other < Requesters; other++) begin
        if (other != requester && pending_q[other] && older_q[other][requester]) begin
          older_waiting[requester]++;
        end
      end
    end
  end

  port_table_shape_a :
  assert property (@(posedge clk) disable iff (!rst_n) !table_broken);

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
    assert property (@(posedge clk) disable iff (!rst_n) 32'(wait_q[requester]) < SharedPortBound);

    // ready cycles waited never pass the arbiter's own wait count until it saturates
    port_wait_range_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        32'(starve_wait_q[requester]) <= StarvationBound);

    port_wait_fresh_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        pending_q[requester] ? starve_wait_q[requester] != '0 :
        (starve_wait_q[requester] == '0 && wait_q[requester] == '0));

    port_wait_ahead_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        !pending_q[requester] ||
        32'(wait_q[requester]) + Occupancy * older_waiting[requester] + table_cycles <
        Occupancy * Requesters);

    port_wait_count_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        32'(starve_wait_q[requester]) == StarvationBound ||
        32'(wait_q[requester]) <= 32'(starve_wait_q[requester]));
  end

endmodule

bind orw_port_arb_port orw_port_arb_props #(
    .Requesters(Requesters),
    .Occupancy (Occupancy)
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
    .pending_q    (pending_q),
    .older_q      (older_q),
    .starve_wait_q(wait_q),
    .table_q      (table_q)
);
