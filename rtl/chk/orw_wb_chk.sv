module orw_wb_chk
  import orw_pkg::*;
  import orw_rfcwb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic    alu_result_valid,
    input logic    alu_result_ready,
    input result_t alu_result,
    input logic    fma_result_valid,
    input logic    fma_result_ready,
    input result_t fma_result,
    input logic    sfu_result_valid,
    input logic    sfu_result_ready,
    input result_t sfu_result,
    input logic    media_result_valid,
    input logic    media_result_ready,
    input result_t media_result,
    input logic    lsu_result_valid,
    input logic    lsu_result_ready,
    input result_t lsu_result,

    input logic [ResultBuses-1:0]                 wb_sb_release_valid,
    input tag_t [ResultBuses-1:0]                 wb_sb_release_tag,
    input logic [   NumBanks-1:0][BankGroups-1:0] wb_rf_write_valid,
    input logic [   NumBanks-1:0]                 wb_collect_bank_busy,

    input logic [ResultBuses-1:0] wb_sb_wake_valid,
    input tag_t [ResultBuses-1:0] wb_sb_wake_tag,
    input logic [ResultBuses-1:0] wb_sb_stall_valid,
    input tag_t [ResultBuses-1:0] wb_sb_stall_tag
);

  logic [ResultBuses-1:0] result_valid;
  logic [  ResultBuses:0] result_ready;
  logic                   release_twice;

  assign result_valid = {lsu_result_valid, sfu_result_valid, fma_result_valid, alu_result_valid};
  assign result_ready = {
    lsu_result_ready, media_result_ready, sfu_result_ready, fma_result_ready, alu_result_ready
  };

  // result ports hold their payload until accepted
  wb_alu_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   alu_result_valid && !alu_result_ready |=> alu_result_valid && $stable(
      alu_result
  ));

  wb_fma_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   fma_result_valid && !fma_result_ready |=> fma_result_valid && $stable(
      fma_result
  ));

  wb_sfu_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   sfu_result_valid && !sfu_result_ready |=> sfu_result_valid && $stable(
      sfu_result
  ));

  wb_media_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   media_result_valid && !media_result_ready |=>
                   media_result_valid && $stable(
      media_result
  ));

  wb_lsu_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   lsu_result_valid && !lsu_result_ready |=> lsu_result_valid && $stable(
      lsu_result
  ));

  // no port accepts while in reset
  wb_ready_in_reset_a :
  assert property (@(posedge clk) !rst_n |-> result_ready == '0);

  // collectors see every bank write, and every copy of a bank's enable agrees
  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_copy
    wb_bank_busy_a :
    assert property (@(posedge clk) disable iff (!rst_n)
                     wb_rf_write_valid[bank] == {BankGroups{wb_collect_bank_busy[bank]}});
  end

  // a tag is released by one bus at a time
  always_comb begin
    release_twice = 1'b0;
    for (int bus = 0; bus < ResultBuses; bus++) begin
      for (int other = bus + 1; other < ResultBuses; other++) begin
        if (wb_sb_release_valid[bus] && wb_sb_release_valid[other] &&
            wb_sb_release_tag[bus] == wb_sb_release_tag[other]) begin
          release_twice = 1'b1;
        end
      end
    end
  end

  wb_release_once_a :
  assert property (@(posedge clk) disable iff (!rst_n) !release_twice);

  // traffic seen
  wb_four_bank_writes_c :
  cover property (@(posedge clk) disable iff (!rst_n) &wb_collect_bank_busy);

  wb_all_valid_c :
  cover property (@(posedge clk) disable iff (!rst_n) &result_valid);

  // a woken result is released two cycles later, unless it is reported as stalled then
  for (genvar bus = 0; bus < ResultBuses; bus++) begin : g_wake
    wb_wake_release_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        wb_sb_wake_valid[bus] |-> ##2
        (wb_sb_release_valid[bus] && wb_sb_release_tag[bus] == $past(
        wb_sb_wake_tag[bus], 2
    )) || (wb_sb_stall_valid[bus] && wb_sb_stall_tag[bus] == $past(
        wb_sb_wake_tag[bus], 2
    )));

    wb_wake_c :
    cover property (@(posedge clk) disable iff (!rst_n) wb_sb_wake_valid[bus]);

    wb_wake_stall_c :
    cover property (@(posedge clk) disable iff (!rst_n)
                    wb_sb_wake_valid[bus] ##2 wb_sb_stall_valid[bus]);
  end

endmodule

bind orw_wb orw_wb_chk u_orw_wb_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .alu_result_valid    (alu_result_valid),
    .alu_result_ready    (alu_result_ready),
    .alu_result          (alu_result),
    .fma_result_valid    (fma_result_valid),
    .fma_result_ready    (fma_result_ready),
    .fma_result          (fma_result),
    .sfu_result_valid    (sfu_result_valid),
    .sfu_result_ready    (sfu_result_ready),
    .sfu_result          (sfu_result),
    .media_result_valid  (media_result_valid),
    .media_result_ready  (media_result_ready),
    .media_result        (media_result),
    .lsu_result_valid    (lsu_result_valid),
    .lsu_result_ready    (lsu_result_ready),
    .lsu_result          (lsu_result),
    .wb_sb_release_valid (wb_sb_release_valid),
    .wb_sb_release_tag   (wb_sb_release_tag),
    .wb_rf_write_valid   (wb_rf_write_valid),
    .wb_collect_bank_busy(wb_collect_bank_busy),
    .wb_sb_wake_valid    (wb_sb_wake_valid),
    .wb_sb_wake_tag      (wb_sb_wake_tag),
    .wb_sb_stall_valid   (wb_sb_stall_valid),
    .wb_sb_stall_tag     (wb_sb_stall_tag)
);
