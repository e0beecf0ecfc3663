module orw_sched_age_check
  import orw_pkg::*;
  import orw_sched_pkg::*;
(
    input logic clk,
    input logic rst_n
);

  logic                                           mismatch;
  slot_state_e [ActiveSlots-1:0]                  slot_state;
  logic        [ActiveSlots-1:0][ActiveSlots-1:0] gold_older;
  logic        [ActiveSlots-1:0][ActiveSlots-1:0] gate_older;

  miter copies (
      .in_clk                    (clk),
      .in_rst_n                  (rst_n),
      .trigger                   (mismatch),
      .\gold.u_slot.slot_state_q (slot_state),
      .\gold.u_slot.slot_older_q (gold_older),
      .\gate.u_slot.slot_older_q (gate_older)
  );

  always_comb begin
    assert (!mismatch);

    // two running slots have the same age order in both copies
    for (int i = 0; i < ActiveSlots; i++) begin
      for (int j = 0; j < ActiveSlots; j++) begin
        if (slot_state[i] == SlotRun && slot_state[j] == SlotRun) begin
          assert (gold_older[i][j] == gate_older[i][j]);
        end
      end
    end
  end

endmodule
