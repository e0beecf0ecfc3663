package orw_collect_pkg;

  import orw_pkg::*;

  // alu and fma, then the shared ports
  localparam int NumDestinations = 2 + NumSharedPorts;
  localparam port_e Destination[NumDestinations] = '{PortAlu, PortFma, PortSfu, PortLsu, PortMedia};

  // poisoned releases of the result buses and faulting completions of the SIMT unit
  localparam int FaultSources = ResultBuses + 1;

  // instruction held by one collector unit; port PortCtrl marks a BRX
  typedef struct packed {
    warp_id_t warp;
    entry_id_t entry;
    port_e port;
    opcode_e opcode;
    logic [FuncWidth-1:0] func;
    lane_mask_t mask;
    lane_mask_t pred_value;
    logic imm_valid;
    logic [ImmWidth-1:0] imm;
  } collector_info_t;

endpackage
