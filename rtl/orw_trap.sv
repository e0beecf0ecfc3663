module orw_trap
  import orw_pkg::*;
#(
    parameter bit HalfRate = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // apb4 completer
    input  logic                      apb_psel,
    input  logic                      apb_penable,
    input  logic                      apb_pwrite,
    input  logic [  ApbAddrWidth-1:0] apb_paddr,
    input  logic [  ApbDataWidth-1:0] apb_pwdata,
    input  logic [ApbDataWidth/8-1:0] apb_pstrb,
    /* verilator lint_off UNUSEDSIGNAL */
    // protection attributes are ignored by this completer
    input  logic [               2:0] apb_pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [  ApbDataWidth-1:0] apb_prdata,
    output logic                      apb_pready,
    output logic                      apb_pslverr,
    output logic                      irq,

    // control registers
    output ctrl_t ctrl,

    // trap sources
    input logic          [NumPartitions-1:0] sb_trap_event_valid,
    input trap_event_t   [NumPartitions-1:0] sb_trap_event,
    input logic                              warpctl_trap_error_valid,
    input error_record_t                     warpctl_trap_error,
    input warp_info_t    [     NumWarps-1:0] warp_info,

    // watchdog inputs
    input logic [NumWarps-1:0] warpctl_trap_resident,
    input logic [NumWarps-1:0] warpctl_trap_bar_wait,
    input logic [NumWarps-1:0] warpctl_trap_draining,
    input logic [NumWarps-1:0] part_trap_issued,

    // events
    input part_events_t [NumPartitions-1:0] part_events,
    input logic                             arb_event_wait,

    // trapped warps
    output logic   [NumWarps-1:0] trap_warp_kill,
    output cause_e [NumWarps-1:0] trap_warpctl_cause,
    output logic   [NumWarps-1:0] trap_sb_watchdog
);

  localparam int QueueWidth = $clog2(ErrorQueueDepth);
  localparam int Sources = NumPartitions + 1;
  localparam int NumCounters = 14;
  localparam int WatchdogWidth = 24;

  typedef enum logic [ApbAddrWidth-1:0] {
    RegCtrl         = 12'h000,
    RegQuantum      = 12'h004,
    RegCodeBase     = 12'h008,
    RegCodeLimit    = 12'h00c,
    RegBarTimeout   = 12'h010,
    RegWatchdog     = 12'h014,
    RegErrqStatus   = 12'h018,
    RegErrqLost     = 12'h01c,
    RegErrqPop      = 12'h020,
    RegErrqInfo     = 12'h024,
    RegErrqPc       = 12'h028,
    RegErrqMask     = 12'h02c,
    RegCounterClear = 12'h030,
    RegId           = 12'h034,
    RegYieldQuantum = 12'h038
  } reg_addr_e;

  localparam logic [ApbAddrWidth-1:0] CounterBase = 12'h040;

  typedef enum logic [3:0] {
    CountCycles,
    CountIssuedP0,
    CountIssuedP1,
    CountBankReads,
    CountBankWrites,
    CountRfcReadHits,
    CountRfcAllocs,
    CountRfcEvictions,
    CountBankConflicts,
    CountPortWait,
    CountSwitches,
    CountYields,
    CountIcacheMisses,
    CountTraps
  } counter_e;

  logic ready_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  // apb decode
  logic apb_access;
  logic apb_write;
  logic apb_read;
  logic apb_counter_hit;
  logic apb_known;
  logic apb_writable;
  logic apb_readable;
  logic [3:0] apb_counter_index;

  assign apb_access = apb_psel && apb_penable && ready_q;
  assign apb_counter_index = apb_paddr[5:2];
  assign apb_counter_hit = apb_paddr[ApbAddrWidth-1:6] == CounterBase[ApbAddrWidth-1:6] &&
      int'(apb_counter_index) < NumCounters && apb_paddr[1:0] == 2'b00;

  always_comb begin
    apb_known = 1'b1;
    apb_writable = 1'b1;
    apb_readable = 1'b1;
    case (apb_paddr)
      RegCtrl, RegQuantum, RegCodeBase, RegCodeLimit, RegBarTimeout, RegWatchdog: ;
      RegErrqStatus, RegYieldQuantum: ;
      RegErrqLost, RegErrqInfo, RegErrqPc, RegErrqMask, RegId: apb_writable = 1'b0;
      RegErrqPop, RegCounterClear: apb_readable = 1'b0;
      default: begin
        apb_known = apb_counter_hit;
        apb_writable = 1'b0;
      end
    endcase
  end

  assign apb_pslverr = apb_access && (!apb_known || (apb_pwrite && !apb_writable) ||
      (!apb_pwrite && !apb_readable) || (apb_pwrite && apb_pstrb != '1));
  assign apb_write = apb_access && apb_pwrite && !apb_pslverr;
  assign apb_read = apb_access && !apb_pwrite && !apb_pslverr;
  assign apb_pready = ready_q;

  // control registers
  logic rfc_enable_q;
  logic irq_en_not_empty_q;
  logic irq_en_overflow_q;
  logic icache_invalidate_q;
  logic [15:0] quantum_q;
  pc_t code_base_q;
  pc_t code_limit_q;
  logic [23:0] barrier_timeout_q;
  logic [23:0] watchdog_limit_q;
  logic [YieldQuantumWidth-1:0] yield_quantum_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rfc_enable_q <= 1'b1;
      irq_en_not_empty_q <= 1'b0;
      irq_en_overflow_q <= 1'b0;
      icache_invalidate_q <= 1'b0;
      quantum_q <= 16'h0400;
      code_base_q <= '0;
      code_limit_q <= 32'hffff_fff8;
      barrier_timeout_q <= 24'hff_ffff;
      watchdog_limit_q <= 24'hff_ffff;
      yield_quantum_q <= YieldQuantumWidth'(8'h40);
    end else begin
      icache_invalidate_q <= apb_write && apb_paddr == RegCtrl && apb_pwdata[1];
      if (apb_write) begin
        case (apb_paddr)
          RegCtrl: begin
            rfc_enable_q <= apb_pwdata[0];
            irq_en_not_empty_q <= apb_pwdata[2];
            irq_en_overflow_q <= apb_pwdata[3];
          end
          RegQuantum: quantum_q <= apb_pwdata[15:0];
          RegCodeBase: code_base_q <= {apb_pwdata[31:3], 3'b000};
          RegCodeLimit: code_limit_q <= {apb_pwdata[31:3], 3'b000};
          RegBarTimeout: barrier_timeout_q <= apb_pwdata[23:0];
          RegWatchdog: watchdog_limit_q <= apb_pwdata[23:0];
          RegYieldQuantum: yield_quantum_q <= apb_pwdata[YieldQuantumWidth-1:0];
          default: ;
        endcase
      end
    end
  end

  assign ctrl.rfc_enable = rfc_enable_q;
  assign ctrl.icache_invalidate = icache_invalidate_q;
  assign ctrl.quantum = quantum_q;
  assign ctrl.code_base = code_base_q;
  assign ctrl.code_limit = code_limit_q;
  assign ctrl.barrier_timeout = barrier_timeout_q;
  assign ctrl.watchdog_limit = watchdog_limit_q;
  assign ctrl.yield_quantum = yield_quantum_q;

  // trap records of this cycle
  error_record_t [Sources-1:0] record_in;
  logic [Sources-1:0] record_in_valid;

  always_comb begin
    for (int p = 0; p < NumPartitions; p++) begin
      record_in_valid[p] = sb_trap_event_valid[p];
      record_in[p].warp = GlobalWarpWidth'(p * WarpsPerPartition + int'(sb_trap_event[p].warp));
      record_in[p].cta = 32'(record_in[p].warp) < NumWarps ? warp_info[record_in[p].warp].cta : '0;
      record_in[p].pc = sb_trap_event[p].pc;
      record_in[p].cause = sb_trap_event[p].cause;
      record_in[p].mask = sb_trap_event[p].mask;
    end
    record_in_valid[NumPartitions] = warpctl_trap_error_valid;
    record_in[NumPartitions] = warpctl_trap_error;
  end

  // error queue
  error_record_t [ErrorQueueDepth-1:0] queue_q;
  logic [QueueWidth-1:0] queue_head_q;
  logic [QueueWidth-1:0] queue_tail_q;
  logic [QueueWidth:0] queue_count_q;
  logic overflow_q;
  logic [CounterWidth-1:0] lost_q;
  logic queue_pop;
  logic queue_clear_overflow;
  logic [QueueWidth:0] queue_space;
  logic [Sources-1:0] record_push;
  logic [Sources-1:0][QueueWidth-1:0] record_slot;
  logic [QueueWidth:0] push_count;
  logic [$clog2(Sources+1)-1:0] lost_count;

  // the pop is decoded in the setup phase, or in a wait state, and used in the access cycle that
  // follows, whose address apb4 holds. This keeps the apb inputs off the queue write enables.
  logic queue_pop_request_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_pop_request_q <= 1'b0;
    end else begin
      queue_pop_request_q <= apb_psel && !(apb_penable && apb_pready) && apb_pwrite &&
          apb_paddr == RegErrqPop && apb_pstrb == '1;
    end
  end

  assign queue_pop = queue_pop_request_q && queue_count_q != '0;
  assign queue_clear_overflow = apb_write && apb_paddr == RegErrqStatus && apb_pwdata[8];
  assign queue_space = (QueueWidth + 1)'(ErrorQueueDepth) - queue_count_q + (QueueWidth + 1)'(queue_pop);

  // records that fit take consecutive slots; the rest are lost
  always_comb begin
    push_count  = '0;
    lost_count  = '0;
    record_push = '0;
    record_slot = '0;
    for (int s = 0; s < Sources; s++) begin
      record_slot[s] = queue_tail_q + push_count[QueueWidth-1:0];
      if (record_in_valid[s]) begin
        if (push_count < queue_space) begin
          record_push[s] = 1'b1;
          push_count = push_count + 1'b1;
        end else begin
          lost_count = lost_count + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < Sources; s++) begin
      if (record_push[s]) begin
        queue_q[record_slot[s]] <= record_in[s];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_head_q <= '0;
      queue_tail_q <= '0;
      queue_count_q <= '0;
      overflow_q <= 1'b0;
      lost_q <= '0;
    end else begin
      queue_tail_q  <= queue_tail_q + push_count[QueueWidth-1:0];
      queue_count_q <= queue_count_q + push_count - (QueueWidth + 1)'(queue_pop);
      if (queue_pop) begin
        queue_head_q <= queue_head_q + 1'b1;
      end

      if (lost_count != '0) begin
        overflow_q <= 1'b1;
        lost_q <= lost_q + CounterWidth'(lost_count);
      end else if (queue_clear_overflow) begin
        overflow_q <= 1'b0;
        lost_q <= '0;
      end
    end
  end

  error_record_t queue_head;

  assign queue_head = queue_count_q != '0 ? queue_q[queue_head_q] : '0;
  assign irq = (irq_en_not_empty_q && queue_count_q != '0) || (irq_en_overflow_q && overflow_q);

  // trapped warps
  logic   [NumWarps-1:0] kill_q;
  cause_e [NumWarps-1:0] cause_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kill_q  <= '0;
      cause_q <= '{default: CauseNone};
    end else begin
      for (int w = 0; w < NumWarps; w++) begin
        if (!warpctl_trap_resident[w]) begin
          kill_q[w] <= 1'b0;
        end
      end
      for (int p = 0; p < NumPartitions; p++) begin
        if (sb_trap_event_valid[p] &&
            (32'(record_in[p].warp) < NumWarps && !kill_q[record_in[p].warp])) begin
          kill_q[record_in[p].warp]  <= 1'b1;
          cause_q[record_in[p].warp] <= record_in[p].cause;
        end
      end
    end
  end

  assign trap_warp_kill = kill_q;
  assign trap_warpctl_cause = cause_q;

  // watchdog
  logic [NumWarps-1:0][WatchdogWidth-1:0] idle_q;
  logic [NumWarps-1:0] fired_q;
  logic [NumWarps-1:0] watch;

  assign watch = warpctl_trap_resident & ~warpctl_trap_bar_wait & ~warpctl_trap_draining & ~kill_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_q <= '0;
      fired_q <= '0;
      trap_sb_watchdog <= '0;
    end else begin
      for (int w = 0; w < NumWarps; w++) begin
        trap_sb_watchdog[w] <= 1'b0;
        if (!watch[w] || part_trap_issued[w]) begin
          idle_q[w] <= '0;
        end else if (idle_q[w] < watchdog_limit_q) begin
          idle_q[w] <= idle_q[w] + 1'b1;
        end else if (!fired_q[w]) begin
          trap_sb_watchdog[w] <= 1'b1;
        end

        if (!warpctl_trap_resident[w]) begin
          fired_q[w] <= 1'b0;
        end else if (watch[w] && !part_trap_issued[w] && idle_q[w] >= watchdog_limit_q) begin
          fired_q[w] <= 1'b1;
        end
      end
    end
  end

  // event counters
  logic [NumCounters-1:0][CounterWidth-1:0] counter_q;
  logic [NumCounters-1:0][3:0] counter_add;
  logic counter_clear;

  assign counter_clear = apb_write && apb_paddr == RegCounterClear;

  always_comb begin
    counter_add = '0;
    counter_add[CountCycles] = 4'd1;
    counter_add[CountIssuedP0] = 4'(part_events[0].issued);
    counter_add[CountIssuedP1] = 4'(part_events[1].issued);
    counter_add[CountPortWait] = 4'(arb_event_wait);
    for (int p = 0; p < NumPartitions; p++) begin
      counter_add[CountBankReads] += 4'(part_events[p].bank_reads);
      counter_add[CountBankWrites] += 4'(part_events[p].bank_writes);
      counter_add[CountRfcReadHits] += 4'(part_events[p].rfc_read_hits);
      counter_add[CountRfcAllocs] += 4'(part_events[p].rfc_allocations);
      counter_add[CountRfcEvictions] += 4'(part_events[p].rfc_evictions);
      counter_add[CountBankConflicts] += 4'(part_events[p].bank_conflict);
      counter_add[CountSwitches] += 4'(part_events[p].switched);
      counter_add[CountYields] += 4'(part_events[p].yielded);
      counter_add[CountIcacheMisses] += 4'(part_events[p].icache_miss);
      counter_add[CountTraps] += 4'(sb_trap_event_valid[p]);
    end
  end

  // events are registered before they are added, so counters run one cycle behind
  logic [NumCounters-1:0][3:0] counter_add_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counter_add_q <= '0;
      counter_q <= '0;
    end else begin
      counter_add_q <= counter_add;
      for (int c = 0; c < NumCounters; c++) begin
        if (counter_clear) begin
          counter_q[c] <= '0;
        end else begin
          counter_q[c] <= counter_q[c] + CounterWidth'(counter_add_q[c]);
        end
      end
    end
  end

  // read data
  logic [ApbDataWidth-1:0] read_data;

  always_comb begin
    read_data = '0;
    case (apb_paddr)
      RegCtrl: read_data = {28'd0, irq_en_overflow_q, irq_en_not_empty_q, 1'b0, rfc_enable_q};
      RegQuantum: read_data = {16'd0, quantum_q};
      RegCodeBase: read_data = code_base_q;
      RegCodeLimit: read_data = code_limit_q;
      RegBarTimeout: read_data = {8'd0, barrier_timeout_q};
      RegWatchdog: read_data = {8'd0, watchdog_limit_q};
      RegErrqStatus: read_data = {23'd0, overflow_q, 2'd0, queue_count_q};
      RegErrqLost: read_data = lost_q;
      RegErrqInfo: read_data = {queue_head.cta, 4'd0, queue_head.cause, 2'd0, queue_head.warp};
      RegErrqPc: read_data = queue_head.pc;
      RegErrqMask: read_data = queue_head.mask;
      RegId: read_data = {16'd0, 8'(NumWarps), 7'd0, HalfRate};
      RegYieldQuantum: read_data = ApbDataWidth'(yield_quantum_q);
      default: begin
        if (apb_counter_hit) begin
          read_data = 32'(apb_counter_index) < NumCounters ? counter_q[apb_counter_index] : '0;
        end
      end
    endcase
  end

  assign apb_prdata = apb_read ? read_data : '0;

endmodule
