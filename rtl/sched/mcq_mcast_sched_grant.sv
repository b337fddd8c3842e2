// Multicast grant arbiter of one output. The early allocation keeps the
// offers at the highest level present and picks one input from the shared
// pointer of that level, unless a unicast request of higher level holds the
// output, or one of equal level wins the weighted turn. Out of every
// weight + 1 contested matchings multicast takes weight, in strict rotation.
// The late fill picks the same way among the candidates of a free output,
// from an order of the inputs that is made once for all outputs, because the
// engine's free-input bits reach its requests late in the cycle.
// The engine's valid, unicast and free-output bits act on the whole row, so
// they gate the pick after the arbiter and keep its path short.
module mcq_mcast_sched_grant
  import mcq_pkg::*;
#(
    localparam int unsigned LEVELS = 1 << LEVEL_W
) (
    input logic clk,
    input logic rst_n,

    input port_t [  LEVELS-1:0] pointer,
    input logic  [WEIGHT_W-1:0] weight,

    // Early allocation
    input  logic                       early_valid,
    input  port_mask_t                 early_request,
    input  level_t     [NUM_PORTS-1:0] early_level,
    input  logic                       unicast_request,
    input  level_t                     unicast_level,
    output logic                       early_take,
    output port_mask_t                 early_pick,
    output port_mask_t                 early_grant,

    // Late fill
    input  logic                       late_valid,
    input  port_mask_t                 late_request,
    input  port_mask_t [NUM_PORTS-1:0] late_ahead,
    output logic                       late_take,
    output port_mask_t                 late_pick,
    output port_mask_t                 late_grant
);

  logic                      early_any;
  level_t                    early_top;
  port_mask_t                early_filtered;
  logic                      contested;
  logic                      unicast_wins;
  logic       [WEIGHT_W-1:0] turn;
  logic                      late_any;

  mcq_mcast_sched_filter u_early_filter (
      .request (early_request),
      .level   (early_level),
      .top     (early_top),
      .filtered(early_filtered)
  );

  // Weighted turn against unicast at equal level
  assign early_any = early_filtered != '0;
  assign contested = early_valid && early_any && unicast_request && unicast_level == early_top;
  assign unicast_wins = unicast_request &&
      (unicast_level > early_top || (unicast_level == early_top && turn >= weight));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      turn <= '0;
    end else if (contested) begin
      turn <= (turn >= weight) ? '0 : turn + 1'b1;
    end
  end

  mcq_rr_pick #(
      .N(NUM_PORTS)
  ) u_early_pick (
      .req  (early_filtered),
      .ptr  (pointer[early_top]),
      .grant(early_pick)
  );

  assign early_take  = early_valid && early_any && !unicast_wins;
  assign early_grant = early_take ? early_pick : '0;

  // Late pick, the one request with none ahead of it
  always_comb begin
    for (int unsigned i = 0; i < NUM_PORTS; i++) begin
      late_pick[i] = late_request[i] && (late_request & late_ahead[i]) == '0;
    end
  end

  assign late_any   = late_request != '0;
  assign late_take  = late_valid && late_any;
  assign late_grant = late_take ? late_pick : '0;

endmodule
