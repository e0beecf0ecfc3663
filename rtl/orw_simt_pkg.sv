package orw_simt_pkg;

  import orw_pkg::*;

  // step of a control operation
  typedef enum logic [3:0] {
    StepLaunch     = 4'd0,
    StepNop        = 4'd1,
    StepBssy       = 4'd2,
    StepBsync      = 4'd3,
    StepBra        = 4'd4,
    StepBrx        = 4'd5,
    StepExit       = 4'd6,
    StepYield      = 4'd7,
    StepBar        = 4'd8,
    StepBarDone    = 4'd9,
    StepBarTimeout = 4'd10
  } step_e;

  // pending control operation of one warp
  typedef struct packed {
    step_e                              step;
    logic                               wait_targets;
    logic                               wait_barrier;
    entry_id_t                          entry;
    pc_t                                pc;
    pc_t                                target;
    lane_mask_t                         mask;
    logic [ConvergenceBarrierWidth-1:0] barrier;
    lane_mask_t                         brx_same;
  } simt_op_t;

endpackage
