module orw_collect
  import orw_pkg::*;
  import orw_collect_pkg::*;
#(
    parameter bit HalfRate    = 1'b0,
    parameter bit PartitionId = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // issue
    input logic                                                   sched_issue_valid,
    input issue_t                                                 sched_issue,
    input issue_t                                                 sched_collect_lookup_issue,
    input issue_t                                                 sched_collect_read_issue,
    input warp_info_t [WarpsPerPartition-1:0]                     warp_info,
    input logic       [WarpsPerPartition-1:0][PendingEntries-1:0] sb_squash,
    input entry_id_t  [WarpsPerPartition-1:0]                     sb_collect_tail,

    // faults seen in this cycle
    input logic      [     FaultSources-1:0] part_collect_fault_valid,
    input warp_id_t  [     FaultSources-1:0] part_collect_fault_warp,
    input entry_id_t [     FaultSources-1:0] part_collect_fault_entry,
    input logic      [WarpsPerPartition-1:0] part_collect_stop,

    // register-file cache lookup
    output logic       [NumSources-1:0] collect_rfc_lookup_valid,
    output slot_id_t   [NumSources-1:0] collect_rfc_lookup_slot,
    output reg_idx_t   [NumSources-1:0] collect_rfc_lookup_reg,
    input  lane_mask_t [NumSources-1:0] rfc_collect_hit_mask,
    input  row_data_t  [NumSources-1:0] rfc_collect_data,

    // bank reads
    output logic      [NumBanks-1:0] collect_rf_read_valid,
    output bank_row_t [NumBanks-1:0] collect_rf_read_row,
    input  row_data_t [NumBanks-1:0] rf_collect_read_data,
    input  logic      [NumBanks-1:0] wb_collect_bank_busy,

    // own ports
    output logic      alu_dispatch_valid,
    input  logic      alu_dispatch_ready,
    output dispatch_t alu_dispatch,
    output logic      fma_dispatch_valid,
    input  logic      fma_dispatch_ready,
    output dispatch_t fma_dispatch,

    // shared ports
    output logic      [NumSharedPorts-1:0] collect_arb_req_valid,
    output dispatch_t [NumSharedPorts-1:0] collect_arb_req,
    input  logic      [NumSharedPorts-1:0] arb_collect_grant,
    input  logic      [NumSharedPorts-1:0] arb_collect_hold,

    // indirect branch
    output logic       collect_simt_brx_valid,
    output warp_id_t   collect_simt_brx_warp,
    output entry_id_t  collect_simt_brx_entry,
    output lane_mask_t collect_simt_brx_mask,
    output row_data_t  collect_simt_brx_target,

    // hazards, drops and credits
    output logic      [ NumCollectors-1:0]                 collect_sb_war_valid,
    output warp_id_t  [ NumCollectors-1:0]                 collect_sb_war_warp,
    output reg_idx_t  [ NumCollectors-1:0][NumSources-1:0] collect_sb_war_reg,
    output logic      [ NumCollectors-1:0][NumSources-1:0] collect_sb_war_pending,
    output logic                                           collect_sb_drop_valid,
    output warp_id_t                                       collect_sb_drop_warp,
    output entry_id_t                                      collect_sb_drop_entry,
    output logic      [NumSharedPorts-1:0]                 collect_arb_credit_return,
    output logic      [  CollectorWidth:0]                 collect_sched_free_count,

    // events
    output logic [2:0] collect_event_bank_reads,
    output logic [1:0] collect_event_rfc_hits,
    output logic       collect_event_bank_conflict
);

  logic            [  NumCollectors-1:0]                                   alloc;
  collector_info_t                                                         alloc_info;
  logic                                                                    alloc_squash;

  lane_mask_t      [     NumSources-1:0]                                   issue_hit_mask;
  logic            [     NumSources-1:0]                                   issue_request;
  logic            [     NumSources-1:0]                                   issue_grant;
  logic            [     NumSources-1:0][   NumSources-1:0]                issue_follow;
  logic            [     NumSources-1:0]                                   issue_rfc_served;
  logic            [     NumSources-1:0][    BankWidth-1:0]                issue_bank;
  bank_row_t       [     NumSources-1:0]                                   issue_row;

  logic            [  NumCollectors-1:0]                                   unit_valid;
  logic            [  NumCollectors-1:0]                                   unit_ready;
  logic            [  NumCollectors-1:0]                                   unit_half_sent;
  logic            [  NumCollectors-1:0]                                   unit_droppable;
  collector_info_t [  NumCollectors-1:0]                                   unit_info;
  reg_idx_t        [  NumCollectors-1:0][   NumSources-1:0]                unit_src;
  logic            [  NumCollectors-1:0][   NumSources-1:0]                unit_unread;
  logic            [  NumCollectors-1:0][   NumSources-1:0]                unit_read_now;
  logic            [  NumCollectors-1:0][   NumSources-1:0]                unit_read_request;
  logic            [  NumCollectors-1:0][   NumSources-1:0][BankWidth-1:0] unit_read_bank;
  bank_row_t       [  NumCollectors-1:0][   NumSources-1:0]                unit_read_row;
  row_data_t       [  NumCollectors-1:0][   NumSources-1:0]                unit_operand;
  logic            [  NumCollectors-1:0][   NumSources-1:0]                read_grant;
  logic            [  NumCollectors-1:0]                                   unit_squash;
  logic            [  NumCollectors-1:0]                                   unit_send;
  logic            [  NumCollectors-1:0]                                   unit_send_final;
  logic            [  NumCollectors-1:0]                                   unit_drop;
  logic            [  NumCollectors-1:0]                                   unit_withdraw;
  logic            [  NumCollectors-1:0]                                   unit_leave;
  logic            [  NumCollectors-1:0]                                   unit_lsu_first;

  logic            [  NumCollectors-1:0][NumCollectors-1:0]                older_q;

  logic            [NumDestinations-1:0][NumCollectors-1:0]                destination_send;
  logic            [NumDestinations-1:0]                                   destination_final;
  logic            [NumDestinations-1:0]                                   destination_ready;
  logic            [NumDestinations-1:0]                                   destination_valid;
  dispatch_t       [NumDestinations-1:0]                                   destination_payload;
  logic            [NumDestinations-1:0]                                   destination_hold;
  logic            [NumDestinations-1:0]                                   destination_squash;
  logic            [NumDestinations-1:0][NumCollectors-1:0]                destination_owner;
  logic            [NumDestinations-1:0]                                   destination_drop;
  warp_id_t        [NumDestinations-1:0]                                   destination_drop_warp;
  entry_id_t       [NumDestinations-1:0]                                   destination_drop_entry;
  logic            [NumDestinations-1:0]                                   destination_taken;

  logic            [                2:0]                                   bank_reads;
  logic                                                                    conflict;
  logic            [                2:0]                                   bank_reads_q;
  logic            [                1:0]                                   rfc_hits_q;
  logic                                                                    conflict_q;

  // allocation, age order and the lookup and bank request of the issuing instruction
  orw_collect_issue u_issue (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .sched_issue_valid         (sched_issue_valid),
      .sched_issue               (sched_issue),
      .sched_collect_lookup_issue(sched_collect_lookup_issue),
      .sched_collect_read_issue  (sched_collect_read_issue),
      .warp_info                 (warp_info),
      .sb_squash                 (sb_squash),
      .part_collect_fault_valid  (part_collect_fault_valid),
      .part_collect_fault_warp   (part_collect_fault_warp),
      .part_collect_stop         (part_collect_stop),
      .collect_rfc_lookup_valid  (collect_rfc_lookup_valid),
      .collect_rfc_lookup_slot   (collect_rfc_lookup_slot),
      .collect_rfc_lookup_reg    (collect_rfc_lookup_reg),
      .rfc_collect_hit_mask      (rfc_collect_hit_mask),
      .unit_valid                (unit_valid),
      .alloc                     (alloc),
      .alloc_info                (alloc_info),
      .alloc_squash              (alloc_squash),
      .older_q                   (older_q),
      .issue_hit_mask            (issue_hit_mask),
      .issue_request             (issue_request),
      .issue_follow              (issue_follow),
      .issue_rfc_served          (issue_rfc_served),
      .issue_bank                (issue_bank),
      .issue_row                 (issue_row)
  );

  logic [  NumCollectors-1:0] unit_fault;
  logic [NumDestinations-1:0] destination_fault;

  // An entry lies behind a fault when it is between the fault's entry and the tail, going round
  // the table. Three compares stand in for a subtraction to keep the path short.
  function automatic logic behind_fault(entry_id_t entry, entry_id_t fault, entry_id_t tail);
    if (fault < tail) begin
      return entry > fault && entry < tail;
    end
    return entry > fault || entry < tail;
  endfunction

  // The scoreboard marks the entries behind a fault two cycles after the fault is seen, so the
  // fault sources of this cycle, which all leave flops, are matched here against each held
  // instruction. The tail is selected by the holder's warp, which is known from the cycle before.
  always_comb begin
    for (int collector = 0; collector < NumCollectors; collector++) begin
      warp_id_t  warp;
      entry_id_t tail;
      warp = unit_info[collector].warp;
      tail = 32'(warp) < WarpsPerPartition ? sb_collect_tail[warp] : '0;
      unit_fault[collector] = 32'(warp) < WarpsPerPartition && part_collect_stop[warp];
      for (int source = 0; source < FaultSources; source++) begin
        unit_fault[collector] |= part_collect_fault_valid[source] &
            (part_collect_fault_warp[source] == warp) &
            behind_fault(unit_info[collector].entry, part_collect_fault_entry[source], tail);
      end
    end
    for (int destination = 0; destination < NumDestinations; destination++) begin
      warp_id_t  warp;
      entry_id_t tail;
      warp = destination_payload[destination].tag.warp;
      tail = 32'(warp) < WarpsPerPartition ? sb_collect_tail[warp] : '0;
      destination_fault[destination] = 32'(warp) < WarpsPerPartition && part_collect_stop[warp];
      for (int source = 0; source < FaultSources; source++) begin
        destination_fault[destination] |= part_collect_fault_valid[source] &
            (part_collect_fault_warp[source] == warp) &
            behind_fault(destination_payload[destination].tag.entry,
                         part_collect_fault_entry[source], tail);
      end
    end
  end

  // collector units
  for (genvar collector = 0; collector < NumCollectors; collector++) begin : g_unit
    assign unit_squash[collector] =
        (32'(unit_info[collector].warp) < WarpsPerPartition &&
         sb_squash[unit_info[collector].warp][unit_info[collector].entry]) |
        unit_fault[collector];

    orw_collect_unit u_unit (
        .clk           (clk),
        .rst_n         (rst_n),
        .alloc_valid   (alloc[collector]),
        .alloc_info    (alloc_info),
        .alloc_src     (sched_issue.inst.src),
        .alloc_squash  (alloc_squash),
        .alloc_hit_mask(issue_hit_mask),
        .alloc_data    (rfc_collect_data),
        .alloc_request (issue_request),
        .alloc_grant   (issue_grant),
        .alloc_follow  (issue_follow),
        .alloc_bank    (issue_bank),
        .alloc_row     (issue_row),
        .read_grant    (read_grant[collector]),
        .bank_busy     (wb_collect_bank_busy),
        .read_data     (rf_collect_read_data),
        .squash        (unit_squash[collector]),
        .send          (unit_send[collector]),
        .send_final    (unit_send_final[collector]),
        .drop          (unit_drop[collector]),
        .withdraw      (unit_withdraw[collector]),
        .valid         (unit_valid[collector]),
        .operands_ready(unit_ready[collector]),
        .half_sent     (unit_half_sent[collector]),
        .droppable     (unit_droppable[collector]),
        .info          (unit_info[collector]),
        .src           (unit_src[collector]),
        .unread        (unit_unread[collector]),
        .read_now      (unit_read_now[collector]),
        .read_request  (unit_read_request[collector]),
        .read_bank     (unit_read_bank[collector]),
        .read_row      (unit_read_row[collector]),
        .operand       (unit_operand[collector])
    );
  end

  // loads and stores of a warp leave for the lsu in allocation order
  orw_collect_lsu_order u_lsu_order (
      .clk         (clk),
      .rst_n       (rst_n),
      .alloc       (alloc),
      .alloc_warp  (sched_issue.warp),
      .alloc_memory(sched_issue.inst.port == PortLsu),
      .unit_valid  (unit_valid),
      .unit_info   (unit_info),
      .unit_leave  (unit_leave),
      .unit_first  (unit_lsu_first)
  );

  // bank reads, granted to the address flops of the banks for the next cycle
  orw_collect_bank_arb u_bank_arb (
      .read_request   (unit_read_request),
      .read_bank      (unit_read_bank),
      .read_row       (unit_read_row),
      .older          (older_q),
      .issue_request  (issue_request),
      .issue_bank     (issue_bank),
      .issue_row      (issue_row),
      .bank_read_valid(collect_rf_read_valid),
      .bank_read_row  (collect_rf_read_row),
      .read_grant     (read_grant),
      .issue_grant    (issue_grant),
      .conflict       (conflict)
  );

  // port dispatch, never of an instruction squashed this cycle
  assign destination_ready = {
    arb_collect_grant[SharedMedia],
    arb_collect_grant[SharedLsu],
    arb_collect_grant[SharedSfu],
    fma_dispatch_ready,
    alu_dispatch_ready
  };

  // own ports show the dispatch register directly, so it is always held
  assign destination_hold = {arb_collect_hold, 2'b11};

  for (genvar destination = 0; destination < NumDestinations; destination++) begin : g_port
    logic [NumCollectors-1:0] candidate;

    assign destination_squash[destination] =
        (32'(destination_payload[destination].tag.warp) < WarpsPerPartition &&
         sb_squash[destination_payload[destination].tag.warp][destination_payload[destination].tag.entry]) |
        destination_fault[destination];

    always_comb begin
      for (int collector = 0; collector < NumCollectors; collector++) begin
        candidate[collector] = unit_ready[collector] &
            (~unit_squash[collector] | unit_half_sent[collector]) &
            (unit_info[collector].port == Destination[destination]) &
            (unit_lsu_first[collector] | (Destination[destination] != PortLsu));
      end
    end

    orw_collect_dispatch #(
        .HalfRate (HalfRate),
        .Partition(PartitionId)
    ) u_dispatch (
        .clk           (clk),
        .rst_n         (rst_n),
        .candidate     (candidate),
        .half_sent     (unit_half_sent),
        .older         (older_q),
        .info          (unit_info),
        .operand       (unit_operand),
        .port_ready    (destination_ready[destination]),
        .port_hold     (destination_hold[destination]),
        .held_squash   (destination_squash[destination]),
        .port_valid    (destination_valid[destination]),
        .port_payload  (destination_payload[destination]),
        .send          (destination_send[destination]),
        .send_final    (destination_final[destination]),
        .withdraw_owner(destination_owner[destination]),
        .drop_request  (destination_drop[destination]),
        .drop_warp     (destination_drop_warp[destination]),
        .drop_entry    (destination_drop_entry[destination]),
        .drop_taken    (destination_taken[destination])
    );
  end

  assign alu_dispatch_valid = destination_valid[0];
  assign alu_dispatch       = destination_payload[0];
  assign fma_dispatch_valid = destination_valid[1];
  assign fma_dispatch       = destination_payload[1];

  for (genvar port = 0; port < NumSharedPorts; port++) begin : g_shared
    assign collect_arb_req_valid[port] = destination_valid[port+2];
    assign collect_arb_req[port]       = destination_payload[port+2];
  end

  // brx, drops, release and free count
  orw_collect_release u_release (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .alloc                    (alloc),
      .unit_valid               (unit_valid),
      .unit_ready               (unit_ready),
      .unit_squash              (unit_squash),
      .unit_droppable           (unit_droppable),
      .unit_info                (unit_info),
      .unit_operand             (unit_operand),
      .older_q                  (older_q),
      .unit_send                (unit_send),
      .unit_send_final          (unit_send_final),
      .unit_drop                (unit_drop),
      .unit_withdraw            (unit_withdraw),
      .unit_leave               (unit_leave),
      .destination_send         (destination_send),
      .destination_final        (destination_final),
      .destination_owner        (destination_owner),
      .destination_drop         (destination_drop),
      .destination_drop_warp    (destination_drop_warp),
      .destination_drop_entry   (destination_drop_entry),
      .destination_taken        (destination_taken),
      .collect_simt_brx_valid   (collect_simt_brx_valid),
      .collect_simt_brx_warp    (collect_simt_brx_warp),
      .collect_simt_brx_entry   (collect_simt_brx_entry),
      .collect_simt_brx_mask    (collect_simt_brx_mask),
      .collect_simt_brx_target  (collect_simt_brx_target),
      .collect_sb_drop_valid    (collect_sb_drop_valid),
      .collect_sb_drop_warp     (collect_sb_drop_warp),
      .collect_sb_drop_entry    (collect_sb_drop_entry),
      .collect_arb_credit_return(collect_arb_credit_return),
      .collect_sched_free_count (collect_sched_free_count)
  );

  // hazard report for the scoreboard
  always_comb begin
    for (int collector = 0; collector < NumCollectors; collector++) begin
      collect_sb_war_valid[collector]   = unit_valid[collector];
      collect_sb_war_warp[collector]    = unit_info[collector].warp;
      collect_sb_war_reg[collector]     = unit_src[collector];
      collect_sb_war_pending[collector] = unit_unread[collector];
    end
  end

  // events, a read counted in its macro cycle unless write-back took the bank
  assign bank_reads = 3'($countones(unit_read_now));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_reads_q <= '0;
      rfc_hits_q   <= '0;
      conflict_q   <= 1'b0;
    end else begin
      bank_reads_q <= bank_reads;
      rfc_hits_q   <= 2'($countones(issue_rfc_served));
      conflict_q   <= conflict;
    end
  end

  assign collect_event_bank_reads    = bank_reads_q;
  assign collect_event_rfc_hits      = rfc_hits_q;
  assign collect_event_bank_conflict = conflict_q;

endmodule
