module tb_trap;
  import orw_pkg::*;

  localparam logic [ApbAddrWidth-1:0] WatchdogOffset = 12'h014;

  logic                              clk;
  logic                              rst_n;

  logic                              apb_psel;
  logic                              apb_penable;
  logic                              apb_pwrite;
  logic         [  ApbAddrWidth-1:0] apb_paddr;
  logic         [  ApbDataWidth-1:0] apb_pwdata;
  logic         [ApbDataWidth/8-1:0] apb_pstrb;
  logic         [  ApbDataWidth-1:0] apb_prdata;
  logic                              apb_pready;
  logic                              apb_pslverr;
  logic                              irq;
  ctrl_t                             ctrl;
  logic         [ NumPartitions-1:0] sb_trap_event_valid;
  trap_event_t  [ NumPartitions-1:0] sb_trap_event;
  warp_info_t   [      NumWarps-1:0] warp_info;
  logic         [      NumWarps-1:0] resident;
  logic         [      NumWarps-1:0] bar_wait;
  logic         [      NumWarps-1:0] draining;
  logic         [      NumWarps-1:0] issued;
  part_events_t [ NumPartitions-1:0] part_events;
  logic         [      NumWarps-1:0] trap_warp_kill;
  cause_e       [      NumWarps-1:0] trap_warpctl_cause;
  logic         [      NumWarps-1:0] trap_sb_watchdog;

  orw_trap #(
      .HalfRate(1'b0)
  ) u_trap (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .apb_psel                (apb_psel),
      .apb_penable             (apb_penable),
      .apb_pwrite              (apb_pwrite),
      .apb_paddr               (apb_paddr),
      .apb_pwdata              (apb_pwdata),
      .apb_pstrb               (apb_pstrb),
      .apb_pprot               (3'b000),
      .apb_prdata              (apb_prdata),
      .apb_pready              (apb_pready),
      .apb_pslverr             (apb_pslverr),
      .irq                     (irq),
      .ctrl                    (ctrl),
      .sb_trap_event_valid     (sb_trap_event_valid),
      .sb_trap_event           (sb_trap_event),
      .warpctl_trap_error_valid(1'b0),
      .warpctl_trap_error      ('0),
      .warp_info               (warp_info),
      .warpctl_trap_resident   (resident),
      .warpctl_trap_bar_wait   (bar_wait),
      .warpctl_trap_draining   (draining),
      .part_trap_issued        (issued),
      .part_events             (part_events),
      .arb_event_wait          (1'b0),
      .trap_warp_kill          (trap_warp_kill),
      .trap_warpctl_cause      (trap_warpctl_cause),
      .trap_sb_watchdog        (trap_sb_watchdog)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  // cycle n runs from the n-th rising edge; inputs change at the falling edge
  int cycle;
  int errors;
  int pulses    [NumWarps];
  int last_pulse[NumWarps];

  always @(posedge clk) begin
    for (int w = 0; w < NumWarps; w++) begin
      if (rst_n && trap_sb_watchdog[w]) begin
        pulses[w]++;
        last_pulse[w] = cycle;
      end
    end
    cycle <= cycle + 1;
  end

  task automatic fail(string message);
    errors++;
    if (errors <= 20) $display("tb_trap: cycle %0d: %s", cycle, message);
  endtask

  task automatic step(int count = 1);
    repeat (count) @(negedge clk);
  endtask

  task automatic apb_write(logic [ApbAddrWidth-1:0] address, logic [ApbDataWidth-1:0] data);
    apb_psel   = 1'b1;
    apb_pwrite = 1'b1;
    apb_paddr  = address;
    apb_pwdata = data;
    apb_pstrb  = 4'hF;
    step();
    apb_penable = 1'b1;
    while (!apb_pready) step();
    if (apb_pslverr) fail($sformatf("write of 0x%03h reports an error", address));
    step();
    apb_psel    = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite  = 1'b0;
  endtask

  task automatic clear_pulses();
    for (int w = 0; w < NumWarps; w++) begin
      pulses[w]     = 0;
      last_pulse[w] = -1;
    end
  endtask

  task automatic issue(int warp);
    issued[warp] = 1'b1;
    step();
    issued[warp] = 1'b0;
  endtask

  task automatic expect_pulse(int warp, int count, int at, string name);
    if (pulses[warp] != count || (count != 0 && last_pulse[warp] != at))
      fail($sformatf(
           "%s: warp %0d: %0d watchdog pulses, last in cycle %0d, expected %0d in cycle %0d",
           name,
           warp,
           pulses[warp],
           last_pulse[warp],
           count,
           at
           ));
  endtask

  // the pulse follows WATCHDOG + 1 counted cycles without issue
  function automatic int fire_cycle(int last_issue, int limit);
    return last_issue + limit + 2;
  endfunction

  task automatic idle_after_issue(int warp, int limit);
    int issue_cycle;
    apb_write(WatchdogOffset, limit);
    step(2);
    clear_pulses();
    resident[warp] = 1'b1;
    issue_cycle = cycle;
    issue(warp);
    step(limit + 4);
    expect_pulse(warp, 1, fire_cycle(issue_cycle, limit), $sformatf("limit %0d", limit));
    step(3 * limit);
    expect_pulse(warp, 1, fire_cycle(issue_cycle, limit), $sformatf("limit %0d, once", limit));
    resident[warp] = 1'b0;
    step(2);
  endtask

  initial begin
    int start;
    int issue_cycle;
    int write_cycle;
    int wait_end;

    rst_n               = 1'b0;
    apb_psel            = 1'b0;
    apb_penable         = 1'b0;
    apb_pwrite          = 1'b0;
    apb_paddr           = '0;
    apb_pwdata          = '0;
    apb_pstrb           = '0;
    sb_trap_event_valid = '0;
    sb_trap_event       = '0;
    warp_info           = '0;
    resident            = '0;
    bar_wait            = '0;
    draining            = '0;
    issued              = '0;
    part_events         = '0;
    errors              = 0;
    cycle               = 0;
    clear_pulses();
    step(3);
    rst_n = 1'b1;
    step(3);

    // exact firing cycle for several limits
    idle_after_issue(3, 16);
    idle_after_issue(29, 5);
    idle_after_issue(47, 37);
    idle_after_issue(0, 1);

    // a resident warp that never issued counts from its first resident cycle
    apb_write(WatchdogOffset, 12);
    step(2);
    clear_pulses();
    start = cycle;
    resident[8] = 1'b1;
    step(20);
    expect_pulse(8, 1, start + 13, "never issued");
    resident[8] = 1'b0;
    step(2);

    // an issue in the last counted cycle restarts the count
    clear_pulses();
    resident[30] = 1'b1;
    step(2);
    issue_cycle = cycle;
    issue(30);
    step(11);
    issue_cycle = cycle;
    issue(30);
    step(8);
    expect_pulse(30, 0, 0, "issue restarts the count");
    step(10);
    expect_pulse(30, 1, fire_cycle(issue_cycle, 12), "issue restarts the count");
    resident[30] = 1'b0;
    step(2);

    // no count while waiting at a barrier, while draining, or once killed
    clear_pulses();
    resident[12:10] = 3'b111;
    issue(10);
    issue(11);
    issue(12);
    bar_wait[10] = 1'b1;
    draining[11] = 1'b1;
    sb_trap_event_valid[0] = 1'b1;
    sb_trap_event[0] = '{warp: warp_id_t'(12), pc: '0, cause: CausePoison, mask: '1};
    step();
    sb_trap_event_valid = '0;
    step(2);
    if (!trap_warp_kill[12]) fail("warp 12 not killed by its trap event");
    step(60);
    expect_pulse(10, 0, 0, "waiting at a barrier");
    expect_pulse(11, 0, 0, "draining");
    expect_pulse(12, 0, 0, "killed");
    resident[12:11] = 2'b00;
    draining[11] = 1'b0;
    wait_end = cycle - 1;
    bar_wait[10] = 1'b0;
    step(16);
    expect_pulse(10, 1, wait_end + 12 + 2, "after a barrier wait");
    resident[10] = 1'b0;
    step(2);
    if (trap_warp_kill[12]) fail("warp 12 still killed after it left residence");

    // a new limit applies to the count in progress
    apb_write(WatchdogOffset, 200);
    step(2);
    clear_pulses();
    resident[20] = 1'b1;
    issue(20);
    step(40);
    if (pulses[20] != 0) fail("limit 200: fired after 40 cycles");
    write_cycle = cycle;
    apb_write(WatchdogOffset, 20);
    step(5);
    if (pulses[20] != 1 || last_pulse[20] < write_cycle || last_pulse[20] > write_cycle + 4)
      fail($sformatf(
           "lowered limit: %0d pulses, last in cycle %0d, write started in cycle %0d",
           pulses[20],
           last_pulse[20],
           write_cycle
           ));
    resident[20] = 1'b0;
    step(4);

    if (errors != 0) begin
      $display("tb_trap: FAIL with %0d errors", errors);
      $fatal(1);
    end
    $display("tb_trap: PASS (%0d cycles)", cycle);
    $finish;
  end

  initial begin
    #200000;
    $display("tb_trap: FAIL, cycle limit reached");
    $fatal(1);
  end
endmodule
