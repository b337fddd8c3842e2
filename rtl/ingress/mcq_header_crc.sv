// Header CRC-16 as a parallel XOR network
module mcq_header_crc
  import mcq_pkg::*;
(
    input  logic [HDR_CRC_MSG_W-1:0] message,
    output logic [    HDR_CRC_W-1:0] crc
);

  typedef logic [HDR_CRC_W-1:0][HDR_CRC_MSG_W-1:0] crc_matrix_t;

  // The CRC is affine in the message, so every output bit is the XOR of a
  // fixed set of message bits and one bit of the all-zero header's CRC. Both
  // are evaluated from the serial definition in the package at elaboration,
  // which leaves one reduction XOR per bit (about 60 inputs, 6 to 7 levels).
  function automatic crc_matrix_t crc_matrix();
    logic [HDR_W-1:0] unit_header;
    logic [HDR_CRC_W-1:0] column;
    crc_matrix_t matrix;
    matrix = '0;
    for (int i = 0; i < HDR_CRC_MSG_W; i++) begin
      unit_header = '0;
      unit_header[i] = 1'b1;
      column = header_crc(unit_header) ^ header_crc('0);
      for (int k = 0; k < HDR_CRC_W; k++) begin
        matrix[k][i] = column[k];
      end
    end
    return matrix;
  endfunction

  localparam crc_matrix_t CRC_MATRIX = crc_matrix();
  localparam logic [HDR_CRC_W-1:0] CRC_OFFSET = header_crc('0);

  for (genvar k = 0; k < HDR_CRC_W; k++) begin : g_bit
    assign crc[k] = (^(message & CRC_MATRIX[k])) ^ CRC_OFFSET[k];
  end

endmodule
