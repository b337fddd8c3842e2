// One output's acceptance for the queue-proportional starter: of the inputs
// that propose to it and are still free, it keeps those with the largest
// count and picks one by its own round-robin pointer. The proposals are sorted
// by count from flops before the masks arrive, so the free offers of every
// count are tested at once and only the largest count that has one is kept.
module mcq_match_starter_accept
  import mcq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                         take,
    input sched_count_t [NUM_PORTS-1:0] req_count,

    input  logic       active,
    input  port_mask_t proposal,
    input  port_mask_t in_matched,
    input  logic       out_matched,
    input  port_mask_t block,
    output port_mask_t pick,
    output logic       out_set
);

  localparam int unsigned LEVELS = 1 << SCHED_COUNT_W;

  sched_count_t [NUM_PORTS-1:0] start_count;
  port_mask_t   [   LEVELS-1:0] at_level;
  port_mask_t                   free;
  port_mask_t   [   LEVELS-1:0] level_offers;
  logic         [   LEVELS-1:0] level_any;
  logic         [   LEVELS-1:0] level_above;
  port_mask_t                   longest;
  port_t                        start_ptr;
  port_t                        start_out_src;

  always_ff @(posedge clk) begin
    if (take) begin
      start_count <= req_count;
    end
  end

  // Proposals by count
  for (genvar v = 0; v < LEVELS; v++) begin : g_level
    for (genvar i = 0; i < NUM_PORTS; i++) begin : g_input
      assign at_level[v][i] = proposal[i] && (start_count[i] == sched_count_t'(v));
    end
  end

  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_free
    assign free[i] = active && !in_matched[i] && !out_matched && !block[i];
  end

  // Largest count with a free offer
  for (genvar v = 0; v < LEVELS; v++) begin : g_offer
    assign level_offers[v] = at_level[v] & free;
    assign level_any[v]    = level_offers[v] != '0;
  end

  always_comb begin
    level_above[LEVELS-1] = 1'b0;
    for (int v = LEVELS - 2; v >= 0; v--) begin
      level_above[v] = level_above[v+1] || level_any[v+1];
    end
  end

  always_comb begin
    longest = '0;
    for (int unsigned v = 0; v < LEVELS; v++) begin
      longest = longest | (level_above[v] ? '0 : level_offers[v]);
    end
  end

  mcq_rr_pick #(
      .N(NUM_PORTS)
  ) u_pick (
      .req  (longest),
      .ptr  (start_ptr),
      .grant(pick)
  );

  assign out_set = pick != '0;

  always_comb begin
    start_out_src = '0;
    for (int unsigned i = 0; i < NUM_PORTS; i++) begin
      start_out_src = start_out_src | ({PORT_W{pick[i]}} & port_t'(i));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_ptr <= '0;
    end else if (out_set) begin
      start_ptr <= start_out_src + 1'b1;
    end
  end

endmodule
