// Formal harness of mcq_match_engine. It drives the engine's ports only and
// follows one matching, picked by the free input watch, from its snapshot to
// its issue, and within it one input and one output held constant by the
// solver, so every pair is covered while the harness records four bits.
// Matchings are counted in order at the snapshot, the early allocation, the
// late fill and the issue, so the harness needs neither the engine's latency
// nor its slot numbers.
module mcq_match_formal
  import mcq_pkg::*;
#(
    // Inputs and classes that may present a multicast head cell
    parameter int unsigned HEAD_INPUTS  = NUM_PORTS,
    parameter int unsigned HEAD_CLASSES = NUM_CLASSES
) (
    input logic  clk,
    input logic  rst_n,
    input logic  watch,
    input port_t watch_in,
    input port_t watch_out,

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
    input class_t     [NUM_PORTS-1:0] late_out_class,

    // Input buffer side of the real multicast scheduler
    input class_mask_t [NUM_PORTS-1:0]                  head_valid,
    input ib_addr_t    [NUM_PORTS-1:0][NUM_CLASSES-1:0] head_addr,
    input port_mask_t  [NUM_PORTS-1:0][NUM_CLASSES-1:0] head_fanout,
    input port_mask_t  [NUM_PORTS-1:0][NUM_CLASSES-1:0] order_block,
    input port_mask_t  [NUM_PORTS-1:0][NUM_CLASSES-1:0] order_single,
    input class_mask_t [NUM_PORTS-1:0]                  bp
);

  // Snapshot to issue, from the architecture's matching engine budget
  localparam int unsigned LATENCY_MAX = 16;
  localparam int unsigned FLIGHT_W = INFLIGHT_W + 1;
  localparam int unsigned AGE_W = $clog2(LATENCY_MAX + 2);

  // Claims of the last WINDOW - 1 cycles unmask a conditional request at
  // its snapshot, and late fills from stage 6 on land after the load
  localparam int unsigned WINDOW = 8;
  localparam int unsigned STAGE_AFTER_LOAD = 6;

  mcq_cfg_if cfg ();
  mcq_snapshot_if snapshot ();
  mcq_mcast_if mcast ();
  mcq_issue_if issue ();

  phase_t phase;

  assign cfg.glb             = glb;
  assign cfg.cls             = cls;
  assign cfg.port            = port;
  assign cfg.port_up         = port_up;

  assign snapshot.snap_valid = snap_valid;
  assign snapshot.req        = req;
  assign snapshot.req_class  = req_class;
  assign snapshot.req_level  = req_level;
  assign snapshot.req_count  = req_count;
  assign snapshot.req_clear  = req_clear;
  assign snapshot.req_cond   = req_cond;

`ifdef MCQ_FORMAL_NO_MCAST
  assign mcast.early_in_busy   = '0;
  assign mcast.early_out_claim = '0;
  assign mcast.early_out_src   = '0;
  assign mcast.early_out_class = '0;
  assign mcast.late_in_busy    = '0;
  assign mcast.late_out_claim  = '0;
  assign mcast.late_out_src    = '0;
  assign mcast.late_out_class  = '0;
`elsif MCQ_FORMAL_REAL_MCAST
  mcq_bp_if backpressure[NUM_PORTS] ();
  mcq_mcast_head_if head[NUM_PORTS] ();

  logic   [NUM_PORTS-1:0] advance_valid;
  class_t [NUM_PORTS-1:0] advance_class;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    assign backpressure[p].bp   = bp[p];
    assign head[p].head_valid   = head_valid[p];
    assign head[p].head_addr    = head_addr[p];
    assign head[p].head_fanout  = head_fanout[p];
    assign head[p].order_block  = order_block[p];
    assign head[p].order_single = order_single[p];
    assign head[p].order_stale  = '0;
    assign advance_valid[p]     = head[p].advance_valid;
    assign advance_class[p]     = head[p].advance_class;
  end

  mcq_mcast_sched u_mcast (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg       (cfg),
      .bp        (backpressure),
      .hold_valid(snapshot.hold_valid),
      .hold      (snapshot.hold),
      .hold_firm (snapshot.hold_firm),
      .hold_class(snapshot.hold_class),
      .mcast     (mcast),
      .head      (head)
  );
`else
  assign mcast.early_in_busy   = early_in_busy;
  assign mcast.early_out_claim = early_out_claim;
  assign mcast.early_out_src   = early_out_src;
  assign mcast.early_out_class = early_out_class;
  assign mcast.late_in_busy    = late_in_busy;
  assign mcast.late_out_claim  = late_out_claim;
  assign mcast.late_out_src    = late_out_src;
  assign mcast.late_out_class  = late_out_class;
`endif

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

  // Snapshots come on even phases only
  assume_snapshot_even :
  assume property (@(posedge clk) !snap_valid || !phase[0]);

  assume_cond_requested :
  assume property (@(posedge clk) !snap_valid || (req_cond & ~req) == '0);

  logic take;

  assign take = rst_n && snap_valid;

  // Matchings counted at each step
  logic [FLIGHT_W-1:0] issue_open;
  logic [FLIGHT_W-1:0] early_open;
  logic [FLIGHT_W-1:0] late_open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_open <= '0;
      early_open <= '0;
      late_open  <= '0;
    end else begin
      issue_open <= issue_open + FLIGHT_W'(take) - FLIGHT_W'(issue.valid);
      early_open <= early_open + FLIGHT_W'(take) - FLIGHT_W'(mcast.early_valid);
      late_open  <= late_open + FLIGHT_W'(take) - FLIGHT_W'(mcast.late_valid);
    end
  end

  // Early claims of every slot, which the late fill must respect
  port_mask_t [MAX_INFLIGHT-1:0]                slot_busy;
  class_t     [MAX_INFLIGHT-1:0][NUM_PORTS-1:0] slot_busy_class;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_busy <= '0;
    end else if (mcast.early_valid) begin
      slot_busy[mcast.early_slot] <= mcast.early_in_busy;
      for (int unsigned j = 0; j < NUM_PORTS; j++) begin
        if (mcast.early_out_claim[j]) begin
          slot_busy_class[mcast.early_slot][mcast.early_out_src[j]] <= mcast.early_out_class[j];
        end
      end
    end
  end

  // Multicast replies within the interface's rules: an input is busy exactly
  // when it has claims, all claims of an input carry one class, and the late
  // fill claims free outputs for inputs that are free or already carry the
  // same cell
  logic early_rules;
  logic late_rules;

  always_comb begin
    early_rules = 1'b1;
    late_rules  = 1'b1;
    for (int unsigned i = 0; i < NUM_PORTS; i++) begin
      logic   has_early;
      logic   has_late;
      class_t early_first;
      class_t late_first;
      logic   late_busy_before;
      has_early        = 1'b0;
      has_late         = 1'b0;
      early_first      = '0;
      late_busy_before = slot_busy[mcast.late_slot][i];
      late_first       = slot_busy_class[mcast.late_slot][i];
      for (int unsigned j = 0; j < NUM_PORTS; j++) begin
        if (mcast.early_out_claim[j] && mcast.early_out_src[j] == port_t'(i)) begin
          if (has_early && mcast.early_out_class[j] != early_first) begin
            early_rules = 1'b0;
          end
          has_early   = 1'b1;
          early_first = mcast.early_out_class[j];
        end
        if (mcast.late_out_claim[j] && mcast.late_out_src[j] == port_t'(i)) begin
          if ((has_late || late_busy_before) && mcast.late_out_class[j] != late_first) begin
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
      if (mcast.late_in_busy[i] && !has_late && !late_busy_before) begin
        late_rules = 1'b0;
      end
      if (mcast.late_in_busy[i] && !mcast.late_in_free[i] && !late_busy_before) begin
        late_rules = 1'b0;
      end
    end
    for (int unsigned j = 0; j < NUM_PORTS; j++) begin
      if (mcast.late_out_claim[j] && !mcast.late_out_free[j]) begin
        late_rules = 1'b0;
      end
    end
  end

`ifdef MCQ_FORMAL_REAL_MCAST
  // The real scheduler must keep the rules the engine relies on
  mcast_early_rules :
  assert property (@(posedge clk) !rst_n || !mcast.early_valid || early_rules);

  mcast_late_rules :
  assert property (@(posedge clk) !rst_n || !mcast.late_valid || late_rules);

  // Head cells and port state within the input buffer's rules
  mcq_mcast_head_rules #(
      .HEAD_INPUTS (HEAD_INPUTS),
      .HEAD_CLASSES(HEAD_CLASSES)
  ) u_head_rules (
      .clk          (clk),
      .rst_n        (rst_n),
      .started      (started),
      .head_valid   (head_valid),
      .head_addr    (head_addr),
      .head_fanout  (head_fanout),
      .advance_valid(advance_valid),
      .advance_class(advance_class),
      .port_up      (port_up)
  );
`else
  assume_early_rules :
  assume property (@(posedge clk) !rst_n || !mcast.early_valid || early_rules);

  assume_late_rules :
  assume property (@(posedge clk) !rst_n || !mcast.late_valid || late_rules);
`endif

  // The watched pair never changes
  port_t held_in;
  port_t held_out;

  always_ff @(posedge clk) begin
    held_in  <= watch_in;
    held_out <= watch_out;
  end

  assume_pair_constant :
  assume property (@(posedge clk) !started || (watch_in == held_in && watch_out == held_out));

  // The watched matching
  logic                  tracking;
  logic   [FLIGHT_W-1:0] issue_ahead;
  logic   [FLIGHT_W-1:0] early_ahead;
  logic   [FLIGHT_W-1:0] late_ahead;
  logic                  early_seen;
  logic                  late_seen;
  logic   [   AGE_W-1:0] age;
  logic                  watched_req;
  logic                  watched_clear;
  logic                  watched_qps;
  logic   [  ITER_W-1:0] watched_budget;
  class_t                watched_class;
  logic                  watched_busy;
  class_t                watched_busy_class;
  logic                  watched_claim;
  port_t                 watched_src;
  class_t                watched_claim_class;
  logic                  watched_early;
  logic                  watched_late;
  logic                  watched_issue;
  logic                  capture;
  logic                  late_busy_now;
  class_t                late_class_now;

  assign capture = !tracking && take && watch;
  assign watched_early = rst_n && tracking && mcast.early_valid && !early_seen && early_ahead == '0;
  assign watched_late = rst_n && tracking && mcast.late_valid && !late_seen && late_ahead == '0;
  assign watched_issue = rst_n && tracking && issue.valid && issue_ahead == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tracking   <= 1'b0;
      early_seen <= 1'b0;
      late_seen  <= 1'b0;
      age        <= '0;
    end else if (!tracking) begin
      if (capture) begin
        tracking    <= 1'b1;
        early_seen  <= 1'b0;
        late_seen   <= 1'b0;
        age         <= '0;
        issue_ahead <= issue_open - FLIGHT_W'(issue.valid);
        early_ahead <= early_open - FLIGHT_W'(mcast.early_valid);
        late_ahead  <= late_open - FLIGHT_W'(mcast.late_valid);
      end
    end else begin
      age <= age + 1'b1;
      if (issue.valid) begin
        if (issue_ahead == '0) begin
          tracking <= 1'b0;
        end else begin
          issue_ahead <= issue_ahead - 1'b1;
        end
      end
      if (mcast.early_valid && !early_seen) begin
        if (early_ahead == '0) begin
          early_seen <= 1'b1;
        end else begin
          early_ahead <= early_ahead - 1'b1;
        end
      end
      if (mcast.late_valid && !late_seen) begin
        if (late_ahead == '0) begin
          late_seen <= 1'b1;
        end else begin
          late_ahead <= late_ahead - 1'b1;
        end
      end
    end
  end

  // Late claims of the watched input, if any
  always_comb begin
    late_busy_now  = 1'b0;
    late_class_now = '0;
    for (int unsigned j = 0; j < NUM_PORTS; j++) begin
      if (mcast.late_out_claim[j] && mcast.late_out_src[j] == held_in) begin
        late_busy_now  = 1'b1;
        late_class_now = mcast.late_out_class[j];
      end
    end
  end

  // Request, class and claims of the watched pair
  always_ff @(posedge clk) begin
    if (capture) begin
      watched_req <= req[watch_in][watch_out];
      watched_clear <= req_clear[watch_in][watch_out];
      watched_qps <= glb.starter_qps;
      watched_budget <= glb.iter_budget;
      watched_class <= req_class[watch_in][watch_out];
      watched_busy <= 1'b0;
      watched_claim <= 1'b0;
    end
    if (watched_early) begin
      watched_busy <= mcast.early_in_busy[held_in];
      watched_claim <= mcast.early_out_claim[held_out];
      watched_src <= mcast.early_out_src[held_out];
      watched_claim_class <= mcast.early_out_class[held_out];
      for (int unsigned j = 0; j < NUM_PORTS; j++) begin
        if (mcast.early_out_claim[j] && mcast.early_out_src[j] == held_in) begin
          watched_busy_class <= mcast.early_out_class[j];
        end
      end
    end
    if (watched_late) begin
      if (mcast.late_in_busy[held_in]) begin
        watched_busy <= 1'b1;
      end
      if (late_busy_now) begin
        watched_busy_class <= late_class_now;
      end
      if (mcast.late_out_claim[held_out]) begin
        watched_claim       <= 1'b1;
        watched_src         <= mcast.late_out_src[held_out];
        watched_claim_class <= mcast.late_out_class[held_out];
      end
    end
  end

  // Whether an older matching could still take the watched pair's cell. A
  // request that was not clear is masked while an older matching in flight
  // holds the pair or one of the seven older numbers has issued it. Those
  // issues all fall from the watched snapshot onward, because numbers advance
  // every two cycles and a matching issues 14 cycles after its snapshot. The
  // harness marks the pair touched on any such hold or any unicast issue of
  // the pair from the snapshot to the watched late fill, which covers every
  // mask the engine may apply and more, so maximality is asserted over a
  // subset of the requests open at the load.
  logic [MAX_INFLIGHT-1:0] older;
  logic                    touched;
  logic                    older_holds_pair;
  logic                    pair_issued;

  always_comb begin
    older_holds_pair = 1'b0;
    for (int unsigned k = 0; k < MAX_INFLIGHT; k++) begin
      if (older[k] && snapshot.hold[k][held_in][held_out]) begin
        older_holds_pair = 1'b1;
      end
    end
  end

  assign pair_issued = issue.valid && issue.by_input[held_in].valid &&
      !issue.by_input[held_in].mcast && issue.by_input[held_in].dest == held_out;

  always_ff @(posedge clk) begin
    if (capture) begin
      older   <= snapshot.hold_valid;
      touched <= pair_issued;
    end else if (tracking) begin
      older <= older & snapshot.hold_valid;
      if (!late_seen && (older_holds_pair || pair_issued)) begin
        touched <= 1'b1;
      end
    end
  end

  // Conditional state of the watched pair. It is unmasked by a claim of its
  // input, class and output that an older matching makes within the window
  // before the snapshot or by a late fill in flight, and dropped by an early
  // claim or its own late fill that comes first.
  port_mask_t [WINDOW-2:0]                past_claim;
  port_t      [WINDOW-2:0][NUM_PORTS-1:0] past_src;
  class_t     [WINDOW-2:0][NUM_PORTS-1:0] past_class;
  logic                                   open_hit;
  logic                                   early_hit;
  logic                                   late_hit;
  logic                                   watched_cond;
  logic                                   watched_unmasked;
  logic                                   watched_unmasked_late;
  logic                                   watched_dropped;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      past_claim <= '0;
    end else begin
      past_claim <= {
        past_claim[WINDOW-3:0],
        (mcast.early_valid ? mcast.early_out_claim : '0) |
                     (mcast.late_valid ? mcast.late_out_claim : '0)
      };
    end
    past_src <= {past_src[WINDOW-3:0], mcast.late_valid ? mcast.late_out_src : mcast.early_out_src};
    past_class <= {
      past_class[WINDOW-3:0], mcast.late_valid ? mcast.late_out_class : mcast.early_out_class
    };
  end

  always_comb begin
    open_hit = mcast.late_valid && mcast.late_out_claim[watch_out] &&
        mcast.late_out_src[watch_out] == watch_in &&
        mcast.late_out_class[watch_out] == req_class[watch_in][watch_out];
    for (int unsigned a = 0; a < WINDOW - 1; a++) begin
      if (past_claim[a][watch_out] && past_src[a][watch_out] == watch_in &&
          past_class[a][watch_out] == req_class[watch_in][watch_out]) begin
        open_hit = 1'b1;
      end
    end
  end

  assign early_hit = mcast.early_valid && mcast.early_out_claim[held_out] &&
      mcast.early_out_src[held_out] == held_in && mcast.early_out_class[held_out] == watched_class;
  assign late_hit = mcast.late_valid && mcast.late_out_claim[held_out] &&
      mcast.late_out_src[held_out] == held_in && mcast.late_out_class[held_out] == watched_class;

  always_ff @(posedge clk) begin
    if (capture) begin
      watched_cond          <= req_cond[watch_in][watch_out];
      watched_unmasked      <= req_cond[watch_in][watch_out] && open_hit;
      watched_unmasked_late <= 1'b0;
      watched_dropped       <= 1'b0;
    end else if (rst_n && tracking && watched_cond) begin
      if (late_hit && !late_seen && late_ahead != '0 && !watched_dropped) begin
        watched_unmasked <= 1'b1;
        if (32'(age) + 1 >= STAGE_AFTER_LOAD) begin
          watched_unmasked_late <= 1'b1;
        end
      end
      if ((early_hit || (late_hit && watched_late)) && !watched_unmasked) begin
        watched_dropped <= 1'b1;
      end
    end
  end

  // Validity and maximality of the watched issue at the watched pair
  issue_in_t  in_view;
  issue_out_t out_view;
  issue_out_t dest_view;
  issue_in_t  src_view;
  logic       pair_matched;

  assign in_view      = issue.by_input[held_in];
  assign out_view     = issue.by_output[held_out];
  assign dest_view    = issue.by_output[in_view.dest];
  assign src_view     = issue.by_input[out_view.src];
  assign pair_matched = in_view.valid && !in_view.mcast && in_view.dest == held_out;

  issue_requested :
  assert property (@(posedge clk) !watched_issue || !pair_matched ||
                   (watched_req && in_view.tclass == watched_class));

  issue_cond_unmasked :
  assert property (@(posedge clk) !watched_issue || !pair_matched || !watched_cond ||
                   watched_unmasked);

  issue_input_view :
  assert property (@(posedge clk) !watched_issue || !in_view.valid || in_view.mcast ||
                   (dest_view.valid && !dest_view.mcast && dest_view.src == held_in &&
                    dest_view.tclass == in_view.tclass));

  issue_output_view :
  assert property (@(posedge clk) !watched_issue || !out_view.valid || out_view.mcast ||
                   (src_view.valid && !src_view.mcast && src_view.dest == held_out));

  issue_busy_kept :
  assert property (@(posedge clk) !watched_issue ||
                   (watched_busy == (in_view.valid && in_view.mcast) &&
                    (!watched_busy || in_view.tclass == watched_busy_class)));

  issue_claim_kept :
  assert property (@(posedge clk) !watched_issue ||
                   (watched_claim == (out_view.valid && out_view.mcast) &&
                    (!watched_claim || (out_view.src == watched_src &&
                                        out_view.tclass == watched_claim_class))));

  issue_maximal :
  assert property (@(posedge clk) !watched_issue || !watched_req ||
                   (watched_cond && !watched_unmasked) || (!watched_clear && touched) ||
                   in_view.valid || out_view.valid);

  issue_after_multicast :
  assert property (@(posedge clk) !watched_issue || (early_seen && late_seen));

  // Every snapshot issues in order within the budget, and nothing else issues
  issue_within_budget :
  assert property (@(posedge clk) !rst_n || !tracking || 32'(age) < LATENCY_MAX);

  issue_follows_snapshot :
  assert property (@(posedge clk) !rst_n || !issue.valid || issue_open != '0);

  issue_idle_empty :
  assert property (@(posedge clk) !rst_n || issue.valid ||
                   (issue.by_input == '0 && issue.by_output == '0));

  flight_bounded :
  assert property (@(posedge clk) !rst_n || 32'(issue_open) <= MAX_INFLIGHT);

  // The invariants below exist for k-induction and make the bounded run
  // several times slower, so they are built only where asked for
`ifdef MCQ_FORMAL_INDUCTION
  // Induction strengthening: the harness counts follow the engine's stage
  // line, which carries every matching from its snapshot to its issue. The
  // engine issues 14 cycles after the snapshot and fills late two before.
  localparam int unsigned STAGES = 14;
  localparam int unsigned STAGE_LATE = STAGES - 2;

  logic [    STAGES:1] stage_valid;
  logic [FLIGHT_W-1:0] stage_all;
  logic [FLIGHT_W-1:0] stage_before_late;
  logic [FLIGHT_W-1:0] stage_older;
  logic [FLIGHT_W-1:0] stage_older_late;
  logic                stage_watched;

  assign stage_valid = u_engine.stage_valid;

  always_comb begin
    stage_all         = '0;
    stage_before_late = '0;
    stage_older       = '0;
    stage_older_late  = '0;
    stage_watched     = 1'b0;
    for (int unsigned n = 1; n <= STAGES; n++) begin
      if (stage_valid[n]) begin
        stage_all = stage_all + 1'b1;
        if (n <= STAGE_LATE) begin
          stage_before_late = stage_before_late + 1'b1;
        end
        if (n > 32'(age) + 1) begin
          stage_older = stage_older + 1'b1;
          if (n <= STAGE_LATE) begin
            stage_older_late = stage_older_late + 1'b1;
          end
        end
        if (n == 32'(age) + 1) begin
          stage_watched = 1'b1;
        end
      end
    end
  end

  flight_counted :
  assert property (@(posedge clk) !rst_n ||
                   (issue_open == stage_all && early_open == FLIGHT_W'(stage_valid[1]) &&
                    late_open == stage_before_late));

  watched_in_stage :
  assert property (@(posedge clk) !rst_n || !tracking ||
                   (stage_watched && early_seen == (age != '0) &&
                    late_seen == (32'(age) >= STAGE_LATE) && issue_ahead == stage_older &&
                    (early_seen || early_ahead == '0) &&
                    (late_seen || late_ahead == stage_older_late)));

  // Every stage holds a snapshot taken on an even phase, numbered as the
  // engine numbered it, and the slots valid are those of the stages
  logic                    stages_timed;
  logic [MAX_INFLIGHT-1:0] stage_slots;

  always_comb begin
    stages_timed = 1'b1;
    stage_slots  = '0;
    for (int unsigned n = 1; n <= STAGES; n++) begin
      if (stage_valid[n]) begin
        if (phase[0] != n[0] ||
            u_engine.stage_number[n][INFLIGHT_W-1:0] !=
            INFLIGHT_W'(u_engine.number - INFLIGHT_W'((n + 1) / 2))) begin
          stages_timed = 1'b0;
        end
        stage_slots[u_engine.stage_number[n][INFLIGHT_W-1:0]] = 1'b1;
      end
    end
  end

  stage_line_timed :
  assert property (@(posedge clk) !rst_n || stages_timed);

  slots_from_stages :
  assert property (@(posedge clk) !rst_n ||
    (snapshot.hold_valid == stage_slots && u_engine.u_state.in_flight == stage_slots));

  // The watched snapshot is the one stored in its slot, a unicast match is
  // a request of its slot, and the issue shows the matches of the slot in
  // the last stage
  logic [INFLIGHT_W-1:0] watched_slot;
  logic [INFLIGHT_W-1:0] issue_slot;
  logic                  slot_pair_matched;

  assign watched_slot = u_engine.stage_number[32'(age)+1][INFLIGHT_W-1:0];
  assign issue_slot = u_engine.stage_number[STAGES][INFLIGHT_W-1:0];
  assign slot_pair_matched = u_engine.u_state.uc_valid[watched_slot][held_in] &&
      u_engine.u_state.uc_dest[watched_slot][held_in] == held_out;

  // The load drops requests from the stored copy, so only the implication
  // holds after it
  watched_stored :
  assert property (@(posedge clk) !rst_n || !tracking ||
                   ((!u_engine.u_store.req[watched_slot][held_in][held_out] || watched_req) &&
                    (!watched_req ||
                     u_engine.u_store.tclass[watched_slot][held_in][held_out] == watched_class)));

  logic matches_requested;

  always_comb begin
    matches_requested = 1'b1;
    for (int unsigned k = 0; k < MAX_INFLIGHT; k++) begin
      for (int unsigned i = 0; i < NUM_PORTS; i++) begin
        if (snapshot.hold_valid[k] && u_engine.u_state.uc_valid[k][i] &&
            !u_engine.u_store.req[k][i][u_engine.u_state.uc_dest[k][i]]) begin
          matches_requested = 1'b0;
        end
      end
    end
  end

  watched_match_requested :
  assert property (@(posedge clk) !rst_n || !tracking || !slot_pair_matched ||
                   u_engine.u_store.req[watched_slot][held_in][held_out]);

  slot_matches_requested :
  assert property (@(posedge clk) !rst_n || matches_requested);

  issue_from_slot :
  assert property (@(posedge clk) !rst_n || issue.valid == stage_valid[STAGES]);

  issue_pair_from_slot :
  assert property (@(posedge clk) !rst_n || !issue.valid || !pair_matched ||
                   (u_engine.u_state.uc_valid[issue_slot][held_in] &&
                    u_engine.u_state.uc_dest[issue_slot][held_in] == held_out &&
                    in_view.tclass == u_engine.u_store.tclass[issue_slot][held_in][held_out]));
`endif

  // The proof is not vacuous: a watched issue with a matched pair, and one
  // with a multicast claim at the watched output
  cover_pair_issued :
  cover property (@(posedge clk) watched_issue && pair_matched);

  cover_claim_issued :
  cover property (@(posedge clk) watched_issue && watched_claim && watched_busy);

  // Maximality is reached in both starter modes, and for a request that was
  // not clear but found no older matching on its pair
  cover_pair_issued_qps :
  cover property (@(posedge clk) watched_issue && pair_matched && watched_qps);

  cover_pair_issued_islip :
  cover property (@(posedge clk) watched_issue && pair_matched && !watched_qps);

  cover_thin_request_issued :
  cover property (@(posedge clk) watched_issue && pair_matched && !watched_clear && !touched);

  // A conditional pair issued after an unmask the load saw, and one unmasked
  // after the load. With the real scheduler neither comes within the depth.
`ifndef MCQ_FORMAL_REAL_MCAST
  cover_cond_issued :
  cover property (@(posedge clk) watched_issue && pair_matched && watched_cond &&
                  !watched_unmasked_late);

  cover_cond_issued_late :
  cover property (@(posedge clk) watched_issue && pair_matched && watched_cond &&
                  watched_unmasked_late);
`endif

  // Every starter mode and every ITER_BUDGET value, 0 to 7, reaches an issue
  // of the watched pair
  for (genvar mode = 0; mode < 2; mode++) begin : g_mode
    for (genvar budget = 0; budget < (1 << ITER_W); budget++) begin : g_budget
      cover_budget_issued :
      cover property (@(posedge clk) watched_issue && pair_matched &&
                      watched_qps == 1'(mode) && watched_budget == ITER_W'(budget));
    end
  end

endmodule
