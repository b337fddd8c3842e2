// Extended Hamming encoder, single error correcting and double error detecting
//
// The code is systematic: code[DATA_W-1:0] is the data, the next CHECK_W bits
// are the Hamming check bits and the top bit is even parity over all bits
// below it. Data bit i takes Hamming position data_position(i) and check bit k
// covers every data position with bit k set.
module mcq_secded_enc #(
    parameter  int unsigned DATA_W  = 64,
    localparam int unsigned CHECK_W = mcq_secded_pkg::check_width(DATA_W),
    localparam int unsigned CODE_W  = mcq_secded_pkg::code_width(DATA_W)
) (
    input  logic [DATA_W-1:0] data,
    output logic [CODE_W-1:0] code
);

  logic [CHECK_W-1:0] check;

  if (DATA_W > mcq_secded_pkg::MAX_DATA_W) begin : g_width_check
    $error("mcq_secded_enc: DATA_W %0d above %0d", DATA_W, mcq_secded_pkg::MAX_DATA_W);
  end

  for (genvar k = 0; k < CHECK_W; k++) begin : g_check
    localparam logic [DATA_W-1:0] COVER = DATA_W'(mcq_secded_pkg::cover_mask(DATA_W, k));

    assign check[k] = ^(data & COVER);
  end

  assign code = {^{check, data}, check, data};

endmodule
