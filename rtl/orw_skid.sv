module orw_skid #(
    parameter type payload_t = logic,
    parameter type data_t = logic,
    parameter type record_t = logic,
    parameter int PayloadCopies = 1,
    parameter int RecordCopies = 1,
    parameter bit CopyValid = 1'b1
) (
    input logic clk,
    input logic rst_n,

    input  logic     in_valid,
    output logic     in_ready,
    input  payload_t in_payload,
    input  data_t    in_data,
    input  record_t  in_record,

    // held entries, whose records are loaded again in every cycle
    output payload_t [1:0] held_payload,
    input  record_t  [1:0] held_record,

    output logic                         out_valid,
    output logic     [PayloadCopies-1:0] out_valid_copy,
    output logic     [ RecordCopies-1:0] out_record_valid_copy,
    input  logic                         out_ready,
    output payload_t                     out_payload,
    output data_t                        out_data,
    output record_t                      out_record
);

  localparam int PayloadBits = $bits(payload_t);
  localparam int SliceBits = (PayloadBits + PayloadCopies - 1) / PayloadCopies;
  localparam int RecordBits = $bits(record_t);
  localparam int RecordSliceBits = (RecordBits + RecordCopies - 1) / RecordCopies;

  logic                        main_valid_q;
  logic                        skid_valid_q;
  logic                        ready_q;
  logic    [  PayloadBits-1:0] payload_q             [2];
  data_t                       data_q                [2];
  logic                        data_write_q;
  logic                        data_read_q;
  logic    [PayloadCopies-1:0] read_copy_pointer_q;
  logic    [  PayloadBits-1:0] payload_bits;
  record_t                     record_q              [2];
  logic    [ RecordCopies-1:0] record_copy_pointer_q;
  logic    [   RecordBits-1:0] record_bits;

  // The copies of the valid and of the read pointer load from these nets, which are kept so that
  // the copies share the logic behind them. Synthesis would otherwise give each copy its own
  // cone back to the registers, which for a late out_ready is the whole decision behind it.
  (* keep *)
  logic                        pop;
  (* keep *)
  logic                        main_valid_d;

  logic                        accept;
  logic                        main_load_input;
  logic                        main_load_skid;
  logic                        skid_load;
  logic                        skid_valid_d;

  assign accept = in_valid && ready_q;
  assign pop = out_ready && main_valid_q;

  // the skid register fills only while the main register stays
  assign main_load_skid = skid_valid_q && pop;
  assign main_load_input = accept && !skid_valid_q && (!main_valid_q || pop);
  assign skid_load = accept && main_valid_q && !pop;

  always_comb begin
    main_valid_d = main_valid_q;
    skid_valid_d = skid_valid_q;
    if (main_load_skid) begin
      skid_valid_d = 1'b0;
    end else if (main_load_input) begin
      main_valid_d = 1'b1;
    end else if (pop) begin
      main_valid_d = 1'b0;
    end
    if (skid_load) begin
      skid_valid_d = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      main_valid_q <= 1'b0;
      skid_valid_q <= 1'b0;
      ready_q      <= 1'b0;
    end else begin
      main_valid_q <= main_valid_d;
      skid_valid_q <= skid_valid_d;
      ready_q      <= !skid_valid_d;
    end
  end

  // Valid copies are registered only where the valid selects a payload behind the buffer.
  // Otherwise the copy outputs carry the valid itself.
  if (CopyValid) begin : g_valid_copies
    logic [PayloadCopies-1:0] out_copy_valid_q;
    logic [ RecordCopies-1:0] record_copy_valid_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        out_copy_valid_q    <= '0;
        record_copy_valid_q <= '0;
      end else begin
        out_copy_valid_q    <= {PayloadCopies{main_valid_d}};
        record_copy_valid_q <= {RecordCopies{main_valid_d}};
      end
    end

    assign out_valid_copy        = out_copy_valid_q;
    assign out_record_valid_copy = record_copy_valid_q;
  end else begin : g_valid_shared
    assign out_valid_copy        = {PayloadCopies{main_valid_q}};
    assign out_record_valid_copy = {RecordCopies{main_valid_q}};
  end

  // Payload and data are held in two entries in arrival order and read through a registered
  // pointer, so a late out_ready steers the pointer only and never the load of the entries. The
  // payload is read through copies of the pointer, each for a slice of its bits, which keeps the
  // wide data select off the payload. The valid has a copy for each slice too, for a select of
  // the payload behind the buffer.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_write_q          <= 1'b0;
      data_read_q           <= 1'b0;
      read_copy_pointer_q   <= '0;
      record_copy_pointer_q <= '0;
    end else begin
      if (accept) begin
        data_write_q <= !data_write_q;
      end
      if (pop) begin
        data_read_q           <= !data_read_q;
        read_copy_pointer_q   <= ~read_copy_pointer_q;
        record_copy_pointer_q <= ~record_copy_pointer_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      payload_q[data_write_q] <= in_payload;
      data_q[data_write_q]    <= in_data;
    end
  end

  always_comb begin
    for (int bit_index = 0; bit_index < PayloadBits; bit_index++) begin
      payload_bits[bit_index] = payload_q[read_copy_pointer_q[bit_index/SliceBits]][bit_index];
    end
  end

  // The record of an entry is loaded in every cycle, from the accepted result into the entry
  // that it takes and from the held entry otherwise, because it follows state that changes
  // while the entry waits. It is read through separate copies of the read pointer, one per slice.
  always_ff @(posedge clk) begin
    for (int entry = 0; entry < 2; entry++) begin
      if (accept && data_write_q == 1'(entry)) begin
        record_q[entry] <= in_record;
      end else begin
        record_q[entry] <= held_record[entry];
      end
    end
  end

  always_comb begin
    logic [RecordBits-1:0] first_bits;
    logic [RecordBits-1:0] second_bits;
    first_bits  = record_q[0];
    second_bits = record_q[1];
    for (int bit_index = 0; bit_index < RecordBits; bit_index++) begin
      record_bits[bit_index] = record_copy_pointer_q[bit_index/RecordSliceBits] ?
          second_bits[bit_index] : first_bits[bit_index];
    end
  end

  always_comb begin
    for (int entry = 0; entry < 2; entry++) begin
      held_payload[entry] = payload_t'(payload_q[entry]);
    end
  end

  assign in_ready    = ready_q;
  assign out_valid   = main_valid_q;
  assign out_payload = payload_t'(payload_bits);
  assign out_data    = data_q[data_read_q];
  assign out_record  = record_t'(record_bits);

endmodule
