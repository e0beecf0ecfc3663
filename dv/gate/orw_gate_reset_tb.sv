`timescale 1ps / 1ps

module orw_gate_reset_tb;
  import orw_pkg::*;

  localparam int ClockPeriod = 2600;
  localparam int ResetCycles = 4;
  localparam int RunCycles = 64;

  logic                                                  clk = 1'b0;
  logic                                                  rst_n = 1'bx;

  logic          [ NumPartitions-1:0]                    icache_arvalid;
  logic          [ NumPartitions-1:0]                    icache_arready;
  logic          [ NumPartitions-1:0][   AxiIdWidth-1:0] icache_arid;
  logic          [ NumPartitions-1:0][    AddrWidth-1:0] icache_araddr;
  logic          [ NumPartitions-1:0][  AxiLenWidth-1:0] icache_arlen;
  logic          [ NumPartitions-1:0][ AxiSizeWidth-1:0] icache_arsize;
  logic          [ NumPartitions-1:0][AxiBurstWidth-1:0] icache_arburst;
  logic          [ NumPartitions-1:0]                    icache_rvalid;
  logic          [ NumPartitions-1:0]                    icache_rready;
  logic          [ NumPartitions-1:0][   AxiIdWidth-1:0] icache_rid;
  logic          [ NumPartitions-1:0][ AxiDataWidth-1:0] icache_rdata;
  logic          [ NumPartitions-1:0][ AxiRespWidth-1:0] icache_rresp;
  logic          [ NumPartitions-1:0]                    icache_rlast;

  logic                                                  launch_valid;
  logic                                                  launch_ready;
  launch_t                                               launch;
  logic                                                  exit_valid;
  logic                                                  exit_ready;
  exit_t                                                 exit_record;
  logic          [      NumWarps-1:0]                    warp_free;
  logic          [   NumBarriers-1:0]                    barrier_free;

  logic          [ NumPartitions-1:0]                    alu_dispatch_valid;
  logic          [ NumPartitions-1:0]                    alu_dispatch_ready;
  dispatch_t     [ NumPartitions-1:0]                    alu_dispatch;
  logic          [ NumPartitions-1:0]                    fma_dispatch_valid;
  logic          [ NumPartitions-1:0]                    fma_dispatch_ready;
  dispatch_t     [ NumPartitions-1:0]                    fma_dispatch;
  logic          [ NumPartitions-1:0]                    alu_result_valid;
  logic          [ NumPartitions-1:0]                    alu_result_ready;
  result_t       [ NumPartitions-1:0]                    alu_result;
  logic          [ NumPartitions-1:0]                    fma_result_valid;
  logic          [ NumPartitions-1:0]                    fma_result_ready;
  result_t       [ NumPartitions-1:0]                    fma_result;

  logic                                                  sfu_dispatch_valid;
  logic                                                  sfu_dispatch_ready;
  dispatch_t                                             sfu_dispatch;
  logic                                                  lsu_dispatch_valid;
  logic                                                  lsu_dispatch_ready;
  dispatch_t                                             lsu_dispatch;
  logic                                                  media_dispatch_valid;
  logic                                                  media_dispatch_ready;
  dispatch_t                                             media_dispatch;
  logic                                                  sfu_result_valid;
  logic                                                  sfu_result_ready;
  result_t                                               sfu_result;
  logic                                                  lsu_result_valid;
  logic                                                  lsu_result_ready;
  result_t                                               lsu_result;
  logic                                                  media_result_valid;
  logic                                                  media_result_ready;
  result_t                                               media_result;
  logic          [ NumPartitions-1:0]                    lsu_warp_done_valid;
  warp_id_t      [ NumPartitions-1:0]                    lsu_warp_done;

  logic                                                  apb_psel;
  logic                                                  apb_penable;
  logic                                                  apb_pwrite;
  logic          [  ApbAddrWidth-1:0]                    apb_paddr;
  logic          [  ApbDataWidth-1:0]                    apb_pwdata;
  logic          [ApbDataWidth/8-1:0]                    apb_pstrb;
  logic          [               2:0]                    apb_pprot;
  logic          [  ApbDataWidth-1:0]                    apb_prdata;
  logic                                                  apb_pready;
  logic                                                  apb_pslverr;

  logic          [ NumPartitions-1:0]                    trace_issue_valid;
  trace_issue_t  [ NumPartitions-1:0]                    trace_issue;
  logic          [ NumPartitions-1:0]                    trace_stall_valid;
  stall_reason_e [ NumPartitions-1:0]                    trace_stall;
  logic          [ NumPartitions-1:0]                    trace_retire_valid;
  trace_retire_t [ NumPartitions-1:0]                    trace_retire;
  logic                                                  irq;

  orw_top u_top (
      .clk                 (clk),
      .rst_n               (rst_n),
      .icache_arvalid      (icache_arvalid),
      .icache_arready      (icache_arready),
      .icache_arid         (icache_arid),
      .icache_araddr       (icache_araddr),
      .icache_arlen        (icache_arlen),
      .icache_arsize       (icache_arsize),
      .icache_arburst      (icache_arburst),
      .icache_rvalid       (icache_rvalid),
      .icache_rready       (icache_rready),
      .icache_rid          (icache_rid),
      .icache_rdata        (icache_rdata),
      .icache_rresp        (icache_rresp),
      .icache_rlast        (icache_rlast),
      .launch_valid        (launch_valid),
      .launch_ready        (launch_ready),
      .launch              (launch),
      .exit_valid          (exit_valid),
      .exit_ready          (exit_ready),
      .exit                (exit_record),
      .warp_free           (warp_free),
      .barrier_free        (barrier_free),
      .alu_dispatch_valid  (alu_dispatch_valid),
      .alu_dispatch_ready  (alu_dispatch_ready),
      .alu_dispatch        (alu_dispatch),
      .fma_dispatch_valid  (fma_dispatch_valid),
      .fma_dispatch_ready  (fma_dispatch_ready),
      .fma_dispatch        (fma_dispatch),
      .alu_result_valid    (alu_result_valid),
      .alu_result_ready    (alu_result_ready),
      .alu_result          (alu_result),
      .fma_result_valid    (fma_result_valid),
      .fma_result_ready    (fma_result_ready),
      .fma_result          (fma_result),
      .sfu_dispatch_valid  (sfu_dispatch_valid),
      .sfu_dispatch_ready  (sfu_dispatch_ready),
      .sfu_dispatch        (sfu_dispatch),
      .lsu_dispatch_valid  (lsu_dispatch_valid),
      .lsu_dispatch_ready  (lsu_dispatch_ready),
      .lsu_dispatch        (lsu_dispatch),
      .media_dispatch_valid(media_dispatch_valid),
      .media_dispatch_ready(media_dispatch_ready),
      .media_dispatch      (media_dispatch),
      .sfu_result_valid    (sfu_result_valid),
      .sfu_result_ready    (sfu_result_ready),
      .sfu_result          (sfu_result),
      .lsu_warp_done_valid (lsu_warp_done_valid),
      .lsu_warp_done       (lsu_warp_done),
      .lsu_result_valid    (lsu_result_valid),
      .lsu_result_ready    (lsu_result_ready),
      .lsu_result          (lsu_result),
      .media_result_valid  (media_result_valid),
      .media_result_ready  (media_result_ready),
      .media_result        (media_result),
      .apb_psel            (apb_psel),
      .apb_penable         (apb_penable),
      .apb_pwrite          (apb_pwrite),
      .apb_paddr           (apb_paddr),
      .apb_pwdata          (apb_pwdata),
      .apb_pstrb           (apb_pstrb),
      .apb_pprot           (apb_pprot),
      .apb_prdata          (apb_prdata),
      .apb_pready          (apb_pready),
      .apb_pslverr         (apb_pslverr),
      .trace_issue_valid   (trace_issue_valid),
      .trace_issue         (trace_issue),
      .trace_stall_valid   (trace_stall_valid),
      .trace_stall         (trace_stall),
      .trace_retire_valid  (trace_retire_valid),
      .trace_retire        (trace_retire),
      .irq                 (irq)
  );

  always #(ClockPeriod / 2) clk = ~clk;

  // valids held low and readies high, with every payload unknown
  initial begin
    icache_arready = '1;
    icache_rvalid = '0;
    icache_rid = 'x;
    icache_rdata = 'x;
    icache_rresp = 'x;
    icache_rlast = 'x;
    launch_valid = 1'b0;
    launch = 'x;
    exit_ready = 1'b1;
    alu_dispatch_ready = '1;
    fma_dispatch_ready = '1;
    sfu_dispatch_ready = 1'b1;
    lsu_dispatch_ready = 1'b1;
    media_dispatch_ready = 1'b1;
    alu_result_valid = '0;
    alu_result = 'x;
    fma_result_valid = '0;
    fma_result = 'x;
    sfu_result_valid = 1'b0;
    sfu_result = 'x;
    lsu_result_valid = 1'b0;
    lsu_result = 'x;
    media_result_valid = 1'b0;
    media_result = 'x;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite = 1'bx;
    apb_paddr = 'x;
    apb_pwdata = 'x;
    apb_pstrb = 'x;
    apb_pprot = 'x;
  end

  int errors = 0;
  bit reported[string];

  // an output is reported once in reset and once after, at the first cycle it fails
  function automatic void expect_value(string name, logic [63:0] value, int width, bit in_reset,
                                       int cycle);
    logic [63:0] used = value & ((64'd1 << width) - 64'd1);
    string bits = "";
    string key = {in_reset ? "reset " : "", name};
    if (reported.exists(key)) return;
    if (in_reset ? used !== '0 : $isunknown(used)) begin
      for (int bit_index = width - 1; bit_index >= 0; bit_index--)
      bits = {bits, $sformatf("%b", value[bit_index])};
      reported[key] = 1'b1;
      errors++;
      $error("%s cycle %0d: %s is %s", in_reset ? "reset" : "after reset", cycle, name, bits);
    end
  endfunction

  `define ORW_EXPECT(signal) expect_value(`"signal`", 64'(signal), $bits(signal), in_reset, cycle)

  // valid and ready outputs
  function automatic void check_handshakes(bit in_reset, int cycle);
    `ORW_EXPECT(icache_arvalid);
    `ORW_EXPECT(icache_rready);
    `ORW_EXPECT(launch_ready);
    `ORW_EXPECT(exit_valid);
    `ORW_EXPECT(alu_dispatch_valid);
    `ORW_EXPECT(fma_dispatch_valid);
    `ORW_EXPECT(sfu_dispatch_valid);
    `ORW_EXPECT(lsu_dispatch_valid);
    `ORW_EXPECT(media_dispatch_valid);
    `ORW_EXPECT(lsu_warp_done_valid);
    `ORW_EXPECT(alu_result_ready);
    `ORW_EXPECT(fma_result_ready);
    `ORW_EXPECT(sfu_result_ready);
    `ORW_EXPECT(lsu_result_ready);
    `ORW_EXPECT(media_result_ready);
    `ORW_EXPECT(apb_pready);
    `ORW_EXPECT(trace_issue_valid);
    `ORW_EXPECT(trace_stall_valid);
    `ORW_EXPECT(trace_retire_valid);
  endfunction

  // other control outputs
  function automatic void check_controls(bit in_reset, int cycle);
    `ORW_EXPECT(apb_pslverr);
    `ORW_EXPECT(warp_free);
    `ORW_EXPECT(barrier_free);
    `ORW_EXPECT(irq);
  endfunction

  `undef ORW_EXPECT

  // unknown start, reset, then idle cycles
  initial begin
    #1 rst_n = 1'b0;
    for (int cycle = 1; cycle <= ResetCycles; cycle++) begin
      @(negedge clk);
      check_handshakes(1'b1, cycle);
    end

    @(posedge clk);
    #(ClockPeriod / 8) rst_n = 1'b1;
    for (int cycle = 1; cycle <= RunCycles; cycle++) begin
      @(negedge clk);
      check_handshakes(1'b0, cycle);
      check_controls(1'b0, cycle);
    end

    if (errors != 0) $fatal(1, "%0d outputs failed", errors);
    $display(
        "PASS: every valid and ready low in %0d reset cycles, every control output known in %0d cycles after",
        ResetCycles, RunCycles);
    $finish;
  end

endmodule
