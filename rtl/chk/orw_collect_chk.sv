module orw_collect_chk
  import orw_pkg::*;
  import orw_collect_pkg::*;
#(
    parameter bit HalfRate = 1'b0
) (
    input logic clk,
    input logic rst_n,

    input logic            [NumCollectors-1:0]                    unit_valid,
    input logic            [NumCollectors-1:0]                    unit_ready,
    input logic            [NumCollectors-1:0]                    unit_send,
    input logic            [NumCollectors-1:0]                    unit_squash,
    input logic            [NumCollectors-1:0]                    unit_half_sent,
    input logic            [NumCollectors-1:0][NumCollectors-1:0] older_q,
    input collector_info_t [NumCollectors-1:0]                    unit_info,
    input logic            [NumCollectors-1:0]                    lsu_send,

    input logic [NumBanks-1:0] collect_rf_read_valid,
    input logic [NumBanks-1:0] wb_collect_bank_busy,

    input logic      alu_dispatch_valid,
    input logic      alu_dispatch_ready,
    input dispatch_t alu_dispatch,
    input logic      fma_dispatch_valid,
    input logic      fma_dispatch_ready,
    input dispatch_t fma_dispatch,

    input logic      [NumSharedPorts-1:0] collect_arb_req_valid,
    input dispatch_t [NumSharedPorts-1:0] collect_arb_req,
    input logic      [NumSharedPorts-1:0] arb_collect_grant,
    input logic      [NumSharedPorts-1:0] arb_collect_hold,
    input logic      [ NumCollectors-1:0] unit_withdraw,
    input logic      [NumSharedPorts-1:0] shared_squash,

    input logic     [FaultSources-1:0] part_collect_fault_valid,
    input warp_id_t [FaultSources-1:0] part_collect_fault_warp,

    input logic     [NumCollectors-1:0] collect_sb_war_valid,
    input warp_id_t [NumCollectors-1:0] collect_sb_war_warp
);

  // sends and withdrawals only of ready instructions
  collect_send_ready_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(|(unit_send & (~unit_ready | (unit_squash & ~unit_half_sent)))));

  collect_withdraw_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(|(unit_withdraw & (~unit_valid | ~unit_half_sent | ~unit_squash | unit_send))));

  // a fault names a warp of the partition
  for (genvar source = 0; source < FaultSources; source++) begin : g_fault
    collect_fault_warp_range_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        part_collect_fault_valid[source] |->
        32'(part_collect_fault_warp[source]) < WarpsPerPartition);
  end

  // warp numbers leaving the collectors
  collect_alu_warp_range_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      alu_dispatch_valid |-> 32'(alu_dispatch.tag.warp) < WarpsPerPartition);

  collect_fma_warp_range_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      fma_dispatch_valid |-> 32'(fma_dispatch.tag.warp) < WarpsPerPartition);

  for (genvar port = 0; port < NumSharedPorts; port++) begin : g_shared_range
    collect_request_warp_range_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        collect_arb_req_valid[port] |-> 32'(collect_arb_req[port].tag.warp) < WarpsPerPartition);
  end

  for (genvar collector = 0; collector < NumCollectors; collector++) begin : g_war_range
    collect_war_warp_range_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        collect_sb_war_valid[collector] |->
        32'(collect_sb_war_warp[collector]) < WarpsPerPartition);
  end

  // a read granted for a cycle in which write-back takes the bank
  collect_void_read_c :
  cover property (@(posedge clk) disable iff (!rst_n)
      |(collect_rf_read_valid & ~wb_collect_bank_busy) ##1 |(wb_collect_bank_busy & $past(
      collect_rf_read_valid
  )));

  // own ports hold the transfer until taken
  collect_alu_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      alu_dispatch_valid && !alu_dispatch_ready |=> alu_dispatch_valid && $stable(
      alu_dispatch
  ));

  collect_fma_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      fma_dispatch_valid && !fma_dispatch_ready |=> fma_dispatch_valid && $stable(
      fma_dispatch
  ));

  collect_alu_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      alu_dispatch_valid
  ) && (!alu_dispatch_valid || !$isunknown(
      alu_dispatch.tag
  )));

  collect_fma_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      fma_dispatch_valid
  ) && (!fma_dispatch_valid || !$isunknown(
      fma_dispatch.tag
  )));

  // a presented request stays until granted, an unpresented one stays or falls
  for (genvar port = 0; port < NumSharedPorts; port++) begin : g_shared
    collect_request_hold_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        collect_arb_req_valid[port] && arb_collect_hold[port] && !arb_collect_grant[port] |=>
        collect_arb_req_valid[port] && $stable(
        collect_arb_req[port]
    ));

    collect_request_stable_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        collect_arb_req_valid[port] && !arb_collect_grant[port] |=>
        !collect_arb_req_valid[port] || $stable(
        collect_arb_req[port]
    ));

    // a withdrawn request stays low for a cycle before the next one
    collect_request_gap_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        collect_arb_req_valid[port] && !arb_collect_grant[port] ##1 !collect_arb_req_valid[port] |=>
        !collect_arb_req_valid[port]);

    // a squashed low half that the port does not show falls at the next edge
    collect_squash_withdraw_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        collect_arb_req_valid[port] && !arb_collect_hold[port] && shared_squash[port] &&
        !collect_arb_req[port].tag.half |=> !collect_arb_req_valid[port]);

    collect_grant_request_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        arb_collect_grant[port] |-> collect_arb_req_valid[port] && arb_collect_hold[port]);

    collect_withdraw_c :
    cover property (@(posedge clk) disable iff (!rst_n)
        collect_arb_req_valid[port] && !arb_collect_grant[port] ##1 !collect_arb_req_valid[port]);

    collect_request_c :
    cover property (@(posedge clk) disable iff (!rst_n)
        collect_arb_req_valid[port] && !arb_collect_grant[port]);
  end

  // a high half directly follows the low half of the same instruction
  if (HalfRate) begin : g_half
    collect_alu_half_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        alu_dispatch_valid && alu_dispatch.tag.half |->
        $past(
        alu_dispatch_valid
    ) && $past(
        alu_dispatch.tag.warp
    ) == alu_dispatch.tag.warp && $past(
        alu_dispatch.tag.entry
    ) == alu_dispatch.tag.entry);

    collect_fma_half_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        fma_dispatch_valid && fma_dispatch.tag.half |->
        $past(
        fma_dispatch_valid
    ) && $past(
        fma_dispatch.tag.warp
    ) == fma_dispatch.tag.warp && $past(
        fma_dispatch.tag.entry
    ) == fma_dispatch.tag.entry);
  end else begin : g_full
    collect_alu_full_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(alu_dispatch_valid && alu_dispatch.tag.half));

    collect_fma_full_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(fma_dispatch_valid && fma_dispatch.tag.half));
  end

  // the lsu dispatch register takes a warp's loads and stores in allocation order
  logic [NumCollectors-1:0] lsu_ahead;
  logic [NumCollectors-1:0] lsu_waiting;

  always_comb begin
    for (int collector = 0; collector < NumCollectors; collector++) begin
      lsu_ahead[collector] = 1'b0;
      for (int other = 0; other < NumCollectors; other++) begin
        lsu_ahead[collector] |= other != collector && unit_valid[other] &&
            older_q[other][collector] && unit_info[other].port == PortLsu &&
            unit_info[other].warp == unit_info[collector].warp;
      end
      lsu_waiting[collector] = unit_valid[collector] && unit_ready[collector] &&
          !unit_squash[collector] && unit_info[collector].port == PortLsu && lsu_ahead[collector];
    end
  end

  lsu_dispatch_order_a :
  assert property (@(posedge clk) disable iff (!rst_n) !(|(lsu_send & lsu_ahead)));

  // a younger load or store has its operands while an older one of its warp is still held
  lsu_order_hold_c :
  cover property (@(posedge clk) disable iff (!rst_n) |lsu_waiting);

  // cases worth seeing
  collect_all_busy_c :
  cover property (@(posedge clk) disable iff (!rst_n) &unit_valid);

  collect_squash_c :
  cover property (@(posedge clk) disable iff (!rst_n) |(unit_valid & unit_squash));

  collect_busy_bank_c :
  cover property (@(posedge clk) disable iff (!rst_n) |wb_collect_bank_busy);

endmodule

bind orw_collect orw_collect_chk #(
    .HalfRate(HalfRate)
) u_orw_collect_chk (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .unit_valid              (unit_valid),
    .unit_ready              (unit_ready),
    .unit_send               (unit_send),
    .unit_squash             (unit_squash),
    .unit_half_sent          (unit_half_sent),
    .older_q                 (older_q),
    .unit_info               (unit_info),
    .lsu_send                (destination_send[3]),
    .collect_rf_read_valid   (collect_rf_read_valid),
    .wb_collect_bank_busy    (wb_collect_bank_busy),
    .alu_dispatch_valid      (alu_dispatch_valid),
    .alu_dispatch_ready      (alu_dispatch_ready),
    .alu_dispatch            (alu_dispatch),
    .fma_dispatch_valid      (fma_dispatch_valid),
    .fma_dispatch_ready      (fma_dispatch_ready),
    .fma_dispatch            (fma_dispatch),
    .collect_arb_req_valid   (collect_arb_req_valid),
    .collect_arb_req         (collect_arb_req),
    .arb_collect_grant       (arb_collect_grant),
    .arb_collect_hold        (arb_collect_hold),
    .unit_withdraw           (unit_withdraw),
    .shared_squash           (destination_squash[NumDestinations-1:2]),
    .part_collect_fault_valid(part_collect_fault_valid),
    .part_collect_fault_warp (part_collect_fault_warp),
    .collect_sb_war_valid    (collect_sb_war_valid),
    .collect_sb_war_warp     (collect_sb_war_warp)
);
