module tb_collect;
  import orw_pkg::*;
  import orw_rfcwb_pkg::*;
  import orw_collect_pkg::FaultSources;

  parameter bit HalfRate = 1'b0;
  parameter int Cycles = 20000;

  localparam int W = WarpsPerPartition;
  localparam int RegsPerWarp = 40;
  localparam int MaxInFlight = 64;
  localparam int NumPorts = 6;
  localparam int PortBrx = 5;
  localparam int HalfLanes = NumLanes / 2;
  localparam int Never = 32'h7fff_ffff;
  localparam int DrainCycles = 2000;

  // one issued instruction as the testbench sees it
  typedef struct {
    bit                                   valid;
    warp_id_t                             warp;
    entry_id_t                            entry;
    port_e                                port;
    opcode_e                              opcode;
    lane_mask_t                           mask;
    lane_mask_t                           pred_value;
    logic [FuncWidth-1:0]                 func;
    bit                                   imm_valid;
    logic [ImmWidth-1:0]                  imm;
    bit [NumSources-1:0]                  src_valid;
    reg_idx_t [NumSources-1:0]            src;
    row_data_t [NumSources-1:0]           expected;
    bit [NumSources-1:0]                  needs_read;
    bit [NumSources-1:0]                  read_done;
    bit [NumSources-1:0]                  in_flight;
    logic [NumSources-1:0][BankWidth-1:0] bank;
    bank_row_t [NumSources-1:0]           row;
    int                                   issue_cycle;
    int                                   squash_cycle;
    int                                   listed_cycle;
    int                                   fault_cycle;
    int                                   alloc_number;
    int                                   halves_sent;
    int                                   valid_cycle;
  } record_t;

  logic                                                clk;
  logic                                                rst_n;

  // stimulus
  logic                                                sched_issue_valid;
  issue_t                                              sched_issue;
  warp_info_t [             W-1:0]                     warp_info;
  logic       [             W-1:0][PendingEntries-1:0] sb_squash;
  entry_id_t  [             W-1:0]                     sb_collect_tail;
  logic       [  FaultSources-1:0]                     fault_valid;
  warp_id_t   [  FaultSources-1:0]                     fault_warp;
  entry_id_t  [  FaultSources-1:0]                     fault_entry;
  logic       [             W-1:0]                     stop;
  lane_mask_t [    NumSources-1:0]                     rfc_collect_hit_mask;
  row_data_t  [    NumSources-1:0]                     rfc_collect_data;
  logic       [      NumBanks-1:0]                     wb_rf_write_valid;
  bank_row_t  [      NumBanks-1:0]                     wb_rf_write_row;
  logic       [      NumBanks-1:0][    BankGroups-1:0] rf_write_valid;
  bank_row_t  [      NumBanks-1:0][    BankGroups-1:0] rf_write_row;
  lane_mask_t [      NumBanks-1:0]                     wb_rf_write_mask;
  row_data_t  [      NumBanks-1:0]                     wb_rf_write_data;
  logic                                                alu_dispatch_ready;
  logic                                                fma_dispatch_ready;
  logic       [NumSharedPorts-1:0]                     grant_enable;
  logic       [NumSharedPorts-1:0]                     choose_enable;
  logic       [NumSharedPorts-1:0]                     locked;
  logic       [NumSharedPorts-1:0]                     arb_collect_hold;
  logic       [NumSharedPorts-1:0]                     arb_collect_grant;

  // responses
  logic       [    NumSources-1:0]                     collect_rfc_lookup_valid;
  slot_id_t   [    NumSources-1:0]                     collect_rfc_lookup_slot;
  reg_idx_t   [    NumSources-1:0]                     collect_rfc_lookup_reg;
  logic       [      NumBanks-1:0]                     collect_rf_read_valid;
  bank_row_t  [      NumBanks-1:0]                     collect_rf_read_row;
  row_data_t  [      NumBanks-1:0]                     rf_collect_read_data;
  logic                                                alu_dispatch_valid;
  dispatch_t                                           alu_dispatch;
  logic                                                fma_dispatch_valid;
  dispatch_t                                           fma_dispatch;
  logic       [NumSharedPorts-1:0]                     collect_arb_req_valid;
  dispatch_t  [NumSharedPorts-1:0]                     collect_arb_req;
  logic                                                collect_simt_brx_valid;
  warp_id_t                                            collect_simt_brx_warp;
  entry_id_t                                           collect_simt_brx_entry;
  lane_mask_t                                          collect_simt_brx_mask;
  row_data_t                                           collect_simt_brx_target;
  logic       [ NumCollectors-1:0]                     collect_sb_war_valid;
  warp_id_t   [ NumCollectors-1:0]                     collect_sb_war_warp;
  reg_idx_t   [ NumCollectors-1:0][    NumSources-1:0] collect_sb_war_reg;
  logic       [ NumCollectors-1:0][    NumSources-1:0] collect_sb_war_pending;
  logic                                                collect_sb_drop_valid;
  warp_id_t                                            collect_sb_drop_warp;
  entry_id_t                                           collect_sb_drop_entry;
  logic       [NumSharedPorts-1:0]                     collect_arb_credit_return;
  logic       [  CollectorWidth:0]                     collect_sched_free_count;
  logic       [               2:0]                     collect_event_bank_reads;
  logic       [               1:0]                     collect_event_rfc_hits;
  logic                                                collect_event_bank_conflict;

  // the arbiter stand-in presents a request at random and keeps it until the grant
  assign arb_collect_hold  = collect_arb_req_valid & (choose_enable | locked);
  assign arb_collect_grant = arb_collect_hold & grant_enable;

  orw_collect #(
      .HalfRate   (HalfRate),
      .PartitionId(1'b1)
  ) u_collect (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .sched_issue_valid          (sched_issue_valid),
      .sched_issue                (sched_issue),
      .sched_collect_lookup_issue (sched_issue),
      .sched_collect_read_issue   (sched_issue),
      .warp_info                  (warp_info),
      .sb_squash                  (sb_squash),
      .sb_collect_tail            (sb_collect_tail),
      .part_collect_fault_valid   (fault_valid),
      .part_collect_fault_warp    (fault_warp),
      .part_collect_fault_entry   (fault_entry),
      .part_collect_stop          (stop),
      .collect_rfc_lookup_valid   (collect_rfc_lookup_valid),
      .collect_rfc_lookup_slot    (collect_rfc_lookup_slot),
      .collect_rfc_lookup_reg     (collect_rfc_lookup_reg),
      .rfc_collect_hit_mask       (rfc_collect_hit_mask),
      .rfc_collect_data           (rfc_collect_data),
      .collect_rf_read_valid      (collect_rf_read_valid),
      .collect_rf_read_row        (collect_rf_read_row),
      .rf_collect_read_data       (rf_collect_read_data),
      .wb_collect_bank_busy       (wb_rf_write_valid),
      .alu_dispatch_valid         (alu_dispatch_valid),
      .alu_dispatch_ready         (alu_dispatch_ready),
      .alu_dispatch               (alu_dispatch),
      .fma_dispatch_valid         (fma_dispatch_valid),
      .fma_dispatch_ready         (fma_dispatch_ready),
      .fma_dispatch               (fma_dispatch),
      .collect_arb_req_valid      (collect_arb_req_valid),
      .collect_arb_req            (collect_arb_req),
      .arb_collect_grant          (arb_collect_grant),
      .arb_collect_hold           (arb_collect_hold),
      .collect_simt_brx_valid     (collect_simt_brx_valid),
      .collect_simt_brx_warp      (collect_simt_brx_warp),
      .collect_simt_brx_entry     (collect_simt_brx_entry),
      .collect_simt_brx_mask      (collect_simt_brx_mask),
      .collect_simt_brx_target    (collect_simt_brx_target),
      .collect_sb_war_valid       (collect_sb_war_valid),
      .collect_sb_war_warp        (collect_sb_war_warp),
      .collect_sb_war_reg         (collect_sb_war_reg),
      .collect_sb_war_pending     (collect_sb_war_pending),
      .collect_sb_drop_valid      (collect_sb_drop_valid),
      .collect_sb_drop_warp       (collect_sb_drop_warp),
      .collect_sb_drop_entry      (collect_sb_drop_entry),
      .collect_arb_credit_return  (collect_arb_credit_return),
      .collect_sched_free_count   (collect_sched_free_count),
      .collect_event_bank_reads   (collect_event_bank_reads),
      .collect_event_rfc_hits     (collect_event_rfc_hits),
      .collect_event_bank_conflict(collect_event_bank_conflict)
  );

  // the same write reaches every group of macros
  always_comb begin
    for (int bank = 0; bank < NumBanks; bank++) begin
      rf_write_valid[bank] = {BankGroups{wb_rf_write_valid[bank]}};
      rf_write_row[bank]   = {BankGroups{wb_rf_write_row[bank]}};
    end
  end

  orw_rf u_rf (
      .clk                  (clk),
      .rst_n                (rst_n),
      .wb_rf_write_valid    (rf_write_valid),
      .wb_rf_write_row      (rf_write_row),
      .wb_rf_write_mask     (wb_rf_write_mask),
      .wb_rf_write_data     (wb_rf_write_data),
      .collect_rf_read_valid(collect_rf_read_valid),
      .collect_rf_read_row  (collect_rf_read_row),
      .rf_collect_read_data (rf_collect_read_data)
  );

  // model state
  row_data_t  model_row    [PartitionRows];
  bit         rfc_valid    [  ActiveSlots] [   RegsPerWarp];
  lane_mask_t rfc_mask     [  ActiveSlots] [   RegsPerWarp];
  row_data_t  rfc_data     [  ActiveSlots] [   RegsPerWarp];
  record_t    inflight     [  MaxInFlight];
  record_t    blank_record;
  bit         entry_busy   [            W] [PendingEntries];
  int         present_since[     NumPorts];
  bit         present_valid[     NumPorts];

  // register writes planned for the coming cycle
  typedef enum int {
    WriteBank,
    WriteEvict,
    WriteUpdate,
    WriteAllocate
  } write_kind_e;

  typedef struct {
    write_kind_e kind;
    int          warp;
    int          register;
    lane_mask_t  mask;
    row_data_t   data;
  } write_plan_t;

  write_plan_t plan[$];
  write_plan_t next_plan[$];

  typedef enum int {
    PhaseWarmup,
    PhaseRun,
    PhaseReset,
    PhaseDrain,
    PhaseDirected,
    PhaseOrder
  } phase_e;

  typedef enum int {
    DirectedOlder,
    DirectedSfu,
    DirectedFault,
    DirectedCheck,
    DirectedDrop,
    DirectedDone,
    OrderLoad,
    OrderStore,
    OrderOther,
    OrderWait,
    OrderDone
  } directed_e;

  phase_e    phase;
  int        seed;
  int        cycle;
  int        warm_row;
  int        errors;
  int        issued;
  int        finished;
  int        dropped;
  int        bank_reads;
  int        bank_writes;
  int        rfc_served;
  int        conflicts;
  int        shared_reads;
  int        void_reads;
  int        between_halves;
  int        best_bank_latency = Never;
  int        best_rfc_latency = Never;
  bit        granted                   [MaxInFlight] [NumSources];
  bit        voided                    [MaxInFlight] [NumSources];
  int        withdrawals;
  int        fault_withdrawals;
  int        brx_drops;
  bit        fault_offered             [   NumPorts];
  int        allocations               [          W];
  int        tail_count                [          W];
  directed_e directed_state;
  int        directed_sfu;
  int        directed_load;
  int        directed_cycle;
  int        order_load;
  int        order_store;
  int        order_other;
  int        order_load_sent;
  int        order_store_sent;
  int        order_other_sent;
  int        order_store_ready;
  bit        offered                   [   NumPorts];
  int        squashes;
  int        issue_rate;
  int        write_rate;
  int        ready_rate;
  int        issue_record;
  int        lookup_record;
  int        expected_bank_reads;
  int        expected_rfc_hits;
  bit        first_after_reset;

  function automatic row_addr_t base_of(int warp);
    return row_addr_t'(warp * RegsPerWarp);
  endfunction

  function automatic int find_record(warp_id_t warp, entry_id_t entry);
    for (int index = 0; index < MaxInFlight; index++) begin
      if (inflight[index].valid && inflight[index].warp == warp &&
          inflight[index].entry == entry) begin
        return index;
      end
    end
    return -1;
  endfunction

  function automatic int free_record();
    for (int index = 0; index < MaxInFlight; index++) begin
      if (!inflight[index].valid) return index;
    end
    return -1;
  endfunction

  function automatic row_data_t random_row();
    row_data_t value;
    for (int lane = 0; lane < NumLanes; lane++) begin
      value[lane*DataWidth+:DataWidth] = $urandom;
    end
    return value;
  endfunction

  function automatic lane_mask_t random_mask();
    case ($urandom_range(
        0, 5
    ))
      0: return '1;
      1: return '0;
      2: return 32'h0000_ffff;
      default: return $urandom;
    endcase
  endfunction

  function automatic row_data_t merge(row_data_t old_value, row_data_t new_value, lane_mask_t mask);
    row_data_t value;
    for (int lane = 0; lane < NumLanes; lane++) begin
      value[lane*DataWidth+:DataWidth] = mask[lane] ? new_value[lane*DataWidth+:DataWidth] :
          old_value[lane*DataWidth+:DataWidth];
    end
    return value;
  endfunction

  function automatic bit takes_collector(issue_t issue);
    return !issue.inst.fault && (issue.inst.port != PortCtrl || issue.inst.opcode == OpBrx);
  endfunction

  // a source not yet read may not be overwritten
  function automatic bit register_blocked(int warp, int register);
    for (int index = 0; index < MaxInFlight; index++) begin
      if (!inflight[index].valid || inflight[index].warp != warp_id_t'(warp)) continue;
      for (int source = 0; source < NumSources; source++) begin
        if (inflight[index].src_valid[source] &&
            inflight[index].src[source] == reg_idx_t'(register) &&
            !inflight[index].read_done[source] &&
            (inflight[index].needs_read[source] || inflight[index].issue_cycle >= cycle)) begin
          return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  function automatic bit register_planned(int warp, int register);
    foreach (next_plan[index]) begin
      if (next_plan[index].warp == warp && next_plan[index].register == register) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic fail(string message);
    errors++;
    if (errors <= 20) $display("tb_collect: cycle %0d: %s", cycle, message);
  endtask

  task automatic retire(int index);
    entry_busy[inflight[index].warp][inflight[index].entry] = 1'b0;
    sb_squash[inflight[index].warp][inflight[index].entry] <= 1'b0;
    inflight[index].valid = 1'b0;
  endtask

  // compare one transfer, or one branch target row, against the record
  task automatic check_transfer(int port, dispatch_t payload, bit whole);
    int index;
    int half;
    index = find_record(payload.tag.warp, payload.tag.entry);
    if (index < 0) begin
      fail($sformatf(
           "port %0d sent unknown warp %0d entry %0d", port, payload.tag.warp, payload.tag.entry));
      return;
    end
    if (inflight[index].port != ((port == PortBrx) ? PortCtrl : port_e'(port))) begin
      fail($sformatf("port %0d got an instruction of port %0d", port, inflight[index].port));
    end
    if (inflight[index].squash_cycle < present_since[port] && inflight[index].halves_sent == 0) begin
      fail($sformatf(
           "port %0d sent warp %0d entry %0d squashed at cycle %0d",
           port,
           payload.tag.warp,
           payload.tag.entry,
           inflight[index].squash_cycle
           ));
    end
    half = (HalfRate && !whole) ? inflight[index].halves_sent : 0;
    if (!whole && (32'(payload.tag.half) != half || payload.tag.partition != 1'b1)) begin
      fail($sformatf(
           "port %0d tag half %0d partition %0d", port, payload.tag.half, payload.tag.partition));
    end
    if (!whole && (payload.opcode != inflight[index].opcode ||
                   payload.func != inflight[index].func ||
                   payload.imm_valid != inflight[index].imm_valid ||
                   (inflight[index].imm_valid && payload.imm != inflight[index].imm))) begin
      fail($sformatf(
           "port %0d fields of warp %0d entry %0d", port, payload.tag.warp, payload.tag.entry));
    end
    if (HalfRate && !whole) begin
      if (payload.mask[NumLanes-1:HalfLanes] != '0 ||
          payload.mask[HalfLanes-1:0] != inflight[index].mask[half*HalfLanes+:HalfLanes]) begin
        fail($sformatf(
             "port %0d half %0d mask %h of %h", port, half, payload.mask, inflight[index].mask));
      end
    end else if (payload.mask != inflight[index].mask) begin
      fail($sformatf("port %0d mask %h expected %h", port, payload.mask, inflight[index].mask));
    end
    for (int lane = 0; lane < NumLanes; lane++) begin
      int source_lane;
      if (HalfRate && !whole && lane >= HalfLanes) continue;
      source_lane = (HalfRate && !whole) ? lane + half * HalfLanes : lane;
      if (!inflight[index].mask[source_lane]) continue;
      if (!whole && payload.pred_value[lane] != inflight[index].pred_value[source_lane]) begin
        fail($sformatf("port %0d predicate lane %0d", port, source_lane));
      end
      for (int source = 0; source < NumSources; source++) begin
        if (!inflight[index].src_valid[source]) continue;
        if (payload.operand[source][lane*DataWidth+:DataWidth] !=
            inflight[index].expected[source][source_lane*DataWidth+:DataWidth]) begin
          fail($sformatf(
               "port %0d warp %0d entry %0d source %0d lane %0d: %h, expected %h",
               port,
               payload.tag.warp,
               payload.tag.entry,
               source,
               source_lane,
               payload.operand[source][lane*DataWidth+:DataWidth],
               inflight[index].expected[source][source_lane*DataWidth+:DataWidth]
               ));
        end
      end
    end
    inflight[index].halves_sent++;
    if (!HalfRate || whole || inflight[index].halves_sent == 2) begin
      retire(index);
      finished++;
    end
  endtask

  // a load or store of a warp goes out only after every older one, with nothing between halves
  task automatic check_lsu_order(dispatch_t payload);
    int index;
    index = find_record(payload.tag.warp, payload.tag.entry);
    if (index < 0) return;
    if (index == order_load && order_load_sent == Never) order_load_sent = cycle;
    if (index == order_store && order_store_sent == Never) order_store_sent = cycle;
    if (index == order_other && order_other_sent == Never) order_other_sent = cycle;
    for (int record = 0; record < MaxInFlight; record++) begin
      if (record == index || !inflight[record].valid || inflight[record].port != PortLsu ||
          inflight[record].warp != payload.tag.warp) begin
        continue;
      end
      if ((inflight[record].alloc_number < inflight[index].alloc_number &&
           inflight[record].halves_sent == 0) || inflight[record].halves_sent == 1) begin
        fail($sformatf(
             "lsu order: warp %0d entry %0d sent while entry %0d has %0d halves out",
             payload.tag.warp,
             payload.tag.entry,
             inflight[record].entry,
             inflight[record].halves_sent
             ));
      end
    end
  endtask

  // issue to dispatch valid, against the budget of 2 cycles from the rfc and 3 with a bank read
  task automatic note_latency(int index);
    int latency;
    bit bank;
    latency = inflight[index].valid_cycle - inflight[index].issue_cycle;
    bank = inflight[index].needs_read != '0;
    if (latency < (bank ? 3 : 2)) begin
      fail($sformatf(
           "warp %0d entry %0d valid %0d cycles after issue",
           inflight[index].warp,
           inflight[index].entry,
           latency
           ));
    end
    if (bank) begin
      if (latency < best_bank_latency) best_bank_latency = latency;
    end else if (latency < best_rfc_latency) begin
      best_rfc_latency = latency;
    end
  endtask

  // checks of one cycle
  task automatic check_cycle();
    int index;

    // events of the previous cycle
    if (32'(collect_event_bank_reads) != expected_bank_reads) begin
      fail($sformatf(
           "bank read event %0d, expected %0d", collect_event_bank_reads, expected_bank_reads));
    end
    if (32'(collect_event_rfc_hits) != expected_rfc_hits) begin
      fail($sformatf("rfc hit event %0d, expected %0d", collect_event_rfc_hits, expected_rfc_hits));
    end
    conflicts += 32'(collect_event_bank_conflict);

    // lookup of the instruction issued in this cycle
    expected_rfc_hits = 0;
    if (issue_record >= 0) begin
      for (int source = 0; source < NumSources; source++) begin
        bit expect_lookup;
        expect_lookup = inflight[issue_record].src_valid[source] &&
            inflight[issue_record].warp < ActiveSlots &&
            inflight[issue_record].listed_cycle > cycle;
        if (collect_rfc_lookup_valid[source] != expect_lookup ||
            (expect_lookup &&
             (collect_rfc_lookup_slot[source] != slot_id_t'(inflight[issue_record].warp) ||
              collect_rfc_lookup_reg[source] != inflight[issue_record].src[source]))) begin
          fail($sformatf("lookup of source %0d", source));
        end
        if (expect_lookup &&
            (inflight[issue_record].mask & ~rfc_collect_hit_mask[source]) == '0 &&
            (inflight[issue_record].mask & rfc_collect_hit_mask[source]) != '0) begin
          expected_rfc_hits++;
          rfc_served++;
        end
      end
    end else if (|collect_rfc_lookup_valid) begin
      fail("lookup without an issue");
    end

    // reads granted last cycle reach the macros now, and a bank written now makes them void
    expected_bank_reads = 0;
    for (int record = 0; record < MaxInFlight; record++) begin
      if (!inflight[record].valid) continue;
      for (int source = 0; source < NumSources; source++) begin
        if (!inflight[record].in_flight[source]) continue;
        if (wb_rf_write_valid[inflight[record].bank[source]]) begin
          voided[record][source] = 1'b1;
          void_reads++;
        end else begin
          inflight[record].read_done[source] = 1'b1;
          expected_bank_reads++;
          bank_reads++;
        end
      end
    end

    // bank grants, the oldest pending operand of each bank first and the issuing instruction last
    for (int bank = 0; bank < NumBanks; bank++) begin
      int best;
      int best_source;
      best = -1;
      best_source = 0;
      for (int record = 0; record < MaxInFlight; record++) begin
        if (!inflight[record].valid || inflight[record].issue_cycle > cycle ||
            inflight[record].squash_cycle < cycle ||
            (inflight[record].issue_cycle == cycle && inflight[record].listed_cycle == cycle))
          continue;
        if (best >= 0 && inflight[record].issue_cycle >= inflight[best].issue_cycle) continue;
        for (int source = 0; source < NumSources; source++) begin
          if (inflight[record].needs_read[source] && !inflight[record].read_done[source] &&
              !inflight[record].in_flight[source] && !voided[record][source] &&
              inflight[record].bank[source] == BankWidth'(bank)) begin
            best = record;
            best_source = source;
            break;
          end
        end
      end
      if (best >= 0) begin
        if (!collect_rf_read_valid[bank] ||
            collect_rf_read_row[bank] != inflight[best].row[best_source]) begin
          fail($sformatf(
               "bank %0d read %0d row %0d, expected warp %0d entry %0d source %0d row %0d",
               bank,
               collect_rf_read_valid[bank],
               collect_rf_read_row[bank],
               inflight[best].warp,
               inflight[best].entry,
               best_source,
               inflight[best].row[best_source]
               ));
        end
        granted[best][best_source] = 1'b1;
      end else if (collect_rf_read_valid[bank]) begin
        fail($sformatf("bank %0d read with nothing to read", bank));
      end
    end

    // a void read asks again from the next cycle
    for (int record = 0; record < MaxInFlight; record++) begin
      for (int source = 0; source < NumSources; source++) begin
        inflight[record].in_flight[source] = granted[record][source];
        granted[record][source] = 1'b0;
        voided[record][source] = 1'b0;
      end
    end

    // unread sources are reported to the scoreboard
    for (int record = 0; record < MaxInFlight; record++) begin
      if (!inflight[record].valid || inflight[record].issue_cycle >= cycle ||
          inflight[record].squash_cycle < cycle)
        continue;
      for (int source = 0; source < NumSources; source++) begin
        bit seen;
        if (!inflight[record].src_valid[source] || inflight[record].read_done[source] ||
            !inflight[record].needs_read[source])
          continue;
        seen = 1'b0;
        for (int collector = 0; collector < NumCollectors; collector++) begin
          for (int other = 0; other < NumSources; other++) begin
            if (collect_sb_war_valid[collector] && collect_sb_war_pending[collector][other] &&
                collect_sb_war_warp[collector] == inflight[record].warp &&
                collect_sb_war_reg[collector][other] == inflight[record].src[source]) begin
              seen = 1'b1;
            end
          end
        end
        if (!seen) begin
          fail($sformatf(
               "unread source %0d of warp %0d entry %0d not reported",
               source,
               inflight[record].warp,
               inflight[record].entry
               ));
        end
      end
    end

    // transfers
    for (int port = 0; port < NumPorts; port++) begin
      bit        valid;
      bit        presented;
      bit        accept;
      dispatch_t payload;
      payload = '0;
      case (port)
        PortAlu: begin
          valid   = alu_dispatch_valid;
          accept  = alu_dispatch_ready;
          payload = alu_dispatch;
        end
        PortFma: begin
          valid   = fma_dispatch_valid;
          accept  = fma_dispatch_ready;
          payload = fma_dispatch;
        end
        PortSfu, PortLsu, PortMedia: begin
          valid   = collect_arb_req_valid[port-2];
          accept  = arb_collect_grant[port-2];
          payload = collect_arb_req[port-2];
        end
        default: begin
          valid              = collect_simt_brx_valid;
          accept             = 1'b1;
          payload.tag.warp   = collect_simt_brx_warp;
          payload.tag.entry  = collect_simt_brx_entry;
          payload.mask       = collect_simt_brx_mask;
          payload.operand[0] = collect_simt_brx_target;
        end
      endcase
      presented = (port >= PortSfu && port <= PortMedia) ? arb_collect_hold[port-2] : valid;
      if (offered[port] && !valid) withdrawals++;
      if (fault_offered[port] && !valid) fault_withdrawals++;
      offered[port] = valid && !accept;
      fault_offered[port] = 1'b0;
      if (valid && !presented && port >= PortSfu && port <= PortMedia) begin
        index = find_record(payload.tag.warp, payload.tag.entry);
        fault_offered[port] = index >= 0 && inflight[index].fault_cycle == cycle &&
            inflight[index].halves_sent == 0;
      end
      if (presented && !present_valid[port]) present_since[port] = cycle;
      present_valid[port] = presented && !accept;
      if (valid) begin
        index = find_record(payload.tag.warp, payload.tag.entry);
        if (index >= 0 && inflight[index].valid_cycle == Never) begin
          inflight[index].valid_cycle = cycle;
          note_latency(index);
        end
      end
      if (valid && accept && port == PortLsu) check_lsu_order(payload);
      if (valid && accept) check_transfer(port, payload, port == PortBrx);

      // a squashed request that the port has not shown must be gone
      if (valid && !presented && port != PortBrx) begin
        index = find_record(payload.tag.warp, payload.tag.entry);
        if (index >= 0 && inflight[index].squash_cycle < cycle &&
            inflight[index].halves_sent == 0) begin
          fail($sformatf(
               "port %0d still offers warp %0d entry %0d squashed at cycle %0d",
               port,
               payload.tag.warp,
               payload.tag.entry,
               inflight[index].squash_cycle
               ));
        end
      end
    end

    // drops
    if (collect_sb_drop_valid) begin
      index = find_record(collect_sb_drop_warp, collect_sb_drop_entry);
      if (index < 0 || inflight[index].squash_cycle >= cycle || inflight[index].halves_sent != 0) begin
        fail($sformatf(
             "drop of warp %0d entry %0d that was not squashed",
             collect_sb_drop_warp,
             collect_sb_drop_entry
             ));
      end else if (inflight[index].port == PortCtrl) begin
        fail($sformatf(
             "drop of the brx of warp %0d entry %0d completes its entry",
             collect_sb_drop_warp,
             collect_sb_drop_entry
             ));
      end else begin
        logic [NumSharedPorts-1:0] credit;
        credit = '0;
        if (inflight[index].port == PortSfu) credit[SharedSfu] = 1'b1;
        if (inflight[index].port == PortLsu) credit[SharedLsu] = 1'b1;
        if (inflight[index].port == PortMedia) credit[SharedMedia] = 1'b1;
        if (collect_arb_credit_return != credit) fail("credit return with a drop");
        retire(index);
        dropped++;
      end
    end else if (collect_arb_credit_return != '0) begin
      fail("credit return without a drop");
    end

    // a squashed brx leaves its collector silently, because the stack unit completes its entry
    for (int record = 0; record < MaxInFlight; record++) begin
      bit held;
      if (!inflight[record].valid || inflight[record].port != PortCtrl ||
          inflight[record].squash_cycle >= cycle)
        continue;
      held = 1'b0;
      for (int collector = 0; collector < NumCollectors; collector++) begin
        if (u_collect.unit_valid[collector] &&
            u_collect.unit_info[collector].warp == inflight[record].warp &&
            u_collect.unit_info[collector].entry == inflight[record].entry) begin
          held = 1'b1;
        end
      end
      if (!held) begin
        retire(record);
        dropped++;
        brx_drops++;
      end
    end
  endtask

  // writes of the cycle reach the model and the rfc stub
  task automatic apply_writes();
    foreach (plan[index]) begin
      int        slot;
      row_addr_t row;
      slot = plan[index].warp;
      row  = base_of(plan[index].warp) + row_addr_t'(plan[index].register);
      case (plan[index].kind)
        WriteBank: begin
          model_row[row] = merge(model_row[row], plan[index].data, plan[index].mask);
        end
        WriteEvict: begin
          rfc_valid[slot][plan[index].register] = 1'b0;
        end
        WriteUpdate: begin
          model_row[row] = merge(model_row[row], plan[index].data, plan[index].mask);
          rfc_mask[slot][plan[index].register] |= plan[index].mask;
          rfc_data[slot][plan[index].register] =
              merge(rfc_data[slot][plan[index].register], plan[index].data, plan[index].mask);
        end
        default: begin
          model_row[row] = merge(model_row[row], plan[index].data, plan[index].mask);
          rfc_valid[slot][plan[index].register] = 1'b1;
          rfc_mask[slot][plan[index].register] = plan[index].mask;
          rfc_data[slot][plan[index].register] = plan[index].data;
        end
      endcase
    end
    plan.delete();
  endtask

  // lookup answer and expected operands of the instruction issued this cycle
  task automatic prepare_lookup();
    lane_mask_t [NumSources-1:0] hit;
    row_data_t  [NumSources-1:0] data;
    for (int source = 0; source < NumSources; source++) begin
      hit[source]  = $urandom;
      data[source] = random_row();
    end
    if (issue_record >= 0) begin
      int warp;
      warp = inflight[issue_record].warp;
      for (int source = 0; source < NumSources; source++) begin
        row_addr_t row;
        int register;
        lane_mask_t hit_lanes;
        register = inflight[issue_record].src[source];
        row = base_of(warp) + row_addr_t'(register);
        hit_lanes = '0;
        if (warp < ActiveSlots && inflight[issue_record].src_valid[source]) begin
          hit[source] = rfc_valid[warp][register] ? rfc_mask[warp][register] : '0;
          if (rfc_valid[warp][register]) data[source] = rfc_data[warp][register];
          hit_lanes = hit[source];
        end
        inflight[issue_record].expected[source] = model_row[row];
        inflight[issue_record].bank[source] = row_bank(row);
        inflight[issue_record].row[source] = row_in_bank(row);
        inflight[issue_record].needs_read[source] = inflight[issue_record].src_valid[source] &&
            ((inflight[issue_record].mask & ~hit_lanes) != '0);
        // a register named by an earlier source is read from its bank once
        for (int first = 0; first < source; first++) begin
          if (inflight[issue_record].src_valid[first] &&
              inflight[issue_record].src[first] == inflight[issue_record].src[source]) begin
            if (inflight[issue_record].needs_read[source]) shared_reads++;
            inflight[issue_record].needs_read[source] = 1'b0;
          end
        end
      end
    end
    rfc_collect_hit_mask <= hit;
    rfc_collect_data     <= data;
  endtask

  // random writes for the next cycle that respect unread sources
  task automatic plan_writes();
    bit [NumBanks-1:0] bank_used;
    bank_used = '0;
    next_plan.delete();
    for (int attempt = 0; attempt < 4; attempt++) begin
      write_plan_t item;
      int          bank;
      row_addr_t   row;
      if ($urandom_range(0, 99) >= write_rate) continue;
      item.warp = $urandom_range(0, W - 1);
      item.register = $urandom_range(0, RegsPerWarp - 1);
      item.mask = random_mask();
      item.data = random_row();
      row = base_of(item.warp) + row_addr_t'(item.register);
      bank = row_bank(row);
      if (register_planned(item.warp, item.register)) continue;
      if (item.warp < ActiveSlots && rfc_valid[item.warp][item.register]) begin
        if ($urandom_range(0, 1) == 0 && !bank_used[bank]) begin
          item.kind = WriteEvict;
          item.mask = rfc_mask[item.warp][item.register];
          item.data = rfc_data[item.warp][item.register];
        end else begin
          item.kind = WriteUpdate;
        end
      end else if (item.warp < ActiveSlots && $urandom_range(0, 1) == 0) begin
        item.kind = WriteAllocate;
      end else begin
        item.kind = WriteBank;
      end
      if (item.kind != WriteEvict && register_blocked(item.warp, item.register)) continue;
      if ((item.kind == WriteBank || item.kind == WriteEvict) && bank_used[bank]) continue;
      if (item.kind == WriteBank || item.kind == WriteEvict) begin
        bank_used[bank] = 1'b1;
        wb_rf_write_row[bank]  <= row_in_bank(row);
        wb_rf_write_mask[bank] <= item.mask;
        wb_rf_write_data[bank] <= item.data;
      end
      next_plan.push_back(item);
    end
    wb_rf_write_valid <= bank_used;
  endtask

  // one issue for the next cycle, in the tail entry of its warp
  task automatic start_issue(issue_t issue);
    int warp;
    int record;
    warp = issue.warp;
    sched_issue       <= issue;
    sched_issue_valid <= 1'b1;
    first_after_reset = 1'b0;
    allocations[warp]++;
    if (!takes_collector(issue)) return;
    record                        = free_record();
    entry_busy[warp][issue.entry] = 1'b1;
    inflight[record]              = blank_record;
    inflight[record].valid        = 1'b1;
    inflight[record].warp         = issue.warp;
    inflight[record].entry        = issue.entry;
    inflight[record].port         = issue.inst.port;
    inflight[record].opcode       = issue.inst.opcode;
    inflight[record].mask         = issue.mask;
    inflight[record].pred_value   = issue.pred_value;
    inflight[record].func         = issue.inst.func;
    inflight[record].imm_valid    = issue.inst.imm_valid;
    inflight[record].imm          = issue.inst.imm;
    inflight[record].src_valid    = issue.inst.src_valid;
    inflight[record].src          = issue.inst.src;
    inflight[record].issue_cycle  = cycle + 1;
    inflight[record].squash_cycle = Never;
    inflight[record].listed_cycle = Never;
    inflight[record].fault_cycle  = Never;
    inflight[record].valid_cycle  = Never;
    inflight[record].alloc_number = allocations[warp];
    issue_record                  = record;
    issued++;
  endtask

  function automatic bit tail_free(int warp);
    int entry;
    entry = allocations[warp] % PendingEntries;
    return !entry_busy[warp][entry] && !sb_squash[warp][entry] && free_record() >= 0;
  endfunction

  function automatic issue_t plain_issue(int warp, opcode_e opcode);
    issue_t issue;
    issue             = '0;
    issue.warp        = warp_id_t'(warp);
    issue.slot        = slot_id_t'(warp);
    issue.slot_valid  = warp < ActiveSlots;
    issue.entry       = entry_id_t'(allocations[warp] % PendingEntries);
    issue.mask        = '1;
    issue.pred_value  = '1;
    issue.inst.opcode = opcode;
    issue.inst.port   = opcode_port(opcode);
    return issue;
  endfunction

  // the next instruction, within the free collectors
  task automatic plan_issue();
    issue_t issue;
    int     warp;
    int     free_after;
    sched_issue_valid <= 1'b0;
    issue_record = -1;
    free_after = 32'(collect_sched_free_count) -
        ((sched_issue_valid && takes_collector(sched_issue)) ? 1 : 0);
    if (phase != PhaseRun || free_after <= 0 || !(first_after_reset || $urandom_range(
            0, 99
        ) < issue_rate)) begin
      return;
    end
    warp = $urandom_range(0, W - 1);
    if (!tail_free(warp)) return;
    case ($urandom_range(
        0, 11
    ))
      0, 1, 2: issue = plain_issue(warp, OpIadd);
      3, 4:    issue = plain_issue(warp, OpFfma);
      5:       issue = plain_issue(warp, OpRcp);
      6:       issue = plain_issue(warp, OpLd);
      7:       issue = plain_issue(warp, OpSt);
      8:       issue = plain_issue(warp, OpVadd8);
      9:       issue = plain_issue(warp, OpBrx);
      10:      issue = plain_issue(warp, OpNop);
      default: issue = plain_issue(warp, OpSel);
    endcase
    issue.seq            = 16'($urandom);
    issue.mask           = random_mask();
    issue.pred_value     = $urandom;
    issue.inst.fault     = $urandom_range(0, 30) == 0;
    issue.inst.func      = FuncWidth'($urandom);
    issue.inst.imm_valid = $urandom_range(0, 3) == 0;
    issue.inst.imm       = ImmWidth'($urandom);
    issue.inst.pc        = $urandom;
    for (int source = 0; source < NumSources; source++) begin
      issue.inst.src_valid[source] = issue.inst.opcode != OpNop &&
          (source == 0 || (issue.inst.opcode != OpBrx && $urandom_range(0, 3) != 0));
      issue.inst.src[source] = reg_idx_t'($urandom_range(0, RegsPerWarp - 1));
    end
    start_issue(issue);
  endtask

  // A fault seen in the next cycle squashes the entries of one warp behind allocation number
  // after, including an instruction that issues in that cycle. The scoreboard marks them two
  // cycles later.
  task automatic fault_pulse(int warp, int after);
    int source;
    source = $urandom_range(0, FaultSources - 1);
    fault_valid[source] <= 1'b1;
    fault_warp[source]  <= warp_id_t'(warp);
    fault_entry[source] <= entry_id_t'((after - 1) % PendingEntries);
    squash_after(warp, after, 2);
  endtask

  task automatic squash_after(int warp, int after, int delay);
    for (int record = 0; record < MaxInFlight; record++) begin
      if (inflight[record].valid && inflight[record].warp == warp_id_t'(warp) &&
          inflight[record].alloc_number > after && inflight[record].squash_cycle == Never) begin
        inflight[record].squash_cycle = cycle + 1;
        inflight[record].listed_cycle = cycle + 1 + delay;
        if (delay != 0) inflight[record].fault_cycle = cycle + 1;
        squashes++;
        if (inflight[record].halves_sent == 1) between_halves++;
      end
    end
  endtask

  // the scoreboard's squash bits of the coming cycle
  task automatic list_squashes();
    for (int record = 0; record < MaxInFlight; record++) begin
      if (inflight[record].valid && inflight[record].listed_cycle == cycle + 1) begin
        sb_squash[inflight[record].warp][inflight[record].entry] <= 1'b1;
      end
    end
  endtask

  // a trap squashes the younger entries of one warp, through the scoreboard, a fault of the
  // next cycle or a watchdog pulse
  task automatic plan_squash();
    int warp;
    int aim;
    int lowest;
    int highest;
    if (phase != PhaseRun || $urandom_range(0, 99) >= 5) return;
    warp = $urandom_range(0, W - 1);
    aim  = -1;

    // often aim at a request that waits for its shared port, so it is withdrawn
    for (int port = 0; port < NumSharedPorts; port++) begin
      int index;
      if (!collect_arb_req_valid[port] || arb_collect_hold[port] || $urandom_range(0, 1) == 0) begin
        continue;
      end
      index = find_record(collect_arb_req[port].tag.warp, collect_arb_req[port].tag.entry);
      if (index >= 0) begin
        warp = inflight[index].warp;
        aim  = index;
      end
    end

    // the fault lies within the last eight allocations before the next cycle
    lowest  = (tail_count[warp] > PendingEntries) ? tail_count[warp] - PendingEntries + 1 : 1;
    highest = (aim >= 0) ? inflight[aim].alloc_number - 1 : tail_count[warp];
    case ($urandom_range(
        0, 2
    ))
      0: begin
        if (aim >= 0) begin
          squash_after(warp, inflight[aim].alloc_number - 1, 0);
        end else begin
          squash_after(warp, allocations[warp] - $urandom_range(0, 4), 0);
        end
      end
      1: begin
        if (lowest <= highest) begin
          fault_pulse(warp, $urandom_range(lowest, highest));
        end else begin
          stop[warp] <= 1'b1;
          squash_after(warp, 0, 2);
        end
      end
      default: begin
        stop[warp] <= 1'b1;
        squash_after(warp, 0, 2);
      end
    endcase
  endtask

  localparam int OrderWarp = 20;

  // a request withdrawn in the cycle its fault is seen, with an issue of the same warp in that
  // cycle, after the random run has drained
  task automatic directed_step();
    issue_t issue;
    int     warp;
    sched_issue_valid <= 1'b0;
    issue_record = -1;
    warp = 5;
    case (directed_state)
      DirectedOlder: begin
        start_issue(plain_issue(warp, OpIadd));
        directed_state = DirectedSfu;
      end
      DirectedSfu: begin
        start_issue(plain_issue(warp, OpRcp));
        directed_sfu   = issue_record;
        directed_state = DirectedFault;
      end
      DirectedFault: begin
        if (collect_arb_req_valid[SharedSfu] && !arb_collect_hold[SharedSfu]) begin
          if (find_record(
                  collect_arb_req[SharedSfu].tag.warp, collect_arb_req[SharedSfu].tag.entry
              ) != directed_sfu) begin
            fail("directed: another sfu request");
          end
          start_issue(plain_issue(warp, OpLd));
          directed_load = issue_record;
          fault_pulse(warp, inflight[directed_sfu].alloc_number - 1);
          directed_cycle = cycle + 1;
          directed_state = DirectedCheck;
        end
      end
      DirectedCheck: begin
        if (cycle == directed_cycle + 1) begin
          if (collect_arb_req_valid[SharedSfu] || collect_arb_req_valid[SharedLsu]) begin
            fail("directed: request after the cycle its fault was seen");
          end
          directed_state = DirectedDrop;
        end
      end
      DirectedDrop: begin
        if (!inflight[directed_sfu].valid && !inflight[directed_load].valid) begin
          directed_state = DirectedDone;
        end
      end

      // an older load that waits for three reads of one bank, a younger store of its warp that
      // is ready first, and a load of another warp that must not wait behind them
      OrderLoad: begin
        issue = plain_issue(OrderWarp, OpLd);
        for (int source = 0; source < NumSources; source++) begin
          issue.inst.src_valid[source] = 1'b1;
          issue.inst.src[source] = reg_idx_t'(source * NumBanks);
        end
        start_issue(issue);
        order_load = issue_record;
        directed_state = OrderStore;
      end
      OrderStore: begin
        start_issue(plain_issue(OrderWarp, OpSt));
        order_store = issue_record;
        directed_state = OrderOther;
      end
      OrderOther: begin
        start_issue(plain_issue(OrderWarp + 1, OpLd));
        order_other = issue_record;
        directed_state = OrderWait;
      end
      OrderWait: begin
        for (int collector = 0; collector < NumCollectors; collector++) begin
          if (order_store_ready == Never && u_collect.unit_valid[collector] &&
              u_collect.unit_ready[collector] &&
              u_collect.unit_info[collector].warp == warp_id_t'(OrderWarp) &&
              u_collect.unit_info[collector].opcode == OpSt) begin
            order_store_ready = cycle;
          end
        end
        if (order_load_sent != Never && order_store_sent != Never && order_other_sent != Never) begin
          directed_state = OrderDone;
        end
      end
      default: ;
    endcase
  endtask

  // clock and phases
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    phase           = PhaseWarmup;
    rst_n           = 1'b0;
    issue_rate      = 70;
    write_rate      = 30;
    ready_rate      = 70;
    fault_valid     = '0;
    fault_warp      = '0;
    fault_entry     = '0;
    stop            = '0;
    sb_collect_tail = '0;
    for (int warp = 0; warp < W; warp++) begin
      allocations[warp] = 0;
      tail_count[warp]  = 0;
    end
    for (int warp = 0; warp < W; warp++) begin
      warp_info[warp]           = '0;
      warp_info[warp].reg_base  = base_of(warp);
      warp_info[warp].reg_count = RegCountWidth'(RegsPerWarp);
    end
    wait (warm_row == BankRows);
    @(negedge clk);
    rst_n = 1'b1;
    phase = PhaseRun;
    first_after_reset = 1'b1;
    repeat (Cycles / 2) @(negedge clk);

    // reset in mid-traffic
    phase = PhaseReset;
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    phase = PhaseRun;
    first_after_reset = 1'b1;
    issue_rate = 95;
    write_rate = 60;
    ready_rate = 40;
    repeat (Cycles / 4) @(negedge clk);
    issue_rate = 60;
    write_rate = 10;
    ready_rate = 95;
    repeat (Cycles / 4) @(negedge clk);

    // drain
    phase = PhaseDrain;
    ready_rate = 100;
    for (int wait_cycle = 0; wait_cycle < DrainCycles; wait_cycle++) begin
      @(negedge clk);
      if (finished + dropped == issued) break;
    end

    // directed withdrawal in the cycle the fault is seen
    phase = PhaseDirected;
    directed_state = DirectedOlder;
    for (int wait_cycle = 0; wait_cycle < 100; wait_cycle++) begin
      @(negedge clk);
      if (directed_state == DirectedDone && finished + dropped == issued) break;
    end
    if (directed_state != DirectedDone) begin
      fail("directed: the squashed sfu and load instructions were not dropped");
    end

    // loads and stores of one warp in order, with another warp passing them
    order_load = -1;
    order_store = -1;
    order_other = -1;
    phase = PhaseOrder;
    directed_state = OrderLoad;
    order_load_sent = Never;
    order_store_sent = Never;
    order_other_sent = Never;
    order_store_ready = Never;
    for (int wait_cycle = 0; wait_cycle < 100; wait_cycle++) begin
      @(negedge clk);
      if (directed_state == OrderDone && finished + dropped == issued) break;
    end
    $display(
        "tb_collect: order case: load sent at %0d, store ready at %0d and sent at %0d, other warp's load sent at %0d",
        order_load_sent, order_store_ready, order_store_sent, order_other_sent);
    if (directed_state != OrderDone) begin
      fail("order: the load and store were not all sent");
    end else if (!(order_other_sent < order_load_sent && order_load_sent < order_store_sent &&
                   order_store_ready < order_load_sent)) begin
      fail("order: the older load did not hold its warp's ready store, or held the other warp");
    end
    if (finished + dropped != issued) begin
      fail($sformatf(
           "%0d instructions lost: issued %0d, dispatched %0d, dropped %0d",
           issued - finished - dropped,
           issued,
           finished,
           dropped
           ));
    end
    $display(
        "tb_collect: half rate %0d seed %0d: %0d issued, %0d dispatched, %0d dropped, %0d squashed, %0d bank reads, %0d bank writes, %0d operands wholly from the rfc, %0d reads shared by two sources, %0d requests withdrawn, %0d of them in the cycle their fault was seen, %0d squashed brx dropped, %0d void reads, %0d conflict cycles, shortest issue to dispatch %0d from the rfc and %0d with a bank read, %0d squashed between halves",
        HalfRate, seed, issued, finished, dropped, squashes, bank_reads, bank_writes, rfc_served,
        shared_reads, withdrawals, fault_withdrawals, brx_drops, void_reads, conflicts,
        best_rfc_latency, best_bank_latency, between_halves);
    if (errors != 0 || finished < Cycles / 8 || dropped == 0 || conflicts == 0 ||
        shared_reads == 0 || withdrawals == 0 || fault_withdrawals == 0 || brx_drops == 0 || void_reads == 0 || best_rfc_latency != 2 ||
        best_bank_latency != 3 || (HalfRate && between_halves == 0)) begin
      $display("tb_collect: FAIL with %0d errors", errors);
      $fatal(1);
    end
    $display("tb_collect: PASS");
    $finish;
  end

  // per cycle: checks, model update, next stimulus
  always @(posedge clk) begin
    cycle <= cycle + 1;
    foreach (plan[index]) begin
      if (plan[index].kind == WriteBank || plan[index].kind == WriteEvict) bank_writes++;
    end
    apply_writes();

    if (phase == PhaseWarmup) begin
      // every row written once under reset, so the model starts known
      for (int bank = 0; bank < NumBanks; bank++) begin
        row_data_t data;
        data = random_row();
        if (warm_row < BankRows) model_row[warm_row*NumBanks+bank] = data;
        wb_rf_write_row[bank]  <= bank_row_t'(warm_row);
        wb_rf_write_mask[bank] <= '1;
        wb_rf_write_data[bank] <= data;
      end
      wb_rf_write_valid <= (warm_row < BankRows) ? '1 : '0;
      if (warm_row < BankRows) warm_row <= warm_row + 1;
    end else if (!rst_n || phase == PhaseReset) begin
      for (int record = 0; record < MaxInFlight; record++) inflight[record].valid = 1'b0;
      for (int warp = 0; warp < W; warp++) begin
        for (int entry = 0; entry < PendingEntries; entry++) entry_busy[warp][entry] = 1'b0;
      end
      for (int port = 0; port < NumPorts; port++) begin
        present_valid[port] = 1'b0;
        offered[port] = 1'b0;
        fault_offered[port] = 1'b0;
      end
      for (int warp = 0; warp < W; warp++) begin
        allocations[warp] = 0;
        tail_count[warp]  = 0;
      end
      issued              = finished + dropped;
      issue_record        = -1;
      lookup_record       = -1;
      expected_bank_reads = 0;
      expected_rfc_hits   = 0;
      sb_squash         <= '0;
      sb_collect_tail   <= '0;
      fault_valid       <= '0;
      stop              <= '0;
      locked            <= '0;
      choose_enable     <= '0;
      sched_issue_valid <= 1'b0;
      wb_rf_write_valid <= '0;
      next_plan.delete();
    end else begin
      check_cycle();
      fault_valid <= '0;
      stop        <= '0;
      for (int warp = 0; warp < W; warp++) begin
        tail_count[warp] = allocations[warp];
        sb_collect_tail[warp] <= entry_id_t'(allocations[warp] % PendingEntries);
      end

      if (phase == PhaseDirected || phase == PhaseOrder) begin
        directed_step();
      end else begin
        plan_issue();
      end
      prepare_lookup();
      plan_squash();
      list_squashes();
      plan_writes();
      alu_dispatch_ready <= $urandom_range(0, 99) < ready_rate;
      fma_dispatch_ready <= $urandom_range(0, 99) < ready_rate;
      for (int port = 0; port < NumSharedPorts; port++) begin
        grant_enable[port]  <= $urandom_range(0, 99) < ready_rate;
        choose_enable[port] <= phase != PhaseDirected && $urandom_range(0, 99) < 15;
      end
      locked <= arb_collect_hold & ~arb_collect_grant;
    end
    plan = next_plan;
  end

endmodule
