module orw_port_arb_port
  import orw_pkg::*;
#(
    parameter int Requesters = 2,
    parameter int Occupancy  = 1
) (
    input logic clk,
    input logic rst_n,

    input logic      [Requesters-1:0] request_valid,
    input dispatch_t [Requesters-1:0] request,

    input  logic      port_ready,
    output logic      port_valid,
    output dispatch_t port_payload,

    output logic [Requesters-1:0] grant,
    output logic [Requesters-1:0] hold,
    output logic                  waiting
);

  localparam int TableDepth = (Occupancy > 1) ? Occupancy - 1 : 1;
  localparam int WaitWidth = $clog2(StarvationBound + 1);

  logic [Requesters-1:0]                 pending_q;
  logic [Requesters-1:0]                 arrival;
  logic [Requesters-1:0][Requesters-1:0] older_q;
  logic [Requesters-1:0][Requesters-1:0] older;
  logic [Requesters-1:0][ WaitWidth-1:0] wait_q;
  logic [Requesters-1:0]                 starved;
  logic [Requesters-1:0]                 eligible;
  logic [Requesters-1:0]                 oldest;
  logic [Requesters-1:0]                 lock_q;
  logic [Requesters-1:0]                 choice;
  logic [TableDepth-1:0]                 table_q;
  logic [TableDepth-1:0]                 table_next;
  logic                                  slot_free;
  logic                                  accept;

  // age order, requests arriving together rank by index
  // A request that falls before it is chosen is forgotten. Its wait count clears while it is low,
  // and its next rise is a new arrival, so it ranks behind every request already waiting.
  assign arrival = request_valid & ~pending_q;

  always_comb begin
    for (int row = 0; row < Requesters; row++) begin
      for (int column = 0; column < Requesters; column++) begin
        if (row == column) begin
          older[row][column] = 1'b0;
        end else if (arrival[row] && arrival[column]) begin
          older[row][column] = row < column;
        end else if (arrival[row]) begin
          older[row][column] = 1'b0;
        end else if (arrival[column]) begin
          older[row][column] = 1'b1;
        end else begin
          older[row][column] = older_q[row][column];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      older_q <= '0;
    end else if (|arrival) begin
      older_q <= older;
    end
  end

  // wait counters and the starvation class
  for (genvar requester = 0; requester < Requesters; requester++) begin : g_wait
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wait_q[requester] <= '0;
      end else if (~request_valid[requester] | grant[requester]) begin
        wait_q[requester] <= '0;
      end else if (32'(wait_q[requester]) < StarvationBound) begin
        wait_q[requester] <= wait_q[requester] + 1'b1;
      end
    end

    assign starved[requester] = request_valid[requester] &
        (32'(wait_q[requester]) >= StarvationBound);
  end

  assign eligible = (|starved) ? starved : request_valid;

  always_comb begin
    for (int requester = 0; requester < Requesters; requester++) begin
      oldest[requester] = eligible[requester];
      for (int other = 0; other < Requesters; other++) begin
        if (eligible[other] && older[other][requester]) begin
          oldest[requester] = 1'b0;
        end
      end
    end
  end

  // reservation table, bit k holds the cycle k ahead
  assign slot_free = (Occupancy == 1) | ~table_q[0];
  assign choice    = (|lock_q) ? lock_q : (oldest & {Requesters{slot_free}});
  assign accept    = (|choice) & port_ready;
  assign grant     = choice & {Requesters{port_ready}};

  always_comb begin
    for (int cycle = 0; cycle < TableDepth; cycle++) begin
      table_next[cycle] = (cycle + 1 < TableDepth) ? table_q[cycle+1] : 1'b0;
      table_next[cycle] |= accept & (Occupancy > 1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_q <= '0;
    end else if (accept | (|table_q)) begin
      table_q <= table_next;
    end
  end

  // a presented request stays on the port until it is taken
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_q <= '0;
    end else if (|choice | (|lock_q)) begin
      lock_q <= port_ready ? '0 : choice;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else begin
      pending_q <= request_valid & ~grant;
    end
  end

  // payload of the chosen requester
  always_comb begin
    port_payload = '0;
    for (int requester = 0; requester < Requesters; requester++) begin
      if (choice[requester]) begin
        port_payload |= request[requester];
      end
    end
  end

  // the chosen request is on the port and its requester must keep it until the grant
  assign hold = choice;

  assign port_valid = |choice;
  assign waiting    = |(request_valid & ~grant);

endmodule
