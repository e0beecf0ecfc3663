module orw_sched_slot
  import orw_pkg::*;
  import orw_sched_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // warps
    input logic [QuantumWidth-1:0] ctrl_quantum,
    input logic [WarpsPerPartition-1:0] launch_hit,
    input logic [WarpsPerPartition-1:0] live,
    input logic [WarpsPerPartition-1:0] ended,
    input logic [WarpsPerPartition-1:0] barred,
    input logic [WarpsPerPartition-1:0] warp_kill,
    input logic [WarpsPerPartition-1:0] sb_sched_wait_long,
    input logic [WarpsPerPartition-1:0] simt_sched_wait_long,

    // slots and warps
    input  logic     [      ActiveSlots-1:0] rfc_sched_slot_clean,
    output logic     [WarpsPerPartition-1:0] warp_bound_q,
    output logic     [WarpsPerPartition-1:0] warp_run_q,
    output slot_id_t [WarpsPerPartition-1:0] warp_slot_q,

    // demotion
    output warp_id_t                         demote_warp_q,
    output logic                             demote_commit,
    output logic     [WarpsPerPartition-1:0] demote_block,

    // register-file cache and fetch
    output logic     [      ActiveSlots-1:0] sched_slot_valid,
    output warp_id_t [      ActiveSlots-1:0] sched_slot_warp,
    output logic     [WarpsPerPartition-1:0] sched_warp_active,
    output slot_id_t [WarpsPerPartition-1:0] sched_warp_slot,
    output logic     [WarpsPerPartition-1:0] sched_fetch_eligible,
    output logic                             sched_rfc_bind_valid,
    output slot_id_t                         sched_rfc_bind_slot,
    output warp_id_t                         sched_rfc_bind_warp,
    output logic                             sched_rfc_flush_valid,
    output slot_id_t                         sched_rfc_flush_slot,
    output logic                             sched_rfc_flush_drop
);

  localparam int W = WarpsPerPartition;
  localparam int S = ActiveSlots;
  localparam warp_id_t LastWarp = warp_id_t'(W - 1);

  slot_state_e [S-1:0]                  slot_state_q;
  warp_id_t    [S-1:0]                  slot_warp_q;
  logic        [S-1:0][SettleWidth-1:0] slot_settle_q;
  logic        [S-1:0][          S-1:0] slot_older_q;
  logic                                 demote_req_q;
  logic                                 demote_quantum_q;
  slot_id_t                             demote_slot;

  // warp chosen for demotion
  always_comb begin
    demote_block = '0;
    demote_block[demote_warp_q] = demote_req_q;
  end

  // promotion candidates, longest pending first
  logic     [W-1:0][W-1:0] pending_older_q;
  logic     [W-1:0]        promotable;
  logic     [W-1:0]        promote_oldest;
  logic     [S-1:0]        slot_open;
  logic     [S-1:0]        slot_flushing;
  logic     [S-1:0]        slot_vacant;
  logic                    promote_any;
  warp_id_t                promote_warp;
  slot_id_t                promote_slot;

  assign promotable = live & ~warp_bound_q & ~simt_sched_wait_long & ~sb_sched_wait_long
                    & ~launch_hit;

  always_comb begin
    for (int s = 0; s < S; s++) begin
      slot_open[s] = slot_state_q[s] == SlotFree && slot_settle_q[s] == '0
                   && rfc_sched_slot_clean[s];
      slot_flushing[s] = slot_state_q[s] == SlotFlush;
      slot_vacant[s] = slot_state_q[s] == SlotFree;
    end

    for (int i = 0; i < W; i++) begin
      logic older;
      older = 1'b0;
      for (int j = 0; j < W; j++) begin
        older |= promotable[j] & pending_older_q[j][i];
      end
      promote_oldest[i] = promotable[i] & ~older;
    end

    promote_any  = |promotable && |slot_open;
    promote_warp = '0;
    for (int w = W - 1; w >= 0; w--) begin
      if (promote_oldest[w]) begin
        promote_warp = warp_id_t'(w);
      end
    end
    promote_slot = '0;
    for (int s = S - 1; s >= 0; s--) begin
      if (slot_open[s]) begin
        promote_slot = slot_id_t'(s);
      end
    end
  end

  // quantum, counted while a promotable warp finds every slot busy
  logic [QuantumWidth-1:0] quantum_count_q;
  logic                    quantum_wait;
  logic                    quantum_over;

  assign quantum_wait = |promotable && !(|slot_vacant) && !(|slot_flushing);
  assign quantum_over = quantum_wait && quantum_count_q >= ctrl_quantum;

  // demotion choice, urgent before quantum
  logic     [W-1:0] demotable;
  logic     [W-1:0] demote_urgent;
  logic     [S-1:0] slot_demotable;
  logic     [S-1:0] slot_longest;
  logic             demote_any;
  warp_id_t         demote_warp;
  logic             demote_quantum;
  logic             demote_run;
  logic             demote_barred;
  logic             demote_ended;
  logic             demote_killed;

  always_comb begin
    for (int w = 0; w < W; w++) begin
      demotable[w] = warp_run_q[w];
      demote_urgent[w] = demotable[w] & (warp_kill[w] | ended[w] | sb_sched_wait_long[w]
                       | simt_sched_wait_long[w]);
    end

    for (int s = 0; s < S; s++) begin
      slot_demotable[s] = slot_state_q[s] == SlotRun
                        && (slot_warp_q[s] <= LastWarp ? demotable[slot_warp_q[s]] : 1'b0);
    end
    for (int i = 0; i < S; i++) begin
      logic older;
      older = 1'b0;
      for (int j = 0; j < S; j++) begin
        older |= slot_demotable[j] & slot_older_q[j][i];
      end
      slot_longest[i] = slot_demotable[i] & ~older;
    end

    demote_any = 1'b0;
    demote_quantum = 1'b0;
    demote_warp = '0;
    for (int w = W - 1; w >= 0; w--) begin
      if (demote_urgent[w]) begin
        demote_any  = 1'b1;
        demote_warp = warp_id_t'(w);
      end
    end
    if (!demote_any && quantum_over) begin
      for (int s = S - 1; s >= 0; s--) begin
        if (slot_longest[s]) begin
          demote_any = 1'b1;
          demote_quantum = 1'b1;
          demote_warp = slot_warp_q[s];
        end
      end
    end
  end

  // state of the chosen warp, zero past the last warp
  always_comb begin
    demote_run = 1'b0;
    demote_barred = 1'b0;
    demote_ended = 1'b0;
    demote_killed = 1'b0;
    demote_slot = '0;
    if (demote_warp_q <= LastWarp) begin
      demote_run = warp_run_q[demote_warp_q];
      demote_barred = barred[demote_warp_q];
      demote_ended = ended[demote_warp_q];
      demote_killed = warp_kill[demote_warp_q];
      demote_slot = warp_slot_q[demote_warp_q];
    end
  end

  assign demote_commit = demote_req_q & demote_run & ~demote_barred;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      demote_req_q <= 1'b0;
      demote_warp_q <= '0;
      demote_quantum_q <= 1'b0;
      quantum_count_q <= '0;
    end else begin
      // a chosen warp is held, and not picked, until it leaves the stages and commits
      if (!(demote_req_q && !demote_commit && demote_run)) begin
        demote_req_q <= demote_any & ~(demote_commit & demote_warp == demote_warp_q);
        demote_warp_q <= demote_warp;
        demote_quantum_q <= demote_quantum;
      end

      if (!quantum_wait || (demote_commit && demote_quantum_q)) begin
        quantum_count_q <= '0;
      end else if (quantum_count_q != '1) begin
        quantum_count_q <= quantum_count_q + 1'b1;
      end
    end
  end

  // slot and warp binding
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_state_q <= '{default: SlotFree};
      slot_warp_q <= '0;
      slot_settle_q <= '0;
      slot_older_q <= '0;
      warp_bound_q <= '0;
      warp_run_q <= '0;
      warp_slot_q <= '0;
      sched_rfc_bind_valid <= 1'b0;
      sched_rfc_bind_slot <= '0;
      sched_rfc_bind_warp <= '0;
      sched_rfc_flush_valid <= 1'b0;
      sched_rfc_flush_slot <= '0;
      sched_rfc_flush_drop <= 1'b0;
    end else begin
      sched_rfc_bind_valid  <= promote_any;
      sched_rfc_flush_valid <= demote_commit;

      for (int s = 0; s < S; s++) begin
        if (slot_settle_q[s] != '0) begin
          slot_settle_q[s] <= slot_settle_q[s] - 1'b1;
        end
        if (slot_state_q[s] == SlotFlush && slot_settle_q[s] == '0 && rfc_sched_slot_clean[s]) begin
          slot_state_q[s] <= SlotFree;
          warp_bound_q[slot_warp_q[s]] <= 1'b0;
        end
      end

      if (demote_commit) begin
        slot_state_q[demote_slot] <= SlotFlush;
        slot_settle_q[demote_slot] <= SettleWidth'(FlushSettle);
        warp_run_q[demote_warp_q] <= 1'b0;
        sched_rfc_flush_slot <= demote_slot;
        // a warp whose lanes have all exited has dead registers, a trapped one keeps them
        sched_rfc_flush_drop <= demote_ended & ~demote_killed;
      end

      if (promote_any) begin
        slot_state_q[promote_slot] <= SlotRun;
        slot_warp_q[promote_slot] <= promote_warp;
        warp_bound_q[promote_warp] <= 1'b1;
        warp_run_q[promote_warp] <= 1'b1;
        warp_slot_q[promote_warp] <= promote_slot;
        sched_rfc_bind_slot <= promote_slot;
        sched_rfc_bind_warp <= promote_warp;
        for (int j = 0; j < S; j++) begin
          slot_older_q[promote_slot][j] <= 1'b0;
          if (slot_id_t'(j) != promote_slot) begin
            slot_older_q[j][promote_slot] <= 1'b1;
          end
        end
      end
    end
  end

  // pending order: a launched or demoted warp goes to the back
  logic [W-1:0] demoted;

  always_comb begin
    demoted = '0;
    demoted[demote_warp_q] = demote_commit;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_older_q <= '0;
    end else begin
      for (int i = 0; i < W; i++) begin
        for (int j = 0; j < W; j++) begin
          if (launch_hit[i]) begin
            pending_older_q[i][j] <= 1'b0;
          end else if (launch_hit[j]) begin
            pending_older_q[i][j] <= 1'b1;
          end else if (demoted[i]) begin
            pending_older_q[i][j] <= 1'b0;
          end else if (demoted[j]) begin
            pending_older_q[i][j] <= 1'b1;
          end
        end
      end
    end
  end

  // slot report
  always_comb begin
    for (int s = 0; s < S; s++) begin
      sched_slot_valid[s] = slot_state_q[s] != SlotFree;
    end
  end

  assign sched_slot_warp = slot_warp_q;
  assign sched_warp_active = warp_bound_q;
  assign sched_warp_slot = warp_slot_q;
  assign sched_fetch_eligible = warp_run_q & ~sb_sched_wait_long & ~warp_kill;

endmodule
