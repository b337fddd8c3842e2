// One-read one-write RAM built from a row-by-column array of ASAP7 fakeregfile macros
//
// The macro shape is the cheapest one for the array by the rule in
// mcq_ram_asap7_pkg. Rows are selected by the upper address bits on each port
// separately. The write mask is tied high, because every write covers the
// whole word.
module mcq_ram_1r1w_asap7 #(
    parameter  int unsigned WIDTH  = 42,
    parameter  int unsigned DEPTH  = 264,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              wr_en,
    input  logic [ADDR_W-1:0] wr_addr,
    input  logic [ WIDTH-1:0] wr_data,
    input  logic              rd_en,
    input  logic [ADDR_W-1:0] rd_addr,
    output logic [ WIDTH-1:0] rd_data
);

  localparam int unsigned SHAPE = mcq_ram_asap7_pkg::pick_regfile(WIDTH, DEPTH);
  localparam int unsigned MACRO_DEPTH = mcq_ram_asap7_pkg::REGFILE_DEPTH[SHAPE];
  localparam int unsigned MACRO_WIDTH = mcq_ram_asap7_pkg::REGFILE_WIDTH[SHAPE];
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned PADDED_W = COLS * MACRO_WIDTH;

  logic [    PADDED_W-1:0]               padded_wr_data;
  logic [MACRO_ADDR_W-1:0]               macro_wr_addr;
  logic [MACRO_ADDR_W-1:0]               macro_rd_addr;
  logic [       ROW_W-1:0]               wr_row;
  logic [       ROW_W-1:0]               rd_row;
  logic [       ROW_W-1:0]               read_row;
  logic [        ROWS-1:0][PADDED_W-1:0] row_rd_data;

  always_comb begin
    padded_wr_data = '0;
    padded_wr_data[WIDTH-1:0] = wr_data;
  end

  // Address split. The upper address bits are exactly ROW_W wide, because the
  // macro depth is a power of two.
  if (ADDR_W > MACRO_ADDR_W) begin : g_rows
    assign macro_wr_addr = wr_addr[MACRO_ADDR_W-1:0];
    assign macro_rd_addr = rd_addr[MACRO_ADDR_W-1:0];
    assign wr_row = wr_addr[ADDR_W-1:MACRO_ADDR_W];
    assign rd_row = rd_addr[ADDR_W-1:MACRO_ADDR_W];
  end else begin : g_one_row
    always_comb begin
      macro_wr_addr = '0;
      macro_rd_addr = '0;
      macro_wr_addr[ADDR_W-1:0] = wr_addr;
      macro_rd_addr[ADDR_W-1:0] = rd_addr;
    end
    assign wr_row = '0;
    assign rd_row = '0;
  end

  // Row of the last read, selects the output mux
  always_ff @(posedge clk) begin
    if (rd_en) begin
      read_row <= rd_row;
    end
  end

  assign rd_data = row_rd_data[read_row][WIDTH-1:0];

  // Tiles
  for (genvar r = 0; r < ROWS; r++) begin : g_row
    logic write_enable;
    logic read_enable;

    assign write_enable = wr_en && (wr_row == ROW_W'(r));
    assign read_enable  = rd_en && (rd_row == ROW_W'(r));

    for (genvar c = 0; c < COLS; c++) begin : g_col
      if (SHAPE == 0) begin : g_128x64
        fakeregfile_128x64 u_macro (
            .rclk     (clk),
            .wclk     (clk),
            .ren_in   (read_enable),
            .wen_in   (write_enable),
            .raddr_in (macro_rd_addr),
            .waddr_in (macro_wr_addr),
            .wdata_in (padded_wr_data[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in ('1),
            .rdata_out(row_rd_data[r][c*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end else if (SHAPE == 1) begin : g_64x64
        fakeregfile_64x64 u_macro (
            .rclk     (clk),
            .wclk     (clk),
            .ren_in   (read_enable),
            .wen_in   (write_enable),
            .raddr_in (macro_rd_addr),
            .waddr_in (macro_wr_addr),
            .wdata_in (padded_wr_data[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in ('1),
            .rdata_out(row_rd_data[r][c*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end else begin : g_32x46
        fakeregfile_32x46 u_macro (
            .rclk     (clk),
            .wclk     (clk),
            .ren_in   (read_enable),
            .wen_in   (write_enable),
            .raddr_in (macro_rd_addr),
            .waddr_in (macro_wr_addr),
            .wdata_in (padded_wr_data[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in ('1),
            .rdata_out(row_rd_data[r][c*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end
  end

endmodule
