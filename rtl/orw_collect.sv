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

  localparam port_e Destination[NumDestinations] = '{PortAlu, PortFma, PortSfu, PortLsu, PortMedia};

  logic                                                                    issue_take;
  logic            [  NumCollectors-1:0]                                   free;
  logic            [  NumCollectors-1:0]                                   alloc_onehot;
  logic            [  NumCollectors-1:0]                                   alloc;
  collector_info_t                                                         alloc_info;
  logic                                                                    alloc_marked;
  logic                                                                    alloc_fault;
  logic                                                                    alloc_squash;

  logic                                                                    issue_lookup;
  row_addr_t                                                               issue_base;
  lane_mask_t      [     NumSources-1:0]                                   issue_hit_mask;
  logic            [     NumSources-1:0]                                   issue_read;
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
  logic            [  NumCollectors-1:0]                                   valid_next;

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

  logic            [  NumCollectors-1:0]                                   brx_candidate;
  logic            [  NumCollectors-1:0]                                   brx_pick;
  logic                                                                    brx_valid_q;
  collector_info_t                                                         brx_info;
  row_data_t                                                               brx_target;
  warp_id_t                                                                brx_warp_q;
  entry_id_t                                                               brx_entry_q;
  lane_mask_t                                                              brx_mask_q;
  row_data_t                                                               brx_target_q;

  logic            [  NumCollectors-1:0]                                   drop_pick;
  collector_info_t                                                         drop_info;
  logic                                                                    drop_any;
  warp_id_t                                                                drop_warp;
  entry_id_t                                                               drop_entry;
  port_e                                                                   drop_port;
  logic                                                                    drop_valid_q;
  warp_id_t                                                                drop_warp_q;
  entry_id_t                                                               drop_entry_q;
  logic            [ NumSharedPorts-1:0]                                   credit_return_q;
  logic            [   CollectorWidth:0]                                   free_count_q;

  logic            [                2:0]                                   bank_reads;
  logic                                                                    conflict;
  logic            [                2:0]                                   bank_reads_q;
  logic            [                1:0]                                   rfc_hits_q;
  logic                                                                    conflict_q;

  // allocation at issue
  assign issue_take = sched_issue_valid & ~sched_issue.inst.fault &
      (sched_issue.inst.port != PortCtrl || sched_issue.inst.opcode == OpBrx);
  assign free = ~unit_valid;

  always_comb begin
    alloc_onehot = '0;
    for (int collector = NumCollectors - 1; collector >= 0; collector--) begin
      if (free[collector]) begin
        alloc_onehot            = '0;
        alloc_onehot[collector] = 1'b1;
      end
    end
  end

  assign alloc = alloc_onehot & {NumCollectors{issue_take}};

  always_comb begin
    alloc_info            = '0;
    alloc_info.warp       = sched_issue.warp;
    alloc_info.entry      = sched_issue.entry;
    alloc_info.port       = sched_issue.inst.port;
    alloc_info.opcode     = sched_issue.inst.opcode;
    alloc_info.func       = sched_issue.inst.func;
    alloc_info.mask       = sched_issue.mask;
    alloc_info.pred_value = sched_issue.pred_value;
    alloc_info.imm_valid  = sched_issue.inst.imm_valid;
    alloc_info.imm        = sched_issue.inst.imm;
  end

  assign alloc_marked = sb_squash[sched_issue.warp][sched_issue.entry];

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
      tail = sb_collect_tail[warp];
      unit_fault[collector] = part_collect_stop[warp];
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
      tail = sb_collect_tail[warp];
      destination_fault[destination] = part_collect_stop[warp];
      for (int source = 0; source < FaultSources; source++) begin
        destination_fault[destination] |= part_collect_fault_valid[source] &
            (part_collect_fault_warp[source] == warp) &
            behind_fault(destination_payload[destination].tag.entry,
                         part_collect_fault_entry[source], tail);
      end
    end
  end

  // the issuing instruction is younger than any fault of its warp
  always_comb begin
    alloc_fault = part_collect_stop[sched_issue.warp];
    for (int source = 0; source < FaultSources; source++) begin
      alloc_fault |= part_collect_fault_valid[source] &
          (part_collect_fault_warp[source] == sched_issue.warp);
    end
  end

  assign alloc_squash = alloc_marked | alloc_fault;

  // rfc lookup and capture at issue, in parallel with the bank request
  // A fault of this cycle leaves the lookup and the bank request of the issuing instruction in
  // place, because they start the path to the bank address flops. The unit is dropped once that
  // read has returned.
  assign issue_lookup = issue_take & ~alloc_marked;
  assign issue_base   = warp_info[sched_collect_read_issue.warp].reg_base;

  always_comb begin
    for (int source = 0; source < NumSources; source++) begin
      row_addr_t row;

      collect_rfc_lookup_valid[source] = issue_lookup & sched_collect_read_issue.slot_valid &
          sched_collect_read_issue.inst.src_valid[source];
      collect_rfc_lookup_slot[source] = sched_collect_read_issue.slot;
      collect_rfc_lookup_reg[source] = sched_collect_read_issue.inst.src[source];
      issue_hit_mask[source] = collect_rfc_lookup_valid[source] ? rfc_collect_hit_mask[source] : '0;
      issue_read[source] = sched_collect_read_issue.inst.src_valid[source] &
          |(sched_collect_read_issue.mask & ~issue_hit_mask[source]);
      issue_rfc_served[source] = collect_rfc_lookup_valid[source] & ~issue_read[source] &
          |(sched_collect_read_issue.mask & issue_hit_mask[source]);
      row = issue_base + RowAddrWidth'(sched_collect_read_issue.inst.src[source]);
      issue_bank[source] = row_bank(row);
      issue_row[source] = row_in_bank(row);
    end
  end

  // a register named again takes its lanes from the first source that names it
  always_comb begin
    issue_follow = '0;
    for (int source = 1; source < NumSources; source++) begin
      for (int first = source - 1; first >= 0; first--) begin
        if (sched_collect_read_issue.inst.src_valid[first] &&
            sched_collect_read_issue.inst.src[first] == sched_collect_read_issue.inst.src[source]) begin
          issue_follow[source]        = '0;
          issue_follow[source][first] = 1'b1;
        end
      end
    end
    for (int source = 0; source < NumSources; source++) begin
      issue_request[source] = issue_lookup & issue_read[source] & ~|issue_follow[source];
    end
  end

  // collector units
  for (genvar collector = 0; collector < NumCollectors; collector++) begin : g_unit
    assign unit_squash[collector] =
        sb_squash[unit_info[collector].warp][unit_info[collector].entry] | unit_fault[collector];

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

  // allocation order, a set bit marks the row collector as older
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      older_q <= '0;
    end else if (issue_take) begin
      for (int row = 0; row < NumCollectors; row++) begin
        for (int column = 0; column < NumCollectors; column++) begin
          if (alloc[column] && row != column) begin
            older_q[row][column] <= 1'b1;
          end else if (alloc[row]) begin
            older_q[row][column] <= 1'b0;
          end
        end
      end
    end
  end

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
        sb_squash[destination_payload[destination].tag.warp][destination_payload[destination].tag.entry] |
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

  // indirect branch targets go whole to the stack unit, never split
  always_comb begin
    for (int collector = 0; collector < NumCollectors; collector++) begin
      brx_candidate[collector] = unit_ready[collector] & ~unit_squash[collector] &
          (unit_info[collector].port == PortCtrl);
    end
    for (int collector = 0; collector < NumCollectors; collector++) begin
      brx_pick[collector] = brx_candidate[collector];
      for (int other = 0; other < NumCollectors; other++) begin
        if (other != collector && brx_candidate[other] && older_q[other][collector]) begin
          brx_pick[collector] = 1'b0;
        end
      end
    end
    brx_info   = '0;
    brx_target = '0;
    for (int collector = 0; collector < NumCollectors; collector++) begin
      if (brx_pick[collector]) begin
        brx_info |= unit_info[collector];
        brx_target |= unit_operand[collector][0];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      brx_valid_q <= 1'b0;
    end else if (brx_valid_q | (|brx_candidate)) begin
      brx_valid_q <= |brx_candidate;
    end
  end

  always_ff @(posedge clk) begin
    if (|brx_candidate) begin
      brx_warp_q   <= brx_info.warp;
      brx_entry_q  <= brx_info.entry;
      brx_mask_q   <= brx_info.mask;
      brx_target_q <= brx_target;
    end
  end

  assign collect_simt_brx_valid  = brx_valid_q;
  assign collect_simt_brx_warp   = brx_warp_q;
  assign collect_simt_brx_entry  = brx_entry_q;
  assign collect_simt_brx_mask   = brx_mask_q;
  assign collect_simt_brx_target = brx_target_q;

  // a withdrawn half-rate low half frees its collector, and the dispatch register reports the drop
  always_comb begin
    unit_withdraw = '0;
    for (int destination = 0; destination < NumDestinations; destination++) begin
      unit_withdraw |= destination_owner[destination];
    end
  end

  // squashed instructions leave one per cycle, withdrawn requests first, then the lowest collector
  always_comb begin
    destination_taken = '0;
    for (int destination = NumDestinations - 1; destination >= 0; destination--) begin
      if (destination_drop[destination]) begin
        destination_taken              = '0;
        destination_taken[destination] = 1'b1;
      end
    end
    drop_pick = '0;
    for (int collector = NumCollectors - 1; collector >= 0; collector--) begin
      if (unit_droppable[collector] && !(|destination_drop)) begin
        drop_pick            = '0;
        drop_pick[collector] = 1'b1;
      end
    end
    drop_info = '0;
    for (int collector = 0; collector < NumCollectors; collector++) begin
      if (drop_pick[collector]) begin
        drop_info |= unit_info[collector];
      end
    end
    drop_any   = |drop_pick;
    drop_warp  = drop_info.warp;
    drop_entry = drop_info.entry;
    drop_port  = drop_info.port;
    for (int destination = 0; destination < NumDestinations; destination++) begin
      if (destination_taken[destination]) begin
        drop_any   = 1'b1;
        drop_warp  = destination_drop_warp[destination];
        drop_entry = destination_drop_entry[destination];
        drop_port  = Destination[destination];
      end
    end
  end

  assign unit_drop = drop_pick;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_valid_q    <= 1'b0;
      credit_return_q <= '0;
    end else begin
      // the stack unit completes the entry of a squashed brx, so its drop reports nothing
      drop_valid_q    <= drop_any & (drop_port != PortCtrl);
      credit_return_q <= '0;
      if (drop_any) begin
        case (drop_port)
          PortSfu:   credit_return_q[SharedSfu] <= 1'b1;
          PortLsu:   credit_return_q[SharedLsu] <= 1'b1;
          PortMedia: credit_return_q[SharedMedia] <= 1'b1;
          default:   credit_return_q <= '0;
        endcase
      end
    end
  end

  always_ff @(posedge clk) begin
    if (drop_any) begin
      drop_warp_q  <= drop_warp;
      drop_entry_q <= drop_entry;
    end
  end

  assign collect_sb_drop_valid     = drop_valid_q;
  assign collect_sb_drop_warp      = drop_warp_q;
  assign collect_sb_drop_entry     = drop_entry_q;
  assign collect_arb_credit_return = credit_return_q;

  // collector release and free count
  always_comb begin
    unit_send       = '0;
    unit_send_final = '0;
    for (int destination = 0; destination < NumDestinations; destination++) begin
      unit_send |= destination_send[destination];
      if (destination_final[destination]) begin
        unit_send_final |= destination_send[destination];
      end
    end
    unit_send_final |= brx_pick;
    unit_send |= brx_pick;
  end

  assign unit_leave = unit_send_final | unit_drop | unit_withdraw;
  assign valid_next = (unit_valid | alloc) & ~unit_leave;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_count_q <= (CollectorWidth + 1)'(NumCollectors);
    end else begin
      free_count_q <= (CollectorWidth + 1)'($countones(~valid_next));
    end
  end

  assign collect_sched_free_count = free_count_q;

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

  // issue fields that belong to other units
  logic unused_issue;
  assign unused_issue = ^{sched_issue.seq, sched_issue.slot, sched_issue.slot_valid,
                          sched_issue.inst.src_valid, sched_issue.inst.pc, sched_issue.inst.cause,
                          sched_issue.inst.guard, sched_issue.inst.guard_negate,
                          sched_issue.inst.dst_valid, sched_issue.inst.dst_predicate,
                          sched_issue.inst.dst, sched_issue.inst.dst_hint,
                          sched_issue.inst.src_hint, sched_issue.inst.pred_src_valid,
                          sched_issue.inst.pred_src, sched_issue.inst.is_load,
                          sched_issue.inst.is_store, sched_issue.inst.is_control};

  logic unused_read_issue;
  assign unused_read_issue = ^{sched_collect_read_issue.entry, sched_collect_read_issue.seq,
                               sched_collect_read_issue.pred_value,
                               sched_collect_read_issue.inst.fault,
                               sched_collect_read_issue.inst.cause,
                               sched_collect_read_issue.inst.pc,
                               sched_collect_read_issue.inst.opcode,
                               sched_collect_read_issue.inst.port,
                               sched_collect_read_issue.inst.func,
                               sched_collect_read_issue.inst.guard,
                               sched_collect_read_issue.inst.guard_negate,
                               sched_collect_read_issue.inst.dst_valid,
                               sched_collect_read_issue.inst.dst_predicate,
                               sched_collect_read_issue.inst.dst,
                               sched_collect_read_issue.inst.dst_hint,
                               sched_collect_read_issue.inst.src_hint,
                               sched_collect_read_issue.inst.pred_src_valid,
                               sched_collect_read_issue.inst.pred_src,
                               sched_collect_read_issue.inst.imm_valid,
                               sched_collect_read_issue.inst.imm,
                               sched_collect_read_issue.inst.is_load,
                               sched_collect_read_issue.inst.is_store,
                               sched_collect_read_issue.inst.is_control};

endmodule
