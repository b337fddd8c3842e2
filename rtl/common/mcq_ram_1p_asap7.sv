// One-port RAM built from a row-by-column array of ASAP7 fakeram7 macros
//
// The macro shape is the cheapest one for the array by the rule in
// mcq_ram_asap7_pkg. Rows are selected by the upper address bits and the row
// of a read is kept for the output mux. The macros have no write mask, so a
// word is split across the columns of a row and every column is written
// together.
module mcq_ram_1p_asap7 #(
    parameter  int unsigned WIDTH  = 576,
    parameter  int unsigned DEPTH  = 1024,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              en,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

  localparam int unsigned SHAPE = mcq_ram_asap7_pkg::pick_sram(WIDTH, DEPTH);
  localparam int unsigned MACRO_DEPTH = mcq_ram_asap7_pkg::SRAM_DEPTH[SHAPE];
  localparam int unsigned MACRO_WIDTH = mcq_ram_asap7_pkg::SRAM_WIDTH[SHAPE];
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned PADDED_W = COLS * MACRO_WIDTH;

  logic [    PADDED_W-1:0]               padded_wdata;
  logic [MACRO_ADDR_W-1:0]               macro_addr;
  logic [       ROW_W-1:0]               row;
  logic [       ROW_W-1:0]               read_row;
  logic [        ROWS-1:0][PADDED_W-1:0] row_rdata;

  always_comb begin
    padded_wdata = '0;
    padded_wdata[WIDTH-1:0] = wdata;
  end

  // Address split. The upper address bits are exactly ROW_W wide, because the
  // macro depth is a power of two.
  if (ADDR_W > MACRO_ADDR_W) begin : g_rows
    assign macro_addr = addr[MACRO_ADDR_W-1:0];
    assign row = addr[ADDR_W-1:MACRO_ADDR_W];
  end else begin : g_one_row
    always_comb begin
      macro_addr = '0;
      macro_addr[ADDR_W-1:0] = addr;
    end
    assign row = '0;
  end

  // Row of the last read, selects the output mux
  always_ff @(posedge clk) begin
    if (en && !we) begin
      read_row <= row;
    end
  end

  assign rdata = row_rdata[read_row][WIDTH-1:0];

  // Tiles
  for (genvar r = 0; r < ROWS; r++) begin : g_row
    logic chip_enable;

    assign chip_enable = en && (row == ROW_W'(r));

    for (genvar c = 0; c < COLS; c++) begin : g_col
      if (SHAPE == 0) begin : g_256x256
        fakeram7_256x256 u_macro (
            .clk    (clk),
            .ce_in  (chip_enable),
            .we_in  (we),
            .addr_in(macro_addr),
            .wd_in  (padded_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end else if (SHAPE == 1) begin : g_64x256
        fakeram7_64x256 u_macro (
            .clk    (clk),
            .ce_in  (chip_enable),
            .we_in  (we),
            .addr_in(macro_addr),
            .wd_in  (padded_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end else if (SHAPE == 2) begin : g_2048x39
        fakeram7_2048x39 u_macro (
            .clk    (clk),
            .ce_in  (chip_enable),
            .we_in  (we),
            .addr_in(macro_addr),
            .wd_in  (padded_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end else if (SHAPE == 3) begin : g_128x64
        fakeram7_128x64 u_macro (
            .clk    (clk),
            .ce_in  (chip_enable),
            .we_in  (we),
            .addr_in(macro_addr),
            .wd_in  (padded_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end else if (SHAPE == 4) begin : g_256x34
        fakeram7_256x34 u_macro (
            .clk    (clk),
            .ce_in  (chip_enable),
            .we_in  (we),
            .addr_in(macro_addr),
            .wd_in  (padded_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end else begin : g_256x32
        fakeram7_256x32 u_macro (
            .clk    (clk),
            .ce_in  (chip_enable),
            .we_in  (we),
            .addr_in(macro_addr),
            .wd_in  (padded_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end
  end

endmodule
