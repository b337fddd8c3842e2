// One-port RAM wrapper and the fakeram7 tile array of the same size, driven
// together and checked against each other and an array model
module mcq_ram_tb_1p_lane
  import mcq_unit_random_pkg::*;
#(
    parameter int unsigned WIDTH = 72,
    parameter int unsigned DEPTH = 256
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

  logic                         en;
  logic                         we;
  logic            [ADDR_W-1:0] addr;
  logic            [ WIDTH-1:0] wdata;
  logic            [ WIDTH-1:0] wrapper_rdata;
  logic            [ WIDTH-1:0] macro_rdata;

  logic            [ WIDTH-1:0] model         [int unsigned];
  logic                         expect_valid;
  logic                         expect_known;
  logic            [ WIDTH-1:0] expect_data;
  longint unsigned              random_state;
  longint unsigned              draw;
  int unsigned                  window_base;
  int unsigned                  cycle;

  mcq_ram_1p #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_wrapper (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(wrapper_rdata)
  );

  mcq_ram_1p_asap7 #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_macros (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(macro_rdata)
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
      $display("ERROR 1p %0dx%0d cycle %0d: %s", DEPTH, WIDTH, cycle, what);
    end
    errors++;
  endtask

  initial begin
    errors = 0;
    reads = 0;
    known_reads = 0;
    cycle = 0;
    en = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
    expect_valid = 1'b0;
    expect_known = 1'b0;
    expect_data = '0;
    random_state = seed ^ longint'(WIDTH * 7919 + DEPTH);
    window_base = 0;
    wait (running);

    while (running) begin
      @(posedge clk);
      cycle++;

      // Model update on the sampling edge
      if (en && we) begin
        model[32'(addr)] = wdata;
      end
      #1;

      // Read data from the previous cycle
      // Words never written hold unrelated contents in the two arrays
      if (expect_valid) begin
        if (expect_known && wrapper_rdata !== expect_data) begin
          report($sformatf("wrapper read %h, model %h", wrapper_rdata, expect_data));
        end
        if (expect_known && macro_rdata !== expect_data) begin
          report($sformatf("macro read %h, model %h", macro_rdata, expect_data));
        end
        reads++;
        known_reads += int'(expect_known);
      end

      // Next access, mostly inside a moving window so reads find written words
      draw = next_random(random_state);
      if (cycle % 500 == 0) begin
        window_base = 32'(draw[47:32]) % DEPTH;
      end
      en = (draw[1:0] != 2'd0);
      we = draw[2];
      if (draw[7:3] == '0) begin
        addr = ADDR_W'(32'(draw[31:16]) % DEPTH);
      end else begin
        addr = ADDR_W'((window_base + 32'(draw[13:8])) % DEPTH);
      end
      wdata = random_word();

      expect_valid = en && !we;
      expect_known = model.exists(32'(addr));
      expect_data = expect_known ? model[32'(addr)] : '0;
    end
  end

endmodule
