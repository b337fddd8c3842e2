// Matching engine. Every even phase the registered snapshot of the eligible
// request matrix starts a matching, which passes early multicast allocation,
// the starter, ITER_MAX pipelined iSLIP iterations, the wavefront completion
// pass and the late multicast fill, and issues MATCH_LATENCY cycles later. The
// request matrix stays in the matching's in-flight slot while only the small
// per-slot state moves on, and two banks of grant, accept and completion logic
// take alternate matchings. Requests that were not clear at the snapshot are
// masked live while older matchings can still take the cells the snapshot
// counted, and conditional requests until an older matching has claimed the
// multicast head they wait for, within a window around the snapshot. Those
// unmasked only after the completion load are offered to a unicast step in
// the issue build cycle.
module mcq_match_engine
  import mcq_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    // Only the phase parity is needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input phase_t                phase,
    /* verilator lint_on UNUSEDSIGNAL */
          mcq_cfg_if.unit        cfg,
          mcq_snapshot_if.engine snapshot,
          mcq_mcast_if.engine    mcast,
          mcq_issue_if.engine    issue
);

  localparam int unsigned BANKS = 2;
  localparam int unsigned INDEX_W = INFLIGHT_W - 1;
  localparam int unsigned BLOCKS = 4;
  localparam int unsigned BLOCK_W = $clog2(BLOCKS);
  localparam int unsigned NUMBER_W = (PORT_W > INFLIGHT_W) ? PORT_W : INFLIGHT_W;

  // Cycle of each stage, counted from the snapshot
  localparam int unsigned OFFSET_EARLY = 1;
  localparam int unsigned OFFSET_START = OFFSET_EARLY + 1;
  localparam int unsigned OFFSET_GRANT = OFFSET_START + 1;
  localparam int unsigned OFFSET_ACCEPT = OFFSET_GRANT + 1;
  localparam int unsigned OFFSET_LOAD = OFFSET_GRANT + ITER_MAX;
  localparam int unsigned OFFSET_COMPLETE = OFFSET_LOAD + 1;
  localparam int unsigned OFFSET_LATE = OFFSET_COMPLETE + BLOCKS;
  localparam int unsigned OFFSET_BUILD = OFFSET_LATE + 1;
  localparam int unsigned MATCH_LATENCY = OFFSET_BUILD + 1;

  // Window of the claims that unmask a conditional request. A claim of
  // (i, c, j) at input i comes at least COND_CLAIM_GAP cycles before the
  // conditional release of VOQ (j, c) behind the next head, and a release
  // reaches a snapshot at least COND_SNAP_GAP cycles later. So a claim of an
  // older matching made later than COND_CLAIM_WINDOW cycles before the
  // snapshot is a claim of the head that the request waits for, or of a
  // later one. The order and request aggregation checkers assert both gaps.
  localparam int unsigned COND_CLAIM_GAP = 6;
  localparam int unsigned COND_SNAP_GAP = 2;
  localparam int unsigned COND_CLAIM_WINDOW = COND_CLAIM_GAP + COND_SNAP_GAP;

  // Live mask lanes, one per pair of offsets from the starter to the load
  localparam int unsigned MASK_LANES = (OFFSET_LOAD - OFFSET_START) / 2 + 1;

  localparam int unsigned MASK_LANE_W = (MASK_LANES > 1) ? $clog2(MASK_LANES) : 1;

  // One more lane for the late-fill unicast step
  localparam int unsigned LIVE_LANES = MASK_LANES + 1;
  localparam int unsigned LATE_LANE = MASK_LANES;

  // The late fill of the matching d numbers older runs at this matching's
  // offset OFFSET_LATE - 2 d, and the load's mask sees claims made up to
  // OFFSET_LOAD - 2, so sources one to SOURCES land after the load
  localparam int unsigned SOURCES = (OFFSET_LATE - OFFSET_LOAD + 1) / 2;

  // The issue phase must follow from the snapshot phase, early allocation and
  // late fill must fall on opposite cycle parities, and every matching in
  // flight needs a slot of its own.
  if ((MATCH_LATENCY % 4) != 2 || MATCH_LATENCY > 16) begin : g_latency_check
    $error("mcq_match_engine: latency %0d does not issue on the opposite phase", MATCH_LATENCY);
  end
  if (((OFFSET_LATE - OFFSET_EARLY) % 2) != 1) begin : g_parity_check
    $error("mcq_match_engine: early allocation and late fill share a parity");
  end
  if (MAX_INFLIGHT * 2 < MATCH_LATENCY + 2) begin : g_slot_check
    $error("mcq_match_engine: %0d slots for a latency of %0d", MAX_INFLIGHT, MATCH_LATENCY);
  end
  if ((1 << PORT_W) != NUM_PORTS || NUM_PORTS < BLOCKS) begin : g_ports_check
    $error("mcq_match_engine: NUM_PORTS %0d is not a power of two from 4", NUM_PORTS);
  end

  // Snapshots and the stage pipeline
  logic                                                          take;
  logic       [    NUMBER_W-1:0]                                 number;
  logic       [      ITER_W-1:0]                                 budget;
  logic       [ MATCH_LATENCY:1]                                 stage_valid;
  logic       [ MATCH_LATENCY:1][   NUMBER_W-1:0]                stage_number;
  logic       [   OFFSET_LOAD:1][     ITER_W-1:0]                stage_budget;
  logic       [  OFFSET_START:1]                                 stage_qps;

  // Snapshot by output, [output][input], and its level bit planes
  port_mask_t [   NUM_PORTS-1:0]                                 column;
  port_mask_t [   NUM_PORTS-1:0][    LEVEL_W-1:0]                column_level_bit;
  port_mask_t [   NUM_PORTS-1:0]                                 column_thin;
  logic       [   NUM_PORTS-1:0][  NUM_PORTS-1:0]                snap_cond_thin;
  logic       [   NUM_PORTS-1:0][  NUM_PORTS-1:0]                snap_many;
  port_mask_t [   NUM_PORTS-1:0]                                 column_many;
  port_mask_t [   NUM_PORTS-1:0]                                 column_ordinary;

  // Early summary of the unicast requests per output
  port_mask_t                                                    summary_request;
  level_t     [   NUM_PORTS-1:0]                                 summary_level;
  port_mask_t                                                    early_request;
  level_t     [   NUM_PORTS-1:0]                                 early_level;

  // Bank schedule
  logic       [       BANKS-1:0]                                 grant_active;
  logic       [       BANKS-1:0]                                 grant_first;
  logic       [       BANKS-1:0][MASK_LANE_W-1:0]                grant_lane;
  logic       [       BANKS-1:0][    INDEX_W-1:0]                grant_index;
  logic       [       BANKS-1:0]                                 accept_active;
  logic       [       BANKS-1:0]                                 accept_first;
  logic       [       BANKS-1:0][    INDEX_W-1:0]                accept_index;
  logic       [       BANKS-1:0]                                 complete_active;
  logic       [       BANKS-1:0][    BLOCK_W-1:0]                complete_block;
  logic       [       BANKS-1:0][    INDEX_W-1:0]                complete_index;

  // Store reads
  logic       [MAX_INFLIGHT-1:0][  NUM_PORTS-1:0][NUM_PORTS-1:0] slot_req;
  logic       [MAX_INFLIGHT-1:0][  NUM_PORTS-1:0][NUM_PORTS-1:0] slot_req_next;
  port_mask_t [       BANKS-1:0][  NUM_PORTS-1:0]                grant_req;
  port_mask_t [       BANKS-1:0][  NUM_PORTS-1:0][  LEVEL_W-1:0] grant_level_bit;
  logic       [       BANKS-1:0]                                 grant_copy;
  port_mask_t [       BANKS-1:0][  NUM_PORTS-1:0]                grant_open;
  logic       [   NUM_PORTS-1:0][  NUM_PORTS-1:0]                load_req;
  logic       [   NUM_PORTS-1:0][  NUM_PORTS-1:0]                load_block;
  logic       [   NUM_PORTS-1:0][  NUM_PORTS-1:0]                load_open;
  logic       [   NUM_PORTS-1:0][  NUM_PORTS-1:0]                load_drop;
  logic       [   NUM_PORTS-1:0][  NUM_PORTS-1:0]                load_cond_block;
  logic       [MAX_INFLIGHT-1:0][  NUM_PORTS-1:0][NUM_PORTS-1:0] slot_cond_thin;
  class_t     [MAX_INFLIGHT-1:0][  NUM_PORTS-1:0][NUM_PORTS-1:0] slot_class;
  logic       [MAX_INFLIGHT-1:0][  NUM_PORTS-1:0][NUM_PORTS-1:0] slot_many;
  logic       [MAX_INFLIGHT-1:0][  NUM_PORTS-1:0][NUM_PORTS-1:0] slot_dropped;
  logic       [MAX_INFLIGHT-1:0][  NUM_PORTS-1:0][NUM_PORTS-1:0] slot_dropped_next;
  logic       [MAX_INFLIGHT-1:0][  NUM_PORTS-1:0][NUM_PORTS-1:0] slot_live_req;
  logic       [MAX_INFLIGHT-1:0][  NUM_PORTS-1:0][NUM_PORTS-1:0] slot_live_req_next;
  class_t     [   NUM_PORTS-1:0][  NUM_PORTS-1:0]                issue_class;

  // State views and writes
  port_mask_t [       BANKS-1:0]                                 grant_in_matched;
  port_mask_t [       BANKS-1:0]                                 grant_out_matched;
  port_mask_t [       BANKS-1:0]                                 accept_out_matched;
  port_mask_t [       BANKS-1:0]                                 accept_in_set;
  port_t      [       BANKS-1:0][  NUM_PORTS-1:0]                accept_in_dest;
  port_mask_t [       BANKS-1:0]                                 accept_out_set;
  port_mask_t [       BANKS-1:0]                                 complete_in_matched;
  port_mask_t [       BANKS-1:0]                                 complete_out_matched;
  port_mask_t [       BANKS-1:0]                                 complete_in_set;
  port_t      [       BANKS-1:0][  NUM_PORTS-1:0]                complete_in_dest;
  port_mask_t [       BANKS-1:0]                                 complete_out_set;
  port_mask_t                                                    issue_uc_valid;
  port_t      [   NUM_PORTS-1:0]                                 issue_uc_dest;
  port_mask_t                                                    issue_mc_busy;
  port_mask_t                                                    issue_mc_claim;
  port_t      [   NUM_PORTS-1:0]                                 issue_mc_src;
  class_t     [   NUM_PORTS-1:0]                                 issue_mc_class;

  // Round-robin pointers and their moves
  port_t      [   NUM_PORTS-1:0]                                 grant_ptr;
  port_t      [   NUM_PORTS-1:0]                                 accept_ptr;
  port_mask_t [       BANKS-1:0]                                 grant_ptr_write;
  port_t      [       BANKS-1:0][  NUM_PORTS-1:0]                grant_ptr_next;
  port_mask_t [       BANKS-1:0]                                 accept_ptr_write;
  port_t      [       BANKS-1:0][  NUM_PORTS-1:0]                accept_ptr_next;

  // Starter
  logic                                                          start_active;
  logic       [   NUM_PORTS-1:0][  NUM_PORTS-1:0]                cond_recent;
  logic       [   NUM_PORTS-1:0][  NUM_PORTS-1:0]                start_weighted;
  port_mask_t [   NUM_PORTS-1:0]                                 start_proposal;
  port_mask_t                                                    start_in_set;
  port_t      [   NUM_PORTS-1:0]                                 start_in_dest;
  port_mask_t                                                    start_out_set;
  port_mask_t                                                    start_in_matched;
  port_mask_t                                                    start_out_matched;

  // Live masks
  logic       [  LIVE_LANES-1:0][ INFLIGHT_W-1:0]                lane_slot;
  port_mask_t [  LIVE_LANES-1:0][  NUM_PORTS-1:0]                lane_thin;
  port_mask_t [  LIVE_LANES-1:0][  NUM_PORTS-1:0]                lane_many;
  port_mask_t [  LIVE_LANES-1:0][  NUM_PORTS-1:0]                lane_block;
  port_mask_t [  LIVE_LANES-1:0][  NUM_PORTS-1:0]                lane_cond_block;
  port_mask_t [  LIVE_LANES-1:0][  NUM_PORTS-1:0]                lane_closed;
  logic                                                          load_lane_valid;
  port_mask_t [   NUM_PORTS-1:0]                                 lane_ordinary_thin;

  // Late-fill unicast step
  logic       [   NUM_PORTS-1:0][  NUM_PORTS-1:0]                step_req;
  port_mask_t                                                    step_start;
  port_mask_t                                                    step_in_free;
  port_mask_t                                                    step_out_free;
  logic       [   NUM_PORTS-1:0][  NUM_PORTS-1:0]                step_open;
  logic       [     SOURCES-1:0][  NUM_PORTS-1:0][NUM_PORTS-1:0] late_source;
  port_mask_t                                                    step_in_set;
  port_t      [   NUM_PORTS-1:0]                                 step_in_dest;
  port_mask_t                                                    step_out_set;
  logic       [   NUM_PORTS-1:0][  NUM_PORTS-1:0]                step_pair;
  logic       [MAX_INFLIGHT-1:0][  NUM_PORTS-1:0][NUM_PORTS-1:0] slot_hold;

  // Late fill request
  port_mask_t                                                    late_in_free;
  port_mask_t                                                    late_out_free;

  // Every even phase starts a matching number, with or without a snapshot, so
  // a skipped snapshot leaves its slot empty and the planes stay in step.
  assign take = snapshot.snap_valid && !phase[0];

  always_comb begin
    if (cfg.glb.iter_budget == '0) begin
      budget = ITER_W'(1);
    end else if (32'(cfg.glb.iter_budget) > ITER_MAX) begin
      budget = ITER_W'(ITER_MAX);
    end else begin
      budget = cfg.glb.iter_budget;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      number       <= '0;
      stage_valid  <= '0;
      stage_number <= '0;
      stage_budget <= '0;
      stage_qps    <= '0;
    end else begin
      if (!phase[0]) begin
        number <= number + 1'b1;
      end
      stage_valid  <= {stage_valid[MATCH_LATENCY-1:1], take};
      stage_number <= {stage_number[MATCH_LATENCY-1:1], number};
      stage_budget <= {stage_budget[OFFSET_LOAD-1:1], budget};
      stage_qps    <= {stage_qps[OFFSET_START-1:1], cfg.glb.starter_qps};
    end
  end

  // Snapshot turned by output
  for (genvar j = 0; j < NUM_PORTS; j++) begin : g_column
    for (genvar i = 0; i < NUM_PORTS; i++) begin : g_input
      assign column[j][i] = snapshot.req[i][j];
      assign column_thin[j][i] = snapshot.req[i][j] && !snapshot.req_clear[i][j];
      assign column_many[j][i] = snap_many[i][j];
      assign column_ordinary[j][i] = snapshot.req[i][j] && !snapshot.req_cond[i][j];
      assign snap_many[i][j] = snapshot.req_count[i][j] > sched_count_t'(1);
      assign snap_cond_thin[i][j] = snapshot.req[i][j] && snapshot.req_cond[i][j] &&
          !snapshot.req_clear[i][j];
      for (genvar b = 0; b < LEVEL_W; b++) begin : g_bit
        assign column_level_bit[j][b][i] = snapshot.req_level[i][j][b];
      end
    end
  end

  // Unicast summary for the early allocation. Conditional requests are left
  // out, because a multicast claim of their output is what they wait for.
  for (genvar j = 0; j < NUM_PORTS; j++) begin : g_summary
    logic [(1<<LEVEL_W)-1:0] present;

    always_comb begin
      for (int unsigned l = 0; l < (1 << LEVEL_W); l++) begin
        port_mask_t at_level;
        at_level = column_ordinary[j];
        for (int unsigned b = 0; b < LEVEL_W; b++) begin
          if (((l >> b) & 1) != 0) begin
            at_level = at_level & column_level_bit[j][b];
          end else begin
            at_level = at_level & ~column_level_bit[j][b];
          end
        end
        present[l] = |at_level;
      end
    end

    always_comb begin
      summary_request[j] = |column_ordinary[j];
      summary_level[j]   = '0;
      for (int unsigned l = 1; l < (1 << LEVEL_W); l++) begin
        if (present[l]) begin
          summary_level[j] = level_t'(l);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      early_request <= '0;
      early_level   <= '0;
    end else begin
      early_request <= take ? summary_request : '0;
      early_level   <= take ? summary_level : '0;
    end
  end

  // Early multicast allocation
  assign mcast.early_valid      = stage_valid[OFFSET_EARLY];
  assign mcast.early_slot       = stage_number[OFFSET_EARLY][INFLIGHT_W-1:0];
  assign mcast.early_uc_request = early_request;
  assign mcast.early_uc_level   = early_level;

  // Which matching each bank serves in this cycle. Matchings of one bank are
  // four cycles apart, so each window holds at most one of them.
  for (genvar b = 0; b < BANKS; b++) begin : g_schedule
    always_comb begin
      grant_active[b]    = 1'b0;
      grant_first[b]     = 1'b0;
      grant_lane[b]      = '0;
      grant_index[b]     = '0;
      accept_active[b]   = 1'b0;
      accept_first[b]    = 1'b0;
      accept_index[b]    = '0;
      complete_active[b] = 1'b0;
      complete_block[b]  = '0;
      complete_index[b]  = '0;
      for (int unsigned k = 1; k <= ITER_MAX; k++) begin
        if (stage_valid[OFFSET_GRANT+k-1] && (stage_number[OFFSET_GRANT+k-1][0] == 1'(b))) begin
          grant_active[b] = k <= 32'(stage_budget[OFFSET_GRANT+k-1]);
          grant_first[b]  = k == 1;
          grant_lane[b]   = MASK_LANE_W'((OFFSET_GRANT + k - 1 - OFFSET_START) / 2);
          grant_index[b]  = stage_number[OFFSET_GRANT+k-1][INFLIGHT_W-1:1];
        end
        if (stage_valid[OFFSET_ACCEPT+k-1] && (stage_number[OFFSET_ACCEPT+k-1][0] == 1'(b))) begin
          accept_active[b] = k <= 32'(stage_budget[OFFSET_ACCEPT+k-1]);
          accept_first[b]  = k == 1;
          accept_index[b]  = stage_number[OFFSET_ACCEPT+k-1][INFLIGHT_W-1:1];
        end
      end
      for (int unsigned k = 0; k < BLOCKS; k++) begin
        if (stage_valid[OFFSET_COMPLETE+k] && (stage_number[OFFSET_COMPLETE+k][0] == 1'(b))) begin
          complete_active[b] = 1'b1;
          complete_block[b]  = BLOCK_W'(k);
          complete_index[b]  = stage_number[OFFSET_COMPLETE+k][INFLIGHT_W-1:1];
        end
      end
    end
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_copy
    assign grant_copy[b] = grant_index[b][0];
  end

  mcq_match_store u_store (
      .clk              (clk),
      .write            (take),
      .write_slot       (number[INFLIGHT_W-1:0]),
      .write_req        (snapshot.req),
      .write_class      (snapshot.req_class),
      .write_column     (column),
      .write_thin       (column_thin),
      .write_level_bit  (column_level_bit),
      .write_cond_thin  (snap_cond_thin),
      .write_many       (snap_many),
      .write_many_column(column_many),
      .req              (slot_req),
      .req_next         (slot_req_next),
      .tclass           (slot_class),
      .cond_thin        (slot_cond_thin),
      .many             (slot_many),
      .grant_copy       (grant_copy),
      .grant_req        (grant_req),
      .grant_level_bit  (grant_level_bit),
      .lane_slot        (lane_slot[MASK_LANES-1:0]),
      .lane_thin        (lane_thin[MASK_LANES-1:0]),
      .lane_many        (lane_many[MASK_LANES-1:0]),
      .load             (stage_valid[OFFSET_LOAD]),
      .load_slot        (stage_number[OFFSET_LOAD][INFLIGHT_W-1:0]),
      .load_req         (load_req),
      .load_drop        (load_drop),
      .issue_slot       (stage_number[OFFSET_BUILD][INFLIGHT_W-1:0]),
      .issue_class      (issue_class)
  );

  mcq_match_state #(
      .MATCH_LATENCY(MATCH_LATENCY),
      .FIRST_OFFSET (OFFSET_START - 1),
      .MASK_LANES   (MASK_LANES),
      .LATE_OFFSET  (OFFSET_BUILD - 2)
  ) u_state (
      .clk                 (clk),
      .rst_n               (rst_n),
      .open                (take),
      .open_slot           (number[INFLIGHT_W-1:0]),
      .close               (stage_valid[MATCH_LATENCY]),
      .close_slot          (stage_number[MATCH_LATENCY][INFLIGHT_W-1:0]),
      .retire              (!phase[0]),
      .early_write         (stage_valid[OFFSET_EARLY]),
      .early_slot          (stage_number[OFFSET_EARLY][INFLIGHT_W-1:0]),
      .early_in_busy       (mcast.early_in_busy),
      .early_out_claim     (mcast.early_out_claim),
      .early_out_src       (mcast.early_out_src),
      .early_out_class     (mcast.early_out_class),
      .start_write         (start_active),
      .start_slot          (stage_number[OFFSET_START][INFLIGHT_W-1:0]),
      .start_in_set        (start_in_set),
      .start_in_dest       (start_in_dest),
      .start_out_set       (start_out_set),
      .start_in_matched    (start_in_matched),
      .start_out_matched   (start_out_matched),
      .late_write          (stage_valid[OFFSET_LATE]),
      .late_slot           (stage_number[OFFSET_LATE][INFLIGHT_W-1:0]),
      .late_in_busy        (mcast.late_in_busy),
      .late_out_claim      (mcast.late_out_claim),
      .late_out_src        (mcast.late_out_src),
      .late_out_class      (mcast.late_out_class),
      .grant_index         (grant_index),
      .grant_in_matched    (grant_in_matched),
      .grant_out_matched   (grant_out_matched),
      .accept_write        (accept_active),
      .accept_index        (accept_index),
      .accept_in_set       (accept_in_set),
      .accept_in_dest      (accept_in_dest),
      .accept_out_set      (accept_out_set),
      .accept_out_matched  (accept_out_matched),
      .complete_write      (complete_active),
      .complete_index      (complete_index),
      .complete_in_set     (complete_in_set),
      .complete_in_dest    (complete_in_dest),
      .complete_out_set    (complete_out_set),
      .complete_in_matched (complete_in_matched),
      .complete_out_matched(complete_out_matched),
      .step_write          (stage_valid[OFFSET_BUILD]),
      .step_in_set         (step_in_set),
      .step_in_dest        (step_in_dest),
      .step_out_set        (step_out_set),
      .issue_slot          (stage_number[OFFSET_BUILD][INFLIGHT_W-1:0]),
      .issue_uc_valid      (issue_uc_valid),
      .issue_uc_dest       (issue_uc_dest),
      .issue_mc_busy       (issue_mc_busy),
      .issue_mc_claim      (issue_mc_claim),
      .issue_mc_src        (issue_mc_src),
      .issue_mc_class      (issue_mc_class),
      .req                 (slot_live_req),
      .req_next            (slot_live_req_next),
      .hold_valid          (snapshot.hold_valid),
      .hold                (slot_hold),
      .hold_firm           (snapshot.hold_firm),
      .shifted             (!phase[0]),
      .lane_slot           (lane_slot),
      .lane_thin           (lane_thin),
      .lane_many           (lane_many),
      .lane_block          (lane_block),
      .lane_ordinary_thin  (lane_ordinary_thin)
  );

  assign snapshot.hold = slot_hold;
  assign snapshot.hold_class = slot_class;

  // A dropped conditional request holds nothing
  assign slot_live_req = slot_req & ~slot_dropped;
  assign slot_live_req_next = slot_req_next & ~slot_dropped_next;

  // Claims that decide the conditional requests, and the conditional masks
  mcq_match_claims #(
      .LIVE_LANES(LIVE_LANES),
      .SOURCES   (SOURCES),
      .WINDOW    (COND_CLAIM_WINDOW)
  ) u_claims (
      .clk            (clk),
      .rst_n          (rst_n),
      .open           (take),
      .open_slot      (number[INFLIGHT_W-1:0]),
      .open_cond      (snapshot.req_cond),
      .open_class     (snapshot.req_class),
      .tclass         (slot_class),
      .early_write    (stage_valid[OFFSET_EARLY]),
      .early_out_claim(mcast.early_out_claim),
      .early_out_src  (mcast.early_out_src),
      .early_out_class(mcast.early_out_class),
      .late_write     (stage_valid[OFFSET_LATE]),
      .late_slot      (stage_number[OFFSET_LATE][INFLIGHT_W-1:0]),
      .late_out_claim (mcast.late_out_claim),
      .late_out_src   (mcast.late_out_src),
      .late_out_class (mcast.late_out_class),
      .lane_slot      (lane_slot),
      .lane_cond_block(lane_cond_block),
      .dropped        (slot_dropped),
      .dropped_next   (slot_dropped_next),
      .late_source    (late_source),
      .recent_pair    (cond_recent)
  );

  // Live masks, computed a cycle ahead from the offsets before each lane's
  for (genvar l = 0; l < MASK_LANES; l++) begin : g_lane
    assign lane_slot[l] = phase[0] ? stage_number[OFFSET_START-1+2*l][INFLIGHT_W-1:0] :
        stage_number[OFFSET_START+2*l][INFLIGHT_W-1:0];
  end

  assign lane_slot[LATE_LANE] = phase[0] ? stage_number[OFFSET_BUILD-2][INFLIGHT_W-1:0] :
      stage_number[OFFSET_BUILD-1][INFLIGHT_W-1:0];

  // The ordinary requests of the load lane that were not clear, by output.
  // Those that older matches and issues alone mask stop holding their pairs.
  assign load_lane_valid = phase[0] ? stage_valid[OFFSET_START-1+2*(MASK_LANES-1)] :
      stage_valid[OFFSET_START+2*(MASK_LANES-1)];

  for (genvar j = 0; j < NUM_PORTS; j++) begin : g_ordinary_thin
    for (genvar i = 0; i < NUM_PORTS; i++) begin : g_input
      assign lane_ordinary_thin[j][i] = load_lane_valid && lane_thin[MASK_LANES-1][j][i] &&
          !slot_cond_thin[lane_slot[MASK_LANES-1]][i][j];
    end
  end

  // The late lane's requests that were not clear, by output
  for (genvar j = 0; j < NUM_PORTS; j++) begin : g_late_thin
    for (genvar i = 0; i < NUM_PORTS; i++) begin : g_input
      assign lane_thin[LATE_LANE][j][i] = slot_cond_thin[lane_slot[LATE_LANE]][i][j];
      assign lane_many[LATE_LANE][j][i] = slot_many[lane_slot[LATE_LANE]][i][j];
    end
  end

  for (genvar l = 0; l < LIVE_LANES; l++) begin : g_closed
    assign lane_closed[l] = lane_block[l] | lane_cond_block[l];
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_open
    for (genvar j = 0; j < NUM_PORTS; j++) begin : g_output
      assign grant_open[b][j] = grant_req[b][j] & ~lane_closed[grant_lane[b]][j];
    end
  end

  // The completion pass keeps the mask of its load, so it ends maximal over
  // the requests still open then. Those it drops stop holding their pairs,
  // except conditional ones: they stay for the late-fill unicast step, and
  // their holds keep younger matchings off the cell until then.
  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_load
    for (genvar j = 0; j < NUM_PORTS; j++) begin : g_output
      assign load_block[i][j]      = lane_block[MASK_LANES-1][j][i];
      assign load_cond_block[i][j] = lane_cond_block[MASK_LANES-1][j][i];
    end
    assign load_open[i] = load_req[i] & ~load_block[i] & ~load_cond_block[i];
    assign load_drop[i] = load_block[i] & ~load_cond_block[i];
  end

  // Starter. Round-robin mode starts the iterations from an empty unicast
  // matching, and queue-proportional mode from the starter's proposals. The
  // mode is kept per matching from its snapshot.
  assign start_active   = stage_valid[OFFSET_START] && stage_qps[OFFSET_START];

  // A conditional pair with no claim of its input and output in the cycles
  // before the snapshot weighs nothing in the draw, because the starter's
  // mask would drop it. Only the late fill of the snapshot cycle itself could
  // still unmask it, and the iterations take such a pair.
  assign start_weighted = snapshot.req & ~(snapshot.req_cond & ~cond_recent);

  mcq_match_starter u_starter (
      .clk        (clk),
      .rst_n      (rst_n),
      .take       (take),
      .req        (start_weighted),
      .req_count  (snapshot.req_count),
      .propose    (stage_valid[OFFSET_EARLY]),
      .active     (start_active),
      .in_matched (start_in_matched),
      .out_matched(start_out_matched),
      .block      (lane_closed[0]),
      .proposal   (start_proposal),
      .in_set     (start_in_set),
      .in_dest    (start_in_dest),
      .out_set    (start_out_set)
  );

  // Iterations
  for (genvar b = 0; b < BANKS; b++) begin : g_iter
    mcq_match_iter u_iter (
        .clk               (clk),
        .rst_n             (rst_n),
        .grant_active      (grant_active[b]),
        .grant_first       (grant_first[b]),
        .grant_req         (grant_open[b]),
        .grant_level_bit   (grant_level_bit[b]),
        .grant_in_matched  (grant_in_matched[b]),
        .grant_out_matched (grant_out_matched[b]),
        .grant_ptr         (grant_ptr),
        .accept_active     (accept_active[b]),
        .accept_first      (accept_first[b]),
        .accept_out_matched(accept_out_matched[b]),
        .accept_ptr        (accept_ptr),
        .accept_in_set     (accept_in_set[b]),
        .accept_in_dest    (accept_in_dest[b]),
        .accept_out_set    (accept_out_set[b]),
        .grant_ptr_write   (grant_ptr_write[b]),
        .grant_ptr_next    (grant_ptr_next[b]),
        .accept_ptr_write  (accept_ptr_write[b]),
        .accept_ptr_next   (accept_ptr_next[b])
    );
  end

  // Only one bank runs an iteration-1 accept in any cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      grant_ptr  <= '0;
      accept_ptr <= '0;
    end else begin
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        for (int unsigned b = 0; b < BANKS; b++) begin
          if (grant_ptr_write[b][p]) begin
            grant_ptr[p] <= grant_ptr_next[b][p];
          end
          if (accept_ptr_write[b][p]) begin
            accept_ptr[p] <= accept_ptr_next[b][p];
          end
        end
      end
    end
  end

  // Completion pass
  mcq_match_complete u_complete (
      .clk            (clk),
      .load_valid     (stage_valid[OFFSET_LOAD]),
      .load_bank      (stage_number[OFFSET_LOAD][0]),
      .load_start     (stage_number[OFFSET_LOAD][PORT_W-1:0]),
      .load_req       (load_open),
      .run_active     (complete_active),
      .run_block      (complete_block),
      .run_in_matched (complete_in_matched),
      .run_out_matched(complete_out_matched),
      .run_in_set     (complete_in_set),
      .run_in_dest    (complete_in_dest),
      .run_out_set    (complete_out_set)
  );

  // Late multicast fill, offered the ports still free after the last block
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      late_in_free  <= '0;
      late_out_free <= '0;
    end else begin
      late_in_free  <= '0;
      late_out_free <= '0;
      for (int unsigned b = 0; b < BANKS; b++) begin
        if (complete_active[b] && (complete_block[b] == BLOCK_W'(BLOCKS - 1))) begin
          late_in_free  <= ~(complete_in_matched[b] | complete_in_set[b]);
          late_out_free <= ~(complete_out_matched[b] | complete_out_set[b]);
        end
      end
    end
  end

  assign mcast.late_valid    = stage_valid[OFFSET_LATE];
  assign mcast.late_slot     = stage_number[OFFSET_LATE][INFLIGHT_W-1:0];
  assign mcast.late_in_free  = late_in_free;
  assign mcast.late_out_free = late_out_free;

  // Inputs of the late-fill unicast step, registered in the late fill cycle.
  // The store changes a slot's requests only at its snapshot and its
  // completion load, so the copy taken a cycle early is exact. The free ports
  // are those offered to the multicast late fill less the ones it took,
  // which is the slot state of the issue build cycle.
  always_ff @(posedge clk) begin
    step_req <= slot_req[stage_number[OFFSET_LATE][INFLIGHT_W-1:0]];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step_start    <= '1;
      step_in_free  <= '0;
      step_out_free <= '0;
    end else begin
      for (int unsigned j = 0; j < NUM_PORTS; j++) begin
        step_start[j] <= j >= 32'(stage_number[OFFSET_LATE][PORT_W-1:0]);
      end
      step_in_free  <= stage_valid[OFFSET_LATE] ? late_in_free & ~mcast.late_in_busy : '0;
      step_out_free <= stage_valid[OFFSET_LATE] ? late_out_free & ~mcast.late_out_claim : '0;
    end
  end

  // Late-fill unicast step over the requests still kept and open in the late
  // lane, on the ports left free by the multicast late fill. Only conditional
  // requests unmasked after the load can be open with both ends free here.
  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_step
    for (genvar j = 0; j < NUM_PORTS; j++) begin : g_output
      assign step_open[i][j] = step_req[i][j] && !lane_closed[LATE_LANE][j][i];
    end
  end

  mcq_match_late #(
      .SOURCES(SOURCES)
  ) u_late (
      .start_mask(step_start),
      .open_pair (step_open),
      .source    (late_source),
      .in_free   (step_in_free),
      .out_free  (step_out_free),
      .in_set    (step_in_set),
      .in_dest   (step_in_dest),
      .out_set   (step_out_set),
      .pair      (step_pair)
  );

  // Issue, on plane A for even matching numbers
  mcq_match_issue u_issue (
      .clk         (clk),
      .rst_n       (rst_n),
      .build       (stage_valid[OFFSET_BUILD]),
      .build_plane (stage_number[OFFSET_BUILD][0]),
      .uc_valid    (issue_uc_valid),
      .uc_dest     (issue_uc_dest),
      .step_in_set (step_in_set),
      .step_in_dest(step_in_dest),
      .step_pair   (step_pair),
      .mc_busy     (issue_mc_busy),
      .mc_claim    (issue_mc_claim),
      .mc_src      (issue_mc_src),
      .mc_class    (issue_mc_class),
      .req_class   (issue_class),
      .issue_valid (issue.valid),
      .issue_plane (issue.plane),
      .by_output   (issue.by_output),
      .by_input    (issue.by_input)
  );

endmodule
