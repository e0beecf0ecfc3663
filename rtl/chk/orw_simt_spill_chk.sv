module orw_simt_spill_chk
  import orw_pkg::*;
#(
    parameter  int Warps           = WarpsPerPartition,
    parameter  int BlockWords      = 8,
    parameter  int BlockEntries    = 4,
    parameter  int FillIndexWidth  = 1,
    parameter  int StoresPerWarp   = 3,
    localparam int WarpIndexWidth  = $clog2(Warps),
    localparam int StoreCountWidth = $clog2(StoresPerWarp + 1)
) (
    input logic                                               clk,
    input logic                                               rst_n,
    input logic                                               req_free,
    input logic                                               req_free_copy_head_q,
    input logic                                               req_free_copy_addr_q,
    input logic     [    BlockWords-1:0]                      req_free_copy_lane_q,
    input logic                                               req_fill_q,
    input logic     [    BlockWords-1:0]                      req_fill_copy_word_q,
    input logic     [FillIndexWidth-1:0]                      fill_head_q,
    input logic     [  BlockEntries-1:0][ FillIndexWidth-1:0] fill_head_copy_entry_q,
    input logic     [FillIndexWidth-1:0]                      fill_head_copy_top_q,
    input logic                                               use_valid_q,
    input logic                                               use_valid_copy_wdata_q,
    input logic                                               spill_pick_valid,
    input logic     [WarpIndexWidth-1:0]                      spill_pick_index,
    input logic     [         Warps-1:0]                      spill_pick_grant,
    input logic                                               fill_pick_valid,
    input logic     [WarpIndexWidth-1:0]                      fill_pick_index,
    input logic     [         Warps-1:0]                      fill_pick_grant,
    input logic                                               start_spill,
    input logic                                               start_fill_request,
    input logic     [         Warps-1:0]                      spill_want_q,
    input logic     [         Warps-1:0]                      fill_want_q,
    input logic     [         Warps-1:0]                      fill_out_q,
    input logic     [         Warps-1:0]                      warp_kill_q,
    input logic     [         Warps-1:0][StoreCountWidth-1:0] store_count_q,
    input logic                                               simt_arb_req_valid,
    input warp_id_t                                           request_warp,
    input logic                                               wb_simt_fill_valid,
    input warp_id_t                                           response_warp
);

  default clocking cb @(posedge clk);
  endclocking

  // the checker samples the reset synchronously to mask its assertions
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  // register copies hold the value of their source
  req_free_copies_a :
  assert property (req_free_copy_head_q == req_free && req_free_copy_addr_q == req_free &&
                   req_free_copy_lane_q == {BlockWords{req_free}});

  req_fill_copies_a :
  assert property (req_fill_copy_word_q == {BlockWords{req_fill_q}});

  fill_head_copies_a :
  assert property (fill_head_copy_entry_q == {BlockEntries{fill_head_q}} &&
                   fill_head_copy_top_q == fill_head_q);

  use_valid_copies_a :
  assert property (use_valid_copy_wdata_q == use_valid_q);

  // one-hot grants against their index
  spill_grant_a :
  assert property (spill_pick_valid ? spill_pick_grant == Warps'(1) << spill_pick_index :
                                      spill_pick_grant == '0);

  fill_grant_a :
  assert property (fill_pick_valid ? fill_pick_grant == Warps'(1) << fill_pick_index :
                                     fill_pick_grant == '0);

  // per-warp store state
  logic [Warps-1:0] store_none;
  logic [Warps-1:0] store_room;

  always_comb begin
    for (int w = 0; w < Warps; w++) begin
      store_none[w] = store_count_q[w] == '0;
      store_room[w] = int'(store_count_q[w]) < StoresPerWarp;
    end
  end

  // a start names a warp whose request is live, not only the registered pick
  spill_start_live_a :
  assert property (start_spill |-> |(spill_pick_grant & spill_want_q & ~warp_kill_q & store_room));

  fill_start_live_a :
  assert property (start_fill_request |-> |(fill_pick_grant & fill_want_q & ~warp_kill_q));

  // a fill never starts while its warp has a spill store outstanding
  fill_after_stores_a :
  assert property (start_fill_request |-> |(fill_pick_grant & store_none));

  // one fill of a warp at a time, and none beside a spill store of that warp
  fill_single_a :
  assert property (start_fill_request |-> !(|(fill_pick_grant & fill_out_q)));

  fill_alone_a :
  assert property ((fill_out_q & ~store_none) == '0);

  // warp numbers of requests and of the responses to them
  request_warp_range_a :
  assert property (simt_arb_req_valid |-> 32'(request_warp) < Warps);

  response_warp_range_a :
  assert property (wb_simt_fill_valid |-> 32'(response_warp) < Warps);

endmodule

bind orw_simt_spill orw_simt_spill_chk #(
    .Warps         (Warps),
    .BlockWords    (BlockWords),
    .BlockEntries  (BlockEntries),
    .FillIndexWidth(FillIndexWidth),
    .StoresPerWarp (StoresPerWarp)
) u_orw_simt_spill_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .req_free              (req_free),
    .req_free_copy_head_q  (req_free_copy_head_q),
    .req_free_copy_addr_q  (req_free_copy_addr_q),
    .req_free_copy_lane_q  (req_free_copy_lane_q),
    .req_fill_q            (req_fill_q),
    .req_fill_copy_word_q  (req_fill_copy_word_q),
    .fill_head_q           (fill_head_q),
    .fill_head_copy_entry_q(fill_head_copy_entry_q),
    .fill_head_copy_top_q  (fill_head_copy_top_q),
    .use_valid_q           (use_valid_q),
    .use_valid_copy_wdata_q(use_valid_copy_wdata_q),
    .spill_pick_valid      (spill_pick_valid),
    .spill_pick_index      (spill_pick_index),
    .spill_pick_grant      (spill_pick_grant),
    .fill_pick_valid       (fill_pick_valid),
    .fill_pick_index       (fill_pick_index),
    .fill_pick_grant       (fill_pick_grant),
    .start_spill           (start_spill),
    .start_fill_request    (start_fill_request),
    .spill_want_q          (spill_want_q),
    .fill_want_q           (fill_want_q),
    .fill_out_q            (fill_out_q),
    .warp_kill_q           (warp_kill_q),
    .store_count_q         (store_count_q),
    .simt_arb_req_valid    (simt_arb_req_valid),
    .request_warp          (simt_arb_req.tag.warp),
    .wb_simt_fill_valid    (wb_simt_fill_valid),
    .response_warp         (wb_simt_fill.tag.warp)
);
