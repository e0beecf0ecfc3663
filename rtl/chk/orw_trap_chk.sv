module orw_trap_chk
  import orw_pkg::*;
#(
    parameter int Sources = NumPartitions + 1,
    parameter int CountWidth = $clog2(ErrorQueueDepth) + 1,
    parameter logic [ApbAddrWidth-1:0] PopOffset = '0
) (
    input logic clk,
    input logic rst_n,

    input logic                    apb_write,
    input logic [ApbAddrWidth-1:0] apb_paddr,
    input logic                    queue_pop_request_q,
    input logic                    queue_pop,
    input logic [  CountWidth-1:0] queue_count_q,
    input logic [     Sources-1:0] record_in_valid
);

  // the pop is decoded a cycle ahead of its access, so a transfer that breaks apb4 (an access
  // without its setup, or a setup that is dropped) fails here
  trap_pop_setup_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_pop_request_q == (apb_write && apb_paddr == PopOffset));

  trap_pop_full_arrival_c :
  cover property (@(posedge clk) disable iff (!rst_n)
      queue_pop && queue_count_q == CountWidth'(ErrorQueueDepth) && record_in_valid != '0);

endmodule

bind orw_trap orw_trap_chk #(
    .Sources  (Sources),
    .PopOffset(RegErrqPop)
) u_orw_trap_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .apb_write          (apb_write),
    .apb_paddr          (apb_paddr),
    .queue_pop_request_q(queue_pop_request_q),
    .queue_pop          (queue_pop),
    .queue_count_q      (queue_count_q),
    .record_in_valid    (record_in_valid)
);
