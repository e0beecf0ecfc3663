module orw_decode_chk
  import orw_pkg::*;
  import orw_front_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                                                   fetch_decode_valid,
    input logic                                                   fetch_decode_fault,
    input warp_id_t                                               fetch_decode_warp,
    input logic                                                   decode_fetch_credit_valid,
    input warp_id_t                                               decode_fetch_credit_warp,
    input logic                                                   sched_decode_pop_valid,
    input warp_id_t                                               sched_decode_pop_warp,
    input logic     [WarpsPerPartition-1:0]                       decode_sched_head_valid,
    input inst_t    [WarpsPerPartition-1:0]                       decode_sched_head,
    input logic     [WarpsPerPartition-1:0]                       flush,
    input logic     [WarpsPerPartition-1:0]                       pop,
    input logic     [WarpsPerPartition-1:0]                       write,
    input logic     [WarpsPerPartition-1:0][BufferCountWidth-1:0] buffer_count_q,
    input logic     [ BufferCountWidth-1:0]                       incoming_count
);

  localparam int W = WarpsPerPartition;

  // the lint tool counts the reset in disable iff as a synchronous use of the async reset
  /* verilator lint_off SYNCASYNCNET */

  // pops only of a head
  pop_head_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_decode_pop_valid && !flush[sched_decode_pop_warp] |->
    decode_sched_head_valid[sched_decode_pop_warp]);

  // warp numbers from fetch and back to it
  fetch_warp_range_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    fetch_decode_valid |-> 32'(fetch_decode_warp) < W);

  credit_warp_range_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    decode_fetch_credit_valid |-> 32'(decode_fetch_credit_warp) < W);

  incoming_count_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    fetch_decode_valid |-> incoming_count inside {1, 2});

  for (genvar w = 0; w < W; w++) begin : g_warp
    // the credits of fetch keep the buffer from overflowing
    no_overflow_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      write[w] |-> 32'(buffer_count_q[w]) - 32'(pop[w]) + 32'(incoming_count) <= BufferEntries);

    count_bound_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      buffer_count_q[w] <= BufferCountWidth'(BufferEntries));

    head_stable_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      decode_sched_head_valid[w] && !pop[w] && !flush[w] |=>
      decode_sched_head_valid[w] && $stable(
        decode_sched_head[w]
    ));

    full_c :
    cover property (@(posedge clk) disable iff (!rst_n)
      buffer_count_q[w] == BufferCountWidth'(BufferEntries));
  end

  pop_and_write_c :
  cover property (@(posedge clk) disable iff (!rst_n) |(pop & write));

  fault_entry_c :
  cover property (@(posedge clk) disable iff (!rst_n) fetch_decode_valid && fetch_decode_fault);

endmodule

bind orw_decode orw_decode_chk u_orw_decode_chk (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .fetch_decode_valid       (fetch_decode_valid),
    .fetch_decode_fault       (fetch_decode_packet.fault),
    .fetch_decode_warp        (fetch_decode_packet.warp),
    .decode_fetch_credit_valid(decode_fetch_credit_valid),
    .decode_fetch_credit_warp (decode_fetch_credit_warp),
    .sched_decode_pop_valid   (sched_decode_pop_valid),
    .sched_decode_pop_warp    (sched_decode_pop_warp),
    .decode_sched_head_valid  (decode_sched_head_valid),
    .decode_sched_head        (decode_sched_head),
    .flush                    (flush),
    .pop                      (pop),
    .write                    (write),
    .buffer_count_q           (buffer_count_q),
    .incoming_count           (incoming_count)
);
