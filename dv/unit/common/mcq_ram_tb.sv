// RAM wrapper bench. Every lane drives a wrapper and the ASAP7 tile array of
// the same size with one stimulus. Built without MCQ_ASAP7_MACROS this
// compares the behavioural model with the macro tiles, and built with it the
// wrapper's own choice between flops and macros.
module mcq_ram_tb;

  import mcq_unit_random_pkg::*;

  localparam int unsigned CYCLES = 40_000;
  localparam int unsigned LANES = 12;
  localparam bit SRAM_LANE[LANES] = '{1, 1, 1, 1, 0, 0, 0, 0, 1, 1, 1, 0};

  logic clk;
  logic running;
  longint unsigned seed;
  int unsigned errors[LANES];
  int unsigned reads[LANES];
  int unsigned known_reads[LANES];
  int unsigned tile_arrays[LANES];
  int unsigned expected_sram_arrays;
  int unsigned expected_regfile_arrays;
  int unsigned total_errors;
  string test_name;

  // One-port shapes: input buffer bank, output queue bank, a narrow word and
  // a small array under the flop limit with a depth that is not a power of two
  mcq_ram_tb_1p_lane #(
      .WIDTH(576),
      .DEPTH(1024)
  ) u_1p_bank (
      .clk        (clk),
      .seed       (seed),
      .running    (running),
      .errors     (errors[0]),
      .reads      (reads[0]),
      .known_reads(known_reads[0]),
      .tile_arrays(tile_arrays[0])
  );

  mcq_ram_tb_1p_lane #(
      .WIDTH(576),
      .DEPTH(256)
  ) u_1p_oq (
      .clk        (clk),
      .seed       (seed),
      .running    (running),
      .errors     (errors[1]),
      .reads      (reads[1]),
      .known_reads(known_reads[1]),
      .tile_arrays(tile_arrays[1])
  );

  mcq_ram_tb_1p_lane #(
      .WIDTH(15),
      .DEPTH(1024)
  ) u_1p_narrow (
      .clk        (clk),
      .seed       (seed),
      .running    (running),
      .errors     (errors[2]),
      .reads      (reads[2]),
      .known_reads(known_reads[2]),
      .tile_arrays(tile_arrays[2])
  );

  mcq_ram_tb_1p_lane #(
      .WIDTH(40),
      .DEPTH(100)
  ) u_1p_small (
      .clk        (clk),
      .seed       (seed),
      .running    (running),
      .errors     (errors[3]),
      .reads      (reads[3]),
      .known_reads(known_reads[3]),
      .tile_arrays(tile_arrays[3])
  );

  // One-read one-write shapes: queue descriptors, pointers, a wide word and a
  // small array under the flop limit
  mcq_ram_tb_1r1w_lane #(
      .WIDTH(42),
      .DEPTH(264)
  ) u_1r1w_desc (
      .clk        (clk),
      .seed       (seed),
      .running    (running),
      .errors     (errors[4]),
      .reads      (reads[4]),
      .known_reads(known_reads[4]),
      .tile_arrays(tile_arrays[4])
  );

  mcq_ram_tb_1r1w_lane #(
      .WIDTH(15),
      .DEPTH(1024)
  ) u_1r1w_ptr (
      .clk        (clk),
      .seed       (seed),
      .running    (running),
      .errors     (errors[5]),
      .reads      (reads[5]),
      .known_reads(known_reads[5]),
      .tile_arrays(tile_arrays[5])
  );

  mcq_ram_tb_1r1w_lane #(
      .WIDTH(100),
      .DEPTH(200)
  ) u_1r1w_wide (
      .clk        (clk),
      .seed       (seed),
      .running    (running),
      .errors     (errors[6]),
      .reads      (reads[6]),
      .known_reads(known_reads[6]),
      .tile_arrays(tile_arrays[6])
  );

  mcq_ram_tb_1r1w_lane #(
      .WIDTH(30),
      .DEPTH(64)
  ) u_1r1w_small (
      .clk        (clk),
      .seed       (seed),
      .running    (running),
      .errors     (errors[7]),
      .reads      (reads[7]),
      .known_reads(known_reads[7]),
      .tile_arrays(tile_arrays[7])
  );

  // Shapes that select the remaining fakeram7 and fakeregfile macros
  mcq_ram_tb_1p_lane #(
      .WIDTH(256),
      .DEPTH(64)
  ) u_1p_wide (
      .clk        (clk),
      .seed       (seed),
      .running    (running),
      .errors     (errors[8]),
      .reads      (reads[8]),
      .known_reads(known_reads[8]),
      .tile_arrays(tile_arrays[8])
  );

  mcq_ram_tb_1p_lane #(
      .WIDTH(39),
      .DEPTH(2048)
  ) u_1p_deep (
      .clk        (clk),
      .seed       (seed),
      .running    (running),
      .errors     (errors[9]),
      .reads      (reads[9]),
      .known_reads(known_reads[9]),
      .tile_arrays(tile_arrays[9])
  );

  mcq_ram_tb_1p_lane #(
      .WIDTH(34),
      .DEPTH(256)
  ) u_1p_odd (
      .clk        (clk),
      .seed       (seed),
      .running    (running),
      .errors     (errors[10]),
      .reads      (reads[10]),
      .known_reads(known_reads[10]),
      .tile_arrays(tile_arrays[10])
  );

  mcq_ram_tb_1r1w_lane #(
      .WIDTH(46),
      .DEPTH(32)
  ) u_1r1w_shallow (
      .clk        (clk),
      .seed       (seed),
      .running    (running),
      .errors     (errors[11]),
      .reads      (reads[11]),
      .known_reads(known_reads[11]),
      .tile_arrays(tile_arrays[11])
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    string seed_name;
    if (!$value$plusargs("test=%s", test_name)) test_name = "common_ram";
    if (!$value$plusargs("seed=%s", seed_name)) seed_name = "ram_default";
    seed = seed_from_name(seed_name);
    $display("seed %s", seed_name);
    total_errors = 0;
`ifdef MCQ_ASAP7_MACROS
    $display("MCQ_ASAP7_MACROS defined");
`endif
    // Path choice of every wrapper, seen through the probes
    #1;
    expected_sram_arrays = 0;
    expected_regfile_arrays = 0;
    foreach (SRAM_LANE[lane]) begin
      if (SRAM_LANE[lane]) expected_sram_arrays += tile_arrays[lane];
      else expected_regfile_arrays += tile_arrays[lane];
    end
    $display("%0d fakeram7 and %0d fakeregfile arrays", mcq_ram_tb_pkg::sram_arrays,
             mcq_ram_tb_pkg::regfile_arrays);
    if (mcq_ram_tb_pkg::sram_arrays != expected_sram_arrays ||
        mcq_ram_tb_pkg::regfile_arrays != expected_regfile_arrays) begin
      $display("ERROR expected %0d fakeram7 and %0d fakeregfile arrays", expected_sram_arrays,
               expected_regfile_arrays);
      total_errors++;
    end

    running = 1'b1;
    repeat (CYCLES) @(posedge clk);
    running = 1'b0;
    @(posedge clk);

    for (int unsigned lane = 0; lane < LANES; lane++) begin
      $display("lane %0d: %0d reads, %0d of written words, %0d errors", lane, reads[lane],
               known_reads[lane], errors[lane]);
      total_errors += errors[lane];
      if (known_reads[lane] < CYCLES / 8) begin
        $display("ERROR lane %0d made only %0d reads of written words", lane, known_reads[lane]);
        total_errors++;
      end
    end
    if (total_errors != 0) begin
      $display("FAIL %s", test_name);
      $fatal(1);
    end
    $display("PASS %s", test_name);
    $finish;
  end

endmodule
