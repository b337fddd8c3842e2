// Multicast claims that decide the conditional requests of the matchings in
// flight. A conditional request of (i, j) in class c is unmasked by a claim
// of (i, c, j) that an older matching made later than WINDOW cycles before
// the request's snapshot, and dropped by such a claim of its own matching or
// a younger one that comes first. Claims of the last WINDOW - 1 cycles are
// kept in a short history for the snapshot that opens a slot, and later ones
// are taken as they come. Each slot keeps one bit per pair that stays set
// while the request is conditional and not unmasked, and one for a drop. The
// late fills of the three matchings just older land after the completion
// load, and the late-fill unicast step takes their claims from the history
// one source at a time.
module mcq_match_claims
  import mcq_pkg::*;
#(
    parameter int unsigned LIVE_LANES = 4,
    parameter int unsigned SOURCES    = 3,
    parameter int unsigned WINDOW     = 8
) (
    input logic clk,
    input logic rst_n,

    // Snapshot write, whose classes are not in the store until the next cycle
    input logic                                   open,
    input logic   [INFLIGHT_W-1:0]                open_slot,
    input logic   [ NUM_PORTS-1:0][NUM_PORTS-1:0] open_cond,
    input class_t [ NUM_PORTS-1:0][NUM_PORTS-1:0] open_class,

    // Stored classes of every slot
    input class_t [MAX_INFLIGHT-1:0][NUM_PORTS-1:0][NUM_PORTS-1:0] tclass,

    // Early allocation
    input logic                       early_write,
    input port_mask_t                 early_out_claim,
    input port_t      [NUM_PORTS-1:0] early_out_src,
    input class_t     [NUM_PORTS-1:0] early_out_class,

    // Late fill
    input logic                        late_write,
    input logic       [INFLIGHT_W-1:0] late_slot,
    input port_mask_t                  late_out_claim,
    input port_t      [ NUM_PORTS-1:0] late_out_src,
    input class_t     [ NUM_PORTS-1:0] late_out_class,

    // Conditional masks by output, for the matching in each lane's slot
    input  logic       [LIVE_LANES-1:0][INFLIGHT_W-1:0] lane_slot,
    output port_mask_t [LIVE_LANES-1:0][ NUM_PORTS-1:0] lane_cond_block,

    // Dropped conditional requests of every slot, which hold nothing, now
    // and in the next cycle
    output logic [MAX_INFLIGHT-1:0][NUM_PORTS-1:0][NUM_PORTS-1:0] dropped,
    output logic [MAX_INFLIGHT-1:0][NUM_PORTS-1:0][NUM_PORTS-1:0] dropped_next,

    // Late-fill claims of the matchings one to SOURCES numbers older than the
    // one in its issue build cycle, in any class, as [source][input][output]
    output logic [SOURCES-1:0][NUM_PORTS-1:0][NUM_PORTS-1:0] late_source,

    // Pairs claimed in any class in the last WINDOW - 1 cycles, [input][output]
    output logic [NUM_PORTS-1:0][NUM_PORTS-1:0] recent_pair
);

  // The late fill of matching m runs while m + 1 to m + 6 are in flight, the
  // last of them opening in the same cycle, and m - 1 is closing.
  localparam int unsigned YOUNGEST = MAX_INFLIGHT - 2;
  localparam int unsigned HISTORY = WINDOW - 1;

  // In the cycle before the issue build, the late fill of the matching d
  // numbers older sits 2 d - 1 entries deep in the history
  if (WINDOW < 2 || 2 * SOURCES > HISTORY) begin : g_window_check
    $error("mcq_match_claims: a window of %0d cycles for %0d sources", WINDOW, SOURCES);
  end

  // Claims of this cycle, early or late (they fall on opposite parities)
  port_mask_t                                now_claim;
  port_t      [NUM_PORTS-1:0]                now_src;
  class_t     [NUM_PORTS-1:0]                now_class;

  // Claims of the last HISTORY cycles, newest first
  port_mask_t [  HISTORY-1:0]                past_claim;
  port_t      [  HISTORY-1:0][NUM_PORTS-1:0] past_src;
  class_t     [  HISTORY-1:0][NUM_PORTS-1:0] past_class;

  always_comb begin
    for (int unsigned j = 0; j < NUM_PORTS; j++) begin
      now_claim[j] = (early_write && early_out_claim[j]) || (late_write && late_out_claim[j]);
      now_src[j]   = late_write ? late_out_src[j] : early_out_src[j];
      now_class[j] = late_write ? late_out_class[j] : early_out_class[j];
    end
  end

  // Claim history
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      past_claim <= '0;
    end else begin
      past_claim[0] <= now_claim;
      for (int unsigned a = 1; a < HISTORY; a++) begin
        past_claim[a] <= past_claim[a-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    past_src[0]   <= now_src;
    past_class[0] <= now_class;
    for (int unsigned a = 1; a < HISTORY; a++) begin
      past_src[a]   <= past_src[a-1];
      past_class[a] <= past_class[a-1];
    end
  end

  // Pairs of the history for the starter's draw, registered so that they
  // cover the same cycles as the history in the snapshot cycle. The class is
  // left out, which only gives weight to a few more pairs.
  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_recent_input
    for (genvar j = 0; j < NUM_PORTS; j++) begin : g_output
      logic seen;

      always_comb begin
        seen = now_claim[j] && now_src[j] == port_t'(i);
        for (int unsigned a = 0; a + 1 < HISTORY; a++) begin
          if (past_claim[a][j] && past_src[a][j] == port_t'(i)) begin
            seen = 1'b1;
          end
        end
      end

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          recent_pair[i][j] <= 1'b0;
        end else begin
          recent_pair[i][j] <= seen;
        end
      end
    end
  end

  // Conditional requests of every slot not yet unmasked
  logic [MAX_INFLIGHT-1:0][NUM_PORTS-1:0][NUM_PORTS-1:0] shut;

  for (genvar k = 0; k < MAX_INFLIGHT; k++) begin : g_slot
    logic [INFLIGHT_W-1:0]                late_distance;
    logic                                 late_older;
    logic                                 late_own;
    logic                                 opened;
    logic [ NUM_PORTS-1:0][NUM_PORTS-1:0] recent;
    logic [ NUM_PORTS-1:0][NUM_PORTS-1:0] unmask;
    logic [ NUM_PORTS-1:0][NUM_PORTS-1:0] kill;

    assign late_distance = INFLIGHT_W'(k) - late_slot;
    assign late_older = late_write && late_distance != '0 && 32'(late_distance) <= YOUNGEST;
    assign late_own = late_write && late_distance == '0;
    assign opened = open && open_slot == INFLIGHT_W'(k);

    // Every claim before the snapshot comes from an older matching. Those of
    // the window unmask the requests of the opening slot.
    for (genvar i = 0; i < NUM_PORTS; i++) begin : g_input
      for (genvar j = 0; j < NUM_PORTS; j++) begin : g_output
        always_comb begin
          recent[i][j] = 1'b0;
          for (int unsigned a = 0; a < HISTORY; a++) begin
            if (past_claim[a][j] && past_src[a][j] == port_t'(i) &&
                past_class[a][j] == open_class[i][j]) begin
              recent[i][j] = 1'b1;
            end
          end
        end

        // During the flight, a late fill of an older matching unmasks, and
        // an early claim or the matching's own late fill drops
        assign unmask[i][j] = late_older && late_out_claim[j] && late_out_src[j] == port_t'(i) &&
            tclass[k][i][j] == late_out_class[j];
        assign kill[i][j] = now_claim[j] && now_src[j] == port_t'(i) &&
            (early_write || late_own) && tclass[k][i][j] == now_class[j];
      end
    end

    // A dropped request stays shut
    assign dropped_next[k] = opened ? '0 : dropped[k] | (kill & shut[k]);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        shut[k] <= '0;
      end else if (opened) begin
        for (int unsigned i = 0; i < NUM_PORTS; i++) begin
          for (int unsigned j = 0; j < NUM_PORTS; j++) begin
            shut[k][i][j] <= open_cond[i][j] && !recent[i][j] && !(late_write &&
                late_out_claim[j] && late_out_src[j] == port_t'(i) &&
                late_out_class[j] == open_class[i][j]);
          end
        end
      end else begin
        shut[k] <= shut[k] & ~(unmask & ~dropped[k]);
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        dropped[k] <= '0;
      end else begin
        dropped[k] <= dropped_next[k];
      end
    end
  end

  // Late-fill claims of the sources, decoded from the history and registered
  // for the issue build cycle. A claim in another class than the request's
  // only offers a pair that its mask has already opened, and every pair open
  // at the completion load has a matched end by then.
  for (genvar d = 0; d < SOURCES; d++) begin : g_late_source
    for (genvar i = 0; i < NUM_PORTS; i++) begin : g_input
      for (genvar j = 0; j < NUM_PORTS; j++) begin : g_output
        always_ff @(posedge clk) begin
          if (!rst_n) begin
            late_source[d][i][j] <= 1'b0;
          end else begin
            late_source[d][i][j] <= past_claim[2*d+1][j] && past_src[2*d+1][j] == port_t'(i);
          end
        end
      end
    end
  end

  // Masks turned by output, registered for the next cycle. A mask that is a
  // cycle old is safe, because a request once unmasked stays so and one
  // dropped stays masked.
  for (genvar l = 0; l < LIVE_LANES; l++) begin : g_lane
    for (genvar j = 0; j < NUM_PORTS; j++) begin : g_output
      for (genvar i = 0; i < NUM_PORTS; i++) begin : g_input
        always_ff @(posedge clk) begin
          if (!rst_n) begin
            lane_cond_block[l][j][i] <= 1'b0;
          end else begin
            lane_cond_block[l][j][i] <= shut[lane_slot[l]][i][j];
          end
        end
      end
    end
  end

endmodule
