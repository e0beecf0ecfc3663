module orw_collect_lsu_order
  import orw_pkg::*;
  import orw_collect_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic            [NumCollectors-1:0] alloc,
    input warp_id_t                            alloc_warp,
    input logic                                alloc_memory,
    input logic            [NumCollectors-1:0] unit_valid,
    input collector_info_t [NumCollectors-1:0] unit_info,
    input logic            [NumCollectors-1:0] unit_leave,

    output logic [NumCollectors-1:0] unit_first
);

  logic [NumCollectors-1:0]                    ahead;
  logic [NumCollectors-1:0][NumCollectors-1:0] behind_q;

  // loads and stores of the allocating warp that stay held past this cycle
  always_comb begin
    for (int collector = 0; collector < NumCollectors; collector++) begin
      ahead[collector] = unit_valid[collector] & ~unit_leave[collector] &
          (unit_info[collector].port == PortLsu) & (unit_info[collector].warp == alloc_warp);
    end
  end

  // A bit of a leaving unit is never set, because its clear in the same cycle would be lost and
  // the unit, once taken again by a younger instruction, would hold this one for good.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      behind_q <= '0;
    end else begin
      for (int collector = 0; collector < NumCollectors; collector++) begin
        if (alloc[collector]) begin
          behind_q[collector] <= alloc_memory ? ahead : '0;
        end else if (|(behind_q[collector] & unit_leave)) begin
          behind_q[collector] <= behind_q[collector] & ~unit_leave;
        end
      end
    end
  end

  always_comb begin
    for (int collector = 0; collector < NumCollectors; collector++) begin
      unit_first[collector] = ~|behind_q[collector];
    end
  end

endmodule
