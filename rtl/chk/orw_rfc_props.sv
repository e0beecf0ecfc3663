module orw_rfc_props
  import orw_pkg::*;
  import orw_rfcwb_pkg::*;
#(
    parameter int Lanes = NumLanes,
    parameter int Slots = ActiveSlots,
    parameter int Ways  = RfcEntries
) (
    input logic clk,
    input logic rst_n,

    // write-back at the ports
    input logic       [      Slots-1:0]           rfc_wb_slot_alloc_ok,
    input logic       [      Slots-1:0][Ways-1:0] rfc_wb_victim,
    input logic       [      Slots-1:0][Ways-1:0] wb_rfc_hit_s1,
    input rfc_write_t [ResultBuses-1:0]           wb_rfc_write_s2,
    input logic       [      Slots-1:0][Ways-1:0] wb_rfc_written_s2,
    input logic       [      Slots-1:0][Ways-1:0] wb_rfc_installed_s2,
    input logic       [      Slots-1:0]           wb_rfc_install_slot_s2,

    // entry and slot state
    input logic     [Slots-1:0][Ways-1:0]            entry_valid_q,
    input logic     [Slots-1:0][Ways-1:0]            entry_lock,
    input logic     [Slots-1:0][Ways-1:0]            entry_dirty,
    input reg_idx_t [Slots-1:0][Ways-1:0]            entry_reg_q,
    input logic     [Slots-1:0][Ways-1:0][Lanes-1:0] entry_lanes_q,
    input logic     [Slots-1:0][Ways-1:0]            write_hit,
    input logic     [Slots-1:0][Ways-1:0]            write_alloc,
    input logic     [Slots-1:0][Ways-1:0][Lanes-1:0] write_mask,
    input logic     [Slots-1:0][Ways-1:0]            evict_entry,
    input logic     [Slots-1:0]                      flush_end,
    input logic     [Slots-1:0]                      slot_drop_q
);

  logic [Slots-1:0][Ways-1:0]            written_q;
  logic [Slots-1:0][Ways-1:0][Lanes-1:0] written_mask_q;
  logic [Slots-1:0][Ways-1:0]            held_q;
  logic [Slots-1:0][Ways-1:0]            copied_q;
  logic [Slots-1:0][Ways-1:0]            lock_allowed_q;
  logic [Slots-1:0][Ways-1:0]            hit_s1_q;
  logic                                  bad_entry;
  logic                                  double_write;
  logic                                  double_install;
  logic                                  second_copy;
  logic                                  install_unlocked;
  logic                                  hit_unmarked;
  logic                                  hit_wrong;
  logic                                  flush_drop;
  logic                                  union_wrong;

  // contract of write-back: a write names at most one entry of the cache and an install is that
  // entry, each entry takes one write and each slot one install a cycle, an install goes only into
  // an entry that could be locked for it one cycle before and never makes a second copy of its
  // register, a hit goes only into the entry marked in stage 1, and the union masks and installed
  // slots are those of the write ports
  always_comb begin
    double_write   = 1'b0;
    double_install = 1'b0;
    second_copy    = 1'b0;
    bad_entry      = 1'b0;
    union_wrong    = 1'b0;
    for (int bus = 0; bus < ResultBuses; bus++) begin
      rfc_entry_mask_t present;
      rfc_entry_mask_t named;
      present = '0;
      for (int slot = 0; slot < Slots; slot++) begin
        present[slot][Ways-1:0] = '1;
      end
      named = wb_rfc_write_s2[bus].entry & present;
      bad_entry |= (named & (named - 1'b1)) != '0 || named != wb_rfc_write_s2[bus].entry;
      bad_entry |= wb_rfc_write_s2[bus].install != '0 &&
          wb_rfc_write_s2[bus].install != wb_rfc_write_s2[bus].entry;
      for (int other = bus + 1; other < ResultBuses; other++) begin
        double_write |= (wb_rfc_write_s2[bus].entry & wb_rfc_write_s2[other].entry) != '0;
        for (int slot = 0; slot < Slots; slot++) begin
          double_install |= wb_rfc_write_s2[bus].install[slot] != '0 &&
              wb_rfc_write_s2[other].install[slot] != '0;
        end
      end
      for (int slot = 0; slot < Slots; slot++) begin
        for (int way = 0; way < Ways; way++) begin
          if (wb_rfc_write_s2[bus].install[slot] != '0 &&
              !wb_rfc_write_s2[bus].install[slot][way]) begin
            second_copy |= entry_valid_q[slot][way] && !entry_lock[slot][way] &&
                entry_reg_q[slot][way] == wb_rfc_write_s2[bus].register_index;
          end
        end
      end
    end

    install_unlocked = 1'b0;
    hit_unmarked     = 1'b0;
    hit_wrong        = 1'b0;
    for (int slot = 0; slot < Slots; slot++) begin
      logic installing;
      installing = 1'b0;
      for (int way = 0; way < Ways; way++) begin
        logic written;
        logic installed;
        written   = 1'b0;
        installed = 1'b0;
        for (int bus = 0; bus < ResultBuses; bus++) begin
          written |= wb_rfc_write_s2[bus].entry[slot][way];
          installed |= wb_rfc_write_s2[bus].install[slot][way];
        end
        installing |= installed;
        union_wrong |= wb_rfc_written_s2[slot][way] != written ||
            wb_rfc_installed_s2[slot][way] != installed;
        install_unlocked |= write_alloc[slot][way] && !lock_allowed_q[slot][way];
        hit_unmarked |= write_hit[slot][way] && !hit_s1_q[slot][way];
        hit_wrong |= wb_rfc_hit_s1[slot][way] && !write_alloc[slot][way] &&
            !(entry_valid_q[slot][way] && !entry_lock[slot][way]);
      end
      union_wrong |= wb_rfc_install_slot_s2[slot] != installing;
    end
  end

  rfc_write_entry_a :
  assert property (@(posedge clk) disable iff (!rst_n) !bad_entry);

  rfc_one_write_a :
  assert property (@(posedge clk) disable iff (!rst_n) !double_write);

  rfc_one_install_a :
  assert property (@(posedge clk) disable iff (!rst_n) !double_install);

  rfc_single_copy_a :
  assert property (@(posedge clk) disable iff (!rst_n) !second_copy);

  rfc_install_locked_a :
  assert property (@(posedge clk) disable iff (!rst_n) !install_unlocked);

  rfc_hit_marked_a :
  assert property (@(posedge clk) disable iff (!rst_n) !hit_unmarked);

  rfc_hit_valid_a :
  assert property (@(posedge clk) disable iff (!rst_n) !hit_wrong);

  rfc_write_union_a :
  assert property (@(posedge clk) disable iff (!rst_n) !union_wrong);

  // history of every entry
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q      <= '0;
      written_mask_q <= '0;
      held_q         <= '0;
      copied_q       <= '0;
      lock_allowed_q <= '0;
      hit_s1_q       <= '0;
    end else begin
      for (int slot = 0; slot < Slots; slot++) begin
        for (int way = 0; way < Ways; way++) begin
          written_q[slot][way] <= write_hit[slot][way] || write_alloc[slot][way];
          written_mask_q[slot][way] <= write_mask[slot][way];
          held_q[slot][way] <= entry_valid_q[slot][way] && entry_dirty[slot][way];
          copied_q[slot][way] <= flush_end[slot] && slot_drop_q[slot];
          lock_allowed_q[slot][way] <= rfc_wb_slot_alloc_ok[slot] &&
              rfc_wb_victim[slot][way] && !wb_rfc_hit_s1[slot][way] &&
              !write_hit[slot][way] && !write_alloc[slot][way];
        end
      end
      hit_s1_q <= wb_rfc_hit_s1;
    end
  end

  for (genvar slot = 0; slot < Slots; slot++) begin : g_slot
    for (genvar way = 0; way < Ways; way++) begin : g_way
      // a stage-2 write leaves the entry valid, dirty and holding its lanes
      rfc_write_lands_a :
      assert property (@(posedge clk) disable iff (!rst_n)
          !written_q[slot][way] ||
          (entry_valid_q[slot][way] && entry_dirty[slot][way] &&
           (written_mask_q[slot][way] & ~entry_lanes_q[slot][way]) == '0));

      // dirty data leaves only through an eviction read, or with the entries of an exited warp
      rfc_dirty_kept_a :
      assert property (@(posedge clk) disable iff (!rst_n)
          !held_q[slot][way] || (entry_valid_q[slot][way] && entry_dirty[slot][way]) ||
          evict_entry[slot][way] || copied_q[slot][way]);
    end

    // a flush ends with nothing dirty (unless it drops the entries), locked or about to be written
    rfc_flush_end_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        !flush_end[slot] ||
        (((entry_valid_q[slot] & entry_dirty[slot]) == '0 || slot_drop_q[slot]) &&
         entry_lock[slot] == '0 && write_hit[slot] == '0 && write_alloc[slot] == '0 &&
         wb_rfc_hit_s1[slot] == '0));
  end

  // replacement of a dirty entry, and a flush that drops entries
  rfc_evict_dirty_c :
  cover property (@(posedge clk) disable iff (!rst_n) (write_alloc & evict_entry) != '0);

  always_comb begin
    flush_drop = 1'b0;
    for (int slot = 0; slot < Slots; slot++) begin
      flush_drop |= flush_end[slot] && entry_valid_q[slot] != '0;
    end
  end

  rfc_flush_drop_c :
  cover property (@(posedge clk) disable iff (!rst_n) flush_drop);

endmodule

bind orw_rfc orw_rfc_props #(
    .Lanes(Lanes),
    .Slots(Slots),
    .Ways (Ways)
) u_orw_rfc_props (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .rfc_wb_slot_alloc_ok  (rfc_wb_slot_alloc_ok),
    .rfc_wb_victim         (rfc_wb_victim),
    .wb_rfc_hit_s1         (wb_rfc_hit_s1),
    .wb_rfc_write_s2       (wb_rfc_write_s2),
    .wb_rfc_written_s2     (wb_rfc_written_s2),
    .wb_rfc_installed_s2   (wb_rfc_installed_s2),
    .wb_rfc_install_slot_s2(wb_rfc_install_slot_s2),
    .entry_valid_q         (entry_valid_q),
    .entry_lock            (entry_lock),
    .entry_dirty           (entry_dirty),
    .entry_reg_q           (entry_reg_q),
    .entry_lanes_q         (entry_lanes_q),
    .write_hit             (write_hit),
    .write_alloc           (write_alloc),
    .write_mask            (write_mask),
    .evict_entry           (evict_entry),
    .flush_end             (flush_end),
    .slot_drop_q           (slot_drop_q)
);
