module orw_wb_half
  import orw_pkg::*;
  import orw_rfcwb_pkg::*;
#(
    parameter int Warps = WarpsPerPartition
) (
    input logic clk,
    input logic rst_n,

    // halves leaving stage 2
    input logic [ResultBuses-1:0] valid_s2,
    input tag_t [ResultBuses-1:0] tag_s2,
    input logic [ResultBuses-1:0] release_s2,
    input logic [ResultBuses-1:0] poison_s2,

    // results accepted at the ports
    input  tag_t [Queues-1:0] queue_tag,
    output logic [Queues-1:0] queue_completes,

    // bus heads in stage 1
    input  wb_control_t [ResultBuses-1:0] control_s1,
    output logic        [ResultBuses-1:0] half_seen_s1,
    output logic        [ResultBuses-1:0] half_poison_s1
);

  logic [Warps-1:0][PendingEntries-1:0] half_seen_q;
  logic [Warps-1:0][PendingEntries-1:0] half_poison_q;

  // A half that leaves stage 1 is recorded from its stage-2 registers, and a record still in
  // stage 2 is forwarded to the readers, so no register here loads from the decision of stage 1.
  // A half completes its entry when the other half has already left stage 1.
  always_comb begin
    for (int queue = 0; queue < Queues; queue++) begin
      logic [PendingEntries-1:0] seen_row;
      seen_row = '0;
      for (int warp = 0; warp < Warps; warp++) begin
        if (queue_tag[queue].warp == WarpIdWidth'(warp)) begin
          seen_row = seen_row | half_seen_q[warp];
        end
      end
      queue_completes[queue] = seen_row[queue_tag[queue].entry];
      for (int bus = 0; bus < ResultBuses; bus++) begin
        if (valid_s2[bus] && tag_s2[bus].warp == queue_tag[queue].warp &&
            tag_s2[bus].entry == queue_tag[queue].entry) begin
          queue_completes[queue] = !release_s2[bus];
        end
      end
    end
  end

  // halves seen by each head, with the poison of the first
  always_comb begin
    for (int bus = 0; bus < ResultBuses; bus++) begin
      logic [PendingEntries-1:0] seen_row;
      logic [PendingEntries-1:0] poison_row;
      entry_id_t entry;
      entry = control_s1[bus].tag.entry;
      seen_row = '0;
      poison_row = '0;
      for (int warp = 0; warp < Warps; warp++) begin
        if (control_s1[bus].warp_onehot[warp]) begin
          seen_row   = seen_row | half_seen_q[warp];
          poison_row = poison_row | half_poison_q[warp];
        end
      end
      half_seen_s1[bus]   = seen_row[entry];
      half_poison_s1[bus] = poison_row[entry];
      for (int other = 0; other < ResultBuses; other++) begin
        if (valid_s2[other] && tag_s2[other].warp == control_s1[bus].tag.warp &&
            tag_s2[other].entry == entry) begin
          half_seen_s1[bus]   = !release_s2[other];
          half_poison_s1[bus] = !release_s2[other] && poison_s2[other];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      half_seen_q   <= '0;
      half_poison_q <= '0;
    end else begin
      for (int bus = 0; bus < ResultBuses; bus++) begin
        for (int warp = 0; warp < Warps; warp++) begin
          if (valid_s2[bus] && tag_s2[bus].warp == WarpIdWidth'(warp)) begin
            half_seen_q[warp][tag_s2[bus].entry]   <= !release_s2[bus];
            half_poison_q[warp][tag_s2[bus].entry] <= !release_s2[bus] && poison_s2[bus];
          end
        end
      end
    end
  end

endmodule
