// Round-robin pick bench: mcq_rr_pick at N = 4, 5 and 8 for every request
// vector and pointer value
module mcq_rr_pick_tb;

  localparam int unsigned MAX_N = 8;

  int unsigned errors;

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

  initial begin
    errors = 0;
    run_pick();

    if (errors != 0) begin
      $display("FAIL common_rr_pick: %0d errors", errors);
      $fatal(1);
    end
    $display("PASS common_rr_pick");
    $finish;
  end

endmodule
