package orw_rfcwb_pkg;

  import orw_pkg::*;

  localparam int BusWidth = $clog2(ResultBuses);
  localparam int PredPorts = 2;

  // copies of each bank's address and enables, one per group of macros
  localparam int BankGroups = 4;

  // cycles a flush eviction waits for a bank that results keep taking
  localparam int FlushWaitBound = 4;
  localparam int FlushWaitWidth = $clog2(FlushWaitBound + 1);

  // result buses in priority order of the merge
  localparam int BusAlu = 0;
  localparam int BusFma = 1;
  localparam int BusSfuMedia = 2;
  localparam int BusLsu = 3;

  // write-back input queues, the sfu and media queues share one bus
  localparam int Queues = ResultPorts;
  localparam int QueueAlu = 0;
  localparam int QueueFma = 1;
  localparam int QueueSfu = 2;
  localparam int QueueMedia = 3;
  localparam int QueueLsu = 4;

  // next-use distance of an entry, 0 once its last use has passed
  localparam logic [HintWidth-1:0] DistanceDead = 3'd0;
  localparam logic [HintWidth-1:0] DistanceFar = 3'd7;

  // what write-back stage 2 does with a result
  typedef enum logic [2:0] {
    ActionRelease = 3'd0,
    ActionPred    = 3'd1,
    ActionHit     = 3'd2,
    ActionAlloc   = 3'd3,
    ActionBank    = 3'd4
  } wb_action_e;

  // control state of one entry, exported to write-back
  typedef struct packed {
    logic valid;
    logic dirty;
    reg_idx_t register_index;
    row_addr_t row;
    logic [HintWidth-1:0] distance;
  } rfc_entry_state_t;

  // register and next-use distance that an entry holds after this cycle
  typedef struct packed {
    reg_idx_t register_index;
    logic [HintWidth-1:0] distance;
  } rfc_entry_next_t;

  // one bit per entry of the whole cache, of which a smaller cache uses the low slots and ways
  typedef logic [ActiveSlots-1:0][RfcEntries-1:0] rfc_entry_mask_t;

  // stage-2 write into the cache, its entry one-hot and repeated in install by an allocation
  typedef struct packed {
    rfc_entry_mask_t entry;
    rfc_entry_mask_t install;
    reg_idx_t register_index;
    row_addr_t row;
    hint_t hint;
    lane_mask_t mask;
  } rfc_write_t;

  // eviction registered at the end of stage 1 and read in stage 2
  typedef struct packed {
    logic valid;
    rfc_entry_mask_t entry;
  } rfc_evict_t;

  // Control fields of a result, held apart from its lanes in the write-back skid buffers. The
  // destination is looked up in the scoreboard as the result is accepted, which is safe because
  // an entry keeps its destination until its release, so stage 1 starts from registers.
  typedef struct packed {
    tag_t tag;
    logic poison;
    logic [WarpsPerPartition-1:0] warp_onehot;
    logic dst_valid;
    logic dst_predicate;
    reg_idx_t dst;
    hint_t hint;
    row_addr_t row;
    logic writes_register;
    logic writes_predicate;
  } wb_control_t;

  // lanes of a result, read from the skid buffers in stage 1 only for stage 2
  typedef struct packed {
    lane_mask_t mask;
    lane_mask_t pred_value;
    logic [PortDataWidth-1:0] data;
  } wb_lanes_t;

  // copies of the skid read pointer, each for a slice of the control fields
  localparam int ControlCopies = 16;
  localparam int ControlSlice = ($bits(wb_control_t) + ControlCopies - 1) / ControlCopies;

  // bits of the prepared compares read through one copy of the skid read pointer
  localparam int CompareSlice = 8;

  // bank write loaded in stage 1 and performed in stage 2
  typedef struct packed {
    logic valid;
    bank_row_t row;
  } bank_write_t;

endpackage
