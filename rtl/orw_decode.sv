module orw_decode
  import orw_pkg::*;
  import orw_front_pkg::*;
#(
    parameter bit PartitionId = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // warps
    input logic                               launch_valid,
    // a launch only flushes the buffer, and only the register count is checked here
    /* verilator lint_off UNUSEDSIGNAL */
    input launch_t                            launch,
    input logic       [WarpsPerPartition-1:0] warp_kill,
    input warp_info_t [WarpsPerPartition-1:0] warp_info,
    /* verilator lint_on UNUSEDSIGNAL */

    // fetch
    input  logic                                  fetch_decode_valid,
    input  fetch_packet_t                         fetch_decode_packet,
    input  pc_t           [WarpsPerPartition-1:0] fetch_decode_pc,
    output logic                                  decode_fetch_credit_valid,
    output warp_id_t                              decode_fetch_credit_warp,

    // scheduler and scoreboard
    input  logic                             sched_decode_pop_valid,
    input  warp_id_t                         sched_decode_pop_warp,
    output logic     [WarpsPerPartition-1:0] decode_sched_head_valid,
    output inst_t    [WarpsPerPartition-1:0] decode_sched_head,
    output logic     [WarpsPerPartition-1:0] decode_sched_next_valid,
    output inst_t    [WarpsPerPartition-1:0] decode_sched_next,
    output pc_t      [WarpsPerPartition-1:0] decode_sb_next_pc
);

  localparam int W = WarpsPerPartition;

  typedef logic [BufferCountWidth-1:0] count_t;

  count_t   [            W-1:0]                    buffer_count_q;
  inst_t    [            W-1:0][BufferEntries-1:0] buffer_entry_q;

  logic     [            W-1:0]                    launch_hit;
  logic     [            W-1:0]                    launch_flush_q;
  logic     [            W-1:0]                    flush;
  logic     [            W-1:0]                    pop;
  logic     [            W-1:0]                    write;
  logic     [            W-1:0]                    buffer_write;

  // decode stage
  logic                                            incoming_valid;
  warp_id_t                                        incoming_warp;
  count_t                                          incoming_count;
  logic     [RegCountWidth-1:0]                    incoming_reg_count;
  inst_t    [   FetchSlots-1:0]                    decoded;
  inst_t    [   FetchSlots-1:0]                    incoming;
  pc_t      [   FetchSlots-1:0]                    slot_pc;

  // per-warp flush, a launch one cycle late as in fetch
  always_comb begin
    for (int w = 0; w < W; w++) begin
      launch_hit[w] = launch_valid && launch.warp == GlobalWarpWidth'(int'(PartitionId) * W + w);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      launch_flush_q <= '0;
    end else begin
      launch_flush_q <= launch_hit;
    end
  end

  assign flush = warp_kill | launch_flush_q;

  // word decoders
  assign incoming_warp = fetch_decode_packet.warp;
  assign incoming_count = count_t'(fetch_decode_packet.count);
  assign incoming_valid = fetch_decode_valid && (32'(incoming_warp) < W && !flush[incoming_warp]);
  assign incoming_reg_count = 32'(incoming_warp) < W ? warp_info[incoming_warp].reg_count : '0;

  for (genvar s = 0; s < FetchSlots; s++) begin : g_slot
    assign slot_pc[s] = fetch_decode_packet.pc + pc_t'(s * InstBytes);

    orw_decode_word u_word (
        .word     (fetch_decode_packet.word[s]),
        .pc       (slot_pc[s]),
        .reg_count(incoming_reg_count),
        .inst     (decoded[s])
    );
  end

  // a fetch fault replaces the first slot, and fetch never sends a second one with it
  always_comb begin
    incoming = decoded;
    if (fetch_decode_packet.fault) begin
      incoming[0]        = '0;
      incoming[0].fault  = 1'b1;
      incoming[0].cause  = fetch_decode_packet.cause;
      incoming[0].pc     = fetch_decode_packet.pc;
      incoming[0].opcode = OpNop;
      incoming[0].port   = PortCtrl;
      incoming[0].guard  = PredTrue;
    end
  end

  // instruction buffer
  always_comb begin
    for (int w = 0; w < W; w++) begin
      pop[w]   = sched_decode_pop_valid && sched_decode_pop_warp == warp_id_t'(w) &&
                 buffer_count_q[w] != '0 && !flush[w];
      write[w] = incoming_valid && incoming_warp == warp_id_t'(w);
    end
  end

  // The buffer of a flushed warp takes no write in any case, so its writes leave out the flush
  // of the incoming warp. This keeps the select of the kill by the incoming warp off the enables
  // of the entries.
  always_comb begin
    for (int w = 0; w < W; w++) begin
      buffer_write[w] = fetch_decode_valid && incoming_warp == warp_id_t'(w);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buffer_count_q <= '0;
    end else begin
      for (int w = 0; w < W; w++) begin
        if (flush[w]) begin
          buffer_count_q[w] <= '0;
        end else if (pop[w] || buffer_write[w]) begin
          buffer_count_q[w] <= buffer_count_q[w] - count_t'(pop[w]) +
              (buffer_write[w] ? incoming_count : '0);
        end
      end
    end
  end

  // entry 0 is the head, survivors move up on a pop and new entries fill in behind them
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buffer_entry_q <= '0;
    end else begin
      for (int w = 0; w < W; w++) begin
        if (!flush[w]) begin
          unique case (buffer_count_q[w] - count_t'(pop[w]))
            count_t'(0): begin
              if (buffer_write[w]) begin
                buffer_entry_q[w][0] <= incoming[0];
                if (incoming_count == count_t'(FetchSlots)) buffer_entry_q[w][1] <= incoming[1];
              end
            end
            count_t'(1): begin
              if (pop[w]) buffer_entry_q[w][0] <= buffer_entry_q[w][1];
              if (buffer_write[w]) buffer_entry_q[w][1] <= incoming[0];
            end
            default: ;
          endcase
        end
      end
    end
  end

  always_comb begin
    for (int w = 0; w < W; w++) begin
      decode_sched_head_valid[w] = buffer_count_q[w] != '0;
      decode_sched_head[w]       = buffer_entry_q[w][0];
      decode_sched_next_valid[w] = buffer_count_q[w] > count_t'(1);
      decode_sched_next[w]       = buffer_entry_q[w][1];
    end
  end

  // Pc of the oldest instruction not yet issued. In the cycle of a launch flush the buffer and
  // the incoming packet still hold the previous warp of the slot, so fetch gives the start pc.
  always_comb begin
    for (int w = 0; w < W; w++) begin
      if (launch_flush_q[w]) begin
        decode_sb_next_pc[w] = fetch_decode_pc[w];
      end else if (buffer_count_q[w] != '0) begin
        decode_sb_next_pc[w] = buffer_entry_q[w][0].pc;
      end else if (fetch_decode_valid && incoming_warp == warp_id_t'(w)) begin
        decode_sb_next_pc[w] = fetch_decode_packet.pc;
      end else begin
        decode_sb_next_pc[w] = fetch_decode_pc[w];
      end
    end
  end

  // credit return to fetch
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decode_fetch_credit_valid <= 1'b0;
    end else begin
      decode_fetch_credit_valid <= |pop;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decode_fetch_credit_warp <= '0;
    end else if (|pop) begin
      decode_fetch_credit_warp <= sched_decode_pop_warp;
    end
  end

endmodule
