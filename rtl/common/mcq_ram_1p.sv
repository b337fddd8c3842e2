// One-port RAM wrapper. A read (en with we low) returns its word on rdata in
// the next cycle. In every other cycle rdata is undefined, and the simulation
// models drive X there rather than hold the last word, so a consumer that
// relies on a held value reads garbage in test. With MCQ_ASAP7_MACROS
// defined, an array of more than 4,096 bits is built from fakeram7 macros and
// a smaller one from flops.
module mcq_ram_1p #(
    parameter  int unsigned WIDTH  = 32,
    parameter  int unsigned DEPTH  = 256,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              en,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

  if (DEPTH < 2) begin : g_size_check
    $error("mcq_ram_1p: DEPTH must be at least 2");
  end

`ifdef MCQ_ASAP7_MACROS
  localparam int unsigned FLOP_LIMIT_BITS = 4096;
  localparam bit USE_MACROS = (WIDTH * DEPTH > FLOP_LIMIT_BITS);
`else
  localparam bit USE_MACROS = 1'b0;
`endif

  // The tile arrays are only referenced under the define, so a build without
  // it needs neither them nor their package.
  if (USE_MACROS) begin : g_macro
`ifdef MCQ_ASAP7_MACROS
    mcq_ram_1p_asap7 #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_tiles (
        .clk  (clk),
        .en   (en),
        .we   (we),
        .addr (addr),
        .wdata(wdata),
        .rdata(rdata)
    );
`endif
  end else begin : g_model
    logic [WIDTH-1:0] memory[DEPTH];

    always_ff @(posedge clk) begin
      if (en && we) begin
        memory[addr] <= wdata;
      end
    end

    always_ff @(posedge clk) begin
      if (en && !we) begin
        rdata <= memory[addr];
      end else begin
        rdata <= 'x;
      end
    end
  end

endmodule
