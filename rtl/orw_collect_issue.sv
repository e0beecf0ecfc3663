module orw_collect_issue
  import orw_pkg::*;
  import orw_collect_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // issue
    input logic                                                   sched_issue_valid,
    input issue_t                                                 sched_issue,
    input issue_t                                                 sched_collect_lookup_issue,
    input issue_t                                                 sched_collect_read_issue,
    input warp_info_t [WarpsPerPartition-1:0]                     warp_info,
    input logic       [WarpsPerPartition-1:0][PendingEntries-1:0] sb_squash,

    // faults seen in this cycle
    input logic     [     FaultSources-1:0] part_collect_fault_valid,
    input warp_id_t [     FaultSources-1:0] part_collect_fault_warp,
    input logic     [WarpsPerPartition-1:0] part_collect_stop,

    // register-file cache lookup
    output logic       [NumSources-1:0] collect_rfc_lookup_valid,
    output slot_id_t   [NumSources-1:0] collect_rfc_lookup_slot,
    output reg_idx_t   [NumSources-1:0] collect_rfc_lookup_reg,
    input  lane_mask_t [NumSources-1:0] rfc_collect_hit_mask,

    // allocation
    input  logic            [NumCollectors-1:0]                    unit_valid,
    output logic            [NumCollectors-1:0]                    alloc,
    output collector_info_t                                        alloc_info,
    output logic                                                   alloc_squash,
    output logic            [NumCollectors-1:0][NumCollectors-1:0] older_q,

    // sources of the issuing instruction
    output lane_mask_t [NumSources-1:0]                 issue_hit_mask,
    output logic       [NumSources-1:0]                 issue_request,
    output logic       [NumSources-1:0][NumSources-1:0] issue_follow,
    output logic       [NumSources-1:0]                 issue_rfc_served,
    output logic       [NumSources-1:0][ BankWidth-1:0] issue_bank,
    output bank_row_t  [NumSources-1:0]                 issue_row
);

  logic                          issue_take;
  logic      [NumCollectors-1:0] free;
  logic      [NumCollectors-1:0] alloc_onehot;
  logic                          alloc_marked;
  logic                          alloc_fault;
  logic                          issue_lookup;
  row_addr_t                     issue_base;
  logic      [   NumSources-1:0] issue_read;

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

  assign alloc_marked = 32'(sched_issue.warp) < WarpsPerPartition &&
      sb_squash[sched_issue.warp][sched_issue.entry];

  // the issuing instruction is younger than any fault of its warp
  always_comb begin
    alloc_fault = 32'(sched_issue.warp) < WarpsPerPartition && part_collect_stop[sched_issue.warp];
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
  assign issue_base   = 32'(sched_collect_read_issue.warp) < WarpsPerPartition ?
      warp_info[sched_collect_read_issue.warp].reg_base : '0;

  // The lookup outputs have a block of their own, because the hit masks return through the RFC
  // within the cycle, and a shared block looks like a loop to the simulator.
  always_comb begin
    for (int source = 0; source < NumSources; source++) begin
      collect_rfc_lookup_valid[source] = issue_lookup & sched_collect_lookup_issue.slot_valid &
          sched_collect_lookup_issue.inst.src_valid[source];
      collect_rfc_lookup_slot[source] = sched_collect_lookup_issue.slot;
      collect_rfc_lookup_reg[source] = sched_collect_lookup_issue.inst.src[source];
    end
  end

  always_comb begin
    for (int source = 0; source < NumSources; source++) begin
      row_addr_t row;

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

  // issue fields that belong to other units
  logic unused_issue;
  assign unused_issue = ^{sched_issue.seq, sched_issue.slot, sched_issue.slot_valid,
                          sched_issue.inst.src, sched_issue.inst.src_valid, sched_issue.inst.pc,
                          sched_issue.inst.cause, sched_issue.inst.guard, sched_issue.inst.guard_negate,
                          sched_issue.inst.dst_valid, sched_issue.inst.dst_predicate,
                          sched_issue.inst.dst, sched_issue.inst.dst_hint,
                          sched_issue.inst.src_hint, sched_issue.inst.pred_src_valid,
                          sched_issue.inst.pred_src, sched_issue.inst.is_load,
                          sched_issue.inst.is_store, sched_issue.inst.is_control};

  logic unused_lookup_issue;
  assign unused_lookup_issue = ^{sched_collect_lookup_issue.warp, sched_collect_lookup_issue.entry,
                                 sched_collect_lookup_issue.seq, sched_collect_lookup_issue.mask,
                                 sched_collect_lookup_issue.pred_value,
                                 sched_collect_lookup_issue.inst.fault,
                                 sched_collect_lookup_issue.inst.cause,
                                 sched_collect_lookup_issue.inst.pc,
                                 sched_collect_lookup_issue.inst.opcode,
                                 sched_collect_lookup_issue.inst.port,
                                 sched_collect_lookup_issue.inst.func,
                                 sched_collect_lookup_issue.inst.guard,
                                 sched_collect_lookup_issue.inst.guard_negate,
                                 sched_collect_lookup_issue.inst.dst_valid,
                                 sched_collect_lookup_issue.inst.dst_predicate,
                                 sched_collect_lookup_issue.inst.dst,
                                 sched_collect_lookup_issue.inst.dst_hint,
                                 sched_collect_lookup_issue.inst.src_hint,
                                 sched_collect_lookup_issue.inst.pred_src_valid,
                                 sched_collect_lookup_issue.inst.pred_src,
                                 sched_collect_lookup_issue.inst.imm_valid,
                                 sched_collect_lookup_issue.inst.imm,
                                 sched_collect_lookup_issue.inst.is_load,
                                 sched_collect_lookup_issue.inst.is_store,
                                 sched_collect_lookup_issue.inst.is_control};

  logic unused_read_issue;
  assign unused_read_issue = ^{sched_collect_read_issue.entry, sched_collect_read_issue.seq,
                               sched_collect_read_issue.slot, sched_collect_read_issue.slot_valid,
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
