module tb_port_arb;
  import orw_pkg::*;

  parameter bit HalfRate = 1'b0;
  parameter int Cycles = 40000;

  localparam int CollectRequesters = NumPartitions * NumSharedPorts;
  localparam int Requesters = CollectRequesters;
  localparam int Transfers = HalfRate ? 2 : 1;

  logic                                                 clk;
  logic                                                 rst_n;

  logic         [NumPartitions-1:0][NumSharedPorts-1:0] collect_arb_req_valid;
  dispatch_t    [NumPartitions-1:0][NumSharedPorts-1:0] collect_arb_req;
  logic         [NumPartitions-1:0][NumSharedPorts-1:0] arb_collect_grant;
  logic         [NumPartitions-1:0][NumSharedPorts-1:0] arb_collect_hold;
  logic                                                 sfu_dispatch_valid;
  logic                                                 sfu_dispatch_ready;
  dispatch_t                                            sfu_dispatch;
  logic                                                 lsu_dispatch_valid;
  logic                                                 lsu_dispatch_ready;
  dispatch_t                                            lsu_dispatch;
  logic                                                 media_dispatch_valid;
  logic                                                 media_dispatch_ready;
  dispatch_t                                            media_dispatch;
  logic         [NumPartitions-1:0][NumSharedPorts-1:0] collect_arb_credit_return;
  logic         [NumPartitions-1:0]                     sched_arb_sfu_issue;
  logic         [NumPartitions-1:0][NumSharedPorts-1:0] arb_sched_grant;
  logic         [NumPartitions-1:0]                     arb_sched_sfu_credit_turn;
  logic                                                 arb_event_wait;
  logic         [NumPartitions-1:0]                     want_sfu;
  logic         [NumPartitions-1:0]                     trace_issue_valid;
  trace_issue_t [NumPartitions-1:0]                     trace_issue;

  // a scheduler takes the shared credit in a cycle in which it is offered
  assign sched_arb_sfu_issue = HalfRate ? want_sfu & arb_sched_sfu_credit_turn : '0;

  orw_port_arb #(
      .HalfRate(HalfRate)
  ) u_port_arb (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .collect_arb_req_valid    (collect_arb_req_valid),
      .collect_arb_req          (collect_arb_req),
      .arb_collect_grant        (arb_collect_grant),
      .arb_collect_hold         (arb_collect_hold),
      .sfu_dispatch_valid       (sfu_dispatch_valid),
      .sfu_dispatch_ready       (sfu_dispatch_ready),
      .sfu_dispatch             (sfu_dispatch),
      .lsu_dispatch_valid       (lsu_dispatch_valid),
      .lsu_dispatch_ready       (lsu_dispatch_ready),
      .lsu_dispatch             (lsu_dispatch),
      .media_dispatch_valid     (media_dispatch_valid),
      .media_dispatch_ready     (media_dispatch_ready),
      .media_dispatch           (media_dispatch),
      .collect_arb_credit_return(collect_arb_credit_return),
      .sched_arb_sfu_issue      (sched_arb_sfu_issue),
      .sched_arb_sfu_cancel     ('0),
      .arb_sched_grant          (arb_sched_grant),
      .arb_sched_sfu_credit_turn(arb_sched_sfu_credit_turn),
      .arb_event_wait           (arb_event_wait)
  );

  orw_port_arb_chk #(
      .HalfRate(HalfRate)
  ) u_orw_port_arb_chk (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .collect_arb_req_valid    (collect_arb_req_valid),
      .collect_arb_req          (collect_arb_req),
      .arb_collect_grant        (arb_collect_grant),
      .arb_collect_hold         (arb_collect_hold),
      .sfu_dispatch_valid       (sfu_dispatch_valid),
      .sfu_dispatch_ready       (sfu_dispatch_ready),
      .sfu_dispatch             (sfu_dispatch),
      .lsu_dispatch_valid       (lsu_dispatch_valid),
      .lsu_dispatch_ready       (lsu_dispatch_ready),
      .lsu_dispatch             (lsu_dispatch),
      .media_dispatch_valid     (media_dispatch_valid),
      .media_dispatch_ready     (media_dispatch_ready),
      .media_dispatch           (media_dispatch),
      .collect_arb_credit_return(collect_arb_credit_return),
      .sched_arb_sfu_issue      (sched_arb_sfu_issue),
      .arb_sched_sfu_credit_turn(arb_sched_sfu_credit_turn),
      .trace_issue_valid        (trace_issue_valid),
      .trace_issue              (trace_issue)
  );

  // requester state, partition-major
  typedef enum int {
    Idle,
    Delay,
    Requesting
  } state_e;

  state_e state                [    Requesters];
  int     delay                [    Requesters];
  int     transfer             [    Requesters];
  int     wait_cycles          [    Requesters];
  int     max_wait             [NumSharedPorts];
  int     grants               [NumSharedPorts];
  bit     sfu_credit_held;
  int     turn_wait;
  int     cycle;
  int     seed;
  int     errors;
  int     serial;
  int     drops;
  int     withdrawals;
  int     late_drops;
  bit     returned_early       [    Requesters];
  bit     issued               [    Requesters];
  tag_t   issued_tag           [    Requesters];
  tag_t   active_tag           [    Requesters];
  int     request_rate;
  int     ready_rate;
  bit     running;
  bit     first_after_reset;
  int     expected_grant_count;
  int     granted_count;

  // directed case: an sfu request withdrawn in the cycle its fault is seen
  typedef enum int {
    DirectedStart,
    DirectedTakeFirst,
    DirectedFirst,
    DirectedFault,
    DirectedFallen,
    DirectedReturn,
    DirectedTakeThird,
    DirectedThird,
    DirectedDone
  } directed_e;

  bit        directed;
  directed_e directed_state;
  int        directed_first;
  int        directed_second;
  int        directed_third;
  int        directed_cycle;
  dispatch_t directed_withdrawn;

  function automatic int port_of(int requester);
    return requester % NumSharedPorts;
  endfunction

  function automatic int partition_of(int requester);
    return requester / NumSharedPorts;
  endfunction

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) $display("tb_port_arb: cycle %0d: %s", cycle, message);
  endfunction

  // A collector's instruction takes the tag issued for its requester, and its high half keeps the
  // warp and entry of the low half.
  function automatic dispatch_t new_request(int requester, int half);
    dispatch_t request;
    request = '0;
    if (half == 0) begin
      if (!issued[requester]) fail($sformatf("requester %0d starts without an issue", requester));
      request.tag = issued_tag[requester];
      issued[requester] = 1'b0;
      active_tag[requester] = request.tag;
    end else begin
      request.tag = active_tag[requester];
      request.tag.half = 1'b1;
    end
    request.imm = ImmWidth'(serial);
    request.mask = $urandom;
    request.operand[0][31:0] = $urandom;
    serial++;
    return request;
  endfunction

  function automatic logic get_valid(int requester);
    return collect_arb_req_valid[partition_of(requester)][port_of(requester)];
  endfunction

  function automatic dispatch_t get_request(int requester);
    return collect_arb_req[partition_of(requester)][port_of(requester)];
  endfunction

  function automatic logic get_hold(int requester);
    return arb_collect_hold[partition_of(requester)][port_of(requester)];
  endfunction

  function automatic logic get_grant(int requester);
    return arb_collect_grant[partition_of(requester)][port_of(requester)];
  endfunction

  task automatic set_request(int requester, logic valid, dispatch_t request);
    collect_arb_req_valid[partition_of(requester)][port_of(requester)] <= valid;
    if (valid) collect_arb_req[partition_of(requester)][port_of(requester)] <= request;
  endtask

  // checks of one cycle
  task automatic check_cycle();
    logic      [NumSharedPorts-1:0] port_valid;
    logic      [NumSharedPorts-1:0] port_ready;
    dispatch_t [NumSharedPorts-1:0] port_payload;
    int                             granted      [NumSharedPorts];
    port_valid   = {media_dispatch_valid, lsu_dispatch_valid, sfu_dispatch_valid};
    port_ready   = {media_dispatch_ready, lsu_dispatch_ready, sfu_dispatch_ready};
    port_payload = {media_dispatch, lsu_dispatch, sfu_dispatch};
    for (int port = 0; port < NumSharedPorts; port++) granted[port] = -1;

    for (int requester = 0; requester < Requesters; requester++) begin
      int port;
      port = port_of(requester);
      if (!get_grant(requester)) continue;
      if (!get_valid(requester)) fail($sformatf("grant to idle requester %0d", requester));
      if (granted[port] >= 0) begin
        fail($sformatf("port %0d granted to %0d and %0d", port, granted[port], requester));
      end
      granted[port] = requester;
    end

    for (int port = 0; port < NumSharedPorts; port++) begin
      if ((granted[port] >= 0) != (port_valid[port] && port_ready[port])) begin
        fail($sformatf(
             "port %0d valid %0d ready %0d without a matching grant",
             port,
             port_valid[port],
             port_ready[port]
             ));
      end
      if (granted[port] >= 0 && port_payload[port] != get_request(granted[port])) begin
        fail($sformatf("port %0d payload is not requester %0d's", port, granted[port]));
      end
      if (port_valid[port]) begin
        bit found;
        found = 1'b0;
        for (int requester = 0; requester < Requesters; requester++) begin
          if (port_of(
                  requester
              ) == port && get_valid(
                  requester
              ) && get_request(
                  requester
              ) == port_payload[port])
            found = 1'b1;
        end
        if (!found) fail($sformatf("port %0d presents no current request", port));
      end
      if (granted[port] >= 0) grants[port]++;
    end

    // a held request is the one on its port
    for (int requester = 0; requester < CollectRequesters; requester++) begin
      int port;
      port = port_of(requester);
      if (get_hold(
              requester
          ) && (!get_valid(
              requester
          ) || !port_valid[port] || port_payload[port] != get_request(
              requester
          ))) begin
        fail($sformatf("requester %0d held but not on port %0d", requester, port));
      end
      if (get_grant(requester) && !get_hold(requester)) begin
        fail($sformatf("requester %0d granted without a hold", requester));
      end
    end

    // one sfu instruction at half rate, whatever its collector does with the credit
    if (HalfRate && collect_arb_req_valid[0][SharedSfu] && collect_arb_req_valid[1][SharedSfu]) begin
      fail("two sfu requests at half rate");
    end

    // waits, leaving out cycles with the port's ready low
    for (int requester = 0; requester < Requesters; requester++) begin
      int port;
      port = port_of(requester);
      if (!get_valid(requester)) continue;
      if (get_grant(requester)) begin
        if (wait_cycles[requester] > max_wait[port]) max_wait[port] = wait_cycles[requester];
        if (wait_cycles[requester] > SharedPortBound) begin
          fail(
              $sformatf(
              "requester %0d waited %0d cycles on port %0d", requester, wait_cycles[requester], port
              ));
        end
        wait_cycles[requester] = 0;
        granted_count++;
      end else if (port_ready[port]) begin
        wait_cycles[requester]++;
      end
    end

    // credit returns follow the last transfer of an instruction or a drop
    for (int partition = 0; partition < NumPartitions; partition++) begin
      for (int port = 0; port < NumSharedPorts; port++) begin
        logic expected;
        expected = collect_arb_credit_return[partition][port] ||
            (arb_collect_grant[partition][port] &&
             (!HalfRate || collect_arb_req[partition][port].tag.half));
        if (arb_sched_grant[partition][port] != expected) begin
          fail($sformatf("credit return of partition %0d port %0d", partition, port));
        end
      end
    end

    // the shared sfu credit of the half-rate variant
    if (HalfRate) begin
      if (arb_sched_sfu_credit_turn == 2'b11) fail("sfu credit offered to both partitions");
      if (sfu_credit_held && arb_sched_sfu_credit_turn != '0) fail("sfu credit offered while held");
      if (!sfu_credit_held && arb_sched_sfu_credit_turn == '0) turn_wait++;
      else turn_wait = 0;
      if (turn_wait > 1) fail("free sfu credit offered to nobody");
    end else if (arb_sched_sfu_credit_turn != '1) begin
      fail("sfu credit turn low in the full-rate variant");
    end
  endtask

  // next requests, grants retire transfers
  task automatic plan_requests();
    collect_arb_credit_return <= '0;
    for (int requester = 0; requester < Requesters; requester++) begin
      int port;
      int partition;
      bit shared_sfu;
      port       = port_of(requester);
      partition  = partition_of(requester);
      shared_sfu = HalfRate && requester < CollectRequesters && port == SharedSfu;
      case (state[requester])
        Requesting: begin
          if (get_grant(requester)) begin
            transfer[requester]++;
            if (requester < CollectRequesters && transfer[requester] < Transfers &&
                !returned_early[requester]) begin
              set_request(requester, 1'b1, new_request(requester, transfer[requester]));
            end else begin
              if (shared_sfu) sfu_credit_held = 1'b0;
              returned_early[requester] = 1'b0;
              state[requester] = Idle;
              set_request(requester, 1'b0, '0);
            end
          end else if (requester < CollectRequesters && transfer[requester] == 0 && !get_hold(
                  requester
              ) && $urandom_range(
                  0, 29
              ) == 0) begin
            // squashed before it reached the port: withdrawn, and its credit comes back
            collect_arb_credit_return[partition][port] <= 1'b1;
            if (shared_sfu) sfu_credit_held = 1'b0;
            returned_early[requester] = 1'b0;
            state[requester] = Idle;
            set_request(requester, 1'b0, '0);
            withdrawals++;
          end else if (shared_sfu && transfer[requester] == 0 && get_hold(
                  requester
              ) && !returned_early[requester] && $urandom_range(
                  0, 29
              ) == 0) begin
            // squashed on the port: the low half is still sent, the high half is not, and the
            // credit comes back before the low half has left
            collect_arb_credit_return[partition][port] <= 1'b1;
            returned_early[requester] = 1'b1;
            late_drops++;
          end
        end
        Delay: begin
          if (delay[requester] > 0) begin
            delay[requester]--;
          end else if (!issued[requester]) begin
            // the instruction has not issued yet
          end else if (shared_sfu && $urandom_range(0, 19) == 0) begin
            // the instruction is squashed in its collector and its credit comes back
            collect_arb_credit_return[partition][port] <= 1'b1;
            sfu_credit_held  = 1'b0;
            state[requester] = Idle;
            drops++;
          end else begin
            state[requester] = Requesting;
            transfer[requester] = 0;
            wait_cycles[requester] = 0;
            set_request(requester, 1'b1, new_request(requester, 0));
          end
        end
        default: begin
          if (shared_sfu) begin
            if (sched_arb_sfu_issue[partition]) begin
              // the credit was taken, the request follows from a collector
              sfu_credit_held  = 1'b1;
              state[requester] = Delay;
              delay[requester] = $urandom_range(0, 3);
              want_sfu[partition] <= 1'b0;
            end else begin
              want_sfu[partition] <= running &&
                  (first_after_reset || $urandom_range(0, 99) < request_rate);
            end
          end else if (running && (first_after_reset || $urandom_range(
                  0, 99
              ) < request_rate) && issued[requester]) begin
            state[requester] = Requesting;
            transfer[requester] = 0;
            wait_cycles[requester] = 0;
            set_request(requester, 1'b1, new_request(requester, 0));
          end
        end
      endcase
    end
    first_after_reset = 1'b0;
    sfu_dispatch_ready   <= $urandom_range(0, 99) < ready_rate;
    lsu_dispatch_ready   <= $urandom_range(0, 99) < ready_rate;
    media_dispatch_ready <= $urandom_range(0, 99) < ready_rate;
  endtask

  function automatic int sfu_requester(int partition);
    return partition * NumSharedPorts + SharedSfu;
  endfunction

  // a granted low half is followed by its high half, a last transfer ends the request
  task automatic directed_serve(int requester);
    if (!get_grant(requester)) return;
    if (HalfRate && !get_request(requester).tag.half) begin
      set_request(requester, 1'b1, new_request(requester, 1));
    end else begin
      set_request(requester, 1'b0, '0);
      if (HalfRate) sfu_credit_held = 1'b0;
      if (requester == directed_third) directed_state = DirectedDone;
    end
  endtask

  // Both partitions want the sfu. The second request waits behind the first one's occupancy, its
  // fault is seen while it waits, so it falls at the next edge and its credit returns an edge
  // later, as the drop of a collector sends it. The credit then serves the other partition.
  task automatic directed_step();
    collect_arb_credit_return <= '0;
    sfu_dispatch_ready <= 1'b1;
    lsu_dispatch_ready <= 1'b1;
    media_dispatch_ready <= 1'b1;
    if (directed_first >= 0 && directed_state != DirectedFault) directed_serve(directed_first);
    if (directed_third >= 0) directed_serve(directed_third);
    case (directed_state)
      DirectedStart: begin
        if (HalfRate) begin
          want_sfu <= '1;
          directed_state = DirectedTakeFirst;
        end else begin
          directed_first  = sfu_requester(0);
          directed_second = sfu_requester(1);
          set_request(directed_first, 1'b1, new_request(directed_first, 0));
          set_request(directed_second, 1'b1, new_request(directed_second, 0));
          directed_state = DirectedFault;
        end
      end
      DirectedTakeFirst: begin
        for (int partition = 0; partition < NumPartitions; partition++) begin
          if (sched_arb_sfu_issue[partition]) begin
            directed_first  = sfu_requester(partition);
            directed_second = sfu_requester(1 - partition);
            want_sfu[partition] <= 1'b0;
            sfu_credit_held = 1'b1;
            set_request(directed_first, 1'b1, new_request(directed_first, 0));
            directed_state = DirectedFirst;
          end
        end
      end
      DirectedFirst: begin
        if (sched_arb_sfu_issue[partition_of(directed_second)]) begin
          want_sfu[partition_of(directed_second)] <= 1'b0;
          sfu_credit_held = 1'b1;
          set_request(directed_second, 1'b1, new_request(directed_second, 0));
          directed_state = DirectedFault;
        end
      end
      DirectedFault: begin
        if (directed_first >= 0) directed_serve(directed_first);
        if (get_valid(directed_second)) begin
          if (get_hold(directed_second)) begin
            fail("directed: the request was shown before its fault");
          end
          directed_withdrawn = get_request(directed_second);
          directed_cycle = cycle;
          set_request(directed_second, 1'b0, '0);
          directed_state = DirectedFallen;
        end
      end
      DirectedFallen: begin
        if (get_valid(
                directed_second
            ) || (sfu_dispatch_valid && sfu_dispatch == directed_withdrawn)) begin
          fail("directed: the withdrawn request is shown after the cycle its fault was seen");
        end
        collect_arb_credit_return[partition_of(directed_second)][SharedSfu] <= 1'b1;
        if (HalfRate) sfu_credit_held = 1'b0;
        directed_state = DirectedReturn;
      end
      DirectedReturn: begin
        if (!arb_sched_grant[partition_of(directed_second)][SharedSfu]) begin
          fail("directed: the credit of the withdrawn request did not return");
        end
        if (HalfRate) begin
          want_sfu[partition_of(directed_first)] <= 1'b1;
          directed_state = DirectedTakeThird;
        end else begin
          directed_third = directed_second;
          set_request(directed_third, 1'b1, new_request(directed_third, 0));
          directed_state = DirectedThird;
        end
      end
      DirectedTakeThird: begin
        if (sched_arb_sfu_issue[partition_of(directed_second)]) begin
          fail("directed: the returned credit went first to the partition that held it");
        end
        if (sched_arb_sfu_issue[partition_of(directed_first)]) begin
          directed_third = directed_first;
          want_sfu <= '0;
          sfu_credit_held = 1'b1;
          set_request(directed_third, 1'b1, new_request(directed_third, 0));
          directed_state = DirectedThird;
        end
      end
      default: ;
    endcase
  endtask

  // one issue record per partition and cycle, for a collector that has no instruction waiting, on
  // a warp of its own port and never on the entry of the instruction it may still be sending
  task automatic issue_instructions();
    trace_issue_valid <= '0;
    for (int partition = 0; partition < NumPartitions; partition++) begin
      for (int port = 0; port < NumSharedPorts; port++) begin
        int           requester;
        int           group;
        tag_t         tag;
        trace_issue_t record;
        requester = partition * NumSharedPorts + port;
        if (issued[requester]) continue;
        tag = '0;
        tag.partition = partition != 0;
        do begin
          group = $urandom_range(0, WarpsPerPartition / NumSharedPorts - 1);
          tag.warp = warp_id_t'(NumSharedPorts * group + port);
          tag.entry = entry_id_t'($urandom);
        end while (tag.warp == active_tag[requester].warp &&
                   tag.entry == active_tag[requester].entry);
        issued[requester] = 1'b1;
        issued_tag[requester] = tag;
        record = '0;
        record.warp = global_warp_t'(partition * WarpsPerPartition) + global_warp_t'(tag.warp);
        record.entry = tag.entry;
        trace_issue_valid[partition] <= 1'b1;
        trace_issue[partition] <= record;
        break;
      end
    end
  endtask

  task automatic clear_requesters();
    for (int requester = 0; requester < Requesters; requester++) begin
      state[requester] = Idle;
      wait_cycles[requester] = 0;
      returned_early[requester] = 1'b0;
    end
    sfu_credit_held = 1'b0;
    turn_wait = 0;
    collect_arb_req_valid     <= '0;
    want_sfu                  <= '0;
    collect_arb_credit_return <= '0;
  endtask

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n = 1'b0;
    running = 1'b0;
    directed = 1'b0;
    request_rate = 100;
    ready_rate = 100;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    running = 1'b1;
    first_after_reset = 1'b1;

    // full contention with the ports always ready, then with random ready
    repeat (Cycles / 4) @(negedge clk);
    ready_rate = 60;
    repeat (Cycles / 4) @(negedge clk);

    // reset in mid-traffic
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    first_after_reset = 1'b1;
    ready_rate = 80;
    repeat (Cycles / 4) @(negedge clk);

    // light random traffic
    request_rate = 20;
    ready_rate   = 70;
    repeat (Cycles / 4) @(negedge clk);
    running = 1'b0;
    repeat (100) @(negedge clk);

    // directed withdrawal in the fault-seen cycle
    directed_first = -1;
    directed_second = -1;
    directed_third = -1;
    directed_state = DirectedStart;
    directed = 1'b1;
    for (int wait_cycle = 0; wait_cycle < 100; wait_cycle++) begin
      @(negedge clk);
      if (directed_state == DirectedDone) break;
    end
    if (directed_state != DirectedDone) fail("directed: the case did not finish");
    directed = 1'b0;

    $display(
        "tb_port_arb: half rate %0d seed %0d: grants sfu %0d lsu %0d media %0d, longest wait sfu %0d lsu %0d media %0d cycles (bound %0d), %0d sfu drops, %0d withdrawals, %0d sfu drops on the port",
        HalfRate, seed, grants[SharedSfu], grants[SharedLsu], grants[SharedMedia],
        max_wait[SharedSfu], max_wait[SharedLsu], max_wait[SharedMedia], SharedPortBound, drops,
        withdrawals, late_drops);
    if (errors != 0 || grants[SharedSfu] == 0 || grants[SharedLsu] == 0 ||
        grants[SharedMedia] == 0 || withdrawals == 0 || (HalfRate && late_drops == 0)) begin
      $display("tb_port_arb: FAIL with %0d errors", errors);
      $fatal(1);
    end
    $display("tb_port_arb: PASS");
    $finish;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      clear_requesters();
      issue_instructions();
    end else begin
      check_cycle();
      if (directed) begin
        directed_step();
      end else begin
        plan_requests();
      end
      issue_instructions();
    end
  end

endmodule
