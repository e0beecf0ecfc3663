module orw_collect_release_chk
  import orw_pkg::*;
  import orw_collect_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic  [NumCollectors-1:0] alloc,
    input logic  [NumCollectors-1:0] unit_valid,
    input logic  [NumCollectors-1:0] unit_send,
    input logic  [NumCollectors-1:0] unit_send_final,
    input logic  [NumCollectors-1:0] unit_drop,
    input logic  [ CollectorWidth:0] collect_sched_free_count,
    input logic                      collect_simt_brx_valid,
    input logic                      collect_sb_drop_valid,
    input port_e                     drop_port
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

  collect_drop_output_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (|unit_drop) && drop_port != PortCtrl |=> collect_sb_drop_valid);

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
    .unit_send               (unit_send),
    .unit_send_final         (unit_send_final),
    .unit_drop               (unit_drop),
    .collect_sched_free_count(collect_sched_free_count),
    .collect_simt_brx_valid  (collect_simt_brx_valid),
    .collect_sb_drop_valid   (collect_sb_drop_valid),
    .drop_port               (drop_port)
);
