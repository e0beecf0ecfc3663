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
  logic [NumCollectors-1:0]                    leave_q;
  logic [NumCollectors-1:0][NumCollectors-1:0] behind_q;

  // loads and stores of the allocating warp
  always_comb begin
    for (int collector = 0; collector < NumCollectors; collector++) begin
      ahead[collector] = unit_valid[collector] & (unit_info[collector].port == PortLsu) &
          (unit_info[collector].warp == alloc_warp);
    end
  end

  // The bits of freed units clear a cycle late, which keeps the dispatch and drop paths off these
  // registers. A unit freed in the cycle of an allocation is then still taken as ahead, and its
  // bit clears at the edge at which the unit can first hold a younger instruction.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      leave_q <= '0;
    end else begin
      leave_q <= unit_leave;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      behind_q <= '0;
    end else begin
      for (int collector = 0; collector < NumCollectors; collector++) begin
        if (alloc[collector]) begin
          behind_q[collector] <= alloc_memory ? ahead : '0;
        end else if (|(behind_q[collector] & leave_q)) begin
          behind_q[collector] <= behind_q[collector] & ~leave_q;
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
