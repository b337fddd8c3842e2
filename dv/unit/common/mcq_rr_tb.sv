// Round-robin bench. +mode=pick checks mcq_rr_pick at N = 4, 5 and 8 for every
// request vector and pointer value. +mode=arbiter runs mcq_rr_arbiter at N = 4
// and 5 on random requests, advances and resets against a pointer model.
module mcq_rr_tb;

  import mcq_unit_random_pkg::*;

  localparam int unsigned ARBITER_CYCLES = 50_000;
  localparam int unsigned MAX_N = 8;

  logic clk;
  logic rst_n;
  int unsigned errors;
  longint unsigned random_state;

  // Expected grant: first requester at or after ptr, ptr N or more starts at 0
  function automatic logic [MAX_N-1:0] expected_grant(int unsigned n, logic [MAX_N-1:0] req,
                                                      int unsigned ptr);
    int unsigned start;
    int unsigned index;
    start = (ptr < n) ? ptr : 0;
    for (int unsigned k = 0; k < n; k++) begin
      index = (start + k) % n;
      if (req[index]) begin
        return MAX_N'(1) << index;
      end
    end
    return '0;
  endfunction

  // Picks under test
  logic [3:0] pick4_req;
  logic [1:0] pick4_ptr;
  logic [3:0] pick4_grant;
  logic [4:0] pick5_req;
  logic [2:0] pick5_ptr;
  logic [4:0] pick5_grant;
  logic [7:0] pick8_req;
  logic [2:0] pick8_ptr;
  logic [7:0] pick8_grant;

  mcq_rr_pick #(
      .N(4)
  ) u_pick4 (
      .req  (pick4_req),
      .ptr  (pick4_ptr),
      .grant(pick4_grant)
  );

  mcq_rr_pick #(
      .N(5)
  ) u_pick5 (
      .req  (pick5_req),
      .ptr  (pick5_ptr),
      .grant(pick5_grant)
  );

  mcq_rr_pick #(
      .N(8)
  ) u_pick8 (
      .req  (pick8_req),
      .ptr  (pick8_ptr),
      .grant(pick8_grant)
  );

  // Arbiters under test
  logic [3:0] arb4_req;
  logic       arb4_advance;
  logic [3:0] arb4_grant;
  logic [4:0] arb5_req;
  logic       arb5_advance;
  logic [4:0] arb5_grant;

  mcq_rr_arbiter #(
      .N(4)
  ) u_arb4 (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (arb4_req),
      .advance(arb4_advance),
      .grant  (arb4_grant)
  );

  mcq_rr_arbiter #(
      .N(5)
  ) u_arb5 (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (arb5_req),
      .advance(arb5_advance),
      .grant  (arb5_grant)
  );

  task automatic check(string what, logic [MAX_N-1:0] actual, logic [MAX_N-1:0] expected);
    if (actual !== expected) begin
      if (errors < 20) begin
        $display("ERROR %s: grant %b, expected %b", what, actual, expected);
      end
      errors++;
    end
  endtask

  task automatic run_pick();
    int unsigned checks;
    checks = 0;
    for (int unsigned req = 0; req < 256; req++) begin
      for (int unsigned ptr = 0; ptr < 8; ptr++) begin
        pick4_req = req[3:0];
        pick4_ptr = ptr[1:0];
        pick5_req = req[4:0];
        pick5_ptr = ptr[2:0];
        pick8_req = req[7:0];
        pick8_ptr = ptr[2:0];
        #1;
        if (req < 16 && ptr < 4) begin
          check($sformatf("N=4 req=%b ptr=%0d", req[3:0], ptr), MAX_N'(pick4_grant), expected_grant(
                4, MAX_N'(req[3:0]), ptr));
          checks++;
        end
        if (req < 32) begin
          check($sformatf("N=5 req=%b ptr=%0d", req[4:0], ptr), MAX_N'(pick5_grant), expected_grant(
                5, MAX_N'(req[4:0]), ptr));
          checks++;
        end
        check($sformatf("N=8 req=%b ptr=%0d", req[7:0], ptr), pick8_grant, expected_grant(
              8, req[7:0], ptr));
        checks++;
      end
    end
    $display("%0d pick checks", checks);
  endtask

  // Pointer model of one arbiter
  function automatic int unsigned next_ptr(int unsigned n, logic [MAX_N-1:0] grant,
                                           int unsigned ptr);
    for (int unsigned i = 0; i < n; i++) begin
      if (grant[i]) begin
        return (i + 1) % n;
      end
    end
    return ptr;
  endfunction

  task automatic run_arbiter();
    int unsigned ptr4;
    int unsigned ptr5;
    int unsigned grants;
    longint unsigned draw;
    logic [MAX_N-1:0] expect4;
    logic [MAX_N-1:0] expect5;
    ptr4 = 0;
    ptr5 = 0;
    grants = 0;
    rst_n = 1'b0;
    arb4_req = '0;
    arb5_req = '0;
    arb4_advance = 1'b0;
    arb5_advance = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    for (int unsigned cycle = 0; cycle < ARBITER_CYCLES; cycle++) begin
      draw = next_random(random_state);
      arb4_req = draw[3:0] & draw[7:4];
      arb5_req = draw[12:8] | draw[17:13];
      arb4_advance = draw[20] | draw[21];
      arb5_advance = draw[22];
      rst_n = (draw[39:32] != 8'd0);
      #1;
      expect4 = expected_grant(4, MAX_N'(arb4_req), ptr4);
      expect5 = expected_grant(5, MAX_N'(arb5_req), ptr5);
      check($sformatf("arbiter N=4 cycle %0d", cycle), MAX_N'(arb4_grant), expect4);
      check($sformatf("arbiter N=5 cycle %0d", cycle), MAX_N'(arb5_grant), expect5);
      if (arb5_advance && (expect5 != '0)) begin
        grants++;
      end

      @(posedge clk);
      if (!rst_n) begin
        ptr4 = 0;
        ptr5 = 0;
      end else begin
        if (arb4_advance) ptr4 = next_ptr(4, expect4, ptr4);
        if (arb5_advance) ptr5 = next_ptr(5, expect5, ptr5);
      end
      #1;
    end
    $display("%0d arbiter cycles, %0d advancing grants at N=5", ARBITER_CYCLES, grants);
  endtask

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    string mode;
    string seed_name;
    errors = 0;
    rst_n  = 1'b0;
    if (!$value$plusargs("mode=%s", mode)) mode = "pick";
    if (!$value$plusargs("seed=%s", seed_name)) seed_name = "rr_default";
    random_state = seed_from_name(seed_name);
    $display("mode %s, seed %s", mode, seed_name);

    if (mode == "pick") begin
      run_pick();
    end else if (mode == "arbiter") begin
      run_arbiter();
    end else begin
      $display("ERROR unknown mode %s", mode);
      errors++;
    end

    if (errors != 0) begin
      $display("FAIL common_rr_%s: %0d errors", mode, errors);
      $fatal(1);
    end
    $display("PASS common_rr_%s", mode);
    $finish;
  end

endmodule
