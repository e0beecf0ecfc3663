module tb_warpctl;
  import orw_pkg::*;

  logic                              clk;
  logic                              rst_n;

  ctrl_t                             ctrl;
  logic                              launch_valid;
  logic                              launch_ready;
  launch_t                           launch;
  logic                              exit_valid;
  logic                              exit_ready;
  exit_t                             exit_record;
  logic          [     NumWarps-1:0] warp_free;
  logic          [  NumBarriers-1:0] barrier_free;
  logic                              warpctl_launch_valid;
  launch_t                           warpctl_launch;
  warp_info_t    [     NumWarps-1:0] warp_info;
  logic          [     NumWarps-1:0] warpctl_part_ended;
  logic          [NumPartitions-1:0] arrive_valid;
  warp_id_t      [NumPartitions-1:0] arrive_warp;
  logic          [NumPartitions-1:0] exit_event_valid;
  warp_id_t      [NumPartitions-1:0] exit_event_warp;
  logic          [     NumWarps-1:0] drained;
  logic          [     NumWarps-1:0] release_pulse;
  logic          [     NumWarps-1:0] timeout_pulse;
  logic          [     NumWarps-1:0] kill;
  cause_e        [     NumWarps-1:0] kill_cause;
  logic                              error_valid;
  error_record_t                     error_record;
  logic          [     NumWarps-1:0] resident;
  logic          [     NumWarps-1:0] bar_wait;
  logic          [     NumWarps-1:0] draining;
  logic          [NumPartitions-1:0] lsu_warp_done_valid;
  warp_id_t      [NumPartitions-1:0] lsu_warp_done;

  orw_warpctl u_warpctl (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .ctrl                         (ctrl),
      .launch_valid                 (launch_valid),
      .launch_ready                 (launch_ready),
      .launch                       (launch),
      .exit_valid                   (exit_valid),
      .exit_ready                   (exit_ready),
      .exit                         (exit_record),
      .warp_free                    (warp_free),
      .barrier_free                 (barrier_free),
      .lsu_warp_done_valid          (lsu_warp_done_valid),
      .lsu_warp_done                (lsu_warp_done),
      .warpctl_launch_valid         (warpctl_launch_valid),
      .warpctl_launch               (warpctl_launch),
      .warp_info                    (warp_info),
      .warpctl_part_ended           (warpctl_part_ended),
      .simt_warpctl_bar_arrive_valid(arrive_valid),
      .simt_warpctl_bar_arrive_warp (arrive_warp),
      .simt_warpctl_exit_valid      (exit_event_valid),
      .simt_warpctl_exit_warp       (exit_event_warp),
      .part_warpctl_drained         (drained),
      .warpctl_simt_bar_release     (release_pulse),
      .warpctl_simt_bar_timeout     (timeout_pulse),
      .trap_warpctl_kill            (kill),
      .trap_warpctl_cause           (kill_cause),
      .warpctl_trap_error_valid     (error_valid),
      .warpctl_trap_error           (error_record),
      .warpctl_trap_resident        (resident),
      .warpctl_trap_bar_wait        (bar_wait),
      .warpctl_trap_draining        (draining)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  // cycle n runs from the n-th rising edge; inputs change at the falling edge
  int                                cycle;
  int                                errors;
  int                                releases           [NumWarps];
  int                                last_release       [NumWarps];
  int                                timeouts           [NumWarps];
  int                                last_timeout       [NumWarps];
  int                                exits              [NumWarps];
  int                                exit_cycle         [NumWarps];
  int                                free_cycle         [NumWarps];
  int                                launched           [NumWarps];
  int                                launch_errors;
  int                                error_records;
  int                                refused;
  error_record_t                     last_error;
  int                                last_error_cycle;
  exit_t                             last_exit          [NumWarps];
  logic          [     NumWarps-1:0] free_before;
  int                                done_pulses;
  int                                accepted_exits;
  logic          [NumPartitions-1:0] done_expected;
  warp_id_t                          done_expected_warp;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int w = 0; w < NumWarps; w++) begin
        if (release_pulse[w]) begin
          releases[w]++;
          last_release[w] = cycle;
        end
        if (timeout_pulse[w]) begin
          timeouts[w]++;
          last_timeout[w] = cycle;
        end
        if (warp_free[w] && !free_before[w]) free_cycle[w] = cycle;
      end
      if (exit_valid && exit_ready) begin
        exits[exit_record.warp]++;
        accepted_exits++;
        exit_cycle[exit_record.warp] = cycle;
        last_exit[exit_record.warp]  = exit_record;
      end
      if (warpctl_launch_valid) launched[warpctl_launch.warp]++;
      if (error_valid) begin
        launch_errors++;
        error_records++;
        last_error       = error_record;
        last_error_cycle = cycle;
      end

      // the lsu pulse comes exactly in the cycle after each accepted exit record
      if (lsu_warp_done_valid != done_expected)
        fail($sformatf("lsu done pulse %b, expected %b", lsu_warp_done_valid, done_expected));
      for (int p = 0; p < NumPartitions; p++) begin
        if (lsu_warp_done_valid[p] && lsu_warp_done[p] != done_expected_warp)
          fail($sformatf(
               "lsu done pulse names warp %0d, expected %0d", lsu_warp_done[p], done_expected_warp
               ));
      end
      done_pulses += $countones(lsu_warp_done_valid);
    end else if (|lsu_warp_done_valid) begin
      fail("lsu done pulse during reset");
    end
    done_expected = '0;
    if (rst_n && exit_valid && exit_ready) begin
      done_expected[exit_record.warp/WarpsPerPartition] = 1'b1;
      done_expected_warp = warp_id_t'(exit_record.warp % WarpsPerPartition);
    end
    free_before = warp_free;
    cycle <= cycle + 1;
  end

  task automatic fail(string message);
    errors++;
    if (errors <= 20) $display("tb_warpctl: cycle %0d: %s", cycle, message);
  endtask

  task automatic step(int count = 1);
    repeat (count) @(negedge clk);
  endtask

  task automatic clear_counts();
    for (int w = 0; w < NumWarps; w++) begin
      releases[w]     = 0;
      last_release[w] = -1;
      timeouts[w]     = 0;
      last_timeout[w] = -1;
      exits[w]        = 0;
      launched[w]     = 0;
    end
    launch_errors = 0;
  endtask

  function automatic launch_t launch_for(int warp, int cta, int barrier, int cta_warps);
    launch_t request;
    request           = '0;
    request.warp      = global_warp_t'(warp);
    request.cta       = cta;
    request.barrier   = barrier;
    request.cta_warps = cta_warps;
    request.start_pc  = 32'h100;
    request.mask      = '1;
    request.reg_count = 16;
    return request;
  endfunction

  task automatic start_warp(int warp, int cta, int barrier, int cta_warps);
    int accepted_before;
    int errors_before;
    accepted_before = launched[warp];
    errors_before   = launch_errors;
    launch          = launch_for(warp, cta, barrier, cta_warps);
    launch_valid    = 1'b1;
    while (!launch_ready) step();
    step();
    launch_valid = 1'b0;
    step(2);
    if (launched[warp] != accepted_before + 1 || launch_errors != errors_before)
      fail($sformatf(
           "launch of warp %0d into CTA %0d: accepted %0d times, %0d errors",
           warp,
           cta,
           launched[warp] - accepted_before,
           launch_errors - errors_before
           ));
    if (!resident[warp]) fail($sformatf("warp %0d not resident after its launch", warp));
  endtask

  function automatic string describe(error_record_t record);
    return $sformatf(
        "{warp %0d, CTA %0d, PC 0x%08h, cause %0d, mask 0x%08h}",
        record.warp,
        record.cta,
        record.pc,
        record.cause,
        record.mask
    );
  endfunction

  // a failed launch is accepted, changes no slot or barrier and sends one error record two cycles
  // after its handshake
  task automatic refuse(launch_t request, string name);
    int            accepted_before;
    int            records_before;
    int            handshake;
    logic          was_resident;
    logic          was_free;
    warp_info_t    info_before;
    error_record_t expected;
    string         seen;
    accepted_before = launched[request.warp];
    records_before = error_records;
    was_resident = resident[request.warp];
    was_free = barrier_free[request.barrier];
    info_before = warp_info[request.warp];
    expected = '{
        warp: request.warp,
        cta: request.cta,
        pc: request.start_pc,
        cause: CauseLaunchError,
        mask: request.mask
    };
    launch = request;
    launch_valid = 1'b1;
    while (!launch_ready) step();
    handshake = cycle;
    step();
    launch_valid = 1'b0;
    step(3);
    refused++;

    if (error_records != records_before + 1)
      fail($sformatf("%s: %0d error records", name, error_records - records_before));
    else if (last_error_cycle != handshake + 2 || last_error !== expected) begin
      seen = describe(last_error);
      fail($sformatf(
           "%s: error record %s in cycle %0d, expected %s in cycle %0d",
           name,
           seen,
           last_error_cycle,
           describe(
               expected
           ),
           handshake + 2
           ));
    end
    if (launched[request.warp] != accepted_before) fail($sformatf("%s: launch accepted", name));
    if (resident[request.warp] != was_resident || warp_info[request.warp] !== info_before)
      fail($sformatf("%s: slot %0d changed", name, request.warp));
    if (barrier_free[request.barrier] != was_free)
      fail($sformatf("%s: barrier %0d changed", name, request.barrier));
  endtask

  task automatic arrive(int warp);
    arrive_valid[warp/WarpsPerPartition] = 1'b1;
    arrive_warp[warp/WarpsPerPartition]  = warp_id_t'(warp % WarpsPerPartition);
    step();
    arrive_valid = '0;
  endtask

  task automatic end_warp(int warp);
    exit_event_valid[warp/WarpsPerPartition] = 1'b1;
    exit_event_warp[warp/WarpsPerPartition]  = warp_id_t'(warp % WarpsPerPartition);
    step();
    exit_event_valid = '0;
  endtask

  // waits for the exit record of a warp and checks that the slot is free in the cycle after it
  task automatic wait_exit(int warp, logic trapped, cause_e cause);
    int limit;
    limit = cycle + 20;
    while (exits[warp] == 0 && cycle < limit) step();
    step();
    if (exits[warp] != 1) fail($sformatf("warp %0d: %0d exit records", warp, exits[warp]));
    else begin
      if (last_exit[warp].trapped != trapped || (trapped && last_exit[warp].cause != cause))
        fail($sformatf(
             "warp %0d: exit record trapped %0b cause %0d",
             warp,
             last_exit[warp].trapped,
             last_exit[warp].cause
             ));
      if (free_cycle[warp] != exit_cycle[warp] + 1)
        fail($sformatf(
             "warp %0d: record accepted in cycle %0d, slot free in cycle %0d",
             warp,
             exit_cycle[warp],
             free_cycle[warp]
             ));
    end
    kill[warp] = 1'b0;
  endtask

  task automatic expect_release(int warp, int count, int at, string name);
    if (releases[warp] != count || (count != 0 && last_release[warp] != at))
      fail($sformatf(
           "%s: warp %0d: %0d releases, last in cycle %0d, expected %0d in cycle %0d",
           name,
           warp,
           releases[warp],
           last_release[warp],
           count,
           at
           ));
  endtask

  task automatic expect_timeout(int warp, int count, int at, string name);
    if (timeouts[warp] != count || (count != 0 && last_timeout[warp] != at))
      fail($sformatf(
           "%s: warp %0d: %0d timeouts, last in cycle %0d, expected %0d in cycle %0d",
           name,
           warp,
           timeouts[warp],
           last_timeout[warp],
           count,
           at
           ));
  endtask

  // release in the second cycle after the arrival that completes the barrier
  localparam int ReleaseDelay = 2;

  // earliest exit record after the end of a drained warp, and after a drain report that rises late
  localparam int EndExitDelay = 6;
  localparam int DrainExitDelay = 5;

  // waits for exit_valid and checks the cycle in which it rises
  task automatic expect_exit_valid(int at, string name);
    while (!exit_valid && cycle < at + 20) step();
    if (!exit_valid) fail($sformatf("%s: no exit record by cycle %0d", name, cycle));
    else if (cycle != at)
      fail($sformatf("%s: exit record in cycle %0d, expected in cycle %0d", name, cycle, at));
  endtask

  function automatic int timeout_cycle(int first_arrival, int timeout);
    return first_arrival + timeout + 2;
  endfunction

  task automatic timeout_case(int warp, int other, int barrier, int timeout);
    int arrival;
    ctrl.barrier_timeout = timeout;
    clear_counts();
    start_warp(warp, 100 + barrier, barrier, 2);
    start_warp(other, 100 + barrier, barrier, 2);
    step(3);
    arrival = cycle;
    arrive(warp);
    if (!bar_wait[warp]) fail($sformatf("warp %0d not waiting after its arrival", warp));
    step(timeout + 4);
    expect_timeout(warp, 1, timeout_cycle(arrival, timeout), $sformatf("timeout %0d", timeout));
    expect_timeout(other, 0, 0, $sformatf("timeout %0d, not arrived", timeout));
    expect_release(warp, 0, 0, $sformatf("timeout %0d", timeout));

    // the trap unit kills the waiting warp, and the other one exits
    kill[warp] = 1'b1;
    kill_cause[warp] = CauseBarrierTimeout;
    wait_exit(warp, 1'b1, CauseBarrierTimeout);
    end_warp(other);
    wait_exit(other, 1'b0, CauseNone);
    step(2);
    expect_timeout(warp, 1, timeout_cycle(arrival, timeout), $sformatf("timeout %0d, once", timeout
                   ));
    if (!barrier_free[barrier])
      fail($sformatf("barrier %0d not free after its CTA ended", barrier));
  endtask

  initial begin
    int      arrival;
    int      last_arrival;
    int      ended;
    int      resumed;
    int      records_before;
    launch_t request;

    rst_n            = 1'b0;
    ctrl             = '0;
    launch_valid     = 1'b0;
    launch           = '0;
    exit_ready       = 1'b1;
    arrive_valid     = '0;
    arrive_warp      = '0;
    exit_event_valid = '0;
    exit_event_warp  = '0;
    drained          = '1;
    kill             = '0;
    kill_cause       = '{default: CauseNone};
    errors           = 0;
    error_records    = 0;
    refused          = 0;
    last_error_cycle = -1;
    done_pulses      = 0;
    accepted_exits   = 0;
    done_expected    = '0;
    cycle            = 0;
    free_before      = '0;
    for (int w = 0; w < NumWarps; w++) free_cycle[w] = -1;
    clear_counts();
    step(3);
    rst_n = 1'b1;
    step(3);

    // no error record out of reset
    if (error_records != 0)
      fail($sformatf("reset: %0d error records without a launch", error_records));

    // release of a two-warp CTA, one warp per partition
    ctrl.barrier_timeout = 24'd1000;
    clear_counts();
    start_warp(0, 1, 1, 2);
    start_warp(24, 1, 1, 2);
    arrive(0);
    step(4);
    if (!bar_wait[0] || bar_wait[24]) fail("release: waiting flags after the first arrival");
    last_arrival = cycle;
    arrive(24);
    step(3);
    expect_release(0, 1, last_arrival + ReleaseDelay, "release");
    expect_release(24, 1, last_arrival + ReleaseDelay, "release");
    if (bar_wait[0] || bar_wait[24]) fail("release: still waiting after the release");
    end_warp(0);
    end_warp(24);
    wait_exit(0, 1'b0, CauseNone);
    wait_exit(24, 1'b0, CauseNone);
    step(2);
    if (!barrier_free[1]) fail("barrier 1 not free after its CTA ended");

    // exact timeout cycle for several limits
    timeout_case(1, 25, 2, 20);
    timeout_case(47, 2, 5, 7);
    timeout_case(13, 14, 6, 33);

    // the release wins over a timeout in the same cycle
    ctrl.barrier_timeout = 24'd20;
    clear_counts();
    start_warp(2, 3, 3, 2);
    start_warp(26, 3, 3, 2);
    step(2);
    arrival = cycle;
    arrive(2);
    step(timeout_cycle(arrival, 20) - ReleaseDelay - cycle);
    arrive(26);
    step(40);
    expect_release(2, 1, timeout_cycle(arrival, 20), "release and timeout");
    expect_release(26, 1, timeout_cycle(arrival, 20), "release and timeout");
    expect_timeout(2, 0, 0, "release and timeout");
    expect_timeout(26, 0, 0, "release and timeout");
    end_warp(2);
    end_warp(26);
    wait_exit(2, 1'b0, CauseNone);
    wait_exit(26, 1'b0, CauseNone);

    // an ended warp that had arrived counts as ended
    ctrl.barrier_timeout = 24'd1000;
    clear_counts();
    start_warp(5, 4, 7, 3);
    start_warp(6, 4, 7, 3);
    start_warp(30, 4, 7, 3);
    arrive(5);
    step(2);
    kill[5] = 1'b1;
    kill_cause[5] = CausePoison;
    wait_exit(5, 1'b1, CausePoison);
    arrive(6);
    step(4);
    expect_release(6, 0, 0, "ended warp");
    last_arrival = cycle;
    arrive(30);
    step(3);
    expect_release(6, 1, last_arrival + ReleaseDelay, "ended warp");
    expect_release(30, 1, last_arrival + ReleaseDelay, "ended warp");
    end_warp(6);
    end_warp(30);
    wait_exit(6, 1'b0, CauseNone);
    wait_exit(30, 1'b0, CauseNone);

    // a slot launched again in the cycle it is free starts with no arrival
    clear_counts();
    start_warp(9, 5, 8, 1);
    last_arrival = cycle;
    arrive(9);
    step(3);
    expect_release(9, 1, last_arrival + ReleaseDelay, "single warp");
    end_warp(9);
    while (exits[9] == 0) step();
    while (!warp_free[9]) step();
    clear_counts();
    start_warp(9, 6, 8, 2);
    start_warp(33, 6, 8, 2);
    step(5);
    if (bar_wait[9]) fail("relaunched warp 9 waits at a barrier before it arrived");
    arrive(33);
    step(10);
    expect_release(33, 0, 0, "relaunch, one of two arrived");
    expect_release(9, 0, 0, "relaunch, one of two arrived");
    if (bar_wait[9] || !bar_wait[33]) fail("relaunch: waiting flags after the first arrival");
    last_arrival = cycle;
    arrive(9);
    step(3);
    expect_release(9, 1, last_arrival + ReleaseDelay, "relaunch");
    expect_release(33, 1, last_arrival + ReleaseDelay, "relaunch");
    end_warp(9);
    end_warp(33);
    wait_exit(9, 1'b0, CauseNone);
    wait_exit(33, 1'b0, CauseNone);
    step(2);
    if (!barrier_free[8]) fail("barrier 8 not free after its CTA ended");

    // a killed warp counts at its barrier only once its exit record is loaded after the drain,
    // and the lsu pulse waits for the record's acceptance
    clear_counts();
    start_warp(10, 7, 9, 2);
    start_warp(35, 7, 9, 2);
    arrive(35);
    drained[10] = 1'b0;
    kill[10] = 1'b1;
    kill_cause[10] = CauseWatchdog;
    step(30);
    expect_release(35, 0, 0, "killed warp not drained");
    if (exit_valid) fail("killed warp: exit record before the drain");
    exit_ready  = 1'b0;
    drained[10] = 1'b1;
    while (!exit_valid) step();
    arrival = cycle;
    step(6);
    expect_release(35, 1, arrival + 1, "killed warp drained");
    if (exits[10] != 0) fail("killed warp: record accepted while exit_ready was low");
    exit_ready = 1'b1;
    wait_exit(10, 1'b1, CauseWatchdog);
    end_warp(35);
    wait_exit(35, 1'b0, CauseNone);

    // exit record timing after an exit event and after a kill
    clear_counts();
    start_warp(14, 10, 12, 2);
    start_warp(40, 10, 12, 2);
    ended = cycle;
    end_warp(14);
    expect_exit_valid(ended + EndExitDelay, "exit event");
    wait_exit(14, 1'b0, CauseNone);
    ended = cycle;
    kill[40] = 1'b1;
    kill_cause[40] = CauseWatchdog;
    step();
    expect_exit_valid(ended + EndExitDelay, "kill");
    wait_exit(40, 1'b1, CauseWatchdog);
    step(2);
    if (!barrier_free[12]) fail("barrier 12 not free after its CTA ended");

    // a drain report that drops for a cycle starts its confirmation again
    clear_counts();
    start_warp(15, 11, 13, 1);
    drained[15] = 1'b0;
    end_warp(15);
    step(8);
    drained[15] = 1'b1;
    step(3);
    drained[15] = 1'b0;
    step();
    if (exit_valid || exits[15] != 0) fail("drain gap: exit record before the drain was confirmed");
    drained[15] = 1'b1;
    resumed = cycle;
    step();
    expect_exit_valid(resumed + DrainExitDelay, "drain gap");
    wait_exit(15, 1'b0, CauseNone);

    // warps that drain in the same cycle leave lowest slot first, one record each
    clear_counts();
    start_warp(4, 12, 14, 3);
    start_warp(20, 12, 14, 3);
    start_warp(28, 12, 14, 3);
    drained[4]  = 1'b0;
    drained[20] = 1'b0;
    drained[28] = 1'b0;
    end_warp(20);
    end_warp(28);
    end_warp(4);
    step(4);
    drained[4] = 1'b1;
    drained[20] = 1'b1;
    drained[28] = 1'b1;
    resumed = cycle;
    step();
    expect_exit_valid(resumed + DrainExitDelay, "three drained together");
    if (exit_record.warp != 4)
      fail($sformatf("three drained together: first record of warp %0d", exit_record.warp));
    step();
    if (!exit_valid || exit_record.warp != 20)
      fail("three drained together: warp 20 not in the second record");
    step();
    if (!exit_valid || exit_record.warp != 28)
      fail("three drained together: warp 28 not in the third record");
    step(10);
    if (exits[4] != 1 || exits[20] != 1 || exits[28] != 1)
      fail($sformatf(
           "three drained together: %0d, %0d and %0d records", exits[4], exits[20], exits[28]));
    if (!warp_free[4] || !warp_free[20] || !warp_free[28] || !barrier_free[14])
      fail("three drained together: slots or barrier not free");

    // a kill after the exit event of the same warp changes no barrier count, and the record
    // still reports the trap
    clear_counts();
    start_warp(16, 20, 10, 2);
    start_warp(41, 20, 10, 2);
    drained[16] = 1'b0;
    end_warp(16);
    step(3);
    kill[16] = 1'b1;
    kill_cause[16] = CausePoison;
    step(10);
    if (exit_valid || barrier_free[10])
      fail("exit then kill: record or free barrier before the drain");
    drained[16] = 1'b1;
    wait_exit(16, 1'b1, CausePoison);
    step(2);
    if (barrier_free[10]) fail("exit then kill: barrier 10 free while warp 41 runs");
    last_arrival = cycle;
    arrive(41);
    step(3);
    expect_release(41, 1, last_arrival + ReleaseDelay, "exit then kill");
    end_warp(41);
    wait_exit(41, 1'b0, CauseNone);
    step(2);
    if (!barrier_free[10]) fail("barrier 10 not free after its CTA ended");

    // the relaunched slot starts with no end and an empty drain count
    clear_counts();
    start_warp(16, 21, 10, 1);
    if (draining[16]) fail("relaunched warp 16 has ended before its exit event");
    ended = cycle;
    end_warp(16);
    expect_exit_valid(ended + EndExitDelay, "relaunch after exit and kill");
    wait_exit(16, 1'b0, CauseNone);

    // launches refused by slot, barrier and CTA
    clear_counts();
    start_warp(21, 40, 4, 2);
    request = launch_for(21, 41, 0, 1);
    request.start_pc = 32'h0000_2208;
    request.mask = 32'h0000_ff00;
    refuse(request, "slot not free");
    request = launch_for(45, 41, 4, 1);
    request.start_pc = 32'h0000_3310;
    refuse(request, "barrier of another CTA");
    refuse(launch_for(45, 40, 4, 3), "another warp count for the CTA");
    start_warp(45, 40, 4, 2);
    refuse(launch_for(46, 40, 4, 2), "CTA already has its warps");

    // launch fields out of range
    request = launch_for(46, 42, 0, 1);
    request.reg_count = 0;
    refuse(request, "no registers");
    request = launch_for(46, 42, 0, 1);
    request.reg_count = 257;
    refuse(request, "257 registers");
    request = launch_for(46, 42, 0, 1);
    request.reg_base = 1000;
    request.reg_count = 32;
    refuse(request, "registers past row 1024");
    request = launch_for(46, 42, 0, 0);
    refuse(request, "no warps in the CTA");
    request = launch_for(46, 42, 0, 49);
    refuse(request, "49 warps in the CTA");
    request = launch_for(46, 42, 0, 1);
    request.mask = '0;
    request.start_pc = 32'h0000_4000;
    refuse(request, "empty mask");

    end_warp(21);
    end_warp(45);
    wait_exit(21, 1'b0, CauseNone);
    wait_exit(45, 1'b0, CauseNone);
    step(2);
    if (!barrier_free[4] || !barrier_free[0]) fail("refused launches: barrier 4 or 0 not free");

    // a reset while an exit record waits sends no pulse, in reset or after it
    clear_counts();
    start_warp(12, 9, 11, 1);
    exit_ready = 1'b0;
    end_warp(12);
    while (!exit_valid) step();
    step(2);
    records_before = error_records;
    rst_n = 1'b0;
    step(3);
    rst_n = 1'b1;
    exit_ready = 1'b1;
    step(5);
    if (exit_valid || exits[12] != 0) fail("reset: exit record left after the reset");
    if (error_records != records_before) fail("reset: error record after the reset");

    $display("tb_warpctl: %0d lsu done pulses for %0d exit records", done_pulses, accepted_exits);
    if (done_pulses != accepted_exits || accepted_exits == 0) fail("an lsu done pulse is missing");
    if (error_records != refused)
      fail($sformatf("%0d error records for %0d refused launches", error_records, refused));
    if (errors != 0) begin
      $display("tb_warpctl: FAIL with %0d errors", errors);
      $fatal(1);
    end
    $display("tb_warpctl: PASS (%0d cycles)", cycle);
    $finish;
  end

  initial begin
    #200000;
    $display("tb_warpctl: FAIL, cycle limit reached");
    $fatal(1);
  end
endmodule
