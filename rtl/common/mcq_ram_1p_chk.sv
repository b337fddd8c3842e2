// Assertions for mcq_ram_1p
module mcq_ram_1p_chk #(
    parameter  int unsigned DEPTH  = 256,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input logic              clk,
    input logic              en,
    input logic [ADDR_W-1:0] addr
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

  // Holds trivially when DEPTH is a power of two
  access_in_range :
  assert property (@(posedge clk) disable iff (!armed) en |-> 32'(addr) < DEPTH)
  else $error("mcq_ram_1p: address %0d out of range", addr);

endmodule
