// Per-slot state of the matchings in flight: unicast matches by input,
// multicast claims by output, the matched outputs, and the holds that request
// aggregation reads. Every stage reads and writes its own slot in place, so a
// hold always follows the registered state of its matching. The holds leave
// from flops of their own, loaded with the holds of the next state. Slot k
// belongs to bank k mod 2, and only that bank's accept and completion steps
// write it.
// The unicast matches of each issued matching are kept by slot until the
// matching eight numbers later issues, and from the holds and those records
// we build the live masks of the matchings about to grant or load, and of the
// matching about to run its late-fill unicast step. A live mask counts the
// older matchings that can take the pair against the cells its snapshot
// counted. An ordinary request that the last mask lane finds masked by older
// matches and issues alone can never be taken before its load drops it, so
// its pending hold is left out from the next cycle.
module mcq_match_state
  import mcq_pkg::*;
#(
    parameter  int unsigned MATCH_LATENCY = 14,
    parameter  int unsigned FIRST_OFFSET  = 2,
    parameter  int unsigned MASK_LANES    = 3,
    parameter  int unsigned LATE_OFFSET   = 11,
    localparam int unsigned LIVE_LANES    = MASK_LANES + 1,
    localparam int unsigned BANKS         = 2,
    localparam int unsigned INDEX_W       = INFLIGHT_W - 1
) (
    input logic clk,
    input logic rst_n,

    // A snapshot opens its slot and the issue closes it
    input logic                  open,
    input logic [INFLIGHT_W-1:0] open_slot,
    input logic                  close,
    input logic [INFLIGHT_W-1:0] close_slot,
    input logic                  retire,

    // Early multicast claims
    input logic                        early_write,
    input logic       [INFLIGHT_W-1:0] early_slot,
    input port_mask_t                  early_in_busy,
    input port_mask_t                  early_out_claim,
    input port_t      [ NUM_PORTS-1:0] early_out_src,
    input class_t     [ NUM_PORTS-1:0] early_out_class,

    // Late multicast claims
    input logic                        late_write,
    input logic       [INFLIGHT_W-1:0] late_slot,
    input port_mask_t                  late_in_busy,
    input port_mask_t                  late_out_claim,
    input port_t      [ NUM_PORTS-1:0] late_out_src,
    input class_t     [ NUM_PORTS-1:0] late_out_class,

    // Starter matches
    input  logic                        start_write,
    input  logic       [INFLIGHT_W-1:0] start_slot,
    input  port_mask_t                  start_in_set,
    input  port_t      [ NUM_PORTS-1:0] start_in_dest,
    input  port_mask_t                  start_out_set,
    output port_mask_t                  start_in_matched,
    output port_mask_t                  start_out_matched,

    // Grant steps read the matched inputs and outputs
    input  logic       [BANKS-1:0][INDEX_W-1:0] grant_index,
    output port_mask_t [BANKS-1:0]              grant_in_matched,
    output port_mask_t [BANKS-1:0]              grant_out_matched,

    // Accept steps
    input  logic       [BANKS-1:0]                accept_write,
    input  logic       [BANKS-1:0][  INDEX_W-1:0] accept_index,
    input  port_mask_t [BANKS-1:0]                accept_in_set,
    input  port_t      [BANKS-1:0][NUM_PORTS-1:0] accept_in_dest,
    input  port_mask_t [BANKS-1:0]                accept_out_set,
    output port_mask_t [BANKS-1:0]                accept_out_matched,

    // Completion blocks
    input  logic       [BANKS-1:0]                complete_write,
    input  logic       [BANKS-1:0][  INDEX_W-1:0] complete_index,
    input  port_mask_t [BANKS-1:0]                complete_in_set,
    input  port_t      [BANKS-1:0][NUM_PORTS-1:0] complete_in_dest,
    input  port_mask_t [BANKS-1:0]                complete_out_set,
    output port_mask_t [BANKS-1:0]                complete_in_matched,
    output port_mask_t [BANKS-1:0]                complete_out_matched,

    // Late-fill unicast step, in the issue build cycle
    input logic                       step_write,
    input port_mask_t                 step_in_set,
    input port_t      [NUM_PORTS-1:0] step_in_dest,
    input port_mask_t                 step_out_set,

    // Issue
    input  logic       [INFLIGHT_W-1:0] issue_slot,
    output port_mask_t                  issue_uc_valid,
    output port_t      [ NUM_PORTS-1:0] issue_uc_dest,
    output port_mask_t                  issue_mc_busy,
    output port_mask_t                  issue_mc_claim,
    output port_t      [ NUM_PORTS-1:0] issue_mc_src,
    output class_t     [ NUM_PORTS-1:0] issue_mc_class,

    // Holds. The requests come as kept now and as kept in the next cycle.
    input  logic [MAX_INFLIGHT-1:0][NUM_PORTS-1:0][NUM_PORTS-1:0] req,
    input  logic [MAX_INFLIGHT-1:0][NUM_PORTS-1:0][NUM_PORTS-1:0] req_next,
    output logic [MAX_INFLIGHT-1:0]                               hold_valid,
    output logic [MAX_INFLIGHT-1:0][NUM_PORTS-1:0][NUM_PORTS-1:0] hold,
    output logic [MAX_INFLIGHT-1:0][NUM_PORTS-1:0][NUM_PORTS-1:0] hold_firm,

    // Live masks. Lane l serves the matching at offset FIRST_OFFSET + 2 l,
    // plus one when shifted, and gives its masked requests by output for the
    // next cycle. The last lane serves LATE_OFFSET, plus one when shifted.
    input  logic                                        shifted,
    input  logic       [LIVE_LANES-1:0][INFLIGHT_W-1:0] lane_slot,
    input  port_mask_t [LIVE_LANES-1:0][ NUM_PORTS-1:0] lane_thin,
    input  port_mask_t [LIVE_LANES-1:0][ NUM_PORTS-1:0] lane_many,
    output port_mask_t [LIVE_LANES-1:0][ NUM_PORTS-1:0] lane_block,

    // Ordinary requests of the last mask lane that were not clear, by output
    input port_mask_t [NUM_PORTS-1:0] lane_ordinary_thin
);

  localparam int unsigned SPENT_LANE = MASK_LANES - 1;

  // Control state
  logic       [MAX_INFLIGHT-1:0]                               in_flight;
  port_mask_t [MAX_INFLIGHT-1:0]                               uc_valid;
  port_mask_t [MAX_INFLIGHT-1:0]                               mc_busy;
  port_mask_t [MAX_INFLIGHT-1:0]                               mc_claim;
  port_mask_t [MAX_INFLIGHT-1:0]                               out_matched;
  port_mask_t [MAX_INFLIGHT-1:0]                               in_matched;

  // Match data, read only under the valid bits above
  port_t      [MAX_INFLIGHT-1:0][NUM_PORTS-1:0]                uc_dest;

  // Issue records
  port_mask_t [MAX_INFLIGHT-1:0]                               issued_valid;
  port_t      [MAX_INFLIGHT-1:0][NUM_PORTS-1:0]                issued_dest;
  logic       [MAX_INFLIGHT-1:0][NUM_PORTS-1:0][NUM_PORTS-1:0] issued;
  port_t      [MAX_INFLIGHT-1:0][NUM_PORTS-1:0]                mc_src;
  class_t     [MAX_INFLIGHT-1:0][NUM_PORTS-1:0]                mc_class;

  // Holds of the present state, for the live masks
  logic       [MAX_INFLIGHT-1:0][NUM_PORTS-1:0][NUM_PORTS-1:0] held;
  logic       [MAX_INFLIGHT-1:0][NUM_PORTS-1:0][NUM_PORTS-1:0] held_firm;

  // Spent requests of the last mask lane, by output, and their slot
  port_mask_t [   NUM_PORTS-1:0]                               firm_touched_one;
  port_mask_t [   NUM_PORTS-1:0]                               firm_touched_two;
  port_mask_t [   NUM_PORTS-1:0]                               spent;
  logic       [  INFLIGHT_W-1:0]                               spent_slot;
  port_mask_t [   NUM_PORTS-1:0]                               spent_next;
  logic       [  INFLIGHT_W-1:0]                               spent_slot_next;

  // Outputs a slot has matched to one input, and those free to it
  // A compare per output rather than a shift: Yosys's resource sharing pass
  // tries the slots' shifts against each other by SAT, which at 16 ports ran
  // for over half an hour.
  function automatic port_mask_t matched_row(logic valid, port_t dest);
    port_mask_t row;
    for (int unsigned j = 0; j < NUM_PORTS; j++) begin
      row[j] = valid && dest == port_t'(j);
    end
    return row;
  endfunction

  function automatic port_mask_t free_row(logic input_matched, port_mask_t outputs_matched,
                                          port_mask_t spent_row);
    return input_matched ? '0 : ~outputs_matched & ~spent_row;
  endfunction

  for (genvar k = 0; k < MAX_INFLIGHT; k++) begin : g_slot
    localparam int unsigned BANK = k % BANKS;
    localparam logic [INDEX_W-1:0] INDEX = INDEX_W'(k / BANKS);

    logic       opened;
    logic       closed;
    logic       early_hit;
    logic       late_hit;
    logic       start_hit;
    logic       accept_hit;
    logic       complete_hit;
    logic       step_hit;
    port_mask_t uc_set;
    port_mask_t out_set;

    assign opened       = open && (open_slot == INFLIGHT_W'(k));
    assign closed       = close && (close_slot == INFLIGHT_W'(k));
    assign early_hit    = early_write && (early_slot == INFLIGHT_W'(k));
    assign late_hit     = late_write && (late_slot == INFLIGHT_W'(k));
    assign start_hit    = start_write && (start_slot == INFLIGHT_W'(k));
    assign accept_hit   = accept_write[BANK] && (accept_index[BANK] == INDEX);
    assign complete_hit = complete_write[BANK] && (complete_index[BANK] == INDEX);
    assign step_hit     = step_write && (issue_slot == INFLIGHT_W'(k));

    // Unicast matches of this cycle
    always_comb begin
      uc_set  = '0;
      out_set = '0;
      if (start_hit) begin
        uc_set  = start_in_set;
        out_set = start_out_set;
      end else if (accept_hit) begin
        uc_set  = accept_in_set[BANK];
        out_set = accept_out_set[BANK];
      end else if (complete_hit) begin
        uc_set  = complete_in_set[BANK];
        out_set = complete_out_set[BANK];
      end else if (step_hit) begin
        uc_set  = step_in_set;
        out_set = step_out_set;
      end
    end

    // Next state of the slot
    logic                       in_flight_next;
    port_mask_t                 uc_valid_next;
    port_mask_t                 mc_busy_next;
    port_mask_t                 mc_claim_next;
    port_mask_t                 out_matched_next;
    port_mask_t                 in_matched_next;
    port_t      [NUM_PORTS-1:0] uc_dest_next;

    always_comb begin
      in_flight_next = in_flight[k];
      if (opened) begin
        in_flight_next = 1'b1;
      end else if (closed) begin
        in_flight_next = 1'b0;
      end
    end

    always_comb begin
      uc_valid_next    = uc_valid[k];
      mc_busy_next     = mc_busy[k];
      mc_claim_next    = mc_claim[k];
      out_matched_next = out_matched[k];
      if (opened) begin
        uc_valid_next    = '0;
        mc_busy_next     = '0;
        mc_claim_next    = '0;
        out_matched_next = '0;
      end else if (early_hit) begin
        mc_busy_next     = early_in_busy;
        mc_claim_next    = early_out_claim;
        out_matched_next = early_out_claim;
      end else if (late_hit) begin
        mc_busy_next     = mc_busy[k] | late_in_busy;
        mc_claim_next    = mc_claim[k] | late_out_claim;
        out_matched_next = out_matched[k] | late_out_claim;
      end else begin
        uc_valid_next    = uc_valid[k] | uc_set;
        out_matched_next = out_matched[k] | out_set;
      end
    end

    always_comb begin
      for (int unsigned i = 0; i < NUM_PORTS; i++) begin
        uc_dest_next[i] = uc_dest[k][i];
        if (start_hit && start_in_set[i]) begin
          uc_dest_next[i] = start_in_dest[i];
        end else if (accept_hit && accept_in_set[BANK][i]) begin
          uc_dest_next[i] = accept_in_dest[BANK][i];
        end else if (complete_hit && complete_in_set[BANK][i]) begin
          uc_dest_next[i] = complete_in_dest[BANK][i];
        end else if (step_hit && step_in_set[i]) begin
          uc_dest_next[i] = step_in_dest[i];
        end
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        in_flight[k]   <= 1'b0;
        uc_valid[k]    <= '0;
        mc_busy[k]     <= '0;
        mc_claim[k]    <= '0;
        out_matched[k] <= '0;
      end else begin
        in_flight[k]   <= in_flight_next;
        uc_valid[k]    <= uc_valid_next;
        mc_busy[k]     <= mc_busy_next;
        mc_claim[k]    <= mc_claim_next;
        out_matched[k] <= out_matched_next;
      end
    end

    always_ff @(posedge clk) begin
      uc_dest[k] <= uc_dest_next;
      for (int unsigned j = 0; j < NUM_PORTS; j++) begin
        if (early_hit && early_out_claim[j]) begin
          mc_src[k][j]   <= early_out_src[j];
          mc_class[k][j] <= early_out_class[j];
        end else if (late_hit && late_out_claim[j]) begin
          mc_src[k][j]   <= late_out_src[j];
          mc_class[k][j] <= late_out_class[j];
        end
      end
    end

    assign in_matched[k]   = uc_valid[k] | mc_busy[k];
    assign in_matched_next = uc_valid_next | mc_busy_next;

    // A slot holds a request while it has matched it, or while neither end
    // is matched yet. The live masks read the holds of the present state.
    // Request aggregation reads the holds from flops that only drive the
    // ports, loaded from the next state, because the boundary takes them as
    // registered.
    for (genvar i = 0; i < NUM_PORTS; i++) begin : g_hold
      port_mask_t spent_row;
      port_mask_t spent_row_next;
      port_mask_t matched_now;
      port_mask_t matched_next;
      port_mask_t free_now;
      port_mask_t free_next;

      for (genvar j = 0; j < NUM_PORTS; j++) begin : g_spent
        assign spent_row[j] = spent_slot == INFLIGHT_W'(k) && spent[j][i];
        assign spent_row_next[j] = spent_slot_next == INFLIGHT_W'(k) && spent_next[j][i];
      end

      assign matched_now = matched_row(uc_valid[k][i], uc_dest[k][i]);
      assign free_now = free_row(in_matched[k][i], out_matched[k], spent_row);
      assign held[k][i] = req[k][i] & (matched_now | free_now) & {NUM_PORTS{in_flight[k]}};
      assign held_firm[k][i] = req[k][i] & matched_now & {NUM_PORTS{in_flight[k]}};

      assign matched_next = matched_row(uc_valid_next[i], uc_dest_next[i]);
      assign free_next = free_row(in_matched_next[i], out_matched_next, spent_row_next);

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          hold[k][i]      <= '0;
          hold_firm[k][i] <= '0;
        end else begin
          hold[k][i] <= req_next[k][i] & (matched_next | free_next) & {NUM_PORTS{in_flight_next}};
          hold_firm[k][i] <= req_next[k][i] & matched_next & {NUM_PORTS{in_flight_next}};
        end
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        hold_valid[k] <= 1'b0;
      end else begin
        hold_valid[k] <= in_flight_next;
      end
    end

    // Issue record. Every issue position retires its slot's record, and a
    // skipped matching leaves it empty.
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        issued_valid[k] <= '0;
      end else if (retire && close_slot == INFLIGHT_W'(k)) begin
        issued_valid[k] <= close ? uc_valid[k] : '0;
      end
    end

    always_ff @(posedge clk) begin
      if (retire && close_slot == INFLIGHT_W'(k)) begin
        issued_dest[k] <= uc_dest[k];
      end
    end

    for (genvar i = 0; i < NUM_PORTS; i++) begin : g_issued
      for (genvar j = 0; j < NUM_PORTS; j++) begin : g_output
        assign issued[k][i][j] = issued_valid[k][i] && issued_dest[k][i] == port_t'(j);
      end
    end
  end

  // Views of each bank's slots
  for (genvar b = 0; b < BANKS; b++) begin : g_view
    logic [INFLIGHT_W-1:0] grant_slot;
    logic [INFLIGHT_W-1:0] accept_slot;
    logic [INFLIGHT_W-1:0] complete_slot;

    assign grant_slot              = {grant_index[b], 1'(b)};
    assign accept_slot             = {accept_index[b], 1'(b)};
    assign complete_slot           = {complete_index[b], 1'(b)};
    assign grant_in_matched[b]     = in_matched[grant_slot];
    assign grant_out_matched[b]    = out_matched[grant_slot];
    assign accept_out_matched[b]   = out_matched[accept_slot];
    assign complete_in_matched[b]  = in_matched[complete_slot];
    assign complete_out_matched[b] = out_matched[complete_slot];
  end

  // Live masks. A request that was not clear at its snapshot may be taken
  // only while fewer older matchings can take the pair's cells than the
  // snapshot counted. An older matching can take one cell while it holds the
  // pair in flight, or has issued it since the snapshot. The mask is one
  // cycle old when used, which is safe: an older hold only shrinks (a pending
  // pair becomes matched or is released, never the reverse), an issue lowers
  // the count on the edge that moves the pair from its hold to its issue
  // record, and a younger matching counts this one as older. The snapshot's
  // count is kept as one or more than one (lane_many), so a pair counted with
  // two or more cells is masked from two older matchings on. Holds are
  // counted in any class, which can only mask more.
  for (genvar l = 0; l < LIVE_LANES; l++) begin : g_lane
    localparam int unsigned BASE = (l < MASK_LANES) ? FIRST_OFFSET + 2 * l : LATE_OFFSET;

    logic       [MAX_INFLIGHT-1:0]                use_hold;
    logic       [MAX_INFLIGHT-1:0]                use_issued;
    logic       [   NUM_PORTS-1:0][NUM_PORTS-1:0] taken_one;
    logic       [   NUM_PORTS-1:0][NUM_PORTS-1:0] taken_two;
    port_mask_t [   NUM_PORTS-1:0]                touched_one;
    port_mask_t [   NUM_PORTS-1:0]                touched_two;

    // Slot k holds the matching d = lane_slot - k numbers older. It is in
    // flight while its offset, the lane's plus 2 d, has not passed the issue,
    // and its issue record is current after that.
    always_comb begin
      for (int unsigned k = 0; k < MAX_INFLIGHT; k++) begin
        logic        [INFLIGHT_W-1:0] distance;
        int unsigned                  offset;
        distance      = lane_slot[l] - INFLIGHT_W'(k);
        offset        = BASE + 32'(shifted) + 2 * 32'(distance);
        use_hold[k]   = distance != '0 && offset <= MATCH_LATENCY;
        use_issued[k] = distance != '0 && offset > MATCH_LATENCY;
      end
    end

    // Pairs that one older matching and that two can take, by input, then
    // turned by output. Whole-matrix operations keep the simulation model
    // small.
    always_comb begin
      taken_one = '0;
      taken_two = '0;
      for (int unsigned k = 0; k < MAX_INFLIGHT; k++) begin
        logic [NUM_PORTS-1:0][NUM_PORTS-1:0] takes;
        takes = '0;
        if (use_hold[k]) begin
          takes = held[k];
        end
        if (use_issued[k]) begin
          takes = issued[k];
        end
        taken_two = taken_two | (taken_one & takes);
        taken_one = taken_one | takes;
      end
    end

    for (genvar j = 0; j < NUM_PORTS; j++) begin : g_output
      for (genvar i = 0; i < NUM_PORTS; i++) begin : g_input
        assign touched_one[j][i] = taken_one[i][j];
        assign touched_two[j][i] = taken_two[i][j];
      end
    end

    // The same count from matches and issues alone, in the spent lane only
    if (l == SPENT_LANE) begin : g_firm
      logic [NUM_PORTS-1:0][NUM_PORTS-1:0] firm_one;
      logic [NUM_PORTS-1:0][NUM_PORTS-1:0] firm_two;

      always_comb begin
        firm_one = '0;
        firm_two = '0;
        for (int unsigned k = 0; k < MAX_INFLIGHT; k++) begin
          logic [NUM_PORTS-1:0][NUM_PORTS-1:0] takes;
          takes = '0;
          if (use_hold[k]) begin
            takes = held_firm[k];
          end
          if (use_issued[k]) begin
            takes = issued[k];
          end
          firm_two = firm_two | (firm_one & takes);
          firm_one = firm_one | takes;
        end
      end

      for (genvar j = 0; j < NUM_PORTS; j++) begin : g_firm_output
        for (genvar i = 0; i < NUM_PORTS; i++) begin : g_input
          assign firm_touched_one[j][i] = firm_one[i][j];
          assign firm_touched_two[j][i] = firm_two[i][j];
        end
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        lane_block[l] <= '0;
      end else begin
        for (int unsigned j = 0; j < NUM_PORTS; j++) begin
          lane_block[l][j] <= lane_thin[l][j] &
              ((lane_many[l][j] & touched_two[j]) | (~lane_many[l][j] & touched_one[j]));
        end
      end
    end
  end

  // Spent requests. A request masked by matches and issues alone stays
  // masked, because those only turn into issue records, and the load drops
  // it. It is ordinary, so nothing keeps it past the load, and a younger
  // matching need not count its pending hold. The lane serves this slot in
  // the next cycle, when the hold is left out.
  always_comb begin
    for (int unsigned j = 0; j < NUM_PORTS; j++) begin
      spent_next[j] = lane_ordinary_thin[j] &
          ((lane_many[SPENT_LANE][j] & firm_touched_two[j]) |
           (~lane_many[SPENT_LANE][j] & firm_touched_one[j]));
    end
  end

  assign spent_slot_next = lane_slot[SPENT_LANE];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      spent <= '0;
    end else begin
      spent <= spent_next;
    end
  end

  always_ff @(posedge clk) begin
    spent_slot <= spent_slot_next;
  end

  assign start_in_matched = in_matched[start_slot];
  assign start_out_matched = out_matched[start_slot];

  assign issue_uc_valid = uc_valid[issue_slot];
  assign issue_uc_dest = uc_dest[issue_slot];
  assign issue_mc_busy = mc_busy[issue_slot];
  assign issue_mc_claim = mc_claim[issue_slot];
  assign issue_mc_src = mc_src[issue_slot];
  assign issue_mc_class = mc_class[issue_slot];

endmodule
