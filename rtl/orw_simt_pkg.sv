package orw_simt_pkg;

  import orw_pkg::*;

  // step of a control instruction in the stack pipeline
  typedef enum logic [3:0] {
    StepLaunch     = 4'd0,
    StepNop        = 4'd1,
    StepSsy        = 4'd2,
    StepBra        = 4'd3,
    StepBrxFirst   = 4'd4,
    StepBrxSecond  = 4'd5,
    StepSync       = 4'd6,
    StepPop        = 4'd7,
    StepExit       = 4'd8,
    StepBar        = 4'd9,
    StepBarDone    = 4'd10,
    StepBarTimeout = 4'd11
  } step_e;

  // pending control instruction of one warp
  typedef struct packed {
    step_e      step;
    logic       wait_targets;
    logic       wait_barrier;
    entry_id_t  entry;
    pc_t        pc;
    pc_t        target;
    lane_mask_t mask;
    pc_t        brx_target;
    lane_mask_t brx_same;
  } simt_op_t;

endpackage
