// FIFO bench: several depths under random push and pop with random resets
module mcq_fifo_tb;

  import mcq_unit_random_pkg::*;

  localparam int unsigned CYCLES = 100_000;
  localparam int unsigned LANES = 4;

  logic clk;
  logic rst_n;
  logic running;
  longint unsigned seed;
  longint unsigned reset_state;
  longint unsigned draw;
  int unsigned errors[LANES];
  int unsigned pops[LANES];
  int unsigned full_cycles[LANES];
  int unsigned total_errors;

  mcq_fifo_tb_lane #(
      .WIDTH(8),
      .DEPTH(4)
  ) u_depth4 (
      .clk        (clk),
      .rst_n      (rst_n),
      .seed       (seed),
      .running    (running),
      .errors     (errors[0]),
      .pops       (pops[0]),
      .full_cycles(full_cycles[0])
  );

  mcq_fifo_tb_lane #(
      .WIDTH(16),
      .DEPTH(5)
  ) u_depth5 (
      .clk        (clk),
      .rst_n      (rst_n),
      .seed       (seed),
      .running    (running),
      .errors     (errors[1]),
      .pops       (pops[1]),
      .full_cycles(full_cycles[1])
  );

  mcq_fifo_tb_lane #(
      .WIDTH(33),
      .DEPTH(16)
  ) u_depth16 (
      .clk        (clk),
      .rst_n      (rst_n),
      .seed       (seed),
      .running    (running),
      .errors     (errors[2]),
      .pops       (pops[2]),
      .full_cycles(full_cycles[2])
  );

  mcq_fifo_tb_lane #(
      .WIDTH(1),
      .DEPTH(2)
  ) u_depth2 (
      .clk        (clk),
      .rst_n      (rst_n),
      .seed       (seed),
      .running    (running),
      .errors     (errors[3]),
      .pops       (pops[3]),
      .full_cycles(full_cycles[3])
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    string seed_name;
    if (!$value$plusargs("seed=%s", seed_name)) seed_name = "fifo_default";
    seed = seed_from_name(seed_name);
    reset_state = seed;
    $display("seed %s", seed_name);
    rst_n   = 1'b0;
    running = 1'b1;
    repeat (2) @(posedge clk);

    // Occasional resets in mid-traffic
    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      #1;
      draw  = next_random(reset_state);
      rst_n = (draw[9:0] != '0);
      @(posedge clk);
    end
    running = 1'b0;
    @(posedge clk);

    total_errors = 0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      $display("lane %0d: %0d pops, %0d cycles full, %0d errors", lane, pops[lane],
               full_cycles[lane], errors[lane]);
      total_errors += errors[lane];
      if (pops[lane] < CYCLES / 10 || full_cycles[lane] < CYCLES / 100) begin
        $display("ERROR lane %0d was too rarely popped or full", lane);
        total_errors++;
      end
    end
    if (total_errors != 0) begin
      $display("FAIL common_fifo");
      $fatal(1);
    end
    $display("PASS common_fifo");
    $finish;
  end

endmodule
