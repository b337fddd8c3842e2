// Priority filter of a multicast grant: keeps the requesters at the highest
// level present and gives that level
module mcq_mcast_sched_filter
  import mcq_pkg::*;
#(
    localparam int unsigned LEVELS = 1 << LEVEL_W
) (
    input  port_mask_t                 request,
    input  level_t     [NUM_PORTS-1:0] level,
    output level_t                     top,
    output port_mask_t                 filtered
);

  port_mask_t [LEVELS-1:0] at_level;
  logic       [LEVELS-1:0] present;
  logic       [LEVELS-1:0] highest;

  always_comb begin
    for (int unsigned l = 0; l < LEVELS; l++) begin
      for (int unsigned i = 0; i < NUM_PORTS; i++) begin
        at_level[l][i] = request[i] && level[i] == level_t'(l);
      end
      present[l] = at_level[l] != '0;
    end
  end

  always_comb begin
    for (int unsigned l = 0; l < LEVELS; l++) begin
      highest[l] = present[l] && ((present >> (l + 1)) == '0);
    end
  end

  always_comb begin
    top      = '0;
    filtered = '0;
    for (int unsigned l = 0; l < LEVELS; l++) begin
      if (highest[l]) begin
        top      = top | level_t'(l);
        filtered = filtered | at_level[l];
      end
    end
  end

endmodule
