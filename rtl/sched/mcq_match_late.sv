// Late-fill unicast step of the matching engine. Conditional requests that an
// older matching's late fill unmasked after the completion load are offered
// here, over the ports the multicast late fill left free, in the issue build
// cycle. Every such request was unmasked by one of the three matchings just
// older, and each of them claims an output once, so among the requests of one
// source an output has a single input. We take the sources in turn, and in
// each one every free input accepts one of its free outputs. An input left
// free then had no free output from that source, so the step is maximal over
// every request it was offered, without a grant step.
//
// Every input of the step comes from a flop, so the only logic in series is
// the chain of the three sources through the outputs they take. An input
// leaves the step as soon as it has any offer, which is the same as having
// accepted one, so the inputs left for the next source do not wait for the
// round-robin pick.
module mcq_match_late
  import mcq_pkg::*;
#(
    parameter int unsigned SOURCES = 3
) (
    // Ports at or after the round-robin start of the step
    input port_mask_t                                               start_mask,
    // Kept conditional requests open in the last lane, [input][output]
    input logic       [NUM_PORTS-1:0][NUM_PORTS-1:0]                open_pair,
    // Unmasking claims by source, [source][input][output]
    input logic       [  SOURCES-1:0][NUM_PORTS-1:0][NUM_PORTS-1:0] source,
    // Free ports of the matching, zero outside its issue build cycle
    input port_mask_t                                               in_free,
    input port_mask_t                                               out_free,

    output port_mask_t                                in_set,
    output port_t      [NUM_PORTS-1:0]                in_dest,
    output port_mask_t                                out_set,
    // Pairs the step takes, [input][output]
    output logic       [NUM_PORTS-1:0][NUM_PORTS-1:0] pair
);

  port_mask_t [  SOURCES:0]                in_left;
  port_mask_t [  SOURCES:0]                out_left;
  port_mask_t [SOURCES-1:0][NUM_PORTS-1:0] offered;
  port_mask_t [SOURCES-1:0][NUM_PORTS-1:0] accepted;
  port_mask_t [SOURCES-1:0]                taken_out;

  assign in_left[0]  = in_free;
  assign out_left[0] = out_free;

  for (genvar d = 0; d < SOURCES; d++) begin : g_source
    for (genvar i = 0; i < NUM_PORTS; i++) begin : g_input
      logic [2*NUM_PORTS-1:0] wide;
      logic [2*NUM_PORTS-1:0] below;
      logic [2*NUM_PORTS-1:0] first;

      assign offered[d][i] = (in_left[d][i] ? (source[d][i] & open_pair[i]) : '0) & out_left[d];

      // Round-robin pick from the start mask: the requests at or after the
      // start in the low half, all of them in the high half
      assign wide = {offered[d][i], offered[d][i] & start_mask};

      always_comb begin
        below = wide << 1;
        for (int unsigned shift = 1; shift < 2 * NUM_PORTS; shift = shift * 2) begin
          below = below | (below << shift);
        end
      end

      assign first = wide & ~below;
      assign accepted[d][i] = first[NUM_PORTS-1:0] | first[2*NUM_PORTS-1:NUM_PORTS];

      assign in_left[d+1][i] = in_left[d][i] && offered[d][i] == '0;
    end

    always_comb begin
      taken_out[d] = '0;
      for (int unsigned i = 0; i < NUM_PORTS; i++) begin
        taken_out[d] = taken_out[d] | accepted[d][i];
      end
    end

    assign out_left[d+1] = out_left[d] & ~taken_out[d];
  end

  // Results
  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_result
    always_comb begin
      pair[i] = '0;
      for (int unsigned d = 0; d < SOURCES; d++) begin
        pair[i] = pair[i] | accepted[d][i];
      end
    end

    always_comb begin
      in_dest[i] = '0;
      for (int unsigned j = 0; j < NUM_PORTS; j++) begin
        in_dest[i] = in_dest[i] | ({PORT_W{pair[i][j]}} & port_t'(j));
      end
    end
  end

  assign in_set  = in_left[0] & ~in_left[SOURCES];
  assign out_set = out_left[0] & ~out_left[SOURCES];

endmodule
