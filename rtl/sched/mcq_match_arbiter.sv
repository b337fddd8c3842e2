// Grant or accept arbiter of the matching engine: a priority filter that keeps
// the requests at the highest level present, then a round-robin pick from ptr.
// Levels arrive as bit planes (bit b of every requester's level in one
// vector), so the filter is a handful of wide AND and OR terms.
module mcq_match_arbiter
  import mcq_pkg::*;
(
    input  port_mask_t               req,
    input  port_mask_t [LEVEL_W-1:0] level_bit,
    input  port_t                    ptr,
    output port_mask_t               grant
);

  localparam int unsigned LEVELS = 1 << LEVEL_W;

  port_mask_t [LEVELS-1:0] at_level;
  logic       [LEVELS-1:0] present;
  logic       [LEVELS-1:0] top;
  port_mask_t              filtered;

  // Requests at each level
  always_comb begin
    for (int unsigned l = 0; l < LEVELS; l++) begin
      at_level[l] = req;
      for (int unsigned b = 0; b < LEVEL_W; b++) begin
        at_level[l] = at_level[l] & ((((l >> b) & 1) != 0) ? level_bit[b] : ~level_bit[b]);
      end
      present[l] = |at_level[l];
    end
  end

  // Highest level present, one-hot
  always_comb begin
    for (int unsigned l = 0; l < LEVELS; l++) begin
      top[l] = present[l] && ((present >> (l + 1)) == '0);
    end
  end

  always_comb begin
    filtered = '0;
    for (int unsigned l = 0; l < LEVELS; l++) begin
      filtered = filtered | (at_level[l] & {NUM_PORTS{top[l]}});
    end
  end

  mcq_rr_pick #(
      .N(NUM_PORTS)
  ) u_pick (
      .req  (filtered),
      .ptr  (ptr),
      .grant(grant)
  );

endmodule
