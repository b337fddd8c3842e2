// Queue-proportional starter of the matching engine. Each input draws one
// requested output with a probability proportional to its count: the prefix
// sums of the counts along the row are taken in the snapshot cycle, the draw
// is scaled by the row total and compared with them in the next, and each
// output accepts the proposal with the largest count, by a pointer of its own,
// in the starter cycle. A proposal is always a request of the snapshot, and it
// is dropped where early allocation took its input or output or the live mask
// blocks it.
module mcq_match_starter
  import mcq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                                        take,
    input logic         [NUM_PORTS-1:0][NUM_PORTS-1:0] req,
    input sched_count_t [NUM_PORTS-1:0][NUM_PORTS-1:0] req_count,
    input logic                                        propose,

    input  logic                       active,
    input  port_mask_t                 in_matched,
    input  port_mask_t                 out_matched,
    input  port_mask_t [NUM_PORTS-1:0] block,
    output port_mask_t                 in_set,
    output port_t      [NUM_PORTS-1:0] in_dest,
    output port_mask_t                 out_set
);

  localparam int unsigned PREFIX_W = SCHED_COUNT_W + PORT_W;
  localparam int unsigned DRAW_W = 8;
  localparam int unsigned LFSR_W = 16;

  logic         [NUM_PORTS-1:0][   LFSR_W-1:0]               lfsr;
  logic         [NUM_PORTS-1:0][NUM_PORTS-1:0][PREFIX_W-1:0] prefix;
  logic         [NUM_PORTS-1:0][NUM_PORTS-1:0][PREFIX_W-1:0] start_prefix;
  logic         [NUM_PORTS-1:0][   DRAW_W-1:0]               start_draw;
  sched_count_t [NUM_PORTS-1:0][NUM_PORTS-1:0]               start_count;
  port_mask_t   [NUM_PORTS-1:0]                              proposal;
  port_mask_t   [NUM_PORTS-1:0]                              start_proposal;
  port_t        [NUM_PORTS-1:0]                              start_ptr;
  port_mask_t   [NUM_PORTS-1:0]                              start_pick;
  port_t        [NUM_PORTS-1:0]                              start_out_src;

  function automatic logic [LFSR_W-1:0] lfsr_seed(int unsigned i);
    logic [LFSR_W-1:0] seed;
    seed = LFSR_W'(16'hACE1 ^ (i * 16'h3B5));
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
  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_prefix
    always_comb begin
      logic [NUM_PORTS-1:0][PREFIX_W-1:0] sum;
      for (int unsigned j = 0; j < NUM_PORTS; j++) begin
        sum[j] = req[i][j] ? PREFIX_W'(req_count[i][j]) : '0;
      end
      for (int unsigned d = 1; d < NUM_PORTS; d = d * 2) begin
        for (int unsigned j = NUM_PORTS - 1; j >= d; j--) begin
          sum[j] = sum[j] + sum[j-d];
        end
      end
      prefix[i] = sum;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned i = 0; i < NUM_PORTS; i++) begin
        lfsr[i] <= lfsr_seed(i);
      end
    end else if (take) begin
      for (int unsigned i = 0; i < NUM_PORTS; i++) begin
        lfsr[i] <= lfsr_next(lfsr[i]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      start_prefix <= prefix;
      start_count  <= req_count;
      for (int unsigned i = 0; i < NUM_PORTS; i++) begin
        start_draw[i] <= lfsr[i][DRAW_W-1:0];
      end
    end
  end

  // Draw: the first output whose prefix sum exceeds the scaled draw
  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_draw
    logic       [DRAW_W+PREFIX_W-1:0] scaled;
    logic       [       PREFIX_W-1:0] target;
    port_mask_t                       above;

    assign scaled = (DRAW_W + PREFIX_W)'(start_draw[i]) *
        (DRAW_W + PREFIX_W)'(start_prefix[i][NUM_PORTS-1]);
    assign target = PREFIX_W'(scaled >> DRAW_W);

    for (genvar j = 0; j < NUM_PORTS; j++) begin : g_output
      assign above[j] = start_prefix[i][j] > target;
    end

    assign proposal[i] = above & ~(above << 1);
  end

  // The proposals are read only while a matching is in the starter cycle, so
  // like the prefix sums they need no reset
  always_ff @(posedge clk) begin
    start_proposal <= propose ? proposal : '0;
  end

  // Acceptance, one filter and pointer per output
  for (genvar j = 0; j < NUM_PORTS; j++) begin : g_start
    port_mask_t                     offers;
    port_mask_t [SCHED_COUNT_W-1:0] count_bit;
    port_mask_t [  SCHED_COUNT_W:0] longest;
    port_mask_t                     pick;

    for (genvar i = 0; i < NUM_PORTS; i++) begin : g_input
      assign offers[i] = active && start_proposal[i][j] && !in_matched[i] && !out_matched[j] &&
          !block[j][i];
      for (genvar b = 0; b < SCHED_COUNT_W; b++) begin : g_bit
        assign count_bit[b][i] = start_count[i][j][b];
      end
    end

    // Keep the offers with the largest count, bit by bit from the top
    always_comb begin
      longest[SCHED_COUNT_W] = offers;
      for (int b = SCHED_COUNT_W - 1; b >= 0; b--) begin
        longest[b] = ((longest[b+1] & count_bit[b]) != '0) ? (longest[b+1] & count_bit[b]) :
            longest[b+1];
      end
    end

    mcq_rr_pick #(
        .N(NUM_PORTS)
    ) u_pick (
        .req  (longest[0]),
        .ptr  (start_ptr[j]),
        .grant(pick)
    );

    assign start_pick[j] = pick;
    assign out_set[j]    = pick != '0;

    always_comb begin
      start_out_src[j] = '0;
      for (int unsigned i = 0; i < NUM_PORTS; i++) begin
        start_out_src[j] = start_out_src[j] | ({PORT_W{pick[i]}} & port_t'(i));
      end
    end
  end

  // An input proposes to one output, so at most one accepts it
  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_start_input
    port_mask_t accepted;

    for (genvar j = 0; j < NUM_PORTS; j++) begin : g_output
      assign accepted[j] = start_pick[j][i];
    end

    assign in_set[i] = accepted != '0;

    always_comb begin
      in_dest[i] = '0;
      for (int unsigned j = 0; j < NUM_PORTS; j++) begin
        in_dest[i] = in_dest[i] | ({PORT_W{start_proposal[i][j]}} & port_t'(j));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_ptr <= '0;
    end else begin
      for (int unsigned j = 0; j < NUM_PORTS; j++) begin
        if (out_set[j]) begin
          start_ptr[j] <= start_out_src[j] + 1'b1;
        end
      end
    end
  end

endmodule
