module orw_sched_slot_chk
  import orw_pkg::*;
  import orw_sched_pkg::*;
(
    input logic                                clk,
    input logic                                rst_n,
    input logic        [WarpsPerPartition-1:0] warp_run_q,
    input logic        [WarpsPerPartition-1:0] warp_bound_q,
    input slot_state_e [      ActiveSlots-1:0] slot_state_q,
    input warp_id_t    [      ActiveSlots-1:0] slot_warp_q,
    input logic                                promote_any,
    input slot_id_t                            promote_slot,
    input logic        [      ActiveSlots-1:0] rfc_sched_slot_clean,
    input logic                                demote_commit
);

  localparam int S = ActiveSlots;

  // slots hold distinct warps and a running warp holds a slot
  for (genvar i = 0; i < S; i++) begin : g_slot
    for (genvar j = i + 1; j < S; j++) begin : g_pair
      slot_warp_unique_a :
      assert property (@(posedge clk) disable iff (!rst_n)
        slot_state_q[i] != SlotFree && slot_state_q[j] != SlotFree
        |-> slot_warp_q[i] != slot_warp_q[j]);
    end
  end

  run_is_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n) (warp_run_q & ~warp_bound_q) == '0);

  running_count_a :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(warp_run_q) <= S);

  // a slot is bound only once its flush has ended
  promote_clean_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    promote_any |-> rfc_sched_slot_clean[promote_slot] && slot_state_q[promote_slot] == SlotFree);

  demote_seen_c :
  cover property (@(posedge clk) disable iff (!rst_n) demote_commit);

  promote_seen_c :
  cover property (@(posedge clk) disable iff (!rst_n) promote_any);

endmodule

bind orw_sched_slot orw_sched_slot_chk u_orw_sched_slot_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .warp_run_q          (warp_run_q),
    .warp_bound_q        (warp_bound_q),
    .slot_state_q        (slot_state_q),
    .slot_warp_q         (slot_warp_q),
    .promote_any         (promote_any),
    .promote_slot        (promote_slot),
    .rfc_sched_slot_clean(rfc_sched_slot_clean),
    .demote_commit       (demote_commit)
);
