module orw_collect_release_chk
  import orw_pkg::*;
  import orw_collect_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic            [  NumCollectors-1:0] alloc,
    input logic            [  NumCollectors-1:0] unit_valid,
    // verilator lint_off UNUSEDSIGNAL
    // the drop reads the warp, entry and port of a collector
    input collector_info_t [  NumCollectors-1:0] unit_info,
    // verilator lint_on UNUSEDSIGNAL
    input logic            [  NumCollectors-1:0] unit_send,
    input logic            [  NumCollectors-1:0] unit_send_final,
    input logic            [  NumCollectors-1:0] unit_drop,
    input logic            [NumDestinations-1:0] destination_taken,
    input warp_id_t        [NumDestinations-1:0] destination_drop_warp,
    input entry_id_t       [NumDestinations-1:0] destination_drop_entry,
    input logic            [   CollectorWidth:0] collect_sched_free_count,
    input logic                                  collect_simt_brx_valid,
    input warp_id_t                              collect_simt_brx_warp,
    input logic                                  collect_sb_drop_valid,
    input warp_id_t                              collect_sb_drop_warp,
    input entry_id_t                             collect_sb_drop_entry
);

  // release only of held instructions
  collect_alloc_release_a :
  assert property (@(posedge clk) disable iff (!rst_n) !(|(alloc & (unit_send | unit_drop))));

  collect_send_valid_a :
  assert property (@(posedge clk) disable iff (!rst_n) !(|(unit_send & ~unit_valid)));

  collect_final_send_a :
  assert property (@(posedge clk) disable iff (!rst_n) !(|(unit_send_final & ~unit_send)));

  collect_drop_onehot_a :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      unit_drop
  ) && !(|(unit_drop & (unit_send | ~unit_valid))));

  // Every squashed instruction that leaves a collector or a dispatch register is reported to the
  // scoreboard in the next cycle with its warp and entry, except a BRX, whose entry the SIMT
  // unit completes.
  logic      leave_any;
  logic      leave_report;
  warp_id_t  leave_warp;
  entry_id_t leave_entry;
  logic      report_q;
  warp_id_t  report_warp_q;
  entry_id_t report_entry_q;

  always_comb begin
    leave_any    = 1'b0;
    leave_report = 1'b0;
    leave_warp   = '0;
    leave_entry  = '0;
    for (int collector = 0; collector < NumCollectors; collector++) begin
      if (unit_drop[collector]) begin
        leave_any    = 1'b1;
        leave_report = unit_info[collector].port != PortCtrl;
        leave_warp   = unit_info[collector].warp;
        leave_entry  = unit_info[collector].entry;
      end
    end
    for (int destination = 0; destination < NumDestinations; destination++) begin
      if (destination_taken[destination]) begin
        leave_any    = 1'b1;
        leave_report = 1'b1;
        leave_warp   = destination_drop_warp[destination];
        leave_entry  = destination_drop_entry[destination];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      report_q <= 1'b0;
      report_warp_q <= '0;
      report_entry_q <= '0;
    end else begin
      report_q <= leave_any && leave_report;
      report_warp_q <= leave_warp;
      report_entry_q <= leave_entry;
    end
  end

  collect_drop_single_a :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({unit_drop, destination_taken}));

  collect_drop_report_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      collect_sb_drop_valid == report_q && (!report_q ||
      collect_sb_drop_warp == report_warp_q && collect_sb_drop_entry == report_entry_q));

  // warp numbers to the scoreboard and the SIMT unit
  collect_drop_warp_range_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      collect_sb_drop_valid |-> 32'(collect_sb_drop_warp) < WarpsPerPartition);

  collect_brx_warp_range_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      collect_simt_brx_valid |-> 32'(collect_simt_brx_warp) < WarpsPerPartition);

  // the free count tracks the collectors exactly
  collect_free_count_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(collect_sched_free_count) == NumCollectors - $countones(
      unit_valid
  ));

  collect_brx_c :
  cover property (@(posedge clk) disable iff (!rst_n) collect_simt_brx_valid);

endmodule

bind orw_collect_release orw_collect_release_chk u_orw_collect_release_chk (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .alloc                   (alloc),
    .unit_valid              (unit_valid),
    .unit_info               (unit_info),
    .unit_send               (unit_send),
    .unit_send_final         (unit_send_final),
    .unit_drop               (unit_drop),
    .destination_taken       (destination_taken),
    .destination_drop_warp   (destination_drop_warp),
    .destination_drop_entry  (destination_drop_entry),
    .collect_sched_free_count(collect_sched_free_count),
    .collect_simt_brx_valid  (collect_simt_brx_valid),
    .collect_simt_brx_warp   (collect_simt_brx_warp),
    .collect_sb_drop_valid   (collect_sb_drop_valid),
    .collect_sb_drop_warp    (collect_sb_drop_warp),
    .collect_sb_drop_entry   (collect_sb_drop_entry)
);
