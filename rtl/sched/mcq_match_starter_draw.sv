// One input's draw for the queue-proportional starter. The prefix sums of the
// requested counts along the row are taken in the snapshot cycle, and in the
// next the draw is scaled by the row total and the first output whose prefix
// sum exceeds it is proposed. The row is one block for synthesis, so its input
// number comes in as a port that the starter ties off.
module mcq_match_starter_draw
  import mcq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input port_t                        input_id,
    input logic                         take,
    input port_mask_t                   req,
    input sched_count_t [NUM_PORTS-1:0] req_count,
    input logic                         propose,

    output port_mask_t proposal
);

  localparam int unsigned PREFIX_W = SCHED_COUNT_W + PORT_W;
  localparam int unsigned DRAW_W = 8;
  localparam int unsigned LFSR_W = 16;

  logic       [         LFSR_W-1:0]               lfsr;
  logic       [      NUM_PORTS-1:0][PREFIX_W-1:0] prefix;
  logic       [      NUM_PORTS-1:0][PREFIX_W-1:0] start_prefix;
  logic       [         DRAW_W-1:0]               start_draw;
  logic       [DRAW_W+PREFIX_W-1:0]               scaled;
  logic       [       PREFIX_W-1:0]               target;
  port_mask_t                                     above;

  function automatic logic [LFSR_W-1:0] lfsr_seed(port_t index);
    logic [LFSR_W-1:0] seed;
    seed = 16'hACE1 ^ (LFSR_W'(index) * 16'h3B5);
    return (seed == '0) ? LFSR_W'(1) : seed;
  endfunction

  function automatic logic [LFSR_W-1:0] lfsr_next(logic [LFSR_W-1:0] value);
    logic [LFSR_W-1:0] result;
    result = value;
    for (int unsigned s = 0; s < DRAW_W; s++) begin
      result = {result[LFSR_W-2:0], result[15] ^ result[13] ^ result[12] ^ result[10]};
    end
    return result;
  endfunction

  // Prefix sums by doubling
  always_comb begin
    logic [NUM_PORTS-1:0][PREFIX_W-1:0] sum;
    for (int unsigned j = 0; j < NUM_PORTS; j++) begin
      sum[j] = req[j] ? PREFIX_W'(req_count[j]) : '0;
    end
    for (int unsigned d = 1; d < NUM_PORTS; d = d * 2) begin
      for (int unsigned j = NUM_PORTS - 1; j >= d; j--) begin
        sum[j] = sum[j] + sum[j-d];
      end
    end
    prefix = sum;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lfsr <= lfsr_seed(input_id);
    end else if (take) begin
      lfsr <= lfsr_next(lfsr);
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      start_prefix <= prefix;
      start_draw   <= lfsr[DRAW_W-1:0];
    end
  end

  // Draw: the first output whose prefix sum exceeds the scaled draw
  assign scaled = (DRAW_W + PREFIX_W)'(start_draw) *
      (DRAW_W + PREFIX_W)'(start_prefix[NUM_PORTS-1]);
  assign target = PREFIX_W'(scaled >> DRAW_W);

  for (genvar j = 0; j < NUM_PORTS; j++) begin : g_output
    assign above[j] = start_prefix[j] > target;
  end

  // The proposal is read only while a matching is in the starter cycle, so
  // like the prefix sums it needs no reset
  always_ff @(posedge clk) begin
    proposal <= propose ? (above & ~(above << 1)) : '0;
  end

endmodule
