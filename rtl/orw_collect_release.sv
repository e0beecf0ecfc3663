module orw_collect_release
  import orw_pkg::*;
  import orw_collect_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // collectors
    input  logic            [NumCollectors-1:0]                    alloc,
    input  logic            [NumCollectors-1:0]                    unit_valid,
    input  logic            [NumCollectors-1:0]                    unit_ready,
    input  logic            [NumCollectors-1:0]                    unit_squash,
    input  logic            [NumCollectors-1:0]                    unit_droppable,
    input  collector_info_t [NumCollectors-1:0]                    unit_info,
    input  row_data_t       [NumCollectors-1:0][   NumSources-1:0] unit_operand,
    input  logic            [NumCollectors-1:0][NumCollectors-1:0] older_q,
    output logic            [NumCollectors-1:0]                    unit_send,
    output logic            [NumCollectors-1:0]                    unit_send_final,
    output logic            [NumCollectors-1:0]                    unit_drop,
    output logic            [NumCollectors-1:0]                    unit_withdraw,
    output logic            [NumCollectors-1:0]                    unit_leave,

    // dispatch registers
    input  logic      [NumDestinations-1:0][NumCollectors-1:0] destination_send,
    input  logic      [NumDestinations-1:0]                    destination_final,
    input  logic      [NumDestinations-1:0][NumCollectors-1:0] destination_owner,
    input  logic      [NumDestinations-1:0]                    destination_drop,
    input  warp_id_t  [NumDestinations-1:0]                    destination_drop_warp,
    input  entry_id_t [NumDestinations-1:0]                    destination_drop_entry,
    output logic      [NumDestinations-1:0]                    destination_taken,

    // indirect branch
    output logic       collect_simt_brx_valid,
    output warp_id_t   collect_simt_brx_warp,
    output entry_id_t  collect_simt_brx_entry,
    output lane_mask_t collect_simt_brx_mask,
    output row_data_t  collect_simt_brx_target,

    // drops, credits and free count
    output logic                           collect_sb_drop_valid,
    output warp_id_t                       collect_sb_drop_warp,
    output entry_id_t                      collect_sb_drop_entry,
    output logic      [NumSharedPorts-1:0] collect_arb_credit_return,
    output logic      [  CollectorWidth:0] collect_sched_free_count
);

  logic            [ NumCollectors-1:0] brx_candidate;
  logic            [ NumCollectors-1:0] brx_pick;
  logic                                 brx_valid_q;
  collector_info_t                      brx_info;
  row_data_t                            brx_target;
  warp_id_t                             brx_warp_q;
  entry_id_t                            brx_entry_q;
  lane_mask_t                           brx_mask_q;
  row_data_t                            brx_target_q;

  logic            [ NumCollectors-1:0] drop_pick;
  collector_info_t                      drop_info;
  logic                                 drop_any;
  warp_id_t                             drop_warp;
  entry_id_t                            drop_entry;
  port_e                                drop_port;
  logic                                 drop_valid_q;
  warp_id_t                             drop_warp_q;
  entry_id_t                            drop_entry_q;
  logic            [NumSharedPorts-1:0] credit_return_q;
  logic            [  CollectorWidth:0] free_count_q;
  logic            [ NumCollectors-1:0] valid_next;

  // indirect branch targets go whole to the SIMT unit, never split
  always_comb begin
    for (int collector = 0; collector < NumCollectors; collector++) begin
      brx_candidate[collector] = unit_ready[collector] & ~unit_squash[collector] &
          (unit_info[collector].port == PortCtrl);
    end
    for (int collector = 0; collector < NumCollectors; collector++) begin
      brx_pick[collector] = brx_candidate[collector];
      for (int other = 0; other < NumCollectors; other++) begin
        if (other != collector && brx_candidate[other] && older_q[other][collector]) begin
          brx_pick[collector] = 1'b0;
        end
      end
    end
    brx_info   = '0;
    brx_target = '0;
    for (int collector = 0; collector < NumCollectors; collector++) begin
      if (brx_pick[collector]) begin
        brx_info |= unit_info[collector];
        brx_target |= unit_operand[collector][0];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      brx_valid_q <= 1'b0;
    end else if (brx_valid_q | (|brx_candidate)) begin
      brx_valid_q <= |brx_candidate;
    end
  end

  always_ff @(posedge clk) begin
    if (|brx_candidate) begin
      brx_warp_q   <= brx_info.warp;
      brx_entry_q  <= brx_info.entry;
      brx_mask_q   <= brx_info.mask;
      brx_target_q <= brx_target;
    end
  end

  assign collect_simt_brx_valid  = brx_valid_q;
  assign collect_simt_brx_warp   = brx_warp_q;
  assign collect_simt_brx_entry  = brx_entry_q;
  assign collect_simt_brx_mask   = brx_mask_q;
  assign collect_simt_brx_target = brx_target_q;

  // a withdrawn half-rate low half frees its collector, and the dispatch register reports the drop
  always_comb begin
    unit_withdraw = '0;
    for (int destination = 0; destination < NumDestinations; destination++) begin
      unit_withdraw |= destination_owner[destination];
    end
  end

  // squashed instructions leave one per cycle, withdrawn requests first, then the lowest collector
  always_comb begin
    destination_taken = '0;
    for (int destination = NumDestinations - 1; destination >= 0; destination--) begin
      if (destination_drop[destination]) begin
        destination_taken              = '0;
        destination_taken[destination] = 1'b1;
      end
    end
    drop_pick = '0;
    for (int collector = NumCollectors - 1; collector >= 0; collector--) begin
      if (unit_droppable[collector] && !(|destination_drop)) begin
        drop_pick            = '0;
        drop_pick[collector] = 1'b1;
      end
    end
    drop_info = '0;
    for (int collector = 0; collector < NumCollectors; collector++) begin
      if (drop_pick[collector]) begin
        drop_info |= unit_info[collector];
      end
    end
    drop_any   = |drop_pick;
    drop_warp  = drop_info.warp;
    drop_entry = drop_info.entry;
    drop_port  = drop_info.port;
    for (int destination = 0; destination < NumDestinations; destination++) begin
      if (destination_taken[destination]) begin
        drop_any   = 1'b1;
        drop_warp  = destination_drop_warp[destination];
        drop_entry = destination_drop_entry[destination];
        drop_port  = Destination[destination];
      end
    end
  end

  assign unit_drop = drop_pick;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_valid_q    <= 1'b0;
      credit_return_q <= '0;
    end else begin
      // the SIMT unit completes the entry of a squashed brx, so its drop reports nothing
      drop_valid_q    <= drop_any & (drop_port != PortCtrl);
      credit_return_q <= '0;
      if (drop_any) begin
        case (drop_port)
          PortSfu:   credit_return_q[SharedSfu] <= 1'b1;
          PortLsu:   credit_return_q[SharedLsu] <= 1'b1;
          PortMedia: credit_return_q[SharedMedia] <= 1'b1;
          default:   credit_return_q <= '0;
        endcase
      end
    end
  end

  always_ff @(posedge clk) begin
    if (drop_any) begin
      drop_warp_q  <= drop_warp;
      drop_entry_q <= drop_entry;
    end
  end

  assign collect_sb_drop_valid     = drop_valid_q;
  assign collect_sb_drop_warp      = drop_warp_q;
  assign collect_sb_drop_entry     = drop_entry_q;
  assign collect_arb_credit_return = credit_return_q;

  // collector release and free count
  always_comb begin
    unit_send       = '0;
    unit_send_final = '0;
    for (int destination = 0; destination < NumDestinations; destination++) begin
      unit_send |= destination_send[destination];
      if (destination_final[destination]) begin
        unit_send_final |= destination_send[destination];
      end
    end
    unit_send_final |= brx_pick;
    unit_send |= brx_pick;
  end

  assign unit_leave = unit_send_final | unit_drop | unit_withdraw;
  assign valid_next = (unit_valid | alloc) & ~unit_leave;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_count_q <= (CollectorWidth + 1)'(NumCollectors);
    end else begin
      free_count_q <= (CollectorWidth + 1)'($countones(~valid_next));
    end
  end

  assign collect_sched_free_count = free_count_q;

endmodule
