// Header CRC network against a table-driven reference and known answers
module mcq_header_crc_tb;
  import mcq_pkg::*;

  localparam int unsigned HEADER_BYTES = HDR_CRC_MSG_W / 8;
  localparam int unsigned RANDOM_HEADERS = 50000;

  // Ends a failing run with a non-zero exit status and no trailing output
  import "DPI-C" function void exit(int code);

  logic        [HDR_CRC_MSG_W-1:0] message;
  logic        [    HDR_CRC_W-1:0] crc;

  logic        [             15:0] crc_table[256];
  int unsigned                     errors;
  int unsigned                     checked;
  bit                              passed;

  mcq_header_crc u_header_crc (
      .message(message),
      .crc    (crc)
  );

  // Byte-wise table reference, MSB first, no reflection
  function automatic void build_table();
    logic [15:0] value;
    for (int b = 0; b < 256; b++) begin
      value = 16'(b) << 8;
      for (int i = 0; i < 8; i++) begin
        value = value[15] ? (value << 1) ^ 16'h1021 : value << 1;
      end
      crc_table[b] = value;
    end
  endfunction

  function automatic logic [15:0] reference_crc(byte unsigned bytes[], int length);
    logic [15:0] value;
    value = 16'hFFFF;
    for (int k = 0; k < length; k++) begin
      value = (value << 8) ^ crc_table[value[15:8]^bytes[k]];
    end
    return value;
  endfunction

  function automatic logic [15:0] reference_header(logic [HDR_CRC_MSG_W-1:0] bits);
    byte unsigned bytes[];
    bytes = new[HEADER_BYTES];
    for (int k = 0; k < HEADER_BYTES; k++) begin
      bytes[k] = bits[k*8+:8];
    end
    return reference_crc(bytes, HEADER_BYTES);
  endfunction

  function automatic logic [HDR_CRC_MSG_W-1:0] pack_string(string text);
    logic [HDR_CRC_MSG_W-1:0] bits;
    bits = '0;
    for (int k = 0; k < HEADER_BYTES; k++) begin
      bits[k*8+:8] = text.getc(k);
    end
    return bits;
  endfunction

  task automatic check_rtl(logic [HDR_CRC_MSG_W-1:0] bits, logic [15:0] expected, string what);
    message = bits;
    #1;
    checked++;
    if (crc !== expected) begin
      errors++;
      if (errors <= 10) begin
        $display("mismatch %s: message %h expected %h got %h", what, bits, expected, crc);
      end
    end
  endtask

  task automatic check_reference(string what, logic [15:0] got, logic [15:0] expected);
    if (got !== expected) begin
      errors++;
      $display("reference %s: expected %h got %h", what, expected, got);
    end
  endtask

  initial begin
    byte unsigned check_bytes[];
    logic [HDR_CRC_MSG_W-1:0] bits;
    string seed_name;
    int unsigned seed;

    errors  = 0;
    checked = 0;
    seed    = 32'h811C9DC5;
    if (!$value$plusargs("seed=%s", seed_name)) seed_name = "default";
    for (int k = 0; k < seed_name.len(); k++) begin
      seed = (seed ^ 32'(seed_name.getc(k))) * 32'h0100_0193;
    end
    void'($urandom(seed));
    build_table();

    // Standard check value of CRC-16/CCITT-FALSE
    check_bytes = new[9];
    foreach (check_bytes[k]) check_bytes[k] = 8'h31 + 8'(k);
    check_reference("check value", reference_crc(check_bytes, 9), 16'h29B1);

    // 14-byte answers from Python binascii.crc_hqx with initial value 0xFFFF
    check_reference("zeros", reference_header('0), 16'hA96A);
    check_reference("ones", reference_header('1), 16'hC321);
    check_rtl('0, 16'hA96A, "zeros");
    check_rtl('1, 16'hC321, "ones");
    for (int k = 0; k < HEADER_BYTES; k++) begin
      bits[k*8+:8] = 8'(k + 1);
    end
    check_reference("counting", reference_header(bits), 16'h32F8);
    check_rtl(bits, 16'h32F8, "counting");
    check_reference("text", reference_header(pack_string("Moselle-CIOQ!!")), 16'hD044);
    check_rtl(pack_string("Moselle-CIOQ!!"), 16'hD044, "text");

    // Single bits and random headers
    for (int i = 0; i < HDR_CRC_MSG_W; i++) begin
      bits = '0;
      bits[i] = 1'b1;
      check_rtl(bits, reference_header(bits), "single bit");
      check_rtl(~bits, reference_header(~bits), "single zero");
    end
    for (int n = 0; n < RANDOM_HEADERS; n++) begin
      for (int w = 0; w < HDR_CRC_MSG_W; w += 32) begin
        bits[w+:16] = 16'($urandom());
        if (w + 16 < HDR_CRC_MSG_W) bits[w+16+:16] = 16'($urandom() >> 16);
      end
      check_rtl(bits, reference_header(bits), "random");
    end

    if (errors == 0 && checked > RANDOM_HEADERS) begin
      $display("checked %0d headers", checked);
      passed = 1'b1;
      $finish;
    end else begin
      $display("FAIL ingress_header_crc: %0d mismatches in %0d headers", errors, checked);
      exit(1);
    end
  end

  final begin
    if (passed) begin
      $display("PASS ingress_header_crc");
    end else begin
      $display("FAIL ingress_header_crc: ended before the checks completed");
      exit(1);
    end
  end

  // Watchdog
  initial begin
    #(10 * RANDOM_HEADERS + 10000);
    $display("FAIL ingress_header_crc: watchdog");
    exit(1);
  end

endmodule
