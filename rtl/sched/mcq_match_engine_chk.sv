// Assertions for mcq_match_engine. The checker keeps its own copy of every
// snapshot and multicast claim by slot and checks each issue, the holds and
// the multicast handshakes against them. It rebuilds the live masks from the
// holds and its own record of the issues, by matching number, and the
// conditional masks from its own record of the multicast claims.
module mcq_match_engine_chk
  import mcq_pkg::*;
#(
    parameter  int unsigned MATCH_LATENCY = 14,
    parameter  int unsigned OFFSET_EARLY  = 1,
    parameter  int unsigned OFFSET_LATE   = 12,
    parameter  int unsigned OFFSET_GRANT  = 3,
    parameter  int unsigned BLOCKS        = 4,
    parameter  int unsigned OFFSET_BUILD  = 13,
    parameter  int unsigned COND_WINDOW   = 8,
    localparam int unsigned BANKS         = 2,
    localparam int unsigned NUMBER_W      = (PORT_W > INFLIGHT_W) ? PORT_W : INFLIGHT_W
) (
    input logic   clk,
    input logic   rst_n,
    input phase_t phase,

    input logic                                                          snap_valid,
    input logic         [   NUM_PORTS-1:0][NUM_PORTS-1:0]                req,
    input class_t       [   NUM_PORTS-1:0][NUM_PORTS-1:0]                req_class,
    input logic         [   NUM_PORTS-1:0][NUM_PORTS-1:0]                req_clear,
    input logic         [   NUM_PORTS-1:0][NUM_PORTS-1:0]                req_cond,
    input sched_count_t [   NUM_PORTS-1:0][NUM_PORTS-1:0]                req_count,
    input logic         [MAX_INFLIGHT-1:0]                               hold_valid,
    input logic         [MAX_INFLIGHT-1:0][NUM_PORTS-1:0][NUM_PORTS-1:0] hold,
    input logic         [MAX_INFLIGHT-1:0][NUM_PORTS-1:0][NUM_PORTS-1:0] hold_firm,
    input class_t       [MAX_INFLIGHT-1:0][NUM_PORTS-1:0][NUM_PORTS-1:0] hold_class,

    input logic                        early_valid,
    input logic       [INFLIGHT_W-1:0] early_slot,
    input port_mask_t                  early_in_busy,
    input port_mask_t                  early_out_claim,
    input port_t      [ NUM_PORTS-1:0] early_out_src,
    input class_t     [ NUM_PORTS-1:0] early_out_class,
    input logic                        late_valid,
    input logic       [INFLIGHT_W-1:0] late_slot,
    input port_mask_t                  late_in_free,
    input port_mask_t                  late_out_free,
    input port_mask_t                  late_in_busy,
    input port_mask_t                  late_out_claim,
    input port_t      [ NUM_PORTS-1:0] late_out_src,
    input class_t     [ NUM_PORTS-1:0] late_out_class,

    input logic                       issue_valid,
    input logic                       issue_plane,
    input issue_out_t [NUM_PORTS-1:0] by_output,
    input issue_in_t  [NUM_PORTS-1:0] by_input,

    // Engine internals
    input logic       [MATCH_LATENCY:1]                 stage_valid,
    input logic       [MATCH_LATENCY:1][  NUMBER_W-1:0] stage_number,
    input logic                                         start_active,
    input port_mask_t                                   start_in_set,
    input port_t      [  NUM_PORTS-1:0]                 start_in_dest,
    input port_mask_t                                   start_out_set,
    input port_mask_t                                   start_in_matched,
    input port_mask_t                                   start_out_matched,
    input logic       [      BANKS-1:0]                 accept_first,
    input logic       [      BANKS-1:0]                 accept_active,
    input logic       [      BANKS-1:0][INFLIGHT_W-2:0] accept_index,
    input port_mask_t [      BANKS-1:0]                 accept_in_set,
    input port_t      [      BANKS-1:0][ NUM_PORTS-1:0] accept_in_dest,
    input port_mask_t [      BANKS-1:0]                 accept_out_set,
    input port_mask_t [      BANKS-1:0]                 accept_out_matched,
    input port_mask_t [      BANKS-1:0]                 grant_ptr_write,
    input port_mask_t [      BANKS-1:0]                 accept_ptr_write,
    input logic       [      BANKS-1:0]                 complete_active,
    input logic       [      BANKS-1:0][INFLIGHT_W-2:0] complete_index,
    input port_mask_t [      BANKS-1:0]                 complete_in_set,
    input port_t      [      BANKS-1:0][ NUM_PORTS-1:0] complete_in_dest,
    input port_mask_t [      BANKS-1:0]                 complete_out_set,
    input port_mask_t [      BANKS-1:0]                 complete_in_matched,
    input port_mask_t [      BANKS-1:0]                 complete_out_matched,
    input port_mask_t                                   step_in_set,
    input port_t      [  NUM_PORTS-1:0]                 step_in_dest,
    input port_mask_t                                   step_out_set,
    input port_mask_t                                   issue_uc_valid,
    input port_mask_t                                   issue_mc_busy,
    input port_mask_t [  NUM_PORTS-1:0]                 start_proposal,

    // Holds of the present slot state
    input logic [MAX_INFLIGHT-1:0]                               state_in_flight,
    input logic [MAX_INFLIGHT-1:0][NUM_PORTS-1:0][NUM_PORTS-1:0] state_held,
    input logic [MAX_INFLIGHT-1:0][NUM_PORTS-1:0][NUM_PORTS-1:0] state_held_firm
);

  // Assertions armed after reset
  logic armed;

  mcq_reset_arm_chk u_reset_arm (
      .clk  (clk),
      .rst_n(rst_n),
      .armed(armed)
  );

  localparam int unsigned MAX_STEPS = MATCH_LATENCY + 1;
  localparam int unsigned OFFSET_LOAD = OFFSET_GRANT + ITER_MAX;
  localparam int unsigned OFFSET_START = OFFSET_GRANT - 1;
  localparam int unsigned SERIAL_W = 8;

  typedef logic [SERIAL_W-1:0] serial_t;

  // Own record of the matchings in flight
  logic [INFLIGHT_W-1:0] number;
  logic [MATCH_LATENCY:1] due;
  logic [MATCH_LATENCY:1][INFLIGHT_W-1:0] due_slot;
  serial_t serial;
  serial_t [MATCH_LATENCY:1] due_serial;
  serial_t [MAX_INFLIGHT-1:0] slot_serial;
  logic [MAX_INFLIGHT-1:0] record_valid;
  serial_t [MAX_INFLIGHT-1:0] record_serial;
  logic [MAX_INFLIGHT-1:0][NUM_PORTS-1:0][NUM_PORTS-1:0] record;
  logic [MAX_INFLIGHT-1:0][NUM_PORTS-1:0][NUM_PORTS-1:0] shadow_thin;
  logic [MAX_INFLIGHT-1:0][NUM_PORTS-1:0][NUM_PORTS-1:0] shadow_open;
  logic [MAX_INFLIGHT-1:0][NUM_PORTS-1:0][NUM_PORTS-1:0] blocked;
  logic [MAX_INFLIGHT-1:0][NUM_PORTS-1:0][NUM_PORTS-1:0] blocked_before;
  logic [MAX_INFLIGHT-1:0] expect_hold_valid;
  logic [MAX_INFLIGHT-1:0][NUM_PORTS-1:0][NUM_PORTS-1:0] shadow_req;
  logic [MAX_INFLIGHT-1:0][NUM_PORTS-1:0][NUM_PORTS-1:0] shadow_cond;
  logic [MAX_INFLIGHT-1:0][NUM_PORTS-1:0][NUM_PORTS-1:0] shadow_claimed;
  logic [MAX_INFLIGHT-1:0][NUM_PORTS-1:0][NUM_PORTS-1:0] shadow_dropped;
  logic [MAX_INFLIGHT-1:0][NUM_PORTS-1:0][NUM_PORTS-1:0] shadow_cond_dropped_before;
  logic [MAX_INFLIGHT-1:0][NUM_PORTS-1:0][NUM_PORTS-1:0] shadow_many;
  logic [MAX_INFLIGHT-1:0][NUM_PORTS-1:0][NUM_PORTS-1:0] claimed_before;
  logic [MAX_INFLIGHT-1:0][NUM_PORTS-1:0][NUM_PORTS-1:0] shadow_late_open;
  logic [MAX_INFLIGHT-1:0][NUM_PORTS-1:0][NUM_PORTS-1:0] shadow_kept;
  class_t [MAX_INFLIGHT-1:0][NUM_PORTS-1:0][NUM_PORTS-1:0] shadow_class;
  port_mask_t [MAX_INFLIGHT-1:0] shadow_busy;
  class_t [MAX_INFLIGHT-1:0][NUM_PORTS-1:0] shadow_busy_class;
  port_mask_t [MAX_INFLIGHT-1:0] shadow_claim;
  port_t [MAX_INFLIGHT-1:0][NUM_PORTS-1:0] shadow_src;
  class_t [MAX_INFLIGHT-1:0][NUM_PORTS-1:0] shadow_claim_class;
  logic [MAX_INFLIGHT-1:0][NUM_PORTS-1:0][NUM_PORTS-1:0] last_hold;
  logic [MAX_INFLIGHT-1:0] last_hold_valid;
  logic issued_two_ago;
  logic issued_one_ago;
  logic plane_two_ago;
  logic plane_one_ago;

  logic take;
  logic [INFLIGHT_W-1:0] issue_slot;

  assign take       = snap_valid && !phase[0];
  assign issue_slot = due_slot[MATCH_LATENCY];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      number            <= '0;
      serial            <= '0;
      due               <= '0;
      due_slot          <= '0;
      due_serial        <= '0;
      record_valid      <= '0;
      blocked_before    <= '0;
      expect_hold_valid <= '0;
      issued_two_ago    <= 1'b0;
      issued_one_ago    <= 1'b0;
      plane_two_ago     <= 1'b0;
      plane_one_ago     <= 1'b0;
      last_hold_valid   <= '0;
    end else begin
      if (!phase[0]) begin
        number <= number + 1'b1;
        serial <= serial + 1'b1;
      end
      due        <= {due[MATCH_LATENCY-1:1], take};
      due_slot   <= {due_slot[MATCH_LATENCY-1:1], number};
      due_serial <= {due_serial[MATCH_LATENCY-1:1], serial};
      if (take) begin
        slot_serial[number] <= serial;
      end
      if (due[MATCH_LATENCY]) begin
        record_valid[issue_slot]  <= 1'b1;
        record_serial[issue_slot] <= due_serial[MATCH_LATENCY];
        /*verilator unroll_disable*/
        for (int unsigned i = 0; i < NUM_PORTS; i++) begin
          /*verilator unroll_disable*/
          for (int unsigned j = 0; j < NUM_PORTS; j++) begin
            record[issue_slot][i][j] <= by_input[i].valid && !by_input[i].mcast &&
                by_input[i].dest == port_t'(j);
          end
        end
      end
      blocked_before <= blocked;
      if (take) begin
        expect_hold_valid[number] <= 1'b1;
      end
      if (due[MATCH_LATENCY]) begin
        expect_hold_valid[issue_slot] <= 1'b0;
      end
      issued_two_ago  <= issued_one_ago;
      issued_one_ago  <= issue_valid;
      plane_two_ago   <= plane_one_ago;
      plane_one_ago   <= issue_plane;
      last_hold_valid <= hold_valid;
    end
  end

  // Snapshot and claim records
  always_ff @(posedge clk) begin
    last_hold <= hold;
    if (take) begin
      shadow_req[number]   <= req;
      shadow_cond[number]  <= req & req_cond;
      shadow_class[number] <= req_class;
      shadow_thin[number]  <= req & ~req_clear;
      /*verilator unroll_disable*/
      for (int unsigned i = 0; i < NUM_PORTS; i++) begin
        /*verilator unroll_disable*/
        for (int unsigned j = 0; j < NUM_PORTS; j++) begin
          shadow_many[number][i][j] <= req_count[i][j] >= sched_count_t'(2);
        end
      end
      shadow_busy[number]  <= '0;
      shadow_claim[number] <= '0;
    end
    if (early_valid) begin
      shadow_busy[early_slot]  <= early_in_busy;
      shadow_claim[early_slot] <= early_out_claim;
      /*verilator unroll_disable*/
      for (int unsigned j = 0; j < NUM_PORTS; j++) begin
        if (early_out_claim[j]) begin
          shadow_src[early_slot][j]                       <= early_out_src[j];
          shadow_claim_class[early_slot][j]               <= early_out_class[j];
          shadow_busy_class[early_slot][early_out_src[j]] <= early_out_class[j];
        end
      end
    end
    if (late_valid) begin
      shadow_busy[late_slot]  <= shadow_busy[late_slot] | late_in_busy;
      shadow_claim[late_slot] <= shadow_claim[late_slot] | late_out_claim;
      /*verilator unroll_disable*/
      for (int unsigned j = 0; j < NUM_PORTS; j++) begin
        if (late_out_claim[j]) begin
          shadow_src[late_slot][j]                      <= late_out_src[j];
          shadow_claim_class[late_slot][j]              <= late_out_class[j];
          shadow_busy_class[late_slot][late_out_src[j]] <= late_out_class[j];
        end
      end
    end
  end

  // Claims that decide the conditional requests. Every claim made before a
  // snapshot is an older matching's, and those later than COND_WINDOW cycles
  // before it unmask. In flight, a late fill of an older matching unmasks,
  // and an early claim or the matching's own late fill drops the request if
  // it comes first. Only claims of the pair's own class count.
  localparam int unsigned RECENT = COND_WINDOW - 1;

  port_mask_t [RECENT-1:0] recent_claim;
  port_t [RECENT-1:0][NUM_PORTS-1:0] recent_src;
  class_t [RECENT-1:0][NUM_PORTS-1:0] recent_class;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      recent_claim <= '0;
    end else begin
      for (int unsigned a = RECENT - 1; a > 0; a--) begin
        recent_claim[a] <= recent_claim[a-1];
        recent_src[a]   <= recent_src[a-1];
        recent_class[a] <= recent_class[a-1];
      end
      recent_claim[0] <= (early_valid ? early_out_claim : '0) | (late_valid ? late_out_claim : '0);
      recent_src[0]   <= late_valid ? late_out_src : early_out_src;
      recent_class[0] <= late_valid ? late_out_class : early_out_class;
    end
  end

  logic open_unmasked;

  always_ff @(posedge clk) begin
    claimed_before <= shadow_claimed;
    shadow_cond_dropped_before <= shadow_dropped;
    open_unmasked <= 1'b0;
    /*verilator unroll_disable*/
    for (int unsigned k = 0; k < MAX_INFLIGHT; k++) begin
      logic [NUM_PORTS-1:0][NUM_PORTS-1:0] next_claimed;
      logic [NUM_PORTS-1:0][NUM_PORTS-1:0] next_dropped;
      logic opening;
      serial_t age;
      opening = take && number == INFLIGHT_W'(k);
      next_claimed = shadow_claimed[k];
      next_dropped = shadow_dropped[k];
      if (opening) begin
        next_claimed = '0;
        next_dropped = '0;
        /*verilator unroll_disable*/
        for (int unsigned a = 0; a < RECENT; a++) begin
          /*verilator unroll_disable*/
          for (int unsigned j = 0; j < NUM_PORTS; j++) begin
            if (recent_claim[a][j] && req_cond[recent_src[a][j]][j] &&
                req_class[recent_src[a][j]][j] == recent_class[a][j]) begin
              next_claimed[recent_src[a][j]][j] = 1'b1;
            end
          end
        end
        if (late_valid) begin
          /*verilator unroll_disable*/
          for (int unsigned j = 0; j < NUM_PORTS; j++) begin
            if (late_out_claim[j] && req_cond[late_out_src[j]][j] &&
                req_class[late_out_src[j]][j] == late_out_class[j]) begin
              next_claimed[late_out_src[j]][j] = 1'b1;
            end
          end
        end
      end else if (expect_hold_valid[k]) begin
        age = slot_serial[k] - slot_serial[late_slot];
        /*verilator unroll_disable*/
        for (int unsigned j = 0; j < NUM_PORTS; j++) begin
          port_t  src;
          class_t tclass;
          logic   hit;
          logic   older;
          src = late_valid ? late_out_src[j] : early_out_src[j];
          tclass = late_valid ? late_out_class[j] : early_out_class[j];
          hit    = ((late_valid && late_out_claim[j]) || (early_valid && early_out_claim[j])) &&
              shadow_cond[k][src][j] && shadow_class[k][src][j] == tclass;
          older = late_valid && age >= 1 && age < serial_t'(MAX_INFLIGHT);
          if (hit && older && !shadow_dropped[k][src][j]) begin
            next_claimed[src][j] = 1'b1;
          end
          if (hit && (early_valid || (late_valid && late_slot == INFLIGHT_W'(k))) &&
              !shadow_claimed[k][src][j]) begin
            next_dropped[src][j] = 1'b1;
          end
        end
      end
      if (opening && next_claimed != '0) begin
        open_unmasked <= 1'b1;
      end
      if (!rst_n) begin
        next_claimed = '0;
        next_dropped = '0;
      end
      shadow_claimed[k] <= next_claimed;
      shadow_dropped[k] <= next_dropped;
    end
  end

  // Cases for the coverage count: a request unmasked by a claim made before
  // its snapshot, and one dropped
  logic cond_open_at_snapshot;
  logic cond_dropped_now;

  always_comb begin
    cond_open_at_snapshot = 1'b0;
    cond_dropped_now      = 1'b0;
    cond_open_at_snapshot = open_unmasked;
    for (int unsigned k = 0; k < MAX_INFLIGHT; k++) begin
      if (expect_hold_valid[k] && (shadow_dropped[k] & ~shadow_cond_dropped_before[k]) != '0) begin
        cond_dropped_now = 1'b1;
      end
    end
  end

  cover_cond_open_at_snapshot :
  cover property (@(posedge clk) disable iff (!armed) cond_open_at_snapshot);

  cover_cond_dropped :
  cover property (@(posedge clk) disable iff (!armed) cond_dropped_now);

  // A dropped conditional request holds nothing
  logic dropped_held;

  always_comb begin
    dropped_held = 1'b0;
    for (int unsigned k = 0; k < MAX_INFLIGHT; k++) begin
      if (expect_hold_valid[k] && (hold[k] & shadow_dropped[k]) != '0) begin
        dropped_held = 1'b1;
      end
    end
  end

  cond_dropped_not_held :
  assert property (@(posedge clk) disable iff (!armed) !dropped_held)
  else $error("mcq_match_engine: a dropped conditional request still holds its pair");

  // Live masks: a request that was not clear is blocked while the matchings
  // one to seven numbers older that hold the pair in flight or have issued
  // it could take every cell its snapshot counted, taken as one or as two
  // for a count of two or more. We count whole pair masks rather than scan
  // the pairs one by one, because a scan of 65,536 steps a cycle at 32 ports
  // is slow to simulate.
  always_comb begin
    for (int unsigned k = 0; k < MAX_INFLIGHT; k++) begin
      logic [NUM_PORTS-1:0][NUM_PORTS-1:0] touched_one;
      logic [NUM_PORTS-1:0][NUM_PORTS-1:0] touched_two;
      touched_one = '0;
      touched_two = '0;
      for (int unsigned o = 0; o < MAX_INFLIGHT; o++) begin
        serial_t age_hold;
        serial_t age_record;
        age_hold   = slot_serial[k] - slot_serial[o];
        age_record = slot_serial[k] - record_serial[o];
        if (expect_hold_valid[o] && age_hold >= 1 && age_hold < serial_t'(MAX_INFLIGHT)) begin
          touched_two = touched_two | (touched_one & hold[o]);
          touched_one = touched_one | hold[o];
        end
        if (record_valid[o] && age_record >= 1 && age_record < serial_t'(MAX_INFLIGHT)) begin
          touched_two = touched_two | (touched_one & record[o]);
          touched_one = touched_one | record[o];
        end
      end
      blocked[k] = expect_hold_valid[k] ? shadow_thin[k] &
          ((shadow_many[k] & touched_two) | (~shadow_many[k] & touched_one)) : '0;
    end
  end

  // The completion pass keeps the mask of its load, and a conditional pair
  // stays masked there until an older claim. The load drops the requests
  // masked by an older hold, except conditional ones still waiting for their
  // claim, and the late-fill unicast step sees the kept conditional pairs
  // unmasked in its own cycle.
  always_ff @(posedge clk) begin
    if (due[OFFSET_LOAD]) begin
      shadow_open[due_slot[OFFSET_LOAD]] <= shadow_req[due_slot[OFFSET_LOAD]] &
          ~blocked_before[due_slot[OFFSET_LOAD]] &
          ~(shadow_cond[due_slot[OFFSET_LOAD]] & ~claimed_before[due_slot[OFFSET_LOAD]]);
      shadow_kept[due_slot[OFFSET_LOAD]] <= shadow_req[due_slot[OFFSET_LOAD]] &
          ~(blocked_before[due_slot[OFFSET_LOAD]] &
            ~(shadow_cond[due_slot[OFFSET_LOAD]] & ~claimed_before[due_slot[OFFSET_LOAD]]));
    end
    if (due[OFFSET_BUILD]) begin
      shadow_late_open[due_slot[OFFSET_BUILD]] <= shadow_cond[due_slot[OFFSET_BUILD]] &
          claimed_before[due_slot[OFFSET_BUILD]] & ~blocked_before[due_slot[OFFSET_BUILD]] &
          shadow_kept[due_slot[OFFSET_BUILD]];
    end
  end

  // Every step takes only pairs unmasked in the cycle before
  logic steps_unmasked;

  always_comb begin
    steps_unmasked = 1'b1;
    /*verilator unroll_disable*/
    for (int unsigned i = 0; i < NUM_PORTS; i++) begin
      if (start_in_set[i] && blocked_before[due_slot[OFFSET_START]][i][start_in_dest[i]]) begin
        steps_unmasked = 1'b0;
      end
      if (step_in_set[i] && blocked_before[due_slot[OFFSET_BUILD]][i][step_in_dest[i]]) begin
        steps_unmasked = 1'b0;
      end
    end
    for (int unsigned b = 0; b < BANKS; b++) begin
      /*verilator unroll_disable*/
      for (int unsigned i = 0; i < NUM_PORTS; i++) begin
        if (accept_active[b] && accept_in_set[b][i] &&
            blocked_before[{accept_index[b], 1'(b)}][i][accept_in_dest[b][i]]) begin
          steps_unmasked = 1'b0;
        end
        if (complete_active[b] && complete_in_set[b][i] &&
            blocked_before[{complete_index[b], 1'(b)}][i][complete_in_dest[b][i]]) begin
          steps_unmasked = 1'b0;
        end
      end
    end
  end

  step_unmasked :
  assert property (@(posedge clk) disable iff (!armed) steps_unmasked)
  else $error("mcq_match_engine: a step took a pair masked by an older matching");

  // A conditional pair is taken only once an older matching has claimed its
  // head for the output within the window, as recorded by the cycle before
  logic steps_after_claim;

  function automatic logic cond_open(logic [INFLIGHT_W-1:0] slot, int unsigned i, port_t j);
    return !shadow_cond[slot][i][j] || claimed_before[slot][i][j];
  endfunction

  always_comb begin
    steps_after_claim = 1'b1;
    /*verilator unroll_disable*/
    for (int unsigned i = 0; i < NUM_PORTS; i++) begin
      if (start_in_set[i] && !cond_open(due_slot[OFFSET_START], i, start_in_dest[i])) begin
        steps_after_claim = 1'b0;
      end
      if (step_in_set[i] && (!due[OFFSET_BUILD] ||
                             !shadow_cond[due_slot[OFFSET_BUILD]][i][step_in_dest[i]] ||
                             !claimed_before[due_slot[OFFSET_BUILD]][i][step_in_dest[i]])) begin
        steps_after_claim = 1'b0;
      end
      for (int unsigned b = 0; b < BANKS; b++) begin
        if (accept_active[b] && accept_in_set[b][i] && !cond_open(
                {accept_index[b], 1'(b)}, i, accept_in_dest[b][i]
            )) begin
          steps_after_claim = 1'b0;
        end
        if (complete_active[b] && complete_in_set[b][i] && !cond_open(
                {complete_index[b], 1'(b)}, i, complete_in_dest[b][i]
            )) begin
          steps_after_claim = 1'b0;
        end
      end
    end
  end

  cond_taken_after_claim :
  assert property (@(posedge clk) disable iff (!armed) steps_after_claim)
  else $error("mcq_match_engine: a conditional pair taken without an older claim in the window");

  late_step_one_to_one :
  assert property (@(posedge clk) disable iff (!armed) $countones(
      step_in_set
  ) == $countones(
      step_out_set
  ))
  else $error("mcq_match_engine: the late-fill unicast step shares a port");

  // The issue build merges the step's pairs with the slot's matches by OR
  late_step_free_inputs :
  assert property (@(posedge clk) disable iff (!armed)
    (step_in_set & (issue_uc_valid | issue_mc_busy)) == '0)
  else $error("mcq_match_engine: the late-fill unicast step took a matched input");

  // Cases for the coverage count: a conditional pair issued, one withdrawn
  // with both ends free, and the late-fill unicast step in use
  logic cond_issued;
  logic cond_withdrawn;

  always_comb begin
    cond_issued    = 1'b0;
    cond_withdrawn = 1'b0;
    /*verilator unroll_disable*/
    for (int unsigned i = 0; i < NUM_PORTS; i++) begin
      if (by_input[i].valid && !by_input[i].mcast &&
          shadow_cond[issue_slot][i][by_input[i].dest]) begin
        cond_issued = 1'b1;
      end
      /*verilator unroll_disable*/
      for (int unsigned j = 0; j < NUM_PORTS; j++) begin
        if (shadow_cond[issue_slot][i][j] && !shadow_late_open[issue_slot][i][j] &&
            !by_input[i].valid && !by_output[j].valid) begin
          cond_withdrawn = 1'b1;
        end
      end
    end
  end

  cover_cond_granted :
  cover property (@(posedge clk) disable iff (!armed) issue_valid && cond_issued);

  cover_cond_withdrawn :
  cover property (@(posedge clk) disable iff (!armed) issue_valid && cond_withdrawn);

  cover_late_step_used :
  cover property (@(posedge clk) disable iff (!armed) step_in_set != '0);

  // Issue against the records
  logic issue_pairs_requested;
  logic issue_views_agree;
  logic issue_claims_kept;
  logic issue_maximal;
  logic issue_pairs_held;
  port_mask_t output_busy;

  always_comb begin
    issue_pairs_requested = 1'b1;
    issue_views_agree     = 1'b1;
    issue_claims_kept     = 1'b1;
    issue_maximal         = 1'b1;
    issue_pairs_held      = 1'b1;
    for (int unsigned j = 0; j < NUM_PORTS; j++) begin
      output_busy[j] = by_output[j].valid;
    end
    /*verilator unroll_disable*/
    for (int unsigned i = 0; i < NUM_PORTS; i++) begin
      if (by_input[i].valid && !by_input[i].mcast) begin
        if (!shadow_req[issue_slot][i][by_input[i].dest] ||
            !(shadow_open[issue_slot][i][by_input[i].dest] ||
              shadow_late_open[issue_slot][i][by_input[i].dest]) ||
            by_input[i].tclass != shadow_class[issue_slot][i][by_input[i].dest]) begin
          issue_pairs_requested = 1'b0;
        end
        if (!by_output[by_input[i].dest].valid || by_output[by_input[i].dest].mcast ||
            by_output[by_input[i].dest].src != port_t'(i) ||
            by_output[by_input[i].dest].tclass != by_input[i].tclass) begin
          issue_views_agree = 1'b0;
        end
        if (!hold[issue_slot][i][by_input[i].dest] ||
            !hold_firm[issue_slot][i][by_input[i].dest]) begin
          issue_pairs_held = 1'b0;
        end
      end
      if (shadow_busy[issue_slot][i]) begin
        if (!by_input[i].valid || !by_input[i].mcast ||
            by_input[i].tclass != shadow_busy_class[issue_slot][i]) begin
          issue_claims_kept = 1'b0;
        end
      end else if (by_input[i].valid && by_input[i].mcast) begin
        issue_claims_kept = 1'b0;
      end
    end
    /*verilator unroll_disable*/
    for (int unsigned j = 0; j < NUM_PORTS; j++) begin
      if (shadow_claim[issue_slot][j]) begin
        if (!by_output[j].valid || !by_output[j].mcast ||
            by_output[j].src != shadow_src[issue_slot][j] ||
            by_output[j].tclass != shadow_claim_class[issue_slot][j]) begin
          issue_claims_kept = 1'b0;
        end
      end else if (by_output[j].valid) begin
        if (by_output[j].mcast || !by_input[by_output[j].src].valid ||
            by_input[by_output[j].src].mcast ||
            by_input[by_output[j].src].dest != port_t'(j)) begin
          issue_views_agree = 1'b0;
        end
      end
    end
    /*verilator unroll_disable*/
    for (int unsigned i = 0; i < NUM_PORTS; i++) begin
      port_mask_t issued_to;
      issued_to = '0;
      if (by_input[i].valid && !by_input[i].mcast) begin
        issued_to[by_input[i].dest] = 1'b1;
      end
      if (!by_input[i].valid &&
          ((shadow_open[issue_slot][i] | shadow_late_open[issue_slot][i]) & ~output_busy) != '0) begin
        issue_maximal = 1'b0;
      end
      if ((hold_firm[issue_slot][i] & ~issued_to) != '0) begin
        issue_pairs_held = 1'b0;
      end
    end
  end

  issue_on_time :
  assert property (@(posedge clk) disable iff (!armed) issue_valid == due[MATCH_LATENCY])
  else
    $error(
        "mcq_match_engine: issue.valid %0b, snapshot %0d cycles ago %0b",
        issue_valid,
        MATCH_LATENCY,
        due[MATCH_LATENCY]
    );

  issue_phase :
  assert property (@(posedge clk) disable iff (!armed)
    issue_valid |-> phase == (issue_plane ? ISSUE_PHASE_B : ISSUE_PHASE_A))
  else $error("mcq_match_engine: plane %0b issued on phase %0d", issue_plane, phase);

  issue_planes_alternate :
  assert property (@(posedge clk) disable iff (!armed)
    issue_valid && issued_two_ago |-> issue_plane != plane_two_ago)
  else $error("mcq_match_engine: two consecutive matchings on plane %0b", issue_plane);

  issue_idle :
  assert property (@(posedge clk) disable iff (!armed)
    !issue_valid |-> by_output == '0 && by_input == '0)
  else $error("mcq_match_engine: issue entries without issue.valid");

  issue_requested :
  assert property (@(posedge clk) disable iff (!armed) issue_valid |-> issue_pairs_requested)
  else
    $error(
        "mcq_match_engine: slot %0d issued a pair that is not a request of its snapshot", issue_slot
    );

  issue_one_to_one :
  assert property (@(posedge clk) disable iff (!armed) issue_valid |-> issue_views_agree)
  else $error("mcq_match_engine: slot %0d uses a port twice or its views disagree", issue_slot);

  issue_multicast :
  assert property (@(posedge clk) disable iff (!armed) issue_valid |-> issue_claims_kept)
  else $error("mcq_match_engine: slot %0d issue differs from its multicast claims", issue_slot);

  issue_maximality :
  assert property (@(posedge clk) disable iff (!armed) issue_valid |-> issue_maximal)
  else $error("mcq_match_engine: slot %0d left a request with both ends free", issue_slot);

  issue_held :
  assert property (@(posedge clk) disable iff (!armed) issue_valid |-> issue_pairs_held)
  else $error("mcq_match_engine: slot %0d issued a pair it does not hold", issue_slot);

  // Snapshots and stage handshakes
  snapshot_even :
  assert property (@(posedge clk) disable iff (!armed) snap_valid |-> !phase[0])
  else $error("mcq_match_engine: snapshot on odd phase %0d", phase);

  early_on_time :
  assert property (@(posedge clk) disable iff (!armed)
    early_valid == due[OFFSET_EARLY] && (!early_valid || early_slot == due_slot[OFFSET_EARLY]))
  else $error("mcq_match_engine: early allocation out of step");

  late_on_time :
  assert property (@(posedge clk) disable iff (!armed)
    late_valid == due[OFFSET_LATE] && (!late_valid || late_slot == due_slot[OFFSET_LATE]))
  else $error("mcq_match_engine: late fill out of step");

  early_late_parity :
  assert property (@(posedge clk) disable iff (!armed)
    (!early_valid || phase[0]) && (!late_valid || !phase[0]))
  else $error("mcq_match_engine: early allocation or late fill on the wrong parity");

  // Holds
  logic holds_in_snapshot;
  logic holds_shrink;
  logic hold_classes;

  always_comb begin
    holds_in_snapshot = 1'b1;
    holds_shrink      = 1'b1;
    hold_classes      = 1'b1;
    for (int unsigned k = 0; k < MAX_INFLIGHT; k++) begin
      if (!hold_valid[k] && hold[k] != '0) begin
        holds_in_snapshot = 1'b0;
      end
      if (hold_valid[k] && (hold[k] & ~shadow_req[k]) != '0) begin
        holds_in_snapshot = 1'b0;
      end
      if ((hold_firm[k] & ~hold[k]) != '0) begin
        holds_in_snapshot = 1'b0;
      end
      if (hold_valid[k] && last_hold_valid[k] && (hold[k] & ~last_hold[k]) != '0) begin
        holds_shrink = 1'b0;
      end
      if (hold_valid[k] && hold_class[k] != shadow_class[k]) begin
        hold_classes = 1'b0;
      end
    end
  end

  hold_valid_span :
  assert property (@(posedge clk) disable iff (!armed) hold_valid == expect_hold_valid)
  else $error("mcq_match_engine: hold_valid %b, expected %b", hold_valid, expect_hold_valid);

  hold_within_snapshot :
  assert property (@(posedge clk) disable iff (!armed) holds_in_snapshot)
  else $error("mcq_match_engine: a hold outside its snapshot or its flight");

  hold_only_shrinks :
  assert property (@(posedge clk) disable iff (!armed) holds_shrink)
  else $error("mcq_match_engine: a hold grew during its flight");

  hold_class_kept :
  assert property (@(posedge clk) disable iff (!armed) hold_classes)
  else $error("mcq_match_engine: hold_class differs from the snapshot");

  // The hold outputs are loaded from the next slot state, so in every cycle
  // they must equal the holds of the present one
  holds_registered :
  assert property (@(posedge clk) disable iff (!armed)
    hold_valid == state_in_flight && hold == state_held && hold_firm == state_held_firm)
  else $error("mcq_match_engine: hold outputs differ from the holds of the slot state");

  // Multicast replies: an input is busy exactly when it claims, all claims
  // of one input carry one class, and late claims take free ports only
  logic early_reply_ok;
  logic late_reply_ok;

  // One pass over the outputs, with the state of each source input kept by
  // index, stands for a scan of every input against every output
  port_mask_t has_early;
  port_mask_t has_late;
  class_t [NUM_PORTS-1:0] early_first;
  class_t [NUM_PORTS-1:0] late_first;

  always_comb begin
    early_reply_ok = 1'b1;
    late_reply_ok  = 1'b1;
    has_early      = '0;
    has_late       = '0;
    early_first    = '0;
    late_first     = shadow_busy_class[late_slot];
    /*verilator unroll_disable*/
    for (int unsigned j = 0; j < NUM_PORTS; j++) begin
      if (early_out_claim[j]) begin
        if (has_early[early_out_src[j]] && early_out_class[j] != early_first[early_out_src[j]]) begin
          early_reply_ok = 1'b0;
        end
        has_early[early_out_src[j]]   = 1'b1;
        early_first[early_out_src[j]] = early_out_class[j];
      end
      if (late_out_claim[j]) begin
        if ((has_late[late_out_src[j]] || shadow_busy[late_slot][late_out_src[j]]) &&
            late_out_class[j] != late_first[late_out_src[j]]) begin
          late_reply_ok = 1'b0;
        end
        if (!late_in_busy[late_out_src[j]]) begin
          late_reply_ok = 1'b0;
        end
        has_late[late_out_src[j]]   = 1'b1;
        late_first[late_out_src[j]] = late_out_class[j];
      end
      if (late_out_claim[j] && !late_out_free[j]) begin
        late_reply_ok = 1'b0;
      end
    end
    /*verilator unroll_disable*/
    for (int unsigned i = 0; i < NUM_PORTS; i++) begin
      if (early_in_busy[i] != has_early[i]) begin
        early_reply_ok = 1'b0;
      end
      if (late_in_busy[i] && !has_late[i] && !shadow_busy[late_slot][i]) begin
        late_reply_ok = 1'b0;
      end
      if (late_in_busy[i] && !late_in_free[i] && !shadow_busy[late_slot][i]) begin
        late_reply_ok = 1'b0;
      end
    end
  end

  early_reply :
  assert property (@(posedge clk) disable iff (!armed) early_valid |-> early_reply_ok)
  else
    $error("mcq_match_engine: early claims without a busy input, or a busy input without claims");

  late_reply :
  assert property (@(posedge clk) disable iff (!armed) late_valid |-> late_reply_ok)
  else $error("mcq_match_engine: late claims on ports that are not free");

  // One arbitration step per arbiter and cycle: each bank serves one grant
  // step, one accept step and one completion block at most
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    logic [MAX_STEPS-1:0] grant_users;
    logic [MAX_STEPS-1:0] accept_users;
    logic [MAX_STEPS-1:0] complete_users;

    always_comb begin
      grant_users    = '0;
      accept_users   = '0;
      complete_users = '0;
      for (int unsigned d = 1; d <= MATCH_LATENCY; d++) begin
        if (stage_valid[d] && stage_number[d][0] == 1'(b)) begin
          if (d >= OFFSET_GRANT && d < OFFSET_GRANT + ITER_MAX) begin
            grant_users[d] = 1'b1;
          end
          if (d > OFFSET_GRANT && d <= OFFSET_GRANT + ITER_MAX) begin
            accept_users[d] = 1'b1;
          end
          if (d > OFFSET_GRANT + ITER_MAX && d <= OFFSET_GRANT + ITER_MAX + BLOCKS) begin
            complete_users[d] = 1'b1;
          end
        end
      end
    end

    bank_one_step :
    assert property (@(posedge clk) disable iff (!armed) $onehot0(
        grant_users
    ) && $onehot0(
        accept_users
    ) && $onehot0(
        complete_users
    ))
    else $error("mcq_match_engine: bank %0d serves two matchings in one step", b);

    pointers_on_first_accept :
    assert property (@(posedge clk) disable iff (!armed)
      (grant_ptr_write[b] != '0 || accept_ptr_write[b] != '0) |->
          accept_first[b] && accept_active[b])
    else $error("mcq_match_engine: bank %0d moved a pointer outside iteration 1", b);

    accept_one_to_one :
    assert property (@(posedge clk) disable iff (!armed) $countones(
        accept_in_set[b]
    ) == $countones(
        accept_out_set[b]
    ) && (accept_out_set[b] & accept_out_matched[b]) == '0)
    else $error("mcq_match_engine: bank %0d accept step took a matched or shared output", b);

    complete_free_only :
    assert property (@(posedge clk) disable iff (!armed) $countones(
        complete_in_set[b]
    ) == $countones(
        complete_out_set[b]
    ) && (complete_in_set[b] & complete_in_matched[b]) == '0 &&
        (complete_out_set[b] & complete_out_matched[b]) == '0)
    else $error("mcq_match_engine: bank %0d completion took a matched port", b);
  end

  // The starter matches only free ports one to one, only in its stage, and
  // only requests of the snapshot
  logic start_requested;

  always_comb begin
    start_requested = 1'b1;
    /*verilator unroll_disable*/
    for (int unsigned i = 0; i < NUM_PORTS; i++) begin
      if (start_in_set[i] && !shadow_req[due_slot[OFFSET_START]][i][start_in_dest[i]]) begin
        start_requested = 1'b0;
      end
    end
  end

  start_one_to_one :
  assert property (@(posedge clk) disable iff (!armed) $countones(
      start_in_set
  ) == $countones(
      start_out_set
  ) && (start_in_set & start_in_matched) == '0 && (start_out_set & start_out_matched) == '0)
  else $error("mcq_match_engine: the starter took a matched or shared port");

  start_in_stage :
  assert property (@(posedge clk) disable iff (!armed)
    (start_in_set != '0) |-> start_active && due[OFFSET_START] && start_requested)
  else $error("mcq_match_engine: starter match outside its stage or its snapshot");

  // Starter draw: each input proposes at most one pair, a request of its
  // snapshot, and never a conditional pair that no claim of its input and
  // output (in any class) in the window before the snapshot can have unmasked
  logic [MAX_INFLIGHT-1:0][NUM_PORTS-1:0][NUM_PORTS-1:0] shadow_weighted;
  logic proposals_weighted;

  always_ff @(posedge clk) begin
    if (take) begin
      /*verilator unroll_disable*/
      for (int unsigned i = 0; i < NUM_PORTS; i++) begin
        /*verilator unroll_disable*/
        for (int unsigned j = 0; j < NUM_PORTS; j++) begin
          logic seen;
          seen = 1'b0;
          for (int unsigned a = 0; a < RECENT; a++) begin
            if (recent_claim[a][j] && recent_src[a][j] == port_t'(i)) begin
              seen = 1'b1;
            end
          end
          shadow_weighted[number][i][j] <= req[i][j] && !(req_cond[i][j] && !seen);
        end
      end
    end
  end

  always_comb begin
    proposals_weighted = 1'b1;
    /*verilator unroll_disable*/
    for (int unsigned i = 0; i < NUM_PORTS; i++) begin
      if (!$onehot0(
              start_proposal[i]
          ) || (start_proposal[i] & ~shadow_weighted[due_slot[OFFSET_START]][i]) != '0) begin
        proposals_weighted = 1'b0;
      end
    end
  end

  start_draw_weighted :
  assert property (@(posedge clk) disable iff (!armed) due[OFFSET_START] |-> proposals_weighted)
  else $error("mcq_match_engine: the starter proposed a pair outside its weighted requests");

  // Every stage writes the state of its own slot, so two matchings in flight
  // must never share one
  logic slots_distinct;

  always_comb begin
    slots_distinct = 1'b1;
    for (int unsigned d = 1; d <= MATCH_LATENCY; d++) begin
      for (int unsigned e = d + 1; e <= MATCH_LATENCY; e++) begin
        if (stage_valid[d] && stage_valid[e] &&
            stage_number[d][INFLIGHT_W-1:0] == stage_number[e][INFLIGHT_W-1:0]) begin
          slots_distinct = 1'b0;
        end
      end
    end
  end

  slot_per_matching :
  assert property (@(posedge clk) disable iff (!armed) slots_distinct)
  else $error("mcq_match_engine: two matchings in flight share a slot");

  pointer_writer_single :
  assert property (@(posedge clk) disable iff (!armed)
    ((grant_ptr_write[0] | accept_ptr_write[0]) == '0) ||
        ((grant_ptr_write[1] | accept_ptr_write[1]) == '0))
  else $error("mcq_match_engine: both banks moved pointers in one cycle");

  complete_needs_run :
  assert property (@(posedge clk) disable iff (!armed)
    (complete_active[0] || complete_in_set[0] == '0) &&
        (complete_active[1] || complete_in_set[1] == '0))
  else $error("mcq_match_engine: completion matched while idle");

  // One VOQ in both matchings of a slot
  issue_in_t [NUM_PORTS-1:0] plane_a_input;
  logic                      plane_a_seen;
  logic                      slot_voq_twice;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      plane_a_seen <= 1'b0;
    end else if (issue_valid) begin
      plane_a_seen <= !issue_plane;
    end
    if (issue_valid && !issue_plane) plane_a_input <= by_input;
  end

  always_comb begin
    slot_voq_twice = 1'b0;
    for (int i = 0; i < NUM_PORTS; i++) begin
      if (issue_valid && issue_plane && plane_a_seen && by_input[i].valid && !by_input[i].mcast &&
          plane_a_input[i].valid && !plane_a_input[i].mcast &&
          plane_a_input[i].dest == by_input[i].dest && plane_a_input[i].tclass == by_input[i].tclass) begin
        slot_voq_twice = 1'b1;
      end
    end
  end

  cover_slot_both_matchings_one_voq :
  cover property (@(posedge clk) disable iff (!armed) slot_voq_twice);

endmodule
