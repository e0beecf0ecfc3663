module orw_skid_chk #(
    parameter int PayloadCopies = 1,
    parameter int RecordCopies  = 1
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     main_valid_q,
    input logic [PayloadCopies-1:0] out_valid_copy,
    input logic                     skid_valid_q,
    input logic                     data_write_q,
    input logic                     data_read_q,
    input logic [PayloadCopies-1:0] read_copy_pointer_q,
    input logic [ RecordCopies-1:0] out_record_valid_copy,
    input logic [ RecordCopies-1:0] record_copy_pointer_q
);

  // the skid register holds the second entry only
  skid_order_a :
  assert property (@(posedge clk) disable iff (!rst_n) skid_valid_q |-> main_valid_q);

  // the data pointers are apart by the number of held entries
  skid_data_pointers_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (data_write_q ^ data_read_q) == (main_valid_q ^ skid_valid_q));

  // every copy of a register follows its original
  skid_copies_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid_copy == {PayloadCopies{main_valid_q}} &&
      read_copy_pointer_q == {PayloadCopies{data_read_q}} &&
      out_record_valid_copy == {RecordCopies{main_valid_q}} &&
      record_copy_pointer_q == {RecordCopies{data_read_q}});

  skid_full_c :
  cover property (@(posedge clk) disable iff (!rst_n) skid_valid_q);

endmodule

bind orw_skid orw_skid_chk #(
    .PayloadCopies(PayloadCopies),
    .RecordCopies (RecordCopies)
) u_orw_skid_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .main_valid_q         (main_valid_q),
    .out_valid_copy       (out_valid_copy),
    .skid_valid_q         (skid_valid_q),
    .data_write_q         (data_write_q),
    .data_read_q          (data_read_q),
    .read_copy_pointer_q  (read_copy_pointer_q),
    .out_record_valid_copy(out_record_valid_copy),
    .record_copy_pointer_q(record_copy_pointer_q)
);
