// Inductive harness of mcq_match_engine. It keeps its own copy of every
// snapshot by slot and checks each issued matching against it, with the
// invariants that make the properties hold for every cycle after reset.
module mcq_match_stage_formal
  import mcq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Request aggregation side
    input logic                                          snap_valid,
    input logic         [  NUM_PORTS-1:0][NUM_PORTS-1:0] req,
    input class_t       [  NUM_PORTS-1:0][NUM_PORTS-1:0] req_class,
    input level_t       [  NUM_PORTS-1:0][NUM_PORTS-1:0] req_level,
    input sched_count_t [  NUM_PORTS-1:0][NUM_PORTS-1:0] req_count,
    input logic         [  NUM_PORTS-1:0][NUM_PORTS-1:0] req_clear,
    input logic         [  NUM_PORTS-1:0][NUM_PORTS-1:0] req_cond,
    input global_cfg_t                                   glb,
    input class_cfg_t   [NUM_CLASSES-1:0]                cls,
    input port_cfg_t    [  NUM_PORTS-1:0]                port,
    input port_mask_t                                    port_up,

    // Multicast scheduler side
    input port_mask_t                 early_in_busy,
    input port_mask_t                 early_out_claim,
    input port_t      [NUM_PORTS-1:0] early_out_src,
    input class_t     [NUM_PORTS-1:0] early_out_class,
    input port_mask_t                 late_in_busy,
    input port_mask_t                 late_out_claim,
    input port_t      [NUM_PORTS-1:0] late_out_src,
    input class_t     [NUM_PORTS-1:0] late_out_class
);

  typedef logic [NUM_PORTS-1:0][NUM_PORTS-1:0] matrix_t;
  typedef logic [INFLIGHT_W-1:0] slot_t;

  // Stages of the engine, counted from the snapshot
  localparam int unsigned STAGE_LOAD = 7;
  localparam int unsigned STAGE_COMPLETE = STAGE_LOAD + 1;
  localparam int unsigned BLOCKS = 4;
  localparam int unsigned STAGES = 14;
  localparam int unsigned STAGE_BUILD = 13;

  // Late fills of older matchings land at stage 12 - 2 d of a matching d
  // numbers older, from d = 1 to 5 (d = 6 comes with the snapshot). The
  // first three land after the completion load.
  localparam int unsigned UNMASK_SOURCES = 5;
  localparam int unsigned LATE_SOURCES = 3;
  localparam int unsigned WINDOW = 8;
  localparam int unsigned LATE_LANE = 3;

  mcq_cfg_if cfg ();
  mcq_snapshot_if snapshot ();
  mcq_mcast_if mcast ();
  mcq_issue_if issue ();

  phase_t phase;

  assign cfg.glb               = glb;
  assign cfg.cls               = cls;
  assign cfg.port              = port;
  assign cfg.port_up           = port_up;

  assign snapshot.snap_valid   = snap_valid;
  assign snapshot.req          = req;
  assign snapshot.req_class    = req_class;
  assign snapshot.req_level    = req_level;
  assign snapshot.req_count    = req_count;
  assign snapshot.req_clear    = req_clear;
  assign snapshot.req_cond     = req_cond;

  assign mcast.early_in_busy   = early_in_busy;
  assign mcast.early_out_claim = early_out_claim;
  assign mcast.early_out_src   = early_out_src;
  assign mcast.early_out_class = early_out_class;
  assign mcast.late_in_busy    = late_in_busy;
  assign mcast.late_out_claim  = late_out_claim;
  assign mcast.late_out_src    = late_out_src;
  assign mcast.late_out_class  = late_out_class;

  mcq_match_engine u_engine (
      .clk     (clk),
      .rst_n   (rst_n),
      .phase   (phase),
      .cfg     (cfg),
      .snapshot(snapshot),
      .mcast   (mcast),
      .issue   (issue)
  );

  // Reset in the first cycle, and again whenever the solver likes
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  assume_first_cycle_reset :
  assume property (@(posedge clk) started || !rst_n);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase <= '0;
    end else begin
      phase <= phase + 1'b1;
    end
  end

  assume_snapshot_even :
  assume property (@(posedge clk) !snap_valid || !phase[0]);

  assume_cond_requested :
  assume property (@(posedge clk) !snap_valid || (req_cond & ~req) == '0);

  // Our own matching numbers and snapshot copies, by slot
  slot_t                                                    number;
  logic    [MAX_INFLIGHT-1:0]                               copy_valid;
  matrix_t [MAX_INFLIGHT-1:0]                               copy_req;
  matrix_t [MAX_INFLIGHT-1:0]                               copy_clear;
  matrix_t [MAX_INFLIGHT-1:0]                               copy_cond;
  matrix_t [MAX_INFLIGHT-1:0]                               copy_many;
  class_t  [MAX_INFLIGHT-1:0][NUM_PORTS-1:0][NUM_PORTS-1:0] copy_class;
  matrix_t [MAX_INFLIGHT-1:0]                               loaded;
  matrix_t [MAX_INFLIGHT-1:0]                               kept;
  matrix_t [MAX_INFLIGHT-1:0]                               late_block;
  slot_t                                                    issue_slot;
  slot_t                                                    load_slot;
  logic                                                     load_now;

  // Slot k holds the matching (number - k) mod 8 numbers back, which is at
  // stage 2 (number - k) on an even phase and one less on an odd one, and
  // slot number is being opened.
  logic    [MAX_INFLIGHT-1:0][          4:0]                slot_stage;

  always_comb begin
    for (int unsigned k = 0; k < MAX_INFLIGHT; k++) begin
      slot_t distance;
      distance      = number - slot_t'(k);
      slot_stage[k] = 5'(2 * 32'(distance)) - 5'(phase[0]);
    end
  end

  // Pairs each matching issued, kept by slot until the slot issues again,
  // and the holds and records of the cycle before, which the masks use
  logic    [             3:0] since_reset;
  matrix_t [MAX_INFLIGHT-1:0] issue_rec;
  matrix_t [MAX_INFLIGHT-1:0] hold_seen;
  matrix_t [MAX_INFLIGHT-1:0] firm_seen;
  matrix_t [MAX_INFLIGHT-1:0] issued_seen;
  matrix_t                    issue_pairs;

  always_comb begin
    issue_pairs = '0;
    for (int unsigned i = 0; i < NUM_PORTS; i++) begin
      if (issue.valid && issue.by_input[i].valid && !issue.by_input[i].mcast) begin
        issue_pairs[i][issue.by_input[i].dest] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_reset <= '0;
      issue_rec   <= '0;
    end else begin
      if (since_reset != 4'hf) begin
        since_reset <= since_reset + 1'b1;
      end
      if (!phase[0]) begin
        issue_rec[number+slot_t'(1)] <= issue_pairs;
      end
    end
    hold_seen   <= snapshot.hold;
    firm_seen   <= snapshot.hold_firm;
    issued_seen <= issue_rec;
  end

  // Masks of the older holds by the rule of the interface: a request that
  // was not clear is masked once the older matchings that held it in flight
  // in the cycle before, or have issued it since the snapshot, reach the
  // cells its snapshot counted, one or two. Lane l serves the slot at stage
  // 2 + 2 l on an even phase and one more on an odd one, and the late lane
  // the slot at stage 12 or 13, for its conditional requests only.
  matrix_t [LATE_LANE:0] mask_expected;
  matrix_t [LATE_LANE:0] mask_seen;

  // The last mask lane's ordinary requests that the older matches and
  // issues alone mask are spent: they hold nothing while the lane serves
  // them, and the load drops them
  localparam int unsigned SPENT_LANE = LATE_LANE - 1;
  matrix_t spent_expected;
  slot_t   spent_slot;

  always_ff @(posedge clk) begin
    mask_seen <= mask_expected;
  end

  always_comb begin
    for (int unsigned l = 0; l <= LATE_LANE; l++) begin
      int unsigned stage;
      slot_t       slot;
      matrix_t     taken_one;
      matrix_t     taken_two;
      stage     = ((l == LATE_LANE) ? 12 : 2 + 2 * l) + 32'(phase[0]);
      slot      = number - slot_t'((stage + 1) / 2);
      taken_one = '0;
      taken_two = '0;
      for (int unsigned d = 1; d < MAX_INFLIGHT; d++) begin
        matrix_t takes;
        takes     = (stage - 1 + 2 * d <= STAGES) ? hold_seen[slot-slot_t'(d)] :
            issued_seen[slot-slot_t'(d)];
        taken_two = taken_two | (taken_one & takes);
        taken_one = taken_one | takes;
      end
      mask_expected[l] = copy_req[slot] & ~copy_clear[slot] &
          ((copy_many[slot] & taken_two) | (~copy_many[slot] & taken_one));
      if (l == LATE_LANE) begin
        mask_expected[l] = mask_expected[l] & copy_cond[slot];
      end
    end
  end

  always_comb begin
    int unsigned stage;
    matrix_t     firm_one;
    matrix_t     firm_two;
    stage      = 2 + 2 * SPENT_LANE + 32'(phase[0]);
    spent_slot = number - slot_t'((stage + 1) / 2);
    firm_one   = '0;
    firm_two   = '0;
    for (int unsigned d = 1; d < MAX_INFLIGHT; d++) begin
      matrix_t takes;
      takes    = (stage - 1 + 2 * d <= STAGES) ? firm_seen[spent_slot-slot_t'(d)] :
          issued_seen[spent_slot-slot_t'(d)];
      firm_two = firm_two | (firm_one & takes);
      firm_one = firm_one | takes;
    end
    spent_expected = copy_req[spent_slot] & ~copy_clear[spent_slot] & ~copy_cond[spent_slot] &
        ((copy_many[spent_slot] & firm_two) | (~copy_many[spent_slot] & firm_one));
  end

  // Claims of the multicast side in this cycle and the last seven
  port_mask_t                                claim_now;
  port_t      [NUM_PORTS-1:0]                claim_src;
  class_t     [NUM_PORTS-1:0]                claim_class;
  port_mask_t [   WINDOW-2:0]                past_claim;
  port_t      [   WINDOW-2:0][NUM_PORTS-1:0] past_src;
  class_t     [   WINDOW-2:0][NUM_PORTS-1:0] past_class;

  always_comb begin
    for (int unsigned j = 0; j < NUM_PORTS; j++) begin
      claim_now[j]   = (mcast.early_valid && early_out_claim[j]) ||
          (mcast.late_valid && late_out_claim[j]);
      claim_src[j] = mcast.late_valid ? late_out_src[j] : early_out_src[j];
      claim_class[j] = mcast.late_valid ? late_out_class[j] : early_out_class[j];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      past_claim <= '0;
    end else begin
      past_claim <= {past_claim[WINDOW-3:0], claim_now};
    end
    past_src   <= {past_src[WINDOW-3:0], claim_src};
    past_class <= {past_class[WINDOW-3:0], claim_class};
  end

  // Conditional requests of each slot: those unmasked at the snapshot by a
  // claim of the window, those unmasked later by the late fill of the
  // matching d numbers older, and those dropped by an early claim or the
  // matching's own late fill before any unmask
  matrix_t [MAX_INFLIGHT-1:0]                   cond_open;
  matrix_t [MAX_INFLIGHT-1:0][UNMASK_SOURCES:1] cond_unmask;
  matrix_t [MAX_INFLIGHT-1:0]                   cond_dropped;
  matrix_t [MAX_INFLIGHT-1:0]                   cond_unmasked;
  matrix_t [MAX_INFLIGHT-1:0]                   cond_view;
  matrix_t [MAX_INFLIGHT-1:0]                   cond_view_before;
  matrix_t                                      open_hit;

  // What a step of slot k at stage s may take: the claims of the late fills
  // that landed by stage s - 2, because the masks are a cycle old
  function automatic matrix_t view_at(int unsigned k, int unsigned stage);
    matrix_t seen;
    seen = cond_open[k];
    for (int unsigned d = 1; d <= UNMASK_SOURCES; d++) begin
      if (14 - 2 * d <= stage) begin
        seen = seen | cond_unmask[k][d];
      end
    end
    return seen;
  endfunction

  always_comb begin
    for (int unsigned k = 0; k < MAX_INFLIGHT; k++) begin
      cond_unmasked[k] = cond_open[k];
      for (int unsigned d = 1; d <= UNMASK_SOURCES; d++) begin
        cond_unmasked[k] = cond_unmasked[k] | cond_unmask[k][d];
      end
      cond_view[k]        = view_at(k, 32'(slot_stage[k]));
      cond_view_before[k] = view_at(k, 32'(slot_stage[k]) - 1);
    end
    for (int unsigned i = 0; i < NUM_PORTS; i++) begin
      for (int unsigned j = 0; j < NUM_PORTS; j++) begin
        open_hit[i][j] = mcast.late_valid && late_out_claim[j] && late_out_src[j] == port_t'(i) &&
            late_out_class[j] == req_class[i][j];
        for (int unsigned a = 0; a < WINDOW - 1; a++) begin
          if (past_claim[a][j] && past_src[a][j] == port_t'(i) && past_class[a][j] == req_class[i][j]) begin
            open_hit[i][j] = 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      for (int unsigned k = 0; k < MAX_INFLIGHT; k++) begin
        matrix_t hit;
        hit = '0;
        for (int unsigned i = 0; i < NUM_PORTS; i++) begin
          for (int unsigned j = 0; j < NUM_PORTS; j++) begin
            hit[i][j] = copy_cond[k][i][j] && claim_now[j] && claim_src[j] == port_t'(i) &&
                claim_class[j] == copy_class[k][i][j];
          end
        end
        if (!phase[0] && snap_valid && slot_t'(k) == number) begin
          cond_open[k]    <= req_cond & open_hit;
          cond_unmask[k]  <= '0;
          cond_dropped[k] <= '0;
        end else if (mcast.late_valid && !phase[0] && slot_stage[k] >= 2 && slot_stage[k] <= 10) begin
          cond_unmask[k][(12-32'(slot_stage[k]))/2] <= hit & ~cond_dropped[k];
        end else if ((mcast.late_valid && !phase[0] && slot_stage[k] == 12) || mcast.early_valid) begin
          cond_dropped[k] <= cond_dropped[k] | (hit & ~cond_unmasked[k]);
        end
      end
    end
  end

  // A snapshot on an even phase issues 14 cycles later, seven numbers on,
  // and reaches the completion load 7 cycles later, four numbers on
  assign issue_slot = number + slot_t'(1);
  assign load_slot  = number + slot_t'(4);
  assign load_now   = phase[0] && copy_valid[load_slot];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      number     <= '0;
      copy_valid <= '0;
    end else if (!phase[0]) begin
      number             <= number + 1'b1;
      copy_valid[number] <= snap_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && !phase[0] && snap_valid) begin
      copy_req[number]   <= req;
      copy_clear[number] <= req_clear;
      copy_cond[number]  <= req_cond;
      for (int unsigned i = 0; i < NUM_PORTS; i++) begin
        for (int unsigned j = 0; j < NUM_PORTS; j++) begin
          copy_many[number][i][j] <= req_count[i][j] > sched_count_t'(1);
        end
      end
      copy_class[number] <= req_class;
    end
    if (rst_n && load_now) begin
      loaded[load_slot] <= copy_req[load_slot] & ~mask_expected[LATE_LANE-1] &
          ~(copy_cond[load_slot] & ~cond_view[load_slot]);
      kept[load_slot] <= copy_req[load_slot] &
          ~(mask_expected[LATE_LANE-1] & ~(copy_cond[load_slot] & ~cond_view[load_slot]));
    end
    if (rst_n && phase[0] && copy_valid[issue_slot]) begin
      late_block[issue_slot] <= mask_expected[LATE_LANE];
    end
  end

  // Multicast replies recorded per slot: busy inputs with their class, and
  // claimed outputs with their source and class
  port_mask_t [MAX_INFLIGHT-1:0]                rec_busy;
  class_t     [MAX_INFLIGHT-1:0][NUM_PORTS-1:0] rec_busy_class;
  port_mask_t [MAX_INFLIGHT-1:0]                rec_claim;
  port_t      [MAX_INFLIGHT-1:0][NUM_PORTS-1:0] rec_src;
  class_t     [MAX_INFLIGHT-1:0][NUM_PORTS-1:0] rec_class;

  always_ff @(posedge clk) begin
    if (rst_n && mcast.early_valid) begin
      rec_busy[mcast.early_slot]  <= mcast.early_in_busy;
      rec_claim[mcast.early_slot] <= mcast.early_out_claim;
      for (int unsigned j = 0; j < NUM_PORTS; j++) begin
        if (mcast.early_out_claim[j]) begin
          rec_src[mcast.early_slot][j]                             <= mcast.early_out_src[j];
          rec_class[mcast.early_slot][j]                           <= mcast.early_out_class[j];
          rec_busy_class[mcast.early_slot][mcast.early_out_src[j]] <= mcast.early_out_class[j];
        end
      end
    end
    if (rst_n && mcast.late_valid) begin
      rec_busy[mcast.late_slot]  <= rec_busy[mcast.late_slot] | mcast.late_in_busy;
      rec_claim[mcast.late_slot] <= rec_claim[mcast.late_slot] | mcast.late_out_claim;
      for (int unsigned j = 0; j < NUM_PORTS; j++) begin
        if (mcast.late_out_claim[j]) begin
          rec_src[mcast.late_slot][j]                            <= mcast.late_out_src[j];
          rec_class[mcast.late_slot][j]                          <= mcast.late_out_class[j];
          rec_busy_class[mcast.late_slot][mcast.late_out_src[j]] <= mcast.late_out_class[j];
        end
      end
    end
  end

  // Replies within the rules of mcq_mcast_if: an input is busy exactly when
  // it has claims, all claims of an input carry one class, and the late fill
  // claims free outputs for inputs that are free or already busy with the
  // same class
  logic early_rules;
  logic late_rules;

  always_comb begin
    early_rules = 1'b1;
    late_rules  = 1'b1;
    for (int unsigned i = 0; i < NUM_PORTS; i++) begin
      logic   has_early;
      logic   has_late;
      logic   busy_before;
      class_t early_first;
      class_t late_first;
      has_early   = 1'b0;
      has_late    = 1'b0;
      early_first = '0;
      busy_before = rec_busy[mcast.late_slot][i];
      late_first  = rec_busy_class[mcast.late_slot][i];
      for (int unsigned j = 0; j < NUM_PORTS; j++) begin
        if (mcast.early_out_claim[j] && mcast.early_out_src[j] == port_t'(i)) begin
          if (has_early && mcast.early_out_class[j] != early_first) begin
            early_rules = 1'b0;
          end
          has_early   = 1'b1;
          early_first = mcast.early_out_class[j];
        end
        if (mcast.late_out_claim[j] && mcast.late_out_src[j] == port_t'(i)) begin
          if ((has_late || busy_before) && mcast.late_out_class[j] != late_first) begin
            late_rules = 1'b0;
          end
          if (!mcast.late_in_busy[i]) begin
            late_rules = 1'b0;
          end
          has_late   = 1'b1;
          late_first = mcast.late_out_class[j];
        end
      end
      if (mcast.early_in_busy[i] != has_early) begin
        early_rules = 1'b0;
      end
      if (mcast.late_in_busy[i] && !has_late && !busy_before) begin
        late_rules = 1'b0;
      end
      if (mcast.late_in_busy[i] && !mcast.late_in_free[i] && !busy_before) begin
        late_rules = 1'b0;
      end
    end
    if ((mcast.late_out_claim & ~mcast.late_out_free) != '0) begin
      late_rules = 1'b0;
    end
  end

  assume_early_rules :
  assume property (@(posedge clk) !rst_n || !mcast.early_valid || early_rules);

  assume_late_rules :
  assume property (@(posedge clk) !rst_n || !mcast.late_valid || late_rules);

  // Issue against the copy of its snapshot
  logic issue_requested_ok;
  logic issue_views_ok;
  logic issue_maximal_ok;
  logic issue_clear_ok;
  logic issue_idle_ok;
  logic issue_cond_ok;

  // Conditional requests unmasked after the load that the late-fill unicast
  // step must take or find an end of matched
  matrix_t late_open;

  assign late_open = kept[issue_slot] & copy_cond[issue_slot] & cond_unmasked[issue_slot] &
      ~late_block[issue_slot];

  always_comb begin
    issue_cond_ok      = 1'b1;
    issue_requested_ok = 1'b1;
    issue_views_ok     = 1'b1;
    issue_maximal_ok   = 1'b1;
    issue_clear_ok     = 1'b1;
    issue_idle_ok      = 1'b1;
    for (int unsigned i = 0; i < NUM_PORTS; i++) begin
      issue_in_t  in_view;
      issue_out_t out_view;
      in_view  = issue.by_input[i];
      out_view = issue.by_output[i];
      if (in_view.valid && !in_view.mcast) begin
        if (rec_busy[issue_slot][i] || !copy_req[issue_slot][i][in_view.dest] ||
            in_view.tclass != copy_class[issue_slot][i][in_view.dest]) begin
          issue_requested_ok = 1'b0;
        end
        if (copy_cond[issue_slot][i][in_view.dest] &&
            !cond_unmasked[issue_slot][i][in_view.dest]) begin
          issue_cond_ok = 1'b0;
        end
        if (!issue.by_output[in_view.dest].valid || issue.by_output[in_view.dest].mcast ||
            issue.by_output[in_view.dest].src != port_t'(i) ||
            issue.by_output[in_view.dest].tclass != in_view.tclass) begin
          issue_views_ok = 1'b0;
        end
      end
      if (rec_busy[issue_slot][i] != (in_view.valid && in_view.mcast) ||
          (rec_busy[issue_slot][i] && in_view.tclass != rec_busy_class[issue_slot][i])) begin
        issue_requested_ok = 1'b0;
      end
      if (out_view.valid && !out_view.mcast) begin
        if (rec_claim[issue_slot][i] || !issue.by_input[out_view.src].valid ||
            issue.by_input[out_view.src].mcast || issue.by_input[out_view.src].dest != port_t'(i)) begin
          issue_views_ok = 1'b0;
        end
      end
      if (rec_claim[issue_slot][i] != (out_view.valid && out_view.mcast) ||
          (rec_claim[issue_slot][i] && (out_view.src != rec_src[issue_slot][i] ||
                                        out_view.tclass != rec_class[issue_slot][i]))) begin
        issue_requested_ok = 1'b0;
      end
      if (!issue.valid && (in_view.valid || issue.by_output[i].valid)) begin
        issue_idle_ok = 1'b0;
      end
      for (int unsigned j = 0; j < NUM_PORTS; j++) begin
        if (!in_view.valid && !issue.by_output[j].valid) begin
          if (loaded[issue_slot][i][j] || late_open[i][j]) begin
            issue_maximal_ok = 1'b0;
          end
          if (copy_req[issue_slot][i][j] && copy_clear[issue_slot][i][j] &&
              (!copy_cond[issue_slot][i][j] || cond_unmasked[issue_slot][i][j])) begin
            issue_clear_ok = 1'b0;
          end
        end
      end
    end
  end

  issue_on_time :
  assert property (@(posedge clk) !rst_n || issue.valid == (!phase[0] && copy_valid[issue_slot]));

  issue_idle_empty :
  assert property (@(posedge clk) !rst_n || issue_idle_ok);

  issue_requested :
  assert property (@(posedge clk) !rst_n || !issue.valid || issue_requested_ok);

  issue_one_to_one :
  assert property (@(posedge clk) !rst_n || !issue.valid || issue_views_ok);

  issue_cond_unmasked :
  assert property (@(posedge clk) !rst_n || !issue.valid || issue_cond_ok);

  issue_maximal_loaded :
  assert property (@(posedge clk) !rst_n || !issue.valid || issue_maximal_ok);

  issue_maximal_clear :
  assert property (@(posedge clk) !rst_n || !issue.valid || issue_clear_ok);

  // The completion load masks only requests that were not clear
  load_masks_thin :
  assert property (@(posedge clk) !rst_n || !load_now ||
                   (u_engine.load_block & ~(copy_req[load_slot] & ~copy_clear[load_slot])) == '0);

  // Invariants, stated per slot from its stage (see slot_stage)
  logic stages_ok;
  logic slots_ok;

  always_comb begin
    stages_ok = u_engine.number[INFLIGHT_W-1:0] == number;
    for (int unsigned s = 1; s <= STAGES; s++) begin
      slot_t stage_slot;
      stage_slot = number - slot_t'((s + 1) / 2);
      if (phase[0] == s[0]) begin
        if (u_engine.stage_valid[s] != copy_valid[stage_slot] ||
            (copy_valid[stage_slot] &&
             u_engine.stage_number[s][INFLIGHT_W-1:0] != stage_slot)) begin
          stages_ok = 1'b0;
        end
      end else if (u_engine.stage_valid[s]) begin
        stages_ok = 1'b0;
      end
      if (s <= 32'(since_reset) && u_engine.stage_number[s][INFLIGHT_W-1:0] !=
          number - slot_t'(phase[0] ? (s + 1) / 2 : s / 2)) begin
        stages_ok = 1'b0;
      end
    end
    slots_ok = 1'b1;
    for (int unsigned k = 0; k < MAX_INFLIGHT; k++) begin
      if (snapshot.hold_valid[k] != (copy_valid[k] && slot_t'(k) != number) ||
          u_engine.u_state.in_flight[k] != snapshot.hold_valid[k]) begin
        slots_ok = 1'b0;
      end
    end
  end

  stage_line_timed :
  assert property (@(posedge clk) !rst_n || stages_ok);

  slots_from_stages :
  assert property (@(posedge clk) !rst_n || slots_ok);

  // Slot state: matches are requests of the copy, one to one, clear of the
  // claims, with the matched outputs those of the matches and claims, and
  // nothing before the early allocation and starter steps
  logic state_requested_ok;
  logic state_one_to_one_ok;
  logic state_outputs_ok;
  logic state_claims_ok;
  logic state_cond_ok;

  always_comb begin
    state_requested_ok  = 1'b1;
    state_one_to_one_ok = 1'b1;
    state_outputs_ok    = 1'b1;
    state_claims_ok     = 1'b1;
    state_cond_ok       = 1'b1;
    for (int unsigned k = 0; k < MAX_INFLIGHT; k++) begin
      port_mask_t uc_valid;
      port_mask_t mc_busy;
      port_mask_t mc_claim;
      port_mask_t dest_set;
      port_mask_t source_set;
      uc_valid   = u_engine.u_state.uc_valid[k];
      mc_busy    = u_engine.u_state.mc_busy[k];
      mc_claim   = u_engine.u_state.mc_claim[k];
      dest_set   = '0;
      source_set = '0;
      if (snapshot.hold_valid[k]) begin
        for (int unsigned i = 0; i < NUM_PORTS; i++) begin
          port_t dest;
          dest = u_engine.u_state.uc_dest[k][i];
          if (uc_valid[i]) begin
            if (!copy_req[k][i][dest]) begin
              state_requested_ok = 1'b0;
            end
            if (copy_cond[k][i][dest] && !cond_view_before[k][i][dest]) begin
              state_cond_ok = 1'b0;
            end
            if (dest_set[dest]) begin
              state_one_to_one_ok = 1'b0;
            end
            dest_set[dest] = 1'b1;
          end
        end
        for (int unsigned j = 0; j < NUM_PORTS; j++) begin
          port_t source;
          source = u_engine.u_state.mc_src[k][j];
          if (mc_claim[j]) begin
            source_set[source] = 1'b1;
            if (source != rec_src[k][j] || u_engine.u_state.mc_class[k][j] != rec_class[k][j] ||
                rec_class[k][j] != rec_busy_class[k][source]) begin
              state_claims_ok = 1'b0;
            end
          end
        end
        if (u_engine.u_state.out_matched[k] != (dest_set | mc_claim) ||
            (dest_set & mc_claim) != '0 || (uc_valid & mc_busy) != '0) begin
          state_outputs_ok = 1'b0;
        end
        if (32'(slot_stage[k]) <= 1 && (mc_busy != '0 || mc_claim != '0)) begin
          state_claims_ok = 1'b0;
        end
        if (32'(slot_stage[k]) >= 2 &&
            (mc_busy != rec_busy[k] || mc_claim != rec_claim[k] || source_set != mc_busy)) begin
          state_claims_ok = 1'b0;
        end
        if (32'(slot_stage[k]) <= 2 && uc_valid != '0) begin
          state_outputs_ok = 1'b0;
        end
      end
    end
  end

  slot_matches_requested :
  assert property (@(posedge clk) !rst_n || state_requested_ok);

  slot_one_to_one :
  assert property (@(posedge clk) !rst_n || state_one_to_one_ok);

  slot_outputs_matched :
  assert property (@(posedge clk) !rst_n || state_outputs_ok);

  slot_claims_recorded :
  assert property (@(posedge clk) !rst_n || state_claims_ok);

  slot_cond_unmasked :
  assert property (@(posedge clk) !rst_n || state_cond_ok);

  // The late fill is offered exactly the ports its slot left free
  late_offers_free :
  assert property (@(posedge clk) !rst_n || !mcast.late_valid ||
                   (mcast.late_in_free == ~u_engine.u_state.in_matched[mcast.late_slot] &&
                    mcast.late_out_free == ~u_engine.u_state.out_matched[mcast.late_slot]));

  // Registered grants of each bank: only for the slot its accept step serves,
  // one input per output, requests of the copy to inputs still free
  logic [1:0] grants_ok;

  for (genvar b = 0; b < 2; b++) begin : g_grants
    port_mask_t [NUM_PORTS-1:0] granted;
    slot_t                      accept_slot;

    assign granted     = u_engine.g_iter[b].u_iter.granted;
    assign accept_slot = {u_engine.accept_index[b], 1'(b)};

    // The grants were made one stage before the accept, under the mask of
    // that stage's lane
    logic grants_open;

    always_comb begin
      int unsigned lane;
      lane = (32'(slot_stage[accept_slot]) - 3) / 2;
      grants_open = !(u_engine.accept_active[b] && lane < LATE_LANE && (granted & mask_seen[lane]) != '0);
    end

    always_comb begin
      grants_ok[b] = 1'b1;
      if (!u_engine.accept_active[b] || !snapshot.hold_valid[accept_slot]) begin
        grants_ok[b] = granted == '0;
      end
      for (int unsigned i = 0; i < NUM_PORTS; i++) begin
        if (granted[i] != '0 && u_engine.u_state.in_matched[accept_slot][i]) begin
          grants_ok[b] = 1'b0;
        end
        for (int unsigned j = 0; j < NUM_PORTS; j++) begin
          if (granted[i][j] && (!copy_req[accept_slot][i][j] ||
              (copy_cond[accept_slot][i][j] && !cond_view_before[accept_slot][i][j]))) begin
            grants_ok[b] = 1'b0;
          end
          for (int unsigned other = i + 1; other < NUM_PORTS; other++) begin
            if (granted[i][j] && granted[other][j]) begin
              grants_ok[b] = 1'b0;
            end
          end
        end
      end
    end
  end

  iteration_grants :
  assert property (@(posedge clk) !rst_n || grants_ok == '1);

  // Starter: prefix sums of the snapshot rows in stage 1, which rise only at
  // requests, and proposals in stage 2, at most one request per input
  logic starter_ok;
  slot_t prefix_slot;
  slot_t propose_slot;

  logic [NUM_PORTS-1:0][NUM_PORTS-1:0][5:0] start_prefix;

  assign prefix_slot  = number - slot_t'(1);
  assign propose_slot = number - slot_t'(1);

  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_prefix
    assign start_prefix[i] = u_engine.u_starter.g_draw[i].u_draw.start_prefix;
  end

  always_comb begin
    starter_ok = 1'b1;
    for (int unsigned i = 0; i < NUM_PORTS; i++) begin
      logic       [NUM_PORTS-1:0][5:0] prefix;
      port_mask_t                      proposal;
      prefix   = start_prefix[i];
      proposal = u_engine.u_starter.start_proposal[i];
      if (u_engine.stage_valid[1]) begin
        for (int unsigned j = 0; j < NUM_PORTS; j++) begin
          if (!copy_req[prefix_slot][i][j] && prefix[j] != ((j == 0) ? 6'd0 : prefix[j-1])) begin
            starter_ok = 1'b0;
          end
          if (j > 0 && prefix[j] < prefix[j-1]) begin
            starter_ok = 1'b0;
          end
        end
      end
      if (u_engine.stage_valid[2]) begin
        if ((proposal & ~copy_req[propose_slot][i]) != '0 || (proposal & (proposal - 1'b1)) != '0) begin
          starter_ok = 1'b0;
        end
      end
    end
  end

  starter_proposes_requests :
  assert property (@(posedge clk) !rst_n || starter_ok);

  // Store contents: requests and classes of every valid slot, cut at the
  // load, and the by-output copies of the slots up to the load
  logic store_req_ok;
  logic store_class_ok;
  logic store_columns_ok;
  logic store_cond_ok;

  always_comb begin
    store_req_ok     = 1'b1;
    store_class_ok   = 1'b1;
    store_columns_ok = 1'b1;
    store_cond_ok    = 1'b1;
    for (int unsigned k = 0; k < MAX_INFLIGHT; k++) begin
      if (snapshot.hold_valid[k]) begin
        if (u_engine.u_store.tclass[k] != copy_class[k]) begin
          store_class_ok = 1'b0;
        end
        if (u_engine.u_store.req[k] !=
            ((32'(slot_stage[k]) > STAGE_LOAD) ? kept[k] : copy_req[k])) begin
          store_req_ok = 1'b0;
        end
        if (u_engine.u_store.cond_thin[k] != (copy_cond[k] & copy_req[k] & ~copy_clear[k]) ||
            u_engine.u_store.many[k] != copy_many[k]) begin
          store_cond_ok = 1'b0;
        end
        if (32'(slot_stage[k]) <= STAGE_LOAD) begin
          for (int unsigned i = 0; i < NUM_PORTS; i++) begin
            for (int unsigned j = 0; j < NUM_PORTS; j++) begin
              if (u_engine.u_store.columns[k%4][j][i] != copy_req[k][i][j] ||
                  u_engine.u_store.thin[k%4][j][i] != (copy_req[k][i][j] && !copy_clear[k][i][j]) ||
                  u_engine.u_store.thin_many[k%4][j][i] != copy_many[k][i][j]) begin
                store_columns_ok = 1'b0;
              end
            end
          end
        end
      end
    end
  end

  // The cut keeps requests of the copy only, and every clear one of them
  logic loaded_ok;
  logic loaded_clear_ok;

  always_comb begin
    loaded_ok       = 1'b1;
    loaded_clear_ok = 1'b1;
    for (int unsigned k = 0; k < MAX_INFLIGHT; k++) begin
      matrix_t masked;
      masked = copy_req[k] & copy_cond[k] & ~view_at(k, STAGE_LOAD);
      if (snapshot.hold_valid[k] && 32'(slot_stage[k]) > STAGE_LOAD) begin
        if ((loaded[k] & ~kept[k]) != '0 || (kept[k] & ~copy_req[k]) != '0 ||
            (kept[k] & ~loaded[k]) != masked) begin
          loaded_ok = 1'b0;
        end
        if ((copy_req[k] & copy_clear[k] & ~masked & ~loaded[k]) != '0) begin
          loaded_clear_ok = 1'b0;
        end
      end
    end
  end

  loaded_within_copy :
  assert property (@(posedge clk) !rst_n || loaded_ok);

  loaded_keeps_clear :
  assert property (@(posedge clk) !rst_n || loaded_clear_ok);

  store_holds_copy :
  assert property (@(posedge clk) !rst_n || store_req_ok);

  store_holds_class :
  assert property (@(posedge clk) !rst_n || store_class_ok);

  store_holds_columns :
  assert property (@(posedge clk) !rst_n || store_columns_ok);

  store_holds_cond :
  assert property (@(posedge clk) !rst_n || store_cond_ok);

  // Completion progress: once block d of a slot has run, every loaded
  // request on diagonal d, (i, i + slot + d), has an end matched
  logic complete_ok;

  always_comb begin
    complete_ok = 1'b1;
    for (int unsigned k = 0; k < MAX_INFLIGHT; k++) begin
      if (snapshot.hold_valid[k] && 32'(slot_stage[k]) >= STAGE_COMPLETE) begin
        for (int unsigned d = 0; d < BLOCKS; d++) begin
          if (d < 32'(slot_stage[k]) - STAGE_COMPLETE) begin
            for (int unsigned i = 0; i < NUM_PORTS; i++) begin
              port_t j;
              j = port_t'(i + k + d);
              if (loaded[k][i][j] && !u_engine.u_state.in_matched[k][i] &&
                  !u_engine.u_state.out_matched[k][j]) begin
                complete_ok = 1'b0;
              end
            end
          end
        end
      end
    end
  end

  completion_progress :
  assert property (@(posedge clk) !rst_n || complete_ok);

  // Each completion bank holds the loaded requests of the slot it runs,
  // rotated by the slot's start diagonal
  logic [1:0] rows_ok;

  for (genvar b = 0; b < 2; b++) begin : g_bank
    always_comb begin
      rows_ok[b] = 1'b1;
      for (int unsigned k = b; k < MAX_INFLIGHT; k += 2) begin
        if (snapshot.hold_valid[k] && 32'(slot_stage[k]) >= STAGE_COMPLETE &&
            32'(slot_stage[k]) < STAGE_COMPLETE + BLOCKS) begin
          if (u_engine.u_complete.g_bank[b].start != port_t'(k)) begin
            rows_ok[b] = 1'b0;
          end
          for (int unsigned i = 0; i < NUM_PORTS; i++) begin
            for (int unsigned c = 0; c < NUM_PORTS; c++) begin
              if (u_engine.u_complete.g_bank[b].rows[i][c] != loaded[k][i][port_t'(c+k)]) begin
                rows_ok[b] = 1'b0;
              end
            end
          end
        end
      end
    end
  end

  completion_rows :
  assert property (@(posedge clk) !rst_n || rows_ok == '1);

  // Conditional records: the unmasks and drops of every slot only touch its
  // conditional requests and exclude each other, no late fill has unmasked
  // before its stage, and one late fill unmasks one input per output
  logic cond_records_ok;

  always_comb begin
    cond_records_ok = 1'b1;
    for (int unsigned k = 0; k < MAX_INFLIGHT; k++) begin
      if (snapshot.hold_valid[k]) begin
        if ((copy_cond[k] & ~copy_req[k]) != '0 || (cond_unmasked[k] & ~copy_cond[k]) != '0 ||
            (cond_dropped[k] & ~copy_cond[k]) != '0 || (cond_unmasked[k] & cond_dropped[k]) != '0) begin
          cond_records_ok = 1'b0;
        end
        for (int unsigned d = 1; d <= UNMASK_SOURCES; d++) begin
          if (32'(slot_stage[k]) <= 12 - 2 * d && cond_unmask[k][d] != '0) begin
            cond_records_ok = 1'b0;
          end
          for (int unsigned j = 0; j < NUM_PORTS; j++) begin
            for (int unsigned i = 0; i < NUM_PORTS; i++) begin
              for (int unsigned other = i + 1; other < NUM_PORTS; other++) begin
                if (cond_unmask[k][d][i][j] && cond_unmask[k][d][other][j]) begin
                  cond_records_ok = 1'b0;
                end
              end
            end
          end
        end
      end
    end
  end

  cond_records_consistent :
  assert property (@(posedge clk) !rst_n || cond_records_ok);

  // The engine's claim history, shut and dropped marks and late sources
  // follow the records. A late source is the history one entry deeper than
  // ours, because it is registered.
  logic claims_ok;
  logic sources_ok;

  always_comb begin
    claims_ok  = u_engine.u_claims.past_claim == past_claim;
    sources_ok = 1'b1;
    for (int unsigned a = 0; a < WINDOW - 1; a++) begin
      for (int unsigned j = 0; j < NUM_PORTS; j++) begin
        if (past_claim[a][j] && (u_engine.u_claims.past_src[a][j] != past_src[a][j] ||
                                 u_engine.u_claims.past_class[a][j] != past_class[a][j])) begin
          claims_ok = 1'b0;
        end
      end
    end
    for (int unsigned k = 0; k < MAX_INFLIGHT; k++) begin
      if (snapshot.hold_valid[k]) begin
        if (u_engine.u_claims.shut[k] != (copy_cond[k] & ~cond_unmasked[k]) ||
            u_engine.u_claims.dropped[k] != cond_dropped[k]) begin
          claims_ok = 1'b0;
        end
      end
    end
    for (int unsigned d = 1; d <= LATE_SOURCES; d++) begin
      for (int unsigned i = 0; i < NUM_PORTS; i++) begin
        for (int unsigned j = 0; j < NUM_PORTS; j++) begin
          if (u_engine.u_claims.late_source[d-1][i][j] !=
              (past_claim[2*d][j] && past_src[2*d][j] == port_t'(i))) begin
            sources_ok = 1'b0;
          end
        end
      end
    end
  end

  claims_recorded :
  assert property (@(posedge clk) !rst_n || claims_ok);

  sources_recorded :
  assert property (@(posedge clk) !rst_n || sources_ok);

  // Every unmask by a late fill that is still in the window of our history
  // sits there, with the class of the request
  logic unmasks_ok;

  always_comb begin
    unmasks_ok = 1'b1;
    for (int unsigned k = 0; k < MAX_INFLIGHT; k++) begin
      for (int unsigned d = 1; d <= UNMASK_SOURCES; d++) begin
        int age;
        age = int'(slot_stage[k]) - (12 - 2 * int'(d)) - 1;
        if (snapshot.hold_valid[k] && age >= 0 && age < int'(WINDOW) - 1) begin
          for (int unsigned i = 0; i < NUM_PORTS; i++) begin
            for (int unsigned j = 0; j < NUM_PORTS; j++) begin
              if (cond_unmask[k][d][i][j] && !(past_claim[age][j] && past_src[age][j] == port_t'(i) &&
                                               past_class[age][j] == copy_class[k][i][j])) begin
                unmasks_ok = 1'b0;
              end
            end
          end
        end
      end
    end
  end

  unmasks_in_history :
  assert property (@(posedge clk) !rst_n || unmasks_ok);

  // Masks of the lanes: lane l serves the slot at stage 2 + 2 l on an even
  // phase and one more on an odd one, and the late lane the slot at stage 12
  // or 13. The conditional masks follow the records, and the masks of the
  // older holds are ours.
  logic lanes_ok;

  always_comb begin
    lanes_ok = 1'b1;
    for (int unsigned l = 0; l <= LATE_LANE; l++) begin
      int unsigned stage;
      slot_t       slot;
      matrix_t     seen;
      stage = ((l == LATE_LANE) ? 12 : 2 + 2 * l) + 32'(phase[0]);
      slot  = number - slot_t'((stage + 1) / 2);
      seen  = view_at(32'(slot), stage);
      if (copy_valid[slot] && slot != number) begin
        for (int unsigned i = 0; i < NUM_PORTS; i++) begin
          for (int unsigned j = 0; j < NUM_PORTS; j++) begin
            if (u_engine.lane_cond_block[l][j][i] != (copy_cond[slot][i][j] && !seen[i][j])) begin
              lanes_ok = 1'b0;
            end
            if (u_engine.lane_block[l][j][i] != mask_expected[l][i][j]) begin
              lanes_ok = 1'b0;
            end
            if (l == SPENT_LANE && u_engine.u_state.spent[j][i] != spent_expected[i][j]) begin
              lanes_ok = 1'b0;
            end
          end
        end
      end
    end
    if (u_engine.u_state.spent != '0 && u_engine.u_state.spent_slot != spent_slot) begin
      lanes_ok = 1'b0;
    end
  end

  lane_masks_recorded :
  assert property (@(posedge clk) !rst_n || lanes_ok);

  // Every step takes only requests its mask of older holds leaves open: the
  // starter at stage 2, the grants behind each accept one stage earlier, and
  // the late-fill unicast step at stage 13. The completion pass takes from
  // the loaded set only (completion_rows).
  logic steps_ok;

  always_comb begin
    steps_ok = 1'b1;
    for (int unsigned i = 0; i < NUM_PORTS; i++) begin
      if (u_engine.start_active && u_engine.start_in_set[i] &&
          mask_expected[0][i][u_engine.start_in_dest[i]]) begin
        steps_ok = 1'b0;
      end
      if (u_engine.stage_valid[STAGE_BUILD] && u_engine.step_in_set[i] &&
          mask_expected[LATE_LANE][i][u_engine.step_in_dest[i]]) begin
        steps_ok = 1'b0;
      end
    end
    if (!g_grants[0].grants_open || !g_grants[1].grants_open) begin
      steps_ok = 1'b0;
    end
  end

  steps_unmasked :
  assert property (@(posedge clk) !rst_n || steps_ok);

  // Holds as the interface defines them: a slot holds a pair of its
  // snapshot (cut at the load) that was not dropped while it has matched
  // it, or while neither end is matched and the pair is not spent. The
  // engine's issue records are ours, and none exists in the first cycles
  // after reset. An issue shows the unicast matches of its slot.
  logic holds_ok;
  logic records_ok;

  always_comb begin
    holds_ok   = 1'b1;
    records_ok = 1'b1;
    for (int unsigned k = 0; k < MAX_INFLIGHT; k++) begin
      if (snapshot.hold_valid[k]) begin
        if (32'(slot_stage[k]) > 32'(since_reset)) begin
          records_ok = 1'b0;
        end
        for (int unsigned i = 0; i < NUM_PORTS; i++) begin
          for (int unsigned j = 0; j < NUM_PORTS; j++) begin
            logic requested;
            logic matched;
            logic free;
            requested = ((32'(slot_stage[k]) > STAGE_LOAD) ? kept[k][i][j] : copy_req[k][i][j]) &&
                !cond_dropped[k][i][j];
            matched = u_engine.u_state.uc_valid[k][i] && u_engine.u_state.uc_dest[k][i] == port_t'(j);
            free = !u_engine.u_state.in_matched[k][i] && !u_engine.u_state.out_matched[k][j] &&
                !(slot_t'(k) == spent_slot && spent_expected[i][j]);
            if (snapshot.hold[k][i][j] != (requested && (matched || free))) begin
              holds_ok = 1'b0;
            end
          end
        end
      end else begin
        if (snapshot.hold[k] != '0) begin
          holds_ok = 1'b0;
        end
      end
      if (u_engine.u_state.issued[k] != issue_rec[k]) begin
        records_ok = 1'b0;
      end
      if (since_reset != 4'hf && (issue_rec[k] != '0 || u_engine.u_state.issued_valid[k] != '0)) begin
        records_ok = 1'b0;
      end
    end
    for (int unsigned i = 0; i < NUM_PORTS; i++) begin
      for (int unsigned j = 0; j < NUM_PORTS; j++) begin
        if (issue.valid && issue_pairs[i][j] != (u_engine.u_state.uc_valid[issue_slot][i] &&
                                                 u_engine.u_state.uc_dest[issue_slot][i] == port_t'(j))) begin
          records_ok = 1'b0;
        end
      end
    end
  end

  holds_as_specified :
  assert property (@(posedge clk) !rst_n || holds_ok);

  // The hold outputs leave from flops loaded from the next slot state, and
  // the live masks read the holds of the present state
  holds_registered :
  assert property (@(posedge clk) !rst_n ||
    (u_engine.u_state.held == snapshot.hold && u_engine.u_state.held_firm == snapshot.hold_firm));

  issue_records_kept :
  assert property (@(posedge clk) !rst_n || records_ok);

  // An issue with a unicast match, one with every input matched, and one
  // with a unicast match beside a multicast claim from the late fill
  cover_issue_matched :
  cover property (@(posedge clk) rst_n && issue.valid && issue.by_input[0].valid &&
                  !issue.by_input[0].mcast);

  cover_issue_full :
  cover property (@(posedge clk) rst_n && issue.valid && issue.by_input[0].valid &&
                  issue.by_input[1].valid && issue.by_input[2].valid && issue.by_input[3].valid);

  logic late_claimed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      late_claimed <= 1'b0;
    end else if (mcast.late_valid) begin
      late_claimed <= mcast.late_out_claim != '0;
    end
  end

  // A conditional pair issued after an unmask the load saw, one issued by
  // the late-fill unicast step, and one dropped with both ends left free
  logic cond_loaded_issued;
  logic cond_step_issued;
  logic cond_dropped_free;

  always_comb begin
    cond_loaded_issued = 1'b0;
    cond_step_issued   = 1'b0;
    cond_dropped_free  = 1'b0;
    for (int unsigned i = 0; i < NUM_PORTS; i++) begin
      port_t dest;
      dest = issue.by_input[i].dest;
      if (issue.by_input[i].valid && !issue.by_input[i].mcast && copy_cond[issue_slot][i][dest]) begin
        if (loaded[issue_slot][i][dest]) begin
          cond_loaded_issued = 1'b1;
        end else begin
          cond_step_issued = 1'b1;
        end
      end
      for (int unsigned j = 0; j < NUM_PORTS; j++) begin
        if (cond_dropped[issue_slot][i][j] && !issue.by_input[i].valid && !issue.by_output[j].valid) begin
          cond_dropped_free = 1'b1;
        end
      end
    end
  end

  cover_cond_loaded :
  cover property (@(posedge clk) rst_n && issue.valid && cond_loaded_issued);

  cover_cond_late_step :
  cover property (@(posedge clk) rst_n && issue.valid && cond_step_issued);

  cover_cond_dropped :
  cover property (@(posedge clk) rst_n && issue.valid && cond_dropped_free);

  cover_issue_mixed :
  cover property (@(posedge clk) rst_n && issue.valid && late_claimed &&
                  issue.by_input[0].valid && !issue.by_input[0].mcast &&
                  issue.by_output[1].valid && issue.by_output[1].mcast);

endmodule
