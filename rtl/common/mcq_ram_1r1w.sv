// One-read one-write RAM wrapper. A read (rd_en) returns its word on rd_data
// in the next cycle, and rd_data is undefined (X in the simulation models) in
// every other cycle. A read and a write of one address in the same cycle are
// not allowed, and the bound checker flags them. With MCQ_ASAP7_MACROS
// defined, an array of more than 4,096 bits is built from fakeregfile macros
// and a smaller one from flops, unless FORCE_MACROS puts it on macros at any
// size.
module mcq_ram_1r1w #(
    parameter  int unsigned WIDTH        = 32,
    parameter  int unsigned DEPTH        = 256,
    parameter  bit          FORCE_MACROS = 1'b0,
    localparam int unsigned ADDR_W       = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              wr_en,
    input  logic [ADDR_W-1:0] wr_addr,
    input  logic [ WIDTH-1:0] wr_data,
    input  logic              rd_en,
    input  logic [ADDR_W-1:0] rd_addr,
    output logic [ WIDTH-1:0] rd_data
);

  if (DEPTH < 2) begin : g_size_check
    $error("mcq_ram_1r1w: DEPTH must be at least 2");
  end

  localparam int unsigned FLOP_LIMIT_BITS = 4096;
`ifdef MCQ_ASAP7_MACROS
  localparam bit MACROS_PRESENT = 1'b1;
`else
  localparam bit MACROS_PRESENT = 1'b0;
`endif
  localparam bit USE_MACROS = MACROS_PRESENT && (FORCE_MACROS || (WIDTH * DEPTH > FLOP_LIMIT_BITS));

  // The tile arrays are only referenced under the define, so a build without
  // it needs neither them nor their package.
  if (USE_MACROS) begin : g_macro
`ifdef MCQ_ASAP7_MACROS
    mcq_ram_1r1w_asap7 #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_tiles (
        .clk    (clk),
        .wr_en  (wr_en),
        .wr_addr(wr_addr),
        .wr_data(wr_data),
        .rd_en  (rd_en),
        .rd_addr(rd_addr),
        .rd_data(rd_data)
    );
`endif
  end else begin : g_model
    logic [WIDTH-1:0] memory[DEPTH];

    always_ff @(posedge clk) begin
      if (wr_en) begin
        memory[wr_addr] <= wr_data;
      end
    end

    always_ff @(posedge clk) begin
      if (rd_en && !(wr_en && (wr_addr == rd_addr))) begin
        rd_data <= memory[rd_addr];
      end else begin
        rd_data <= 'x;
      end
    end
  end

endmodule
