module orw_scoreboard_hazard
  import orw_pkg::*;
  import orw_sched_pkg::*;
#(
    parameter int Entries = PendingEntries + 1,
    parameter int Readers = NumCollectors + WarShadows + 1
) (
    input  logic                                    head_valid,
    // verilator lint_off UNUSEDSIGNAL
    // the checks read the register, predicate and class fields only
    input  inst_t                                   head,
    // verilator lint_on UNUSEDSIGNAL
    input  logic      [Entries-1:0]                 entry_valid,
    input  logic      [Entries-1:0]                 entry_busy,
    input  logic      [Entries-1:0]                 entry_woken,
    input  sb_entry_t [Entries-1:0]                 entry,
    input  logic                                    entry_free,
    input  logic      [Entries-1:0]                 entry_oldest,
    input  logic      [Readers-1:0][NumSources-1:0] reader_pending,
    input  reg_idx_t  [Readers-1:0][NumSources-1:0] reader_reg,
    output logic                                    ready,
    output logic                                    wait_long,
    output logic      [Entries-1:0]                 depend
);

  logic               bar;
  logic [Entries-1:0] blocked;
  logic [Entries-1:0] long_entry;
  logic               war;

  assign bar = head.opcode == OpBar;

  // raw, waw and ordering against each pending entry, raw only until the entry wakes
  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      logic raw_reg;
      logic raw_pred;
      logic waw;
      logic store_order;
      logic control;

      raw_reg = 1'b0;
      for (int s = 0; s < NumSources; s++) begin
        raw_reg |= head.src_valid[s] && head.src[s] == entry[e].dst;
      end
      raw_reg &= entry[e].dst_valid & ~entry[e].dst_predicate;

      raw_pred = (head.guard != PredTrue
                  && head.guard == entry[e].dst[PredWidth-1:0])
               | (head.pred_src_valid && head.pred_src != PredTrue
                  && head.pred_src == entry[e].dst[PredWidth-1:0]);
      raw_pred &= entry[e].dst_valid & entry[e].dst_predicate;

      waw = head.dst_valid && entry[e].dst_valid && head.dst_predicate == entry[e].dst_predicate
          && (head.dst_predicate ? head.dst[PredWidth-1:0] == entry[e].dst[PredWidth-1:0]
                                 : head.dst == entry[e].dst);

      // a store waits for the classes whose faults the block sees, the lsu contains the rest
      store_order = head.is_store & (entry[e].port == PortAlu || entry[e].port == PortFma
                                     || entry[e].port == PortSfu || entry[e].port == PortMedia);

      // nothing follows a control instruction until the SIMT unit completes it
      control = entry[e].port == PortCtrl;

      blocked[e] = entry_busy[e] & (((raw_reg | raw_pred) & ~entry_woken[e]) | waw | store_order
                                    | control | bar);
      depend[e] = entry_busy[e] & entry_woken[e] & (raw_reg | raw_pred);
      long_entry[e] = entry_is_long(entry[e]) & ~entry_woken[e];
    end
  end

  // war against sources still unread in collectors
  always_comb begin
    war = 1'b0;
    for (int r = 0; r < Readers; r++) begin
      for (int s = 0; s < NumSources; s++) begin
        war |= reader_pending[r][s] && reader_reg[r][s] == head.dst;
      end
    end
    war &= head.dst_valid & ~head.dst_predicate;
  end

  // bar also waits for done entries that have not retired
  always_comb begin
    if (head.fault) begin
      ready = head_valid & entry_free;
    end else begin
      ready = head_valid & entry_free & ~|blocked & ~war & ~(bar & |entry_valid);
    end
    // entries retire in order, so a full table waits for its oldest entry
    wait_long = head_valid & ~head.fault & (|(blocked & long_entry)
              | (~entry_free & |(entry_oldest & entry_busy & long_entry)));
  end

endmodule
