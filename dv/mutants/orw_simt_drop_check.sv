module orw_simt_drop_check
  import orw_pkg::*;
#(
    parameter  int Warps    = WarpsPerPartition,
    localparam int PredRegs = NumPredicates - 1
) (
    input logic clk,
    input logic rst_n
);

  typedef struct packed {
    logic                                 redirect_valid;
    warp_id_t                             redirect_warp;
    pc_t                                  redirect_pc;
    lane_mask_t [Warps-1:0]               active;
    lane_mask_t [Warps-1:0][PredRegs-1:0] pred;
    logic [Warps-1:0]                     wait_short;
    logic [Warps-1:0]                     wait_long;
    logic                                 complete_valid;
    warp_id_t                             complete_warp;
    entry_id_t                            complete_entry;
    logic                                 complete_fault;
    logic [$bits(cause_e)-1:0]            complete_cause;
    logic                                 arrive_valid;
    warp_id_t                             arrive_warp;
    logic                                 exit_valid;
    warp_id_t                             exit_warp;
    logic [Warps-1:0]                     idle;
    logic                                 event_switch;
    logic                                 event_yield;
  } simt_outputs_t;

  // registers that the mutant loads apart from the original
  typedef struct packed {
    logic                      commit_dropped;
    logic                      redirect_valid;
    logic                      exit_valid;
    logic                      switch_valid;
    logic                      yield_valid;
    logic                      complete_fault;
    logic [$bits(cause_e)-1:0] complete_cause;
  } simt_loaded_t;

  typedef struct packed {
    simt_outputs_t outputs;
    simt_loaded_t  loaded;
  } simt_settled_t;

  logic          [Warps-1:0] warp_kill;
  logic          [Warps-1:0] sb_simt_stopped;
  logic          [Warps-1:0] halted;
  logic          [Warps-1:0] halted_q;
  logic                      select_valid;
  warp_id_t                  select_warp;
  logic                      compare_valid;
  warp_id_t                  compare_warp;
  logic                      commit_valid;
  warp_id_t                  commit_warp;
  logic                      select_dropped;
  logic                      compare_dropped;
  logic          [Warps-1:0] commit_grant;
  logic                      commit_halted;
  simt_outputs_t             gold;
  simt_outputs_t             gate;
  simt_loaded_t              gold_loaded;
  simt_loaded_t              gate_loaded;
  logic                      dropped_halted;
  logic                      grant_known;
  logic                      outputs_agree;
  logic                      settled_agree;

  // The kill and stop inputs are read here, so they are wired to signals left undriven, which
  // become free inputs like the rest.
  miter copies (
      .trigger                            (),
      .in_clk                             (clk),
      .in_rst_n                           (rst_n),
      .in_warp_kill                       (warp_kill),
      .in_sb_simt_stopped                 (sb_simt_stopped),
      .\gold.u_select.select_valid_q      (select_valid),
      .\gold.u_select.select_warp_q       (select_warp),
      .\gold.u_select.compare_valid_q     (compare_valid),
      .\gold.u_select.compare_warp_q      (compare_warp),
      .\gold.u_select.commit_valid_q      (commit_valid),
      .\gold.commit_warp                  (commit_warp),
      .\gold.u_select.select_dropped_q    (select_dropped),
      .\gold.u_select.compare_dropped_q   (compare_dropped),
      .\gold.u_select.commit_grant_q      (commit_grant),
      .\gold.u_select.commit_dropped_q    (gold_loaded.commit_dropped),
      .\gold.redirect_valid_q             (gold_loaded.redirect_valid),
      .\gold.exit_valid_q                 (gold_loaded.exit_valid),
      .\gold.switch_valid_q               (gold_loaded.switch_valid),
      .\gold.yield_valid_q                (gold_loaded.yield_valid),
      .\gold.complete_fault_q             (gold_loaded.complete_fault),
      .\gold.complete_cause_q             (gold_loaded.complete_cause),
      .\gate.u_select.commit_dropped_q    (gate_loaded.commit_dropped),
      .\gate.redirect_valid_q             (gate_loaded.redirect_valid),
      .\gate.exit_valid_q                 (gate_loaded.exit_valid),
      .\gate.switch_valid_q               (gate_loaded.switch_valid),
      .\gate.yield_valid_q                (gate_loaded.yield_valid),
      .\gate.complete_fault_q             (gate_loaded.complete_fault),
      .\gate.complete_cause_q             (gate_loaded.complete_cause),
      .gold_simt_fetch_redirect_valid     (gold.redirect_valid),
      .gold_simt_fetch_redirect_warp      (gold.redirect_warp),
      .gold_simt_fetch_redirect_pc        (gold.redirect_pc),
      .gold_simt_sched_active             (gold.active),
      .gold_simt_sched_pred               (gold.pred),
      .gold_simt_sched_wait               (gold.wait_short),
      .gold_simt_sched_wait_long          (gold.wait_long),
      .gold_simt_sb_complete_valid        (gold.complete_valid),
      .gold_simt_sb_complete_warp         (gold.complete_warp),
      .gold_simt_sb_complete_entry        (gold.complete_entry),
      .gold_simt_sb_complete_fault        (gold.complete_fault),
      .gold_simt_sb_complete_cause        (gold.complete_cause),
      .gold_simt_warpctl_bar_arrive_valid (gold.arrive_valid),
      .gold_simt_warpctl_bar_arrive_warp  (gold.arrive_warp),
      .gold_simt_warpctl_exit_valid       (gold.exit_valid),
      .gold_simt_warpctl_exit_warp        (gold.exit_warp),
      .gold_simt_part_idle                (gold.idle),
      .gold_simt_event_switch             (gold.event_switch),
      .gold_simt_event_yield              (gold.event_yield),
      .gate_simt_fetch_redirect_valid     (gate.redirect_valid),
      .gate_simt_fetch_redirect_warp      (gate.redirect_warp),
      .gate_simt_fetch_redirect_pc        (gate.redirect_pc),
      .gate_simt_sched_active             (gate.active),
      .gate_simt_sched_pred               (gate.pred),
      .gate_simt_sched_wait               (gate.wait_short),
      .gate_simt_sched_wait_long          (gate.wait_long),
      .gate_simt_sb_complete_valid        (gate.complete_valid),
      .gate_simt_sb_complete_warp         (gate.complete_warp),
      .gate_simt_sb_complete_entry        (gate.complete_entry),
      .gate_simt_sb_complete_fault        (gate.complete_fault),
      .gate_simt_sb_complete_cause        (gate.complete_cause),
      .gate_simt_warpctl_bar_arrive_valid (gate.arrive_valid),
      .gate_simt_warpctl_bar_arrive_warp  (gate.arrive_warp),
      .gate_simt_warpctl_exit_valid       (gate.exit_valid),
      .gate_simt_warpctl_exit_warp        (gate.exit_warp),
      .gate_simt_part_idle                (gate.idle),
      .gate_simt_event_switch             (gate.event_switch),
      .gate_simt_event_yield              (gate.event_yield)
  );

  function automatic logic halted_warp(logic [Warps-1:0] warps, warp_id_t warp);
    return 32'(warp) < Warps ? warps[warp] : 1'b0;
  endfunction

  // the redirect, completion and exit fields are read only with their valid
  function automatic simt_outputs_t visible(simt_outputs_t outputs);
    visible = outputs;
    if (!outputs.redirect_valid) begin
      visible.redirect_warp = '0;
      visible.redirect_pc   = '0;
    end
    if (!outputs.complete_valid) begin
      visible.complete_fault = '0;
      visible.complete_cause = '0;
    end
    if (!outputs.exit_valid) begin
      visible.exit_warp = '0;
    end
  endfunction

  // the outputs and registers, with every field cleared that waits for its valid
  function automatic simt_settled_t settled(simt_outputs_t outputs, simt_loaded_t loaded);
    settled.outputs = visible(outputs);
    settled.loaded  = loaded;
    if (!outputs.complete_valid) begin
      settled.loaded.complete_fault = '0;
      settled.loaded.complete_cause = '0;
    end
  endfunction

  assign halted = warp_kill | sb_simt_stopped;

  always_ff @(posedge clk) begin
    halted_q <= halted;
  end

  always_comb begin
    // a warp halted in one stage of its selection is still halted in the next
    if (select_valid && halted_warp(halted_q, select_warp)) begin
      assume (halted_warp(halted, select_warp));
    end
    if (compare_valid && halted_warp(halted_q, compare_warp)) begin
      assume (halted_warp(halted, compare_warp));
    end
    if (commit_valid && halted_warp(halted_q, commit_warp)) begin
      assume (halted_warp(halted, commit_warp));
    end

    // The outputs alone are not inductive. A dropped selection was halted a cycle earlier, the
    // grant copy of Commit decodes its warp, and outside a halted commit the copies differ only
    // in fields that wait for their valid.
    dropped_halted = (!select_valid || !select_dropped || halted_warp(halted_q, select_warp)) &&
        (!compare_valid || !compare_dropped || halted_warp(halted_q, compare_warp));
    grant_known = !commit_valid ||
                  commit_grant == (32'(commit_warp) < Warps ? Warps'(1) << commit_warp : '0);
    commit_halted = commit_valid && halted_warp(halted_q, commit_warp);
    outputs_agree = visible(gold) == visible(gate);
    settled_agree = settled(gold, gold_loaded) == settled(gate, gate_loaded);
    assert (outputs_agree && dropped_halted && grant_known && (commit_halted || settled_agree));
  end

endmodule
