module orw_port_arb
  import orw_pkg::*;
#(
    parameter bit HalfRate = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // requests
    input  logic      [NumPartitions-1:0][NumSharedPorts-1:0] collect_arb_req_valid,
    input  dispatch_t [NumPartitions-1:0][NumSharedPorts-1:0] collect_arb_req,
    output logic      [NumPartitions-1:0][NumSharedPorts-1:0] arb_collect_grant,
    output logic      [NumPartitions-1:0][NumSharedPorts-1:0] arb_collect_hold,

    // shared ports
    output logic      sfu_dispatch_valid,
    input  logic      sfu_dispatch_ready,
    output dispatch_t sfu_dispatch,
    output logic      lsu_dispatch_valid,
    input  logic      lsu_dispatch_ready,
    output dispatch_t lsu_dispatch,
    output logic      media_dispatch_valid,
    input  logic      media_dispatch_ready,
    output dispatch_t media_dispatch,

    // issue credits
    input  logic [NumPartitions-1:0][NumSharedPorts-1:0] collect_arb_credit_return,
    input  logic [NumPartitions-1:0]                     sched_arb_sfu_issue,
    input  logic [NumPartitions-1:0]                     sched_arb_sfu_cancel,
    output logic [NumPartitions-1:0][NumSharedPorts-1:0] arb_sched_grant,
    output logic [NumPartitions-1:0]                     arb_sched_sfu_credit_turn,

    output logic arb_event_wait
);

  localparam int SfuOccupancy = sfu_occupancy(HalfRate);
  localparam int TransferOccupancy = issue_cycles(HalfRate);

  logic      [ NumPartitions-1:0] sfu_valid;
  dispatch_t [ NumPartitions-1:0] sfu_request;
  logic      [ NumPartitions-1:0] sfu_grant;
  logic      [ NumPartitions-1:0] sfu_hold;
  logic      [ NumPartitions-1:0] lsu_valid;
  dispatch_t [ NumPartitions-1:0] lsu_request;
  logic      [ NumPartitions-1:0] lsu_grant;
  logic      [ NumPartitions-1:0] lsu_hold;
  logic      [ NumPartitions-1:0] media_valid;
  dispatch_t [ NumPartitions-1:0] media_request;
  logic      [ NumPartitions-1:0] media_grant;
  logic      [ NumPartitions-1:0] media_hold;
  logic      [NumSharedPorts-1:0] port_waiting;

  // one requester per partition on each port
  for (genvar partition = 0; partition < NumPartitions; partition++) begin : g_requester
    assign sfu_valid[partition] = collect_arb_req_valid[partition][SharedSfu];
    assign sfu_request[partition] = collect_arb_req[partition][SharedSfu];
    assign media_valid[partition] = collect_arb_req_valid[partition][SharedMedia];
    assign media_request[partition] = collect_arb_req[partition][SharedMedia];
    assign lsu_valid[partition] = collect_arb_req_valid[partition][SharedLsu];
    assign lsu_request[partition] = collect_arb_req[partition][SharedLsu];

    assign arb_collect_grant[partition][SharedSfu] = sfu_grant[partition];
    assign arb_collect_grant[partition][SharedLsu] = lsu_grant[partition];
    assign arb_collect_grant[partition][SharedMedia] = media_grant[partition];

    assign arb_collect_hold[partition][SharedSfu] = sfu_hold[partition];
    assign arb_collect_hold[partition][SharedLsu] = lsu_hold[partition];
    assign arb_collect_hold[partition][SharedMedia] = media_hold[partition];
  end

  orw_port_arb_port #(
      .Requesters(NumPartitions),
      .Occupancy (SfuOccupancy)
  ) u_sfu (
      .clk          (clk),
      .rst_n        (rst_n),
      .request_valid(sfu_valid),
      .request      (sfu_request),
      .port_ready   (sfu_dispatch_ready),
      .port_valid   (sfu_dispatch_valid),
      .port_payload (sfu_dispatch),
      .grant        (sfu_grant),
      .hold         (sfu_hold),
      .waiting      (port_waiting[SharedSfu])
  );

  orw_port_arb_port #(
      .Requesters(NumPartitions),
      .Occupancy (TransferOccupancy)
  ) u_lsu (
      .clk          (clk),
      .rst_n        (rst_n),
      .request_valid(lsu_valid),
      .request      (lsu_request),
      .port_ready   (lsu_dispatch_ready),
      .port_valid   (lsu_dispatch_valid),
      .port_payload (lsu_dispatch),
      .grant        (lsu_grant),
      .hold         (lsu_hold),
      .waiting      (port_waiting[SharedLsu])
  );

  orw_port_arb_port #(
      .Requesters(NumPartitions),
      .Occupancy (TransferOccupancy)
  ) u_media (
      .clk          (clk),
      .rst_n        (rst_n),
      .request_valid(media_valid),
      .request      (media_request),
      .port_ready   (media_dispatch_ready),
      .port_valid   (media_dispatch_valid),
      .port_payload (media_dispatch),
      .grant        (media_grant),
      .hold         (media_hold),
      .waiting      (port_waiting[SharedMedia])
  );

  assign arb_event_wait = |port_waiting;

  // a credit comes back with the last transfer of an instruction or with its drop
  for (genvar partition = 0; partition < NumPartitions; partition++) begin : g_credit
    for (genvar port = 0; port < NumSharedPorts; port++) begin : g_port
      assign arb_sched_grant[partition][port] = collect_arb_credit_return[partition][port] |
          (arb_collect_grant[partition][port] &
           (~HalfRate | collect_arb_req[partition][port].tag.half));
    end
  end

  // shared sfu credit of the half-rate variant
  if (HalfRate) begin : g_sfu_turn
    logic credit_free_q;
    logic offer_q;
    logic return_held_q;
    logic take;
    logic last_half_sent;
    logic drop_return;
    logic sfu_idle;

    assign take = |sched_arb_sfu_issue;
    assign last_half_sent = |(sfu_grant &{sfu_request[1].tag.half, sfu_request[0].tag.half});
    assign drop_return = collect_arb_credit_return[0][SharedSfu] |
        collect_arb_credit_return[1][SharedSfu] | (|sched_arb_sfu_cancel);
    assign sfu_idle = ~|sfu_valid;

    // A credit that comes back with a drop or a cancel is held until no sfu request is left, so
    // a half still at the port of a dropped instruction never meets the next instruction's.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        credit_free_q <= 1'b1;
        offer_q       <= 1'b0;
        return_held_q <= 1'b0;
      end else if (take) begin
        credit_free_q <= 1'b0;
        offer_q       <= ~sched_arb_sfu_issue[1];
        return_held_q <= 1'b0;
      end else if (credit_free_q) begin
        offer_q <= ~offer_q;
      end else if (last_half_sent | ((drop_return | return_held_q) & sfu_idle)) begin
        credit_free_q <= 1'b1;
        return_held_q <= 1'b0;
      end else if (drop_return) begin
        return_held_q <= 1'b1;
      end
    end

    // an unused offer passes to the other partition, and a returned credit goes first to the
    // partition that did not hold it
    assign arb_sched_sfu_credit_turn[0] = credit_free_q & ~offer_q;
    assign arb_sched_sfu_credit_turn[1] = credit_free_q & offer_q;
  end else begin : g_sfu_free
    logic unused_issue;

    assign unused_issue = |{sched_arb_sfu_issue, sched_arb_sfu_cancel};
    assign arb_sched_sfu_credit_turn = '1;
  end

endmodule
