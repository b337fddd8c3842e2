// One-read one-write RAM wrapper and the fakeregfile tile array of the same
// size, driven together and checked against each other and an array model
module mcq_ram_tb_1r1w_lane
  import mcq_unit_random_pkg::*;
#(
    parameter int unsigned WIDTH = 42,
    parameter int unsigned DEPTH = 264
) (
    input  logic            clk,
    input  longint unsigned seed,
    input  logic            running,
    output int unsigned     errors,
    output int unsigned     reads,
    output int unsigned     known_reads,
    output int unsigned     tile_arrays
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);

  // Tile arrays this lane builds: its own, and the wrapper's when the wrapper
  // must take the macro path (over 4,096 bits with MCQ_ASAP7_MACROS)
`ifdef MCQ_ASAP7_MACROS
  assign tile_arrays = (WIDTH * DEPTH > 4096) ? 2 : 1;
`else
  assign tile_arrays = 1;
`endif

  logic                         wr_en;
  logic            [ADDR_W-1:0] wr_addr;
  logic            [ WIDTH-1:0] wr_data;
  logic                         rd_en;
  logic            [ADDR_W-1:0] rd_addr;
  logic            [ WIDTH-1:0] wrapper_rd_data;
  logic            [ WIDTH-1:0] macro_rd_data;

  logic            [ WIDTH-1:0] model           [int unsigned];
  logic                         expect_valid;
  logic                         expect_known;
  logic            [ WIDTH-1:0] expect_data;
  longint unsigned              random_state;
  longint unsigned              draw;
  int unsigned                  window_base;
  int unsigned                  cycle;

  mcq_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_wrapper (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(wrapper_rd_data)
  );

  mcq_ram_1r1w_asap7 #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_macros (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(macro_rd_data)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int unsigned bit_index = 0; bit_index < WIDTH; bit_index += 64) begin
      word = (word << 64) | WIDTH'(next_random(random_state));
    end
    return word;
  endfunction

  task automatic report(string what);
    if (errors < 20) begin
      $display("ERROR 1r1w %0dx%0d cycle %0d: %s", DEPTH, WIDTH, cycle, what);
    end
    errors++;
  endtask

  initial begin
    errors = 0;
    reads = 0;
    known_reads = 0;
    cycle = 0;
    wr_en = 1'b0;
    rd_en = 1'b0;
    wr_addr = '0;
    rd_addr = '0;
    wr_data = '0;
    expect_valid = 1'b0;
    expect_known = 1'b0;
    expect_data = '0;
    random_state = seed ^ longint'(WIDTH * 104729 + DEPTH);
    window_base = 0;
    wait (running);

    while (running) begin
      @(posedge clk);
      cycle++;

      if (wr_en) begin
        model[32'(wr_addr)] = wr_data;
      end
      #1;

      // Words never written hold unrelated contents in the two arrays
      if (expect_valid) begin
        if (expect_known && wrapper_rd_data !== expect_data) begin
          report($sformatf("wrapper read %h, model %h", wrapper_rd_data, expect_data));
        end
        if (expect_known && macro_rd_data !== expect_data) begin
          report($sformatf("macro read %h, model %h", macro_rd_data, expect_data));
        end
        reads++;
        known_reads += int'(expect_known);
      end

      // Both ports inside a moving window, never on the same address
      draw = next_random(random_state);
      if (cycle % 500 == 0) begin
        window_base = 32'(draw[47:32]) % DEPTH;
      end
      wr_en   = draw[0];
      rd_en   = draw[1] | draw[2];
      wr_addr = ADDR_W'((window_base + 32'(draw[13:8])) % DEPTH);
      if (draw[7:3] == '0) begin
        rd_addr = ADDR_W'(32'(draw[31:16]) % DEPTH);
      end else begin
        rd_addr = ADDR_W'((window_base + 32'(draw[29:24])) % DEPTH);
      end
      if (wr_en && rd_addr == wr_addr) begin
        rd_en = 1'b0;
      end
      wr_data = random_word();

      expect_valid = rd_en;
      expect_known = model.exists(32'(rd_addr));
      expect_data = expect_known ? model[32'(rd_addr)] : '0;
    end
  end

endmodule
