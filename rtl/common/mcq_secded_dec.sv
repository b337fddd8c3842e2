// Extended Hamming decoder for the code of mcq_secded_enc
//
// We recompute the check bits from the received data and XOR them with the
// received ones to get the syndrome, which names the Hamming position of a
// single flipped bit. Odd overall parity means one error, which is corrected
// (it may sit in a check bit, so data can come out unchanged). Even parity
// with a nonzero syndrome, or a syndrome past the last position, is an
// uncorrectable error and the data passes through uncorrected.
module mcq_secded_dec #(
    parameter  int unsigned DATA_W  = 64,
    localparam int unsigned CHECK_W = mcq_secded_pkg::check_width(DATA_W),
    localparam int unsigned CODE_W  = mcq_secded_pkg::code_width(DATA_W)
) (
    input  logic [CODE_W-1:0] code,
    output logic [DATA_W-1:0] data,
    output logic              single_err,
    output logic              double_err
);

  localparam int unsigned LAST_POSITION = DATA_W + CHECK_W;

  logic [ DATA_W-1:0] received_data;
  logic [CHECK_W-1:0] received_check;
  logic [CHECK_W-1:0] syndrome;
  logic               parity_odd;
  logic               syndrome_in_range;

  if (DATA_W > mcq_secded_pkg::MAX_DATA_W) begin : g_width_check
    $error("mcq_secded_dec: DATA_W %0d above %0d", DATA_W, mcq_secded_pkg::MAX_DATA_W);
  end

  assign received_data  = code[DATA_W-1:0];
  assign received_check = code[DATA_W+:CHECK_W];

  // Syndrome
  for (genvar k = 0; k < CHECK_W; k++) begin : g_syndrome
    localparam logic [DATA_W-1:0] COVER = DATA_W'(mcq_secded_pkg::cover_mask(DATA_W, k));

    assign syndrome[k] = ^(received_data & COVER) ^ received_check[k];
  end

  assign parity_odd = ^code;
  assign syndrome_in_range = (32'(syndrome) <= LAST_POSITION);

  // Flags
  assign single_err = parity_odd && syndrome_in_range;
  assign double_err = (!parity_odd && (syndrome != '0)) || (parity_odd && !syndrome_in_range);

  // Correction
  for (genvar i = 0; i < DATA_W; i++) begin : g_correct
    localparam logic [CHECK_W-1:0] POSITION = CHECK_W'(mcq_secded_pkg::data_position(i));

    assign data[i] = received_data[i] ^ (single_err && (syndrome == POSITION));
  end

endmodule
