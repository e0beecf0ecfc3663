module orw_scoreboard_ready
  import orw_pkg::*;
  import orw_sched_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [WarpsPerPartition-1:0] warp_kill,

    input logic  [WarpsPerPartition-1:0] decode_sched_head_valid,
    input inst_t [WarpsPerPartition-1:0] decode_sched_head,
    input logic  [WarpsPerPartition-1:0] decode_sched_next_valid,
    input inst_t [WarpsPerPartition-1:0] decode_sched_next,

    input logic   sched_issue_valid,
    input issue_t sched_issue,

    input logic     [NumCollectors-1:0]                 collect_sb_war_valid,
    input warp_id_t [NumCollectors-1:0]                 collect_sb_war_warp,
    input reg_idx_t [NumCollectors-1:0][NumSources-1:0] collect_sb_war_reg,
    input logic     [NumCollectors-1:0][NumSources-1:0] collect_sb_war_pending,

    // entry table
    input logic      [WarpsPerPartition-1:0][PendingEntries-1:0] valid_q,
    input logic      [WarpsPerPartition-1:0][PendingEntries-1:0] done_now,
    input logic      [WarpsPerPartition-1:0][PendingEntries-1:0] woken_now,
    input sb_entry_t [WarpsPerPartition-1:0][PendingEntries-1:0] entry_q,
    input entry_id_t [WarpsPerPartition-1:0]                     head_q,
    input entry_id_t [WarpsPerPartition-1:0]                     tail_q,
    input logic      [WarpsPerPartition-1:0]                     stopped_q,
    input logic      [WarpsPerPartition-1:0]                     trapped_q,
    input logic      [WarpsPerPartition-1:0]                     launch_hit,
    input logic      [WarpsPerPartition-1:0]                     alloc_hit,

    output logic [WarpsPerPartition-1:0]                     sb_sched_ready,
    output logic [WarpsPerPartition-1:0]                     sb_sched_next_ready,
    output logic [WarpsPerPartition-1:0][PendingEntries-1:0] sb_sched_depend,
    output logic [WarpsPerPartition-1:0][PendingEntries-1:0] sb_sched_next_depend,
    output logic [WarpsPerPartition-1:0]                     sb_sched_wait_long,
    output logic [WarpsPerPartition-1:0]                     sb_part_drained
);

  localparam int W = WarpsPerPartition;
  localparam int E = PendingEntries;
  localparam int Readers = NumCollectors + WarShadows + 1;
  localparam int NextReaders = Readers + 1;

  // hazard checks of each head and of the entry behind it
  logic   [         W-1:0]        ready_d;
  logic   [         W-1:0]        next_ready_d;
  logic   [         W-1:0][E-1:0] depend_d;
  logic   [         W-1:0][E-1:0] next_depend_d;
  logic   [         W-1:0]        wait_long_d;
  issue_t [WarShadows-1:0]        shadow_q;
  logic   [WarShadows-1:0]        shadow_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_valid_q <= '0;
      shadow_q <= '0;
    end else begin
      shadow_valid_q[0] <= sched_issue_valid && inst_needs_collector(sched_issue.inst);
      shadow_q[0] <= sched_issue;
      for (int s = 1; s < WarShadows; s++) begin
        shadow_valid_q[s] <= shadow_valid_q[s-1];
        shadow_q[s] <= shadow_q[s-1];
      end
    end
  end

  for (genvar w = 0; w < W; w++) begin : g_hazard
    logic      [            E:0]                 entry_valid;
    logic      [            E:0]                 entry_busy;
    logic      [            E:0]                 entry_woken;
    sb_entry_t [            E:0]                 entry;
    logic      [          E-1:0]                 in_use;
    logic      [          E-1:0]                 oldest;
    logic      [          E-1:0]                 free_entries;
    logic      [          E-1:0]                 free_above;
    logic                                        two_free;
    logic      [    Readers-1:0][NumSources-1:0] reader_pending;
    reg_idx_t  [    Readers-1:0][NumSources-1:0] reader_reg;
    logic      [NextReaders-1:0][NumSources-1:0] next_reader_pending;
    reg_idx_t  [NextReaders-1:0][NumSources-1:0] next_reader_reg;
    logic                                        issuing;
    logic                                        ready;
    logic                                        head_blocks_next;
    logic                                        next_valid;
    logic                                        next_ready;
    // verilator lint_off UNUSEDSIGNAL
    // the issuing instruction and the head never wake, the head's long wait is reported, and only
    // the free entries above the first one are read
    logic      [            E:0]                 depend;
    logic      [          E+1:0]                 next_depend;
    logic                                        unused_long;
    logic      [          E-1:0]                 first_free;
    // verilator lint_on UNUSEDSIGNAL

    // the issuing instruction stands in as a ninth entry until it is written
    assign issuing = alloc_hit[w];
    assign entry_valid = {issuing, valid_q[w]};
    assign entry_busy = {issuing & ~sched_issue.inst.fault, valid_q[w] & ~done_now[w]};
    assign entry_woken = {1'b0, woken_now[w]};
    assign entry = {sb_entry_of(sched_issue.inst), entry_q[w]};
    assign in_use = valid_q[w] | (issuing ? E'(1) << tail_q[w] : '0);

    assign oldest = E'(1) << head_q[w];

    // the entry behind the head needs the two entries from the tail on
    assign free_entries = ~in_use;

    orw_pick_lowest #(
        .Width(E)
    ) u_first_free (
        .request(free_entries),
        .grant  (first_free),
        .above  (free_above)
    );

    assign two_free = |(free_entries & free_above);

    always_comb begin
      for (int c = 0; c < NumCollectors; c++) begin
        for (int s = 0; s < NumSources; s++) begin
          reader_pending[c][s] = collect_sb_war_valid[c] && collect_sb_war_warp[c] == warp_id_t'(w)
                               && collect_sb_war_pending[c][s];
          reader_reg[c][s] = collect_sb_war_reg[c][s];
        end
      end
      for (int r = 0; r < WarShadows; r++) begin
        for (int s = 0; s < NumSources; s++) begin
          reader_pending[NumCollectors+r][s] = shadow_valid_q[r]
              && shadow_q[r].warp == warp_id_t'(w) && shadow_q[r].inst.src_valid[s];
          reader_reg[NumCollectors+r][s] = shadow_q[r].inst.src[s];
        end
      end
      for (int s = 0; s < NumSources; s++) begin
        reader_pending[Readers-1][s] = issuing && inst_needs_collector(sched_issue.inst) &&
            sched_issue.inst.src_valid[s];
        reader_reg[Readers-1][s] = sched_issue.inst.src[s];
      end

      // the head's sources are unread when the entry behind it issues
      next_reader_pending[Readers-1:0] = reader_pending;
      next_reader_reg[Readers-1:0] = reader_reg;
      for (int s = 0; s < NumSources; s++) begin
        next_reader_pending[NextReaders-1][s] = inst_needs_collector(decode_sched_head[w]) &&
            decode_sched_head[w].src_valid[s];
        next_reader_reg[NextReaders-1][s] = decode_sched_head[w].src[s];
      end
    end

    orw_scoreboard_hazard #(
        .Entries(E + 1),
        .Readers(Readers)
    ) u_hazard (
        .head_valid    (decode_sched_head_valid[w]),
        .head          (decode_sched_head[w]),
        .entry_valid   (entry_valid),
        .entry_busy    (entry_busy),
        .entry_woken   (entry_woken),
        .entry         (entry),
        .entry_free    (~&in_use),
        .entry_oldest  ({1'b0, oldest}),
        .reader_pending(reader_pending),
        .reader_reg    (reader_reg),
        .ready         (ready),
        .wait_long     (wait_long_d[w]),
        .depend        (depend)
    );

    // the head counts as a pending entry that has not woken
    assign head_blocks_next = decode_sched_head[w].fault || decode_sched_head[w].port == PortCtrl;
    assign next_valid = decode_sched_head_valid[w] & decode_sched_next_valid[w] & ~head_blocks_next;

    orw_scoreboard_hazard #(
        .Entries(E + 2),
        .Readers(NextReaders)
    ) u_next_hazard (
        .head_valid    (next_valid),
        .head          (decode_sched_next[w]),
        .entry_valid   ({1'b1, entry_valid}),
        .entry_busy    ({1'b1, entry_busy}),
        .entry_woken   ({1'b0, entry_woken}),
        .entry         ({sb_entry_of(decode_sched_head[w]), entry}),
        .entry_free    (two_free),
        .entry_oldest  ('0),
        .reader_pending(next_reader_pending),
        .reader_reg    (next_reader_reg),
        .ready         (next_ready),
        .wait_long     (unused_long),
        .depend        (next_depend)
    );

    assign ready_d[w] = ready & ~stopped_q[w] & ~trapped_q[w] & ~warp_kill[w]
                      & ~(issuing & sched_issue.inst.fault) & ~launch_hit[w];
    assign next_ready_d[w] = next_ready & ~stopped_q[w] & ~trapped_q[w] & ~warp_kill[w]
                           & ~(issuing & sched_issue.inst.fault) & ~launch_hit[w];
    assign depend_d[w] = depend[E-1:0];
    assign next_depend_d[w] = next_depend[E-1:0];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sb_sched_ready <= '0;
      sb_sched_next_ready <= '0;
      sb_sched_depend <= '0;
      sb_sched_next_depend <= '0;
      sb_sched_wait_long <= '0;
      sb_part_drained <= '1;
    end else begin
      sb_sched_ready <= ready_d;
      sb_sched_next_ready <= next_ready_d;
      sb_sched_depend <= depend_d;
      sb_sched_next_depend <= next_depend_d;
      sb_sched_wait_long <= wait_long_d;
      for (int w = 0; w < W; w++) begin
        sb_part_drained[w] <= ~|valid_q[w];
      end
    end
  end

endmodule
