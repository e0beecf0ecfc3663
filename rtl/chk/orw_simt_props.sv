module orw_simt_props
  import orw_pkg::*;
  import orw_simt_pkg::*;
#(
    parameter  int Warps           = WarpsPerPartition,
    parameter  int Lanes           = NumLanes,
    parameter  int Depth           = StackEntries,
    parameter  int BlockEntries    = SpillEntries,
    parameter  int FillSlots       = 2,
    parameter  int StoresPerWarp   = 3,
    localparam int CountWidth      = $clog2(Depth + 1),
    localparam int LevelWidth      = $clog2(Depth),
    localparam int WarpIndexWidth  = $clog2(Warps),
    localparam int BlockWords      = 2 * BlockEntries,
    localparam int UseWidth        = $clog2(BlockEntries + 1),
    localparam int StoreCountWidth = $clog2(StoresPerWarp + 1),
    localparam int FillCountWidth  = $clog2(FillSlots + 1),
    localparam int FillIndexWidth  = FillSlots > 1 ? $clog2(FillSlots) : 1,
    localparam int FillBlockWidth  = WarpIdWidth + 1 + BlockEntries * StackEntryWidth
) (
    input logic clk,
    input logic rst_n,

    input logic                   launch_here,
    input warp_id_t               launch_warp,
    input warp_info_t [Warps-1:0] warp_info,
    input logic       [Warps-1:0] warp_kill,
    input logic       [Warps-1:0] sb_simt_stopped,
    input lane_mask_t [Warps-1:0] simt_sched_active,
    input logic       [Warps-1:0] simt_sched_wait,
    input logic                   simt_warpctl_exit_valid,
    input warp_id_t               simt_warpctl_exit_warp,
    input logic                   simt_sb_complete_valid,
    input warp_id_t               simt_sb_complete_warp,
    input logic                   simt_sb_complete_fault,

    // warp state
    input logic         [Warps-1:0]                 slot_valid_q,
    input simt_op_t     [Warps-1:0]                 slot_q,
    input lane_mask_t   [Warps-1:0]                 active_q,
    input stack_entry_t [Warps-1:0]                 top_q,
    input logic         [Warps-1:0][CountWidth-1:0] count_q,
    input logic         [Warps-1:0][LevelWidth-1:0] bottom_q,
    input pc_t          [Warps-1:0]                 spill_addr_q,
    input logic         [Warps-1:0]                 poisoned_q,
`ifdef FORMAL
    input logic         [     63:0]                 ram_q       [2 ** $clog2(Warps * Depth)],
`endif

    // execute stage
    input logic                          x_valid_q,
    input warp_id_t                      x_warp_q,
    input logic                          x_kill,
    input logic                          x_poisoned_q,
    input logic                          x_state_we,
    input logic         [CountWidth-1:0] x_count_q,
    input logic         [CountWidth-1:0] x_count_d,
    input lane_mask_t                    x_active_q,
    input lane_mask_t                    x_active_d,
    input stack_entry_t                  x_top_q,
    input logic                          push_valid,
    input logic                          push_merge,
    input stack_entry_t                  push_entry,
    input logic                          pop_valid,
    input lane_mask_t                    pop_exited,
    input logic         [     Warps-1:0] spill_busy,
    input logic         [     Warps-1:0] fill_busy,

    // spill unit
    input logic     [         Warps-1:0]                      spill_want_q,
    input logic     [         Warps-1:0]                      fill_want_q,
    input logic     [         Warps-1:0]                      fill_out_q,
    input logic     [         Warps-1:0][StoreCountWidth-1:0] store_count_q,
    input logic                                               req_valid_q,
    input logic                                               req_reserved_q,
    input logic                                               req_fill_q,
    input warp_id_t                                           req_warp_q,
    input pc_t                                                req_addr_q,
    input logic     [    LevelWidth-1:0]                      req_bottom_q,
    input logic     [    BlockWords-1:0][               31:0] req_lane_addr_q,
    input logic     [    BlockWords-1:0][               31:0] req_word_q,
    input logic     [               1:0]                      seq_mode_q,
    input warp_id_t                                           seq_warp_q,
    input logic     [    LevelWidth-1:0]                      seq_bottom_q,
    input pc_t                                                seq_addr_q,
    input logic     [      UseWidth-1:0]                      seq_claims_q,
    input logic                                               use_valid_q,
    input logic     [      UseWidth-1:0]                      use_index_q,
    input logic                                               capture_valid_q,
    input logic     [      UseWidth-1:0]                      capture_index_q,
    input logic     [     FillSlots-1:0][ FillBlockWidth-1:0] fill_fifo_q,
    input logic     [FillIndexWidth-1:0]                      fill_head_q,
    input logic     [  BlockEntries-1:0][ FillIndexWidth-1:0] fill_head_copy_entry_q,
    input logic     [FillIndexWidth-1:0]                      fill_head_copy_top_q,
    input logic     [    BlockWords-1:0]                      req_fill_copy_word_q,
    input logic     [FillIndexWidth-1:0]                      fill_tail_q,
    input logic     [FillCountWidth-1:0]                      fill_held_q,
    input logic     [FillCountWidth-1:0]                      fill_credit_q
);

  localparam int HeightWidth = 8;
  localparam lane_mask_t LaneMask = lane_mask_t'((64'(1) << Lanes) - 1);
  localparam int BlockShift = $clog2(BlockEntries);
  localparam int BlockBytes = 8 * BlockEntries;
  localparam logic [1:0] SeqIdle = 2'd0;
  localparam logic [1:0] SeqSpill = 2'd1;
  localparam logic [1:0] SeqFill = 2'd2;

  typedef struct packed {
    warp_id_t warp;
    logic poison;
    stack_entry_t [BlockEntries-1:0] entry;
  } fill_block_t;

  fill_block_t [FillSlots-1:0] fill_block;

  assign fill_block = fill_fifo_q;

  function automatic logic [LevelWidth-1:0] level_add(logic [LevelWidth-1:0] base,
                                                      logic [HeightWidth-1:0] offset);
    logic [HeightWidth:0] sum;
    sum = (HeightWidth + 1)'(base) + (HeightWidth + 1)'(offset);
    if (sum >= (HeightWidth + 1)'(Depth)) begin
      sum = sum - (HeightWidth + 1)'(Depth);
    end
    return sum[LevelWidth-1:0];
  endfunction

  logic         [WarpIndexWidth-1:0] track_warp;
  logic         [   HeightWidth-1:0] track_push;
  logic                              track_valid_q;
  logic         [   HeightWidth-1:0] track_height_q;
  stack_entry_t                      track_entry_q;
  lane_mask_t                        track_active_q;
  logic         [   HeightWidth-1:0] height_q;
  logic         [   HeightWidth-1:0] pushes_q;
  logic                              step_here;
  logic                              step_push;
  logic                              step_pop;
  logic                              step_merge;
  logic                              track_pop;
  logic         [         Warps-1:0] live_q;
  logic         [         Warps-1:0] launched_q;
  logic                              track_spilled_q;
  logic                              track_filled_q;

  // the followed warp and push come from the proof's wrapper, where both are free constants;
  // simulation follows warp 0 and, after each checked pop, its next push
`ifdef FORMAL
  assign track_warp = orw_simt_formal.track_warp;
  assign track_push = orw_simt_formal.track_push;
`else
  assign track_warp = '0;
  assign track_push = pushes_q;
`endif

  // stack height of the followed warp, on chip and spilled, from the execute stage alone
  assign step_here  = x_valid_q && x_warp_q[WarpIndexWidth-1:0] == track_warp && x_state_we;
  assign step_push  = step_here && x_count_d == x_count_q + 1'b1;
  assign step_pop   = step_here && x_count_d == x_count_q - 1'b1;
  assign step_merge = step_here && push_valid && push_merge;
  assign track_pop  = step_pop && track_valid_q && height_q == track_height_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      height_q       <= '0;
      pushes_q       <= '0;
      track_valid_q  <= 1'b0;
      track_height_q <= '0;
      track_entry_q  <= '0;
      track_active_q <= '0;
    end else if (launch_here && launch_warp[WarpIndexWidth-1:0] == track_warp) begin
      height_q      <= '0;
      pushes_q      <= '0;
      track_valid_q <= 1'b0;
    end else begin
      if (step_push) begin
        height_q <= height_q + 1'b1;
        pushes_q <= pushes_q + 1'b1;
      end else if (step_pop) begin
        height_q <= height_q - 1'b1;
      end

      if (step_push && !track_valid_q && pushes_q == track_push) begin
        track_valid_q  <= 1'b1;
        track_height_q <= height_q + 1'b1;
        track_entry_q  <= push_entry;
        track_active_q <= x_active_q;
      end else if (step_merge && track_valid_q && height_q == track_height_q) begin
        track_entry_q.mask <= track_entry_q.mask | push_entry.mask;
      end else if (track_pop) begin
        track_valid_q <= 1'b0;
      end
    end
  end

  // spills and fills the followed entry lived through
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_spilled_q <= 1'b0;
      track_filled_q  <= 1'b0;
    end else if (!track_valid_q) begin
      track_spilled_q <= 1'b0;
      track_filled_q  <= 1'b0;
    end else begin
      track_spilled_q <= track_spilled_q || spill_busy[track_warp];
      track_filled_q  <= track_filled_q || fill_busy[track_warp];
    end
  end

  simt_pop_after_spill_c :
  cover property (@(posedge clk) disable iff (!rst_n) track_pop && track_spilled_q);

  simt_pop_after_fill_c :
  cover property (@(posedge clk) disable iff (!rst_n) track_pop && track_filled_q);

  // a popped entry is the one pushed at that height, whatever spills and fills came between
  simt_pop_entry_a :
  assert property (@(posedge clk) disable iff (!rst_n) !track_pop || x_top_q == track_entry_q);

  simt_reconv_mask_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      !track_pop || x_active_d == (track_entry_q.mask & ~pop_exited));

  // reconvergence restores the active mask of the divergence point, less the lanes that exited
  simt_reconv_active_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(track_pop && track_entry_q.kind == StackReconv) ||
      x_active_d == (track_active_q & ~pop_exited));

  // an empty on-chip stack is an empty stack
  simt_no_lost_entry_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(x_valid_q && x_warp_q[WarpIndexWidth-1:0] == track_warp && pop_valid && !push_valid &&
        !x_kill && !x_poisoned_q && x_count_q == '0) || height_q == '0);

  // no stack step of a warp while its spill or fill is outstanding
  simt_no_step_in_spill_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(x_valid_q && (spill_busy[x_warp_q[WarpIndexWidth-1:0]] ||
                      fill_busy[x_warp_q[WarpIndexWidth-1:0]])));

  // a live warp that may issue has an active lane
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q     <= '0;
      launched_q <= '0;
    end else begin
      for (int w = 0; w < Warps; w++) begin
        if (launch_here && launch_warp == warp_id_t'(w)) begin
          live_q[w]     <= 1'b1;
          launched_q[w] <= 1'b1;
        end else if (warp_kill[w] || sb_simt_stopped[w] ||
                     (simt_warpctl_exit_valid && simt_warpctl_exit_warp == warp_id_t'(w))) begin
          live_q[w] <= 1'b0;
        end
      end
    end
  end

  // A poisoned pop of a warp with no active lane completes with its fault and leaves the mask
  // empty. The scoreboard stops the warp in the next cycle, so the fault is excused here.
  logic [Warps-1:0] fault_done;

  always_comb begin
    for (int w = 0; w < Warps; w++) begin
      fault_done[w] = simt_sb_complete_valid && simt_sb_complete_fault &&
          simt_sb_complete_warp == warp_id_t'(w);
    end
  end

  for (genvar w = 0; w < Warps; w++) begin : g_warp
    simt_active_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(live_q[w] && !simt_sched_wait[w] && !warp_kill[w] && !sb_simt_stopped[w] &&
          !fault_done[w] &&
          !(simt_warpctl_exit_valid && simt_warpctl_exit_warp == warp_id_t'(w))) ||
        simt_sched_active[w] != '0);
  end

  // The invariants below hold in every reachable state. They let k-induction close the proof
  // of the properties above, and run in simulation like them.

  // spill unit bookkeeping
  logic [Warps-1:0] spilling;
  logic [Warps-1:0] store_held;
  logic [Warps-1:0] load_held;
  logic [Warps-1:0][LevelWidth-1:0] spill_bottom;
  logic [FillSlots-1:0] fill_slot_valid;
  logic [WarpIndexWidth:0] fill_out_count;
  logic [UseWidth-1:0] seq_length;

  always_comb begin
    for (int w = 0; w < Warps; w++) begin
      spilling[w] = req_reserved_q && req_warp_q == warp_id_t'(w);
      store_held[w] = req_valid_q && !req_fill_q && req_warp_q == warp_id_t'(w);
      load_held[w] = req_valid_q && req_fill_q && req_warp_q == warp_id_t'(w);
      spill_bottom[w] = level_add(bottom_q[w], HeightWidth'(BlockEntries));
    end

    fill_out_count = '0;
    for (int w = 0; w < Warps; w++) begin
      fill_out_count = fill_out_count + (WarpIndexWidth + 1)'(fill_out_q[w]);
    end

    for (int slot = 0; slot < FillSlots; slot++) begin
      fill_slot_valid[slot] = (FillSlots + slot - int'(fill_head_q)) % FillSlots <
          int'(fill_held_q);
    end

    seq_length = seq_mode_q == SeqFill ? UseWidth'(BlockEntries - 1) : UseWidth'(BlockEntries);
  end

  // request register
  simt_req_one_use_a :
  assert property (@(posedge clk) disable iff (!rst_n) !(req_valid_q && req_reserved_q));

  simt_req_warp_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(req_valid_q || req_reserved_q) || int'(req_warp_q) < Warps);

  // register copies hold the value of their source
  simt_copies_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_head_copy_entry_q == {BlockEntries{fill_head_q}} &&
      fill_head_copy_top_q == fill_head_q && req_fill_copy_word_q == {BlockWords{req_fill_q}});

  // fill queue
  simt_fill_credit_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (WarpIndexWidth + 1)'(fill_credit_q) == fill_out_count && fill_held_q <= fill_credit_q &&
      int'(fill_credit_q) <= FillSlots && int'(fill_head_q) < FillSlots &&
      int'(fill_tail_q) == (int'(fill_head_q) + int'(fill_held_q)) % FillSlots);

  for (genvar slot = 0; slot < FillSlots; slot++) begin : g_fill_slot
    simt_fill_slot_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        !fill_slot_valid[slot] ||
        (int'(fill_block[slot].warp) < Warps && fill_out_q[fill_block[slot].warp] &&
         !load_held[fill_block[slot].warp]));

    for (genvar other = slot + 1; other < FillSlots; other++) begin : g_other
      simt_fill_slot_distinct_a :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(fill_slot_valid[slot] && fill_slot_valid[other]) ||
          fill_block[slot].warp != fill_block[other].warp);
    end
  end

  // ram sequencer: claims, then uses a cycle later, then spill captures a cycle after that
  simt_seq_mode_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_mode_q inside {SeqIdle, SeqSpill, SeqFill} &&
      (seq_mode_q == SeqIdle || (int'(seq_warp_q) < Warps && int'(seq_bottom_q) < Depth &&
                                 seq_claims_q <= seq_length)));

  simt_seq_use_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_mode_q == SeqIdle ? !use_valid_q :
      (use_valid_q == (seq_claims_q != '0) &&
       (!use_valid_q || use_index_q == seq_claims_q - 1'b1)));

  simt_seq_spill_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_mode_q != SeqSpill ||
      (req_reserved_q && seq_warp_q == req_warp_q &&
       seq_bottom_q == bottom_q[seq_warp_q[WarpIndexWidth-1:0]] &&
       capture_valid_q == (seq_claims_q > UseWidth'(1)) &&
       (!capture_valid_q || capture_index_q == seq_claims_q - UseWidth'(2))));

  simt_seq_idle_spill_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(seq_mode_q == SeqIdle && req_reserved_q) ||
      (capture_valid_q && capture_index_q == UseWidth'(BlockEntries - 1)));

  simt_capture_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      !capture_valid_q || (req_reserved_q && seq_mode_q != SeqFill));

  simt_seq_fill_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_mode_q != SeqFill ||
      (fill_held_q != '0 && seq_warp_q == fill_block[fill_head_q].warp && seq_bottom_q == '0 &&
       seq_addr_q == spill_addr_q[seq_warp_q[WarpIndexWidth-1:0]] - pc_t'(BlockBytes)));

  // per warp
  for (genvar w = 0; w < Warps; w++) begin : g_state
    simt_count_range_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        int'(count_q[w]) <= Depth && int'(bottom_q[w]) < Depth &&
        int'(store_count_q[w]) <= StoresPerWarp);

    // a warp never launched is idle
    simt_unlaunched_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        launched_q[w] ||
        (!live_q[w] && !slot_valid_q[w] && count_q[w] == '0 && !spill_want_q[w] &&
         !fill_want_q[w] && !fill_out_q[w] && store_count_q[w] == '0));

    simt_busy_one_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(spill_want_q[w] && (fill_want_q[w] || fill_out_q[w])) &&
        !(fill_want_q[w] && fill_out_q[w]) && !(fill_out_q[w] && store_count_q[w] != '0));

    // a spill waits with a full stack and room for its block
    simt_spill_want_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        !spill_want_q[w] || !launched_q[w] ||
        (int'(count_q[w]) == Depth &&
         {1'b0, spill_addr_q[w]} + (PcWidth + 1)'(BlockBytes) <=
         {1'b0, warp_info[w].stack_limit}));

    simt_spilling_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        !spilling[w] ||
        (spill_want_q[w] && req_addr_q == spill_addr_q[w] && req_bottom_q == spill_bottom[w]));

    // a fill waits on an empty stack with a block spilled
    simt_fill_want_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(fill_want_q[w] || fill_out_q[w]) ||
        (count_q[w] == '0 && spill_addr_q[w] != warp_info[w].stack_base));

    simt_store_held_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        !store_held[w] ||
        (store_count_q[w] != '0 && spill_addr_q[w] == req_addr_q + pc_t'(BlockBytes)));

    simt_load_held_a :
    assert property (@(posedge clk) disable iff (!rst_n) !load_held[w] || fill_out_q[w]);

    for (genvar word = 0; word < BlockWords; word++) begin : g_word
      simt_req_lane_addr_a :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(spilling[w] || store_held[w] || load_held[w]) ||
          req_lane_addr_q[word] == (load_held[w] ?
              spill_addr_q[w] - 32'(BlockBytes) + 32'(4 * word) : req_addr_q + 32'(4 * word)));
    end

    // an active lane unless the warp waits, exits, faults or pops with an empty mask
    simt_active_live_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(live_q[w] && !warp_kill[w] && !sb_simt_stopped[w] && !fault_done[w] &&
          active_q[w] == '0) ||
        (slot_valid_q[w] && slot_q[w].step == StepPop) ||
        (simt_warpctl_exit_valid && simt_warpctl_exit_warp == warp_id_t'(w)));

    // a slot waits only in the step that waits
    simt_slot_wait_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        !slot_valid_q[w] ||
        ((slot_q[w].mask & ~LaneMask) == '0 &&
         (!slot_q[w].wait_targets || slot_q[w].step == StepBrxFirst) &&
         (!slot_q[w].wait_barrier || slot_q[w].step == StepBar)));

    // resolved branch targets keep the lowest lane of the branch
    simt_brx_same_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(slot_valid_q[w] && slot_q[w].step inside {StepBrxFirst, StepBrxSecond} &&
          !slot_q[w].wait_targets && slot_q[w].mask != '0) ||
        (slot_q[w].brx_same != '0 && (slot_q[w].brx_same & ~slot_q[w].mask) == '0));
  end

  // The followed warp's height is its on-chip count plus the entries of its spilled blocks,
  // whose count the spill address gives, 8 bytes an entry.
  logic [HeightWidth-1:0] spilled;
  logic                   track_on_chip;
  logic [HeightWidth-1:0] track_position;
  logic [HeightWidth-1:0] track_block;
  logic [HeightWidth-1:0] track_index;
  logic                   track_last_block;
  logic [           63:0] track_word_pair;

  always_comb begin
    spilled          = height_q - HeightWidth'(count_q[track_warp]);
    track_on_chip    = track_height_q > spilled;
    track_position   = track_height_q - spilled;
    track_block      = (track_height_q - 1'b1) >> BlockShift;
    track_index      = (track_height_q - 1'b1) & HeightWidth'(BlockEntries - 1);
    track_last_block = track_block == (spilled >> BlockShift) - 1'b1;
    track_word_pair  = {req_word_q[2*track_index+1], req_word_q[2*track_index]};
  end

  simt_height_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      height_q >= HeightWidth'(count_q[track_warp]) &&
      (spilled & HeightWidth'(BlockEntries - 1)) == '0 &&
      (!launched_q[track_warp] || (launch_here && launch_warp[WarpIndexWidth-1:0] == track_warp) ||
       (spill_addr_q[track_warp] - warp_info[track_warp].stack_base == pc_t'({spilled, 3'b000}) &&
        spill_addr_q[track_warp] - warp_info[track_warp].stack_base <=
        warp_info[track_warp].stack_limit - warp_info[track_warp].stack_base)));

  simt_empty_fills_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(count_q[track_warp] == '0 && height_q != '0) || fill_want_q[track_warp] ||
      fill_out_q[track_warp] || warp_kill[track_warp] || sb_simt_stopped[track_warp] ||
      (launch_here && launch_warp[WarpIndexWidth-1:0] == track_warp));

  simt_track_height_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (launched_q[track_warp] || (height_q == '0 && !track_valid_q)) &&
      (!track_valid_q || (track_height_q != '0 && track_height_q <= height_q)));

  simt_track_reconv_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(track_valid_q && track_entry_q.kind == StackReconv) ||
      track_entry_q.mask == track_active_q);

  // The followed entry is on top, in the store waiting for its grant, or in the fill queue. A
  // poisoned fill, or a fill after a poisoned spill, may bring other data, so these checks stop
  // once the warp is poisoned, and its stack takes no further step.
  simt_track_top_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(track_valid_q && track_on_chip && track_position == HeightWidth'(count_q[track_warp]) &&
        !poisoned_q[track_warp]) || top_q[track_warp] == track_entry_q);

  simt_track_store_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(track_valid_q && !track_on_chip && track_last_block && store_held[track_warp]) ||
      track_word_pair == 64'(track_entry_q));

  for (genvar slot = 0; slot < FillSlots; slot++) begin : g_track_fill
    simt_track_fill_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(track_valid_q && !track_on_chip && track_last_block && fill_slot_valid[slot] &&
          fill_block[slot].warp == warp_id_t'(track_warp) && !fill_block[slot].poison &&
          !poisoned_q[track_warp]) ||
        fill_block[slot].entry[track_index] == track_entry_q);
  end

  // The proof also follows the entry through the stack RAM and the wrapper's backing store, and
  // checks the wrapper's own records against the unit. The backing store keeps what was stored
  // even when the wrapper answers with poison.
`ifdef FORMAL
  logic [     Warps-1:0] load_queued;
  logic [     Warps-1:0] poison_queued;
  logic [LevelWidth-1:0] track_level;

  always_comb begin
    load_queued   = '0;
    poison_queued = '0;
    for (int slot = 0; slot < FillSlots; slot++) begin
      for (int w = 0; w < Warps; w++) begin
        if (fill_slot_valid[slot] && fill_block[slot].warp == warp_id_t'(w)) begin
          load_queued[w]   = 1'b1;
          poison_queued[w] = poison_queued[w] | fill_block[slot].poison;
        end
      end
    end
    track_level = level_add(bottom_q[track_warp], track_position - 1'b1);
  end

  always @(posedge clk) begin
    if (rst_n) begin
      // only a fill of other data spoils the entries on chip, and the warp spills nothing after it
      if (track_valid_q && track_on_chip && !orw_simt_formal.junk_q[track_warp]) begin
        if (track_position < HeightWidth'(count_q[track_warp])) begin
          assert (ram_q[int'(track_warp)*Depth+int'(track_level)] == 64'(track_entry_q));
        end else if (track_position == HeightWidth'(count_q[track_warp])) begin
          assert (top_q[track_warp] == track_entry_q);
        end
      end
      if (track_valid_q && !track_on_chip && !(track_last_block && store_held[track_warp])) begin
        assert (orw_simt_formal.memory_q[track_warp][track_block][64*track_index+:64] ==
                64'(track_entry_q));
      end

      assert (orw_simt_formal.live_q == live_q);
      for (int w = 0; w < Warps; w++) begin
        assert (orw_simt_formal.lost_q[w] == (poisoned_q[w] || poison_queued[w]));
        assert (!orw_simt_formal.junk_q[w] ||
                (orw_simt_formal.lost_q[w] && (poisoned_q[w] || fill_out_q[w]) &&
                 !spill_want_q[w] && store_count_q[w] == '0));
        assert (!(load_queued[w] && orw_simt_formal.lost_q[w]) || orw_simt_formal.junk_q[w]);
        assert (orw_simt_formal.out_q[w] ==
                3'(store_count_q[w]) - 3'(store_held[w]) +
                3'(fill_out_q[w] && !load_held[w] && !load_queued[w]));
        if (fill_out_q[w] && !load_held[w] && !load_queued[w]) begin
          assert (orw_simt_formal.load_addr_q[w] == spill_addr_q[w] - 32'(BlockBytes));
        end
        if (orw_simt_formal.brx_wait_q[w]) begin
          assert (slot_valid_q[w] && slot_q[w].step == StepBrxFirst && slot_q[w].wait_targets &&
                  slot_q[w].entry == orw_simt_formal.brx_entry_q[w] &&
                  slot_q[w].mask == orw_simt_formal.brx_mask_q[w]);
        end
      end
    end
  end
`endif

endmodule

bind orw_simt orw_simt_props #(
    .Warps        (Warps),
    .Lanes        (Lanes),
    .Depth        (Depth),
    .BlockEntries (BlockEntries),
    .FillSlots    (FillSlots),
    .StoresPerWarp(StoresPerWarp)
) u_orw_simt_props (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .launch_here            (launch_here),
    .launch_warp            (launch_warp),
    .warp_info              (warp_info),
    .warp_kill              (warp_kill),
    .sb_simt_stopped        (sb_simt_stopped),
    .simt_sched_active      (simt_sched_active),
    .simt_sched_wait        (simt_sched_wait),
    .simt_warpctl_exit_valid(simt_warpctl_exit_valid),
    .simt_warpctl_exit_warp (simt_warpctl_exit_warp),
    .simt_sb_complete_valid (simt_sb_complete_valid),
    .simt_sb_complete_warp  (simt_sb_complete_warp),
    .simt_sb_complete_fault (simt_sb_complete_fault),
    .slot_valid_q           (slot_valid_q),
    .slot_q                 (slot_q),
    .active_q               (active_q),
    .top_q                  (top_q),
    .count_q                (count_q),
    .bottom_q               (bottom_q),
    .spill_addr_q           (spill_addr_q),
    .poisoned_q             (poisoned_q),
`ifdef FORMAL
    .ram_q                  (u_stack_ram.g_flops.mem_q),
`endif
    .x_valid_q              (x_valid_q),
    .x_warp_q               (x_warp_q),
    .x_kill                 (x_kill),
    .x_poisoned_q           (x_poisoned_q),
    .x_state_we             (x_state_we),
    .x_count_q              (x_count_q),
    .x_count_d              (x_count_d),
    .x_active_q             (x_active_q),
    .x_active_d             (x_active_d),
    .x_top_q                (x_top_q),
    .push_valid             (push_valid),
    .push_merge             (push_merge),
    .push_entry             (push_entry),
    .pop_valid              (pop_valid),
    .pop_exited             (pop_exited),
    .spill_busy             (spill_busy),
    .fill_busy              (fill_busy),
    .spill_want_q           (u_spill.spill_want_q),
    .fill_want_q            (u_spill.fill_want_q),
    .fill_out_q             (u_spill.fill_out_q),
    .store_count_q          (u_spill.store_count_q),
    .req_valid_q            (u_spill.req_valid_q),
    .req_reserved_q         (u_spill.req_reserved_q),
    .req_fill_q             (u_spill.req_fill_q),
    .req_warp_q             (u_spill.req_warp_q),
    .req_addr_q             (u_spill.req_addr_q),
    .req_bottom_q           (u_spill.req_bottom_q),
    .req_lane_addr_q        (u_spill.req_lane_addr_q),
    .req_word_q             (u_spill.req_word_q),
    .seq_mode_q             (u_spill.seq_mode_q),
    .seq_warp_q             (u_spill.seq_warp_q),
    .seq_bottom_q           (u_spill.seq_bottom_q),
    .seq_addr_q             (u_spill.seq_addr_q),
    .seq_claims_q           (u_spill.seq_claims_q),
    .use_valid_q            (u_spill.use_valid_q),
    .use_index_q            (u_spill.use_index_q),
    .capture_valid_q        (u_spill.capture_valid_q),
    .capture_index_q        (u_spill.capture_index_q),
    .fill_fifo_q            (u_spill.fill_fifo_q),
    .fill_head_q            (u_spill.fill_head_q),
    .fill_head_copy_entry_q (u_spill.fill_head_copy_entry_q),
    .fill_head_copy_top_q   (u_spill.fill_head_copy_top_q),
    .req_fill_copy_word_q   (u_spill.req_fill_copy_word_q),
    .fill_tail_q            (u_spill.fill_tail_q),
    .fill_held_q            (u_spill.fill_held_q),
    .fill_credit_q          (u_spill.fill_credit_q)
);
