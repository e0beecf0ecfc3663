module orw_skid #(
    parameter type payload_t = logic,
    parameter type data_t = logic
) (
    input logic clk,
    input logic rst_n,

    input  logic     in_valid,
    output logic     in_ready,
    input  payload_t in_payload,
    input  data_t    in_data,

    output logic     out_valid,
    input  logic     out_ready,
    output payload_t out_payload,
    output data_t    out_data
);

  logic     main_valid_q;
  logic     skid_valid_q;
  logic     ready_q;
  payload_t payload_q       [2];
  data_t    data_q          [2];
  logic     data_write_q;
  logic     data_read_q;

  logic     accept;
  logic     pop;
  logic     main_load_input;
  logic     main_load_skid;
  logic     skid_load;
  logic     main_valid_d;
  logic     skid_valid_d;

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

  // Payload and data are held in two entries in arrival order and read through a registered
  // pointer, so a late out_ready steers the pointer only and never the load of the entries.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_write_q <= 1'b0;
      data_read_q  <= 1'b0;
    end else begin
      if (accept) begin
        data_write_q <= !data_write_q;
      end
      if (pop) begin
        data_read_q <= !data_read_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      payload_q[data_write_q] <= in_payload;
      data_q[data_write_q]    <= in_data;
    end
  end

  assign in_ready    = ready_q;
  assign out_valid   = main_valid_q;
  assign out_payload = payload_q[data_read_q];
  assign out_data    = data_q[data_read_q];

endmodule
