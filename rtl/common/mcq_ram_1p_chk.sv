// Assertions for mcq_ram_1p
module mcq_ram_1p_chk #(
    parameter  int unsigned DEPTH  = 256,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input logic              clk,
    input logic              en,
    input logic [ADDR_W-1:0] addr
);

  // Holds trivially when DEPTH is a power of two
  access_in_range :
  assert property (@(posedge clk) en |-> 32'(addr) < DEPTH)
  else $error("mcq_ram_1p: address %0d out of range", addr);

endmodule
