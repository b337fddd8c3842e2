// Assertions for mcq_ram_1r1w
module mcq_ram_1r1w_chk #(
    parameter  int unsigned DEPTH  = 256,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input logic              clk,
    input logic              wr_en,
    input logic [ADDR_W-1:0] wr_addr,
    input logic              rd_en,
    input logic [ADDR_W-1:0] rd_addr
);

  // The wrapper has no reset, so the checks start once a reset asserted from
  // the first cycle has passed the two-stage synchronizer and the unit's own
  // reset register and acted. Checker only, never synthesized, so the counter
  // may start from an initial value.
  localparam int unsigned SETTLE_CYCLES = 4;

  logic [2:0] cycles_seen;
  logic       armed;

  initial cycles_seen = '0;

  always @(posedge clk) begin
    if (!armed) cycles_seen <= cycles_seen + 1'b1;
  end

  assign armed = 32'(cycles_seen) == SETTLE_CYCLES;

  no_read_of_written_word :
  assert property (@(posedge clk) disable iff (!armed) !(wr_en && rd_en && (wr_addr == rd_addr)))
  else $error("mcq_ram_1r1w: read and write of address %0d in one cycle", rd_addr);

  // Both hold trivially when DEPTH is a power of two
  write_in_range :
  assert property (@(posedge clk) disable iff (!armed) wr_en |-> 32'(wr_addr) < DEPTH)
  else $error("mcq_ram_1r1w: write address %0d out of range", wr_addr);

  read_in_range :
  assert property (@(posedge clk) disable iff (!armed) rd_en |-> 32'(rd_addr) < DEPTH)
  else $error("mcq_ram_1r1w: read address %0d out of range", rd_addr);

endmodule
