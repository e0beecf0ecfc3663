module orw_operand_chk
  import orw_pkg::*;
  import orw_sched_pkg::*;
  import orw_collect_pkg::*;
  import orw_rfcwb_pkg::*;
#(
    parameter bit                               PartitionId = 1'b0,
    parameter int                               Follows     = 4,
    parameter logic [Follows-1:0][RegWidth-1:0] FollowRegs  = {8'd80, 8'd4, 8'd3, 8'd1}
) (
    input logic clk,
    input logic rst_n,

    // pending writes of the scoreboard
    input logic      [WarpsPerPartition-1:0][PendingEntries-1:0] sb_valid,
    input logic      [WarpsPerPartition-1:0][PendingEntries-1:0] sb_done,
    input sb_entry_t [WarpsPerPartition-1:0][PendingEntries-1:0] sb_entry,

    // launches start a warp with registers nobody has written
    input logic    launch_valid,
    input global_warp_t launch_warp,

    // rfc capture at issue
    input logic                           sched_issue_valid,
    input warp_id_t                       sched_issue_warp,
    input logic       [   NumSources-1:0] collect_rfc_lookup_valid,
    input reg_idx_t   [   NumSources-1:0] collect_rfc_lookup_reg,
    input lane_mask_t [   NumSources-1:0] rfc_collect_hit_mask,
    input row_data_t  [   NumSources-1:0] rfc_collect_data,
    input logic       [NumCollectors-1:0] alloc,

    // bank reads in their macro cycle, and the data of the cycle after
    input logic            [NumCollectors-1:0][NumSources-1:0]                unit_read_now,
    input collector_info_t [NumCollectors-1:0]                                unit_info,
    input reg_idx_t        [NumCollectors-1:0][NumSources-1:0]                unit_src,
    input logic            [NumCollectors-1:0][NumSources-1:0][BankWidth-1:0] unit_read_bank,
    input row_data_t       [     NumBanks-1:0]                                rf_collect_read_data,

    // register writes of write-back stage 2
    input logic       [ResultBuses-1:0] wb_valid_s2,
    input wb_action_e [ResultBuses-1:0] wb_action_s2,
    input tag_t       [ResultBuses-1:0] wb_tag_s2,
    input reg_idx_t   [ResultBuses-1:0] wb_dst_s2,
    input row_addr_t  [ResultBuses-1:0] wb_row_s2,
    input lane_mask_t [ResultBuses-1:0] wb_mask_s2,
    input row_data_t  [ResultBuses-1:0] wb_rfc_write_data_s2,
    input row_data_t  [   NumBanks-1:0] wb_bank_data
);

  localparam int W = WarpsPerPartition;
  localparam int Registers = 1 << RegWidth;

  logic       [   NumSources-1:0]                                capture_early;
  logic       [NumCollectors-1:0][NumSources-1:0]                read_early;

  // lane 0 of the last program-order write of every register
  logic       [            W-1:0][ Registers-1:0]                shadow_valid_q;
  logic       [            W-1:0][ Registers-1:0][DataWidth-1:0] shadow_q;
  logic       [   NumSources-1:0]                                capture_stale;
  logic       [     NumBanks-1:0]                                check_valid_q;
  logic       [     NumBanks-1:0][ DataWidth-1:0]                check_value_q;

  // every lane of the last write of the followed registers
  row_data_t                                                     row_shadow_q          [W][Follows];
  lane_mask_t [            W-1:0][   Follows-1:0]                row_known_q;
  lane_mask_t [NumCollectors-1:0][NumSources-1:0]                bank_lanes_q;
  lane_mask_t [   NumSources-1:0]                                capture_lanes_checked;
  lane_mask_t [   NumSources-1:0]                                capture_lanes_stale;
  logic       [     NumBanks-1:0]                                check_row_valid_q;
  lane_mask_t [     NumBanks-1:0]                                check_row_lanes_q;
  row_data_t  [     NumBanks-1:0]                                check_row_value_q;
  logic       [  ResultBuses-1:0]                                rfc_write_s2;
  logic       [  ResultBuses-1:0]                                bank_write_s2;

  function automatic logic followed(reg_idx_t register_index, int follow);
    return register_index == FollowRegs[follow];
  endfunction

  function automatic lane_mask_t lanes_differ(row_data_t seen, row_data_t expected);
    lane_mask_t differ;
    for (int lane = 0; lane < NumLanes; lane++) begin
      differ[lane] = seen[lane*DataWidth+:DataWidth] != expected[lane*DataWidth+:DataWidth];
    end
    return differ;
  endfunction

  // stage-2 writes of a result into the rfc or its bank
  always_comb begin
    for (int bus = 0; bus < ResultBuses; bus++) begin
      rfc_write_s2[bus] = wb_valid_s2[bus] &&
          (wb_action_s2[bus] == ActionHit || wb_action_s2[bus] == ActionAlloc);
      bank_write_s2[bus] = wb_valid_s2[bus] && wb_action_s2[bus] == ActionBank;
    end
  end

  // a register with a pending write of an older instruction of the same warp
  function automatic logic write_pending(warp_id_t warp, reg_idx_t register_index, logic own_valid,
                                         entry_id_t own_entry);
    logic pending;
    pending = 1'b0;
    for (int entry = 0; entry < PendingEntries; entry++) begin
      if (sb_valid[warp][entry] && !sb_done[warp][entry] && sb_entry[warp][entry].dst_valid &&
          !sb_entry[warp][entry].dst_predicate && sb_entry[warp][entry].dst == register_index &&
          !(own_valid && entry_id_t'(entry) == own_entry)) begin
        pending = 1'b1;
      end
    end
    return pending;
  endfunction

  // younger writers of an unread register wait for the read, so every pending write is older,
  // except the reading instruction's own entry
  always_comb begin
    for (int source = 0; source < NumSources; source++) begin
      capture_early[source] = sched_issue_valid && collect_rfc_lookup_valid[source] &&
          write_pending(sched_issue_warp, collect_rfc_lookup_reg[source], 1'b0, '0);
    end
    for (int collector = 0; collector < NumCollectors; collector++) begin
      for (int source = 0; source < NumSources; source++) begin
        read_early[collector][source] = unit_read_now[collector][source] &&
            write_pending(unit_info[collector].warp, unit_src[collector][source], 1'b1,
                          unit_info[collector].entry);
      end
    end
  end

  // no operand is read before the write it depends on
  operand_capture_order_a :
  assert property (@(posedge clk) disable iff (!rst_n) capture_early == '0);

  operand_read_order_a :
  assert property (@(posedge clk) disable iff (!rst_n) read_early == '0);

  // shadow of lane 0, written in the cycle of the rfc or bank write
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_valid_q <= '0;
    end else begin
      for (int bus = 0; bus < ResultBuses; bus++) begin
        if ((rfc_write_s2[bus] || bank_write_s2[bus]) && wb_mask_s2[bus][0]) begin
          shadow_valid_q[wb_tag_s2[bus].warp][wb_dst_s2[bus]] <= 1'b1;
        end
      end
      if (launch_valid && warp_in_partition(launch_warp, PartitionId)) begin
        shadow_valid_q[local_warp(launch_warp, PartitionId)] <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int bus = 0; bus < ResultBuses; bus++) begin
      if (wb_mask_s2[bus][0]) begin
        if (rfc_write_s2[bus]) begin
          shadow_q[wb_tag_s2[bus].warp][wb_dst_s2[bus]] <= wb_rfc_write_data_s2[bus][DataWidth-1:0];
        end else if (bank_write_s2[bus]) begin
          shadow_q[wb_tag_s2[bus].warp][wb_dst_s2[bus]] <=
              wb_bank_data[row_bank(wb_row_s2[bus])][DataWidth-1:0];
        end
      end
    end
  end

  // an operand read returns the last program-order write, checked on lane 0 from the rfc at issue
  // and from the bank one cycle after its macro read
  always_comb begin
    for (int source = 0; source < NumSources; source++) begin
      capture_stale[source] = sched_issue_valid && collect_rfc_lookup_valid[source] &&
          rfc_collect_hit_mask[source][0] &&
          shadow_valid_q[sched_issue_warp][collect_rfc_lookup_reg[source]] &&
          rfc_collect_data[source][DataWidth-1:0] !=
          shadow_q[sched_issue_warp][collect_rfc_lookup_reg[source]];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_valid_q <= '0;
    end else begin
      check_valid_q <= '0;
      for (int collector = 0; collector < NumCollectors; collector++) begin
        for (int source = 0; source < NumSources; source++) begin
          if (unit_read_now[collector][source] && bank_lanes_q[collector][source][0] &&
              shadow_valid_q[unit_info[collector].warp][unit_src[collector][source]]) begin
            check_valid_q[unit_read_bank[collector][source]] <= 1'b1;
            check_value_q[unit_read_bank[collector][source]] <=
                shadow_q[unit_info[collector].warp][unit_src[collector][source]];
          end
        end
      end
    end
  end

  operand_capture_value_a :
  assert property (@(posedge clk) disable iff (!rst_n) capture_stale == '0);

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank
    operand_read_value_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        check_valid_q[bank] |->
        rf_collect_read_data[bank][DataWidth-1:0] == check_value_q[bank]);
  end

  operand_read_value_c :
  cover property (@(posedge clk) disable iff (!rst_n) |check_valid_q);

  // shadow rows of the followed registers, lane by lane under the write mask
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_known_q <= '0;
    end else begin
      for (int bus = 0; bus < ResultBuses; bus++) begin
        for (int follow = 0; follow < Follows; follow++) begin
          if ((rfc_write_s2[bus] || bank_write_s2[bus]) && followed(wb_dst_s2[bus], follow)) begin
            row_known_q[wb_tag_s2[bus].warp][follow] <=
                row_known_q[wb_tag_s2[bus].warp][follow] | wb_mask_s2[bus];
          end
        end
      end
      if (launch_valid && warp_in_partition(launch_warp, PartitionId)) begin
        row_known_q[local_warp(launch_warp, PartitionId)] <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int bus = 0; bus < ResultBuses; bus++) begin
      for (int follow = 0; follow < Follows; follow++) begin
        if (followed(wb_dst_s2[bus], follow)) begin
          for (int lane = 0; lane < NumLanes; lane++) begin
            if (wb_mask_s2[bus][lane] && rfc_write_s2[bus]) begin
              row_shadow_q[wb_tag_s2[bus].warp][follow][lane*DataWidth+:DataWidth] <=
                  wb_rfc_write_data_s2[bus][lane*DataWidth+:DataWidth];
            end else if (wb_mask_s2[bus][lane] && bank_write_s2[bus]) begin
              row_shadow_q[wb_tag_s2[bus].warp][follow][lane*DataWidth+:DataWidth] <=
                  wb_bank_data[row_bank(wb_row_s2[bus])][lane*DataWidth+:DataWidth];
            end
          end
        end
      end
    end
  end

  // every written lane of a followed register, from the rfc at issue
  always_comb begin
    for (int source = 0; source < NumSources; source++) begin
      capture_lanes_checked[source] = '0;
      capture_lanes_stale[source]   = '0;
      for (int follow = 0; follow < Follows; follow++) begin
        if (sched_issue_valid && collect_rfc_lookup_valid[source] && followed(
                collect_rfc_lookup_reg[source], follow
            )) begin
          capture_lanes_checked[source] = rfc_collect_hit_mask[source] &
              row_known_q[sched_issue_warp][follow];
          capture_lanes_stale[source] = capture_lanes_checked[source] &
              lanes_differ(rfc_collect_data[source], row_shadow_q[sched_issue_warp][follow]);
        end
      end
    end
  end

  operand_capture_lanes_a :
  assert property (@(posedge clk) disable iff (!rst_n) capture_lanes_stale == '0);

  // and from the bank, on the lanes the rfc did not supply, one cycle after the macro read
  always_ff @(posedge clk) begin
    for (int collector = 0; collector < NumCollectors; collector++) begin
      if (alloc[collector]) begin
        for (int source = 0; source < NumSources; source++) begin
          bank_lanes_q[collector][source] <= collect_rfc_lookup_valid[source] ?
              ~rfc_collect_hit_mask[source] : '1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_row_valid_q <= '0;
    end else begin
      check_row_valid_q <= '0;
      for (int collector = 0; collector < NumCollectors; collector++) begin
        for (int source = 0; source < NumSources; source++) begin
          for (int follow = 0; follow < Follows; follow++) begin
            if (unit_read_now[collector][source] && followed(
                    unit_src[collector][source], follow
                )) begin
              check_row_valid_q[unit_read_bank[collector][source]] <= 1'b1;
              check_row_lanes_q[unit_read_bank[collector][source]] <=
                  bank_lanes_q[collector][source] & row_known_q[unit_info[collector].warp][follow];
              check_row_value_q[unit_read_bank[collector][source]] <=
                  row_shadow_q[unit_info[collector].warp][follow];
            end
          end
        end
      end
    end
  end

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_row
    operand_read_lanes_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        check_row_valid_q[bank] |->
        (check_row_lanes_q[bank] &
         lanes_differ(
        rf_collect_read_data[bank], check_row_value_q[bank]
    )) == '0);
  end

  operand_capture_lanes_c :
  cover property (@(posedge clk) disable iff (!rst_n) capture_lanes_checked != '0);

  operand_read_lanes_c :
  cover property (@(posedge clk) disable iff (!rst_n) |check_row_valid_q);

endmodule

bind orw_partition orw_operand_chk #(
    .PartitionId(PartitionId)
) u_orw_operand_chk (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .sb_valid                (u_scoreboard.valid_q),
    .sb_done                 (u_scoreboard.done_q),
    .sb_entry                (u_scoreboard.entry_q),
    .launch_valid            (launch_valid),
    .launch_warp             (launch.warp),
    .sched_issue_valid       (sched_issue_valid),
    .sched_issue_warp        (sched_issue.warp),
    .collect_rfc_lookup_valid(collect_rfc_lookup_valid),
    .collect_rfc_lookup_reg  (collect_rfc_lookup_reg),
    .rfc_collect_hit_mask    (rfc_collect_hit_mask),
    .rfc_collect_data        (rfc_collect_data),
    .alloc                   (u_collect.alloc),
    .unit_read_now           (u_collect.unit_read_now),
    .unit_info               (u_collect.unit_info),
    .unit_src                (u_collect.unit_src),
    .unit_read_bank          (u_collect.unit_read_bank),
    .rf_collect_read_data    (rf_collect_read_data),
    .wb_valid_s2             (u_wb.u_stage2.valid_s2_q),
    .wb_action_s2            (u_wb.u_stage2.action_s2_q),
    .wb_tag_s2               (u_wb.u_stage2.tag_s2_q),
    .wb_dst_s2               (u_wb.u_stage2.dst_s2_q),
    .wb_row_s2               (u_wb.u_stage2.row_s2_q),
    .wb_mask_s2              (u_wb.u_stage2.mask_s2_q),
    .wb_rfc_write_data_s2    (wb_rfc_write_data_s2),
    .wb_bank_data            (u_wb.wb_rf_write_data)
);
