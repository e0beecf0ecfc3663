module tb_trap;
  import orw_pkg::*;

  localparam logic [ApbAddrWidth-1:0] CtrlOffset = 12'h000;
  localparam logic [ApbAddrWidth-1:0] WatchdogOffset = 12'h014;
  localparam logic [ApbAddrWidth-1:0] ErrqStatusOffset = 12'h018;
  localparam logic [ApbAddrWidth-1:0] ErrqLostOffset = 12'h01c;
  localparam logic [ApbAddrWidth-1:0] ErrqPopOffset = 12'h020;
  localparam logic [ApbAddrWidth-1:0] ErrqInfoOffset = 12'h024;
  localparam logic [ApbAddrWidth-1:0] ErrqPcOffset = 12'h028;
  localparam logic [ApbAddrWidth-1:0] ErrqMaskOffset = 12'h02c;
  localparam logic [ApbAddrWidth-1:0] CounterClearOffset = 12'h030;
  localparam logic [ApbAddrWidth-1:0] TrapsOffset = 12'h074;
  localparam int OverflowBit = 8;

  logic                               clk;
  logic                               rst_n;

  logic                               apb_psel;
  logic                               apb_penable;
  logic                               apb_pwrite;
  logic          [  ApbAddrWidth-1:0] apb_paddr;
  logic          [  ApbDataWidth-1:0] apb_pwdata;
  logic          [ApbDataWidth/8-1:0] apb_pstrb;
  logic          [  ApbDataWidth-1:0] apb_prdata;
  logic                               apb_pready;
  logic                               apb_pslverr;
  logic                               irq;
  ctrl_t                              ctrl;
  logic          [ NumPartitions-1:0] sb_trap_event_valid;
  trap_event_t   [ NumPartitions-1:0] sb_trap_event;
  logic                               launch_error_valid;
  error_record_t                      launch_error;
  warp_info_t    [      NumWarps-1:0] warp_info;
  logic          [      NumWarps-1:0] resident;
  logic          [      NumWarps-1:0] bar_wait;
  logic          [      NumWarps-1:0] draining;
  logic          [      NumWarps-1:0] issued;
  part_events_t  [ NumPartitions-1:0] part_events;
  logic          [      NumWarps-1:0] trap_warp_kill;
  cause_e        [      NumWarps-1:0] trap_warpctl_cause;
  logic          [      NumWarps-1:0] trap_sb_watchdog;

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
      .warpctl_trap_error_valid(launch_error_valid),
      .warpctl_trap_error      (launch_error),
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
    #1;
    if (apb_pslverr) fail($sformatf("write of 0x%03h reports an error", address));
    step();
    apb_psel    = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite  = 1'b0;
  endtask

  task automatic apb_read(logic [ApbAddrWidth-1:0] address, output logic [ApbDataWidth-1:0] data);
    apb_psel   = 1'b1;
    apb_pwrite = 1'b0;
    apb_paddr  = address;
    apb_pstrb  = '0;
    step();
    apb_penable = 1'b1;
    while (!apb_pready) step();
    // the read data is combinational from penable, so it is sampled after it settles
    #1;
    data = apb_prdata;
    if (apb_pslverr) fail($sformatf("read of 0x%03h reports an error", address));
    step();
    apb_psel    = 1'b0;
    apb_penable = 1'b0;
  endtask

  task automatic expect_register(logic [ApbAddrWidth-1:0] address,
                                 logic [ApbDataWidth-1:0] expected, string name);
    logic [ApbDataWidth-1:0] data;
    apb_read(address, data);
    if (data !== expected)
      fail($sformatf("%s: 0x%03h reads 0x%08h, expected 0x%08h", name, address, data, expected));
  endtask

  // error queue as the registers must show it
  error_record_t queue_model[$];
  int            lost_model;

  function automatic trap_event_t trap_event_for(int index);
    trap_event_t trap;
    trap.warp  = warp_id_t'((index * 7 + 3) % WarpsPerPartition);
    trap.pc    = 32'h0004_0000 + 32'(index) * 8;
    trap.cause = cause_e'(1 + index % 12);
    trap.mask  = 32'h9e37_79b9 * 32'(index + 1);
    return trap;
  endfunction

  function automatic error_record_t launch_error_for(int index);
    error_record_t record;
    record.warp  = global_warp_t'((index * 5 + 1) % NumWarps);
    record.cta   = 16'hc000 + 16'(index);
    record.pc    = 32'h0008_0000 + 32'(index) * 16;
    record.cause = CauseLaunchError;
    record.mask  = ~(32'h0001_0001 << (index % 16));
    return record;
  endfunction

  function automatic error_record_t partition_record(int partition, trap_event_t trap);
    error_record_t record;
    record.warp  = global_warp_t'(partition * WarpsPerPartition + int'(trap.warp));
    record.cta   = warp_info[record.warp].cta;
    record.pc    = trap.pc;
    record.cause = trap.cause;
    record.mask  = trap.mask;
    return record;
  endfunction

  function automatic void model_push(error_record_t record);
    if (queue_model.size() < ErrorQueueDepth) queue_model.push_back(record);
    else lost_model++;
  endfunction

  // one cycle of records from the sources in bits 0 (partition 0), 1 (partition 1) and 2 (launch)
  task automatic post(logic [2:0] sources, int index);
    for (int p = 0; p < NumPartitions; p++) begin
      sb_trap_event_valid[p] = sources[p];
      sb_trap_event[p] = trap_event_for(2 * index + p);
      if (sources[p]) model_push(partition_record(p, sb_trap_event[p]));
    end
    launch_error_valid = sources[2];
    launch_error = launch_error_for(index);
    if (sources[2]) model_push(launch_error);
    step();
    sb_trap_event_valid = '0;
    launch_error_valid  = 1'b0;
  endtask

  task automatic expect_queue(string name);
    error_record_t head;
    logic [ApbDataWidth-1:0] status;
    logic [ApbDataWidth-1:0] info;
    head = queue_model.size() != 0 ? queue_model[0] : '0;
    status = ApbDataWidth'(queue_model.size());
    status[OverflowBit] = lost_model != 0;
    info = {head.cta, 4'd0, head.cause, 2'd0, head.warp};
    expect_register(ErrqStatusOffset, status, {name, ", status"});
    expect_register(ErrqLostOffset, lost_model, {name, ", lost"});
    expect_register(ErrqInfoOffset, info, {name, ", head info"});
    expect_register(ErrqPcOffset, head.pc, {name, ", head pc"});
    expect_register(ErrqMaskOffset, head.mask, {name, ", head mask"});
  endtask

  task automatic pop();
    apb_write(ErrqPopOffset, '0);
    if (queue_model.size() != 0) void'(queue_model.pop_front());
  endtask

  // back-to-back writes to one register while records arrive in the cycles marked in arrivals.
  // Cycle 2n is the setup and cycle 2n + 1 the access of write n.
  logic irq_seen[9];

  task automatic transfers_meet_records(logic [ApbAddrWidth-1:0] address,
                                        logic [ApbDataWidth-1:0] data, int transfers,
                                        logic [8:0] arrivals, logic [2:0] sources, int index,
                                        logic [ApbDataWidth/8-1:0] strobe = 4'hF);
    for (int c = 0; c <= 2 * transfers; c++) begin
      apb_psel    = c < 2 * transfers;
      apb_penable = apb_psel && c % 2 == 1;
      apb_pwrite  = apb_psel;
      apb_paddr   = address;
      apb_pwdata  = data;
      apb_pstrb   = strobe;
      if (apb_penable && address == ErrqPopOffset && strobe == 4'hF && queue_model.size() != 0)
        void'(queue_model.pop_front());

      for (int p = 0; p < NumPartitions; p++) begin
        sb_trap_event_valid[p] = arrivals[c] && sources[p];
        sb_trap_event[p] = trap_event_for(2 * (index + c) + p);
        if (sb_trap_event_valid[p]) model_push(partition_record(p, sb_trap_event[p]));
      end
      launch_error_valid = arrivals[c] && sources[2];
      launch_error = launch_error_for(index + c);
      if (launch_error_valid) model_push(launch_error);

      #1;
      irq_seen[c] = irq;
      if (apb_penable && apb_pslverr != (strobe != 4'hF))
        fail($sformatf("write of 0x%03h with strobes %h: error %b", address, strobe, apb_pslverr));
      step();
    end
    sb_trap_event_valid = '0;
    launch_error_valid  = 1'b0;
    apb_pwrite          = 1'b0;
  endtask

  // 32 records without a loss
  task automatic fill_queue(int index);
    for (int n = 0; n < ErrorQueueDepth / 3; n++) post(3'b111, index + n);
    post(3'b011, index + ErrorQueueDepth / 3);
    step(2);
  endtask

  // empty queue with the overflow bit clear, whatever the design holds
  task automatic restart_queue();
    logic [ApbDataWidth-1:0] status;
    apb_write(ErrqStatusOffset, 32'(1) << OverflowBit);
    for (int n = 0; n <= ErrorQueueDepth; n++) begin
      apb_read(ErrqStatusOffset, status);
      if (status[5:0] == 0) break;
      apb_write(ErrqPopOffset, '0);
    end
    queue_model.delete();
    lost_model = 0;
  endtask

  task automatic expect_model(int held, int lost, string name);
    if (queue_model.size() != held || lost_model != lost)
      fail($sformatf(
           "%s: model holds %0d, lost %0d, expected %0d and %0d",
           name,
           queue_model.size(),
           lost_model,
           held,
           lost
           ));
    expect_queue(name);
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
    launch_error_valid  = 1'b0;
    launch_error        = '0;
    lost_model          = 0;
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
    model_push(partition_record(0, sb_trap_event[0]));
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

    // the record of the killed warp above, then an empty queue
    expect_queue("record of the killed warp");
    pop();
    expect_queue("empty");
    pop();
    expect_queue("pop of an empty queue");

    // three records of one cycle enter in source order
    for (int w = 0; w < NumWarps; w++) warp_info[w].cta = 16'h0100 + 16'(w * 3);
    apb_write(CounterClearOffset, '0);
    post(3'b111, 0);
    step(2);
    expect_register(TrapsOffset, 2, "traps counted without the launch error");
    for (int n = 3; n >= 0; n--) begin
      expect_queue($sformatf("three in one cycle, %0d left", n));
      if (n != 0) pop();
    end

    // single sources and the not-empty interrupt
    apb_write(CtrlOffset, 32'h5);
    step();
    if (irq) fail("irq while the queue is empty");
    post(3'b010, 1);
    post(3'b100, 2);
    post(3'b001, 3);
    step(2);
    if (!irq) fail("irq low while the queue holds records");
    for (int n = 3; n > 0; n--) begin
      expect_queue($sformatf("single sources, %0d left", n));
      pop();
    end
    expect_queue("single sources, drained");
    if (irq) fail("irq after the queue was emptied");

    // a full queue loses the records that do not fit
    apb_write(CtrlOffset, 32'h9);
    for (int index = 4; index < 15; index++) post(3'b111, index);
    step(2);
    if (queue_model.size() != ErrorQueueDepth || lost_model != 1)
      fail($sformatf("fill: model holds %0d, lost %0d", queue_model.size(), lost_model));
    if (!irq) fail("irq low with the overflow bit set");
    post(3'b011, 15);
    step(2);
    for (int n = ErrorQueueDepth; n > 0; n--) begin
      expect_queue($sformatf("full queue, %0d left", n));
      pop();
    end
    expect_queue("full queue, drained");
    if (!irq) fail("irq dropped before the overflow bit was cleared");
    apb_write(ErrqStatusOffset, 32'(1) << OverflowBit);
    lost_model = 0;
    step();
    expect_queue("overflow cleared");
    if (irq) fail("irq after the overflow bit was cleared");
    apb_write(CtrlOffset, 32'h1);

    // a pop makes room for a record arriving in its access cycle
    fill_queue(20);
    expect_model(32, 0, "full before a pop");
    transfers_meet_records(ErrqPopOffset, '0, 1, 9'b000000010, 3'b001, 40);
    step(2);
    expect_model(32, 0, "record in the access cycle of a pop");

    // a pop one cycle ahead of the record
    restart_queue();
    fill_queue(20);
    transfers_meet_records(ErrqPopOffset, '0, 1, 9'b000000100, 3'b100, 50);
    step(2);
    expect_model(32, 0, "record in the cycle after a pop");

    // two pops back to back, a record in each access cycle
    restart_queue();
    fill_queue(20);
    transfers_meet_records(ErrqPopOffset, '0, 2, 9'b000001010, 3'b010, 60);
    step(2);
    expect_model(32, 0, "records in the access cycles of two pops");

    // two records in the access cycle, room for one
    restart_queue();
    fill_queue(20);
    transfers_meet_records(ErrqPopOffset, '0, 1, 9'b000000010, 3'b011, 70);
    step(2);
    expect_model(32, 1, "two records in the access cycle of a pop");

    // a record in the setup cycle finds the queue still full
    restart_queue();
    fill_queue(20);
    transfers_meet_records(ErrqPopOffset, '0, 1, 9'b000000001, 3'b100, 80);
    step(2);
    expect_model(31, 1, "record in the setup cycle of a pop");

    // a pop with partial strobes is refused and removes nothing
    restart_queue();
    fill_queue(20);
    transfers_meet_records(ErrqPopOffset, '0, 1, 9'b000000010, 3'b010, 90, 4'h3);
    step(2);
    expect_model(32, 1, "refused pop");

    // a pop of an empty queue leaves a record of the same cycle
    restart_queue();
    transfers_meet_records(ErrqPopOffset, '0, 1, 9'b000000010, 3'b100, 100);
    step(2);
    expect_model(1, 0, "record in the access cycle of a pop of an empty queue");

    // irq falls in the cycle after the pop that empties the queue
    restart_queue();
    post(3'b001, 110);
    apb_write(CtrlOffset, 32'h5);
    step();
    transfers_meet_records(ErrqPopOffset, '0, 1, '0, '0, 0);
    if (!irq_seen[0] || !irq_seen[1] || irq_seen[2])
      fail($sformatf(
           "pop of the last record: irq %b, %b, %b in the setup, access and next cycle",
           irq_seen[0],
           irq_seen[1],
           irq_seen[2]
           ));
    expect_model(0, 0, "irq after the last pop");

    // the same timing for a write that clears IRQ_EN_NOT_EMPTY
    restart_queue();
    post(3'b010, 120);
    apb_write(CtrlOffset, 32'h5);
    step();
    transfers_meet_records(CtrlOffset, 32'h1, 1, '0, '0, 0);
    if (!irq_seen[0] || !irq_seen[1] || irq_seen[2])
      fail($sformatf(
           "irq enable cleared: irq %b, %b, %b in the setup, access and next cycle",
           irq_seen[0],
           irq_seen[1],
           irq_seen[2]
           ));
    restart_queue();

    // watchdog pulses of two warps in one cycle, in one partition and in both
    apb_write(WatchdogOffset, 20);
    step(2);
    clear_pulses();
    start = cycle;
    resident[5] = 1'b1;
    resident[17] = 1'b1;
    step(30);
    expect_pulse(5, 1, start + 21, "two of one partition");
    expect_pulse(17, 1, start + 21, "two of one partition");
    resident[5]  = 1'b0;
    resident[17] = 1'b0;
    step(2);
    clear_pulses();
    resident[9]  = 1'b1;
    resident[33] = 1'b1;
    step(2);
    issue_cycle = cycle;
    issued[9]   = 1'b1;
    issued[33]  = 1'b1;
    step();
    issued[9]  = 1'b0;
    issued[33] = 1'b0;
    step(30);
    expect_pulse(9, 1, fire_cycle(issue_cycle, 20), "one of each partition");
    expect_pulse(33, 1, fire_cycle(issue_cycle, 20), "one of each partition");
    resident[9]  = 1'b0;
    resident[33] = 1'b0;
    step(2);

    // trap events of both partitions in one cycle kill both warps together, records in source order
    apb_write(CounterClearOffset, '0);
    resident[6] = 1'b1;
    resident[30] = 1'b1;
    issued[6] = 1'b1;
    issued[30] = 1'b1;
    step();
    issued[6] = 1'b0;
    issued[30] = 1'b0;
    sb_trap_event_valid = 2'b11;
    sb_trap_event[0] = '{
        warp: warp_id_t'(6),
        pc: 32'h0005_0100,
        cause: CausePoison,
        mask: 32'h00ff_ff00
    };
    sb_trap_event[1] = '{
        warp: warp_id_t'(6),
        pc: 32'h0005_0200,
        cause: CauseWatchdog,
        mask: '1
    };
    model_push(partition_record(0, sb_trap_event[0]));
    model_push(partition_record(1, sb_trap_event[1]));
    step();
    sb_trap_event_valid = '0;
    for (int n = 0; n < 4 && !trap_warp_kill[6] && !trap_warp_kill[30]; n++) step();
    if (!trap_warp_kill[6] || !trap_warp_kill[30])
      fail($sformatf(
           "kill bits of warps 6 and 30 rose apart (%b, %b)", trap_warp_kill[6], trap_warp_kill[30]
           ));
    clear_pulses();
    step(40);
    expect_pulse(6, 0, 0, "killed in the same cycle");
    expect_pulse(30, 0, 0, "killed in the same cycle");
    expect_register(TrapsOffset, 2, "traps of both partitions in one cycle");
    for (int n = 2; n >= 0; n--) begin
      expect_queue($sformatf("both partitions in one cycle, %0d left", n));
      if (n != 0) pop();
    end
    resident[6]  = 1'b0;
    resident[30] = 1'b0;
    step(2);
    if (trap_warp_kill[6] || trap_warp_kill[30])
      fail("warps 6 and 30 still killed after residence");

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
