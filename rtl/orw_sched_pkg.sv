package orw_sched_pkg;

  import orw_pkg::*;

  // ready cycles without issue after which an active warp goes first
  localparam int IssueBound = 16;
  localparam int IssueWaitWidth = $clog2(IssueBound + 1);

  // issued instructions not yet visible in the collectors' source report
  localparam int WarShadows = 2;

  localparam int FreeCountWidth = $clog2(NumCollectors + 1);

  // cycles after a flush request before the slot's clean flag counts
  localparam int FlushSettle = 2;
  localparam int SettleWidth = $clog2(FlushSettle + 1);

  localparam int QuantumWidth = 16;

  // an lsu or media instruction can wait in its collector while another holds the dispatch register
  localparam int CreditWidth = 2;

  function automatic logic [CreditWidth-1:0] port_credits(int port);
    return port == int'(SharedSfu) ? CreditWidth'(1) : CreditWidth'(2);
  endfunction

  // fields of a pending entry that the hazard checks read
  typedef struct packed {
    logic dst_valid;
    logic dst_predicate;
    reg_idx_t dst;
    hint_t hint;
    port_e port;
    logic is_load;
    logic is_store;
  } sb_entry_t;

  typedef enum logic [1:0] {
    SlotFree  = 2'd0,
    SlotRun   = 2'd1,
    SlotFlush = 2'd2
  } slot_state_e;

  // verilator lint_off UNUSEDSIGNAL
  // each helper reads a few fields of a wide struct
  function automatic sb_entry_t sb_entry_of(inst_t inst);
    sb_entry_t entry;
    entry.dst_valid = inst.dst_valid & ~inst.fault;
    entry.dst_predicate = inst.dst_predicate;
    entry.dst = inst.dst;
    entry.hint = inst.dst_hint;
    entry.port = inst.port;
    entry.is_load = inst.is_load & ~inst.fault;
    entry.is_store = inst.is_store & ~inst.fault;
    return entry;
  endfunction

  // loads and stores wait for the load-store unit, an sfu result is not a long wait
  function automatic logic entry_is_long(sb_entry_t entry);
    return entry.port == PortLsu && (entry.is_load || entry.is_store);
  endfunction

  function automatic logic inst_needs_collector(inst_t inst);
    return !inst.fault && (inst.port != PortCtrl || inst.opcode == OpBrx);
  endfunction

  // shared port used by an instruction, one-hot by shared_port_e
  function automatic logic [NumSharedPorts-1:0] inst_shared_port(inst_t inst);
    logic [NumSharedPorts-1:0] ports;
    ports = '0;
    if (!inst.fault) begin
      ports[SharedSfu]   = inst.port == PortSfu;
      ports[SharedLsu]   = inst.port == PortLsu;
      ports[SharedMedia] = inst.port == PortMedia;
    end
    return ports;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic logic warp_in_partition(global_warp_t warp, bit partition);
    return (warp >= global_warp_t'(WarpsPerPartition)) == partition;
  endfunction

  function automatic warp_id_t local_warp(global_warp_t warp, bit partition);
    return warp_id_t'(warp - (partition ? global_warp_t'(WarpsPerPartition) : '0));
  endfunction

  function automatic global_warp_t global_warp(warp_id_t warp, bit partition);
    return global_warp_t'(warp) + (partition ? global_warp_t'(WarpsPerPartition) : '0);
  endfunction

endpackage
