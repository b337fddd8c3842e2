// Formal harness of one input buffer, mcq_ingress_buffer, from the cell
// stream to the read-out beats. The harness plays the ingress port, the
// verdict timing of admission and the scheduler, and tags two unicast cells
// of one flow (output, class) by a mark in the top bits of every beat. The
// cells of a flow are numbered in the order their last beats arrive admitted,
// and the n-th issue of the flow's VOQ must read out exactly the n-th cell.
module mcq_datapath_formal
  import mcq_pkg::*;
  import mcq_ingress_buffer_pkg::*;
#(
    parameter port_t PORT = port_t'(1)
) (
    input logic clk,
    input logic rst_n,

    // Watched flow
    input port_t  watch_out,
    input class_t watch_class,

    // Ingress port side
    input logic         beat_valid,
    input port_t        cell_dest,
    input class_t       cell_class,
    input logic   [1:0] cell_mark,

    // Admission side
    input logic   admit_free,
    input logic   attr_lossless,
    input logic   attr_credit,
    input class_t attr_vc,
    input logic   attr_epoch,
    input queue_t lookup_queue,

    // Scheduler side
    input logic   issue_request,
    input port_t  issue_dest,
    input class_t issue_class
);

  localparam int unsigned MARK_W = 2;
  localparam int unsigned TAGS = 2;
  localparam int unsigned TALLY_W = 5;
  localparam int unsigned AGE_W = 5;
  localparam int unsigned PAYLOAD_W = DATA_W - MARK_W - BEAT_W;
  // Cycles from the last beat of a cell to its schedulable-count increment
  localparam int unsigned RELEASE_BOUND = 8;

  typedef logic [TALLY_W-1:0] tally_t;
  typedef logic [AGE_W-1:0] age_t;
  typedef logic [MARK_W-1:0] mark_t;

  mcq_cfg_if cfg ();
  mcq_cell_if rx_cell ();
  mcq_admit_if admit ();
  mcq_issue_if issue ();
  mcq_sched_count_if count ();
  mcq_mcast_head_if mcast_head ();
  mcq_beat_if readout ();
  mcq_flush_if flush ();
  mcq_event_if events ();

  phase_t phase;
  logic   reinit;

  mcq_ingress_buffer u_buffer (
      .clk       (clk),
      .port_id   (PORT),
      .rst_n     (rst_n),
      .phase     (phase),
      .cfg       (cfg.unit),
      .rx_cell   (rx_cell.sink),
      .admit     (admit.buffer),
      .issue     (issue.sink),
      .count     (count.buffer),
      .mcast_head(mcast_head.buffer),
      .readout   (readout.src),
      .flush     (flush.buffer),
      .events    (events.buffer_unit),
      .reinit    (reinit)
  );

  // Reset in the first cycle only
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  assume_reset_once :
  assume property (@(posedge clk) started != !rst_n);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase <= '0;
    end else begin
      phase <= phase + 1'b1;
    end
  end

  // Units this harness leaves out
  assign cfg.glb                   = '0;
  assign cfg.cls                   = '0;
  assign cfg.port                  = '0;
  assign cfg.port_up               = '1;
  assign cfg.port_up_next          = '1;
  assign flush.request             = '0;
  assign mcast_head.advance_valid  = 1'b0;
  assign mcast_head.advance_class  = '0;
  assign mcast_head.claim_valid    = 1'b0;
  assign mcast_head.claim_class    = '0;
  assign mcast_head.claim_outputs  = '0;
  assign mcast_head.claim_first    = 1'b0;
  assign mcast_head.remove_valid   = 1'b0;
  assign mcast_head.remove_class   = '0;
  assign mcast_head.remove_outputs = '0;
  assign mcast_head.issue_addr     = '0;

  // Ingress port: four beats per cell, idle cycles anywhere, unicast only
  logic  [BEAT_W-1:0] beat_index;
  logic               sop;
  logic               eop;
  mark_t              held_mark;
  mark_t              mark;

  assign sop  = beat_valid && beat_index == '0;
  assign eop  = beat_valid && beat_index == BEAT_W'(BEATS - 1);
  assign mark = sop ? cell_mark : held_mark;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_index <= '0;
      held_mark  <= '0;
    end else if (beat_valid) begin
      beat_index <= beat_index + 1'b1;
      if (sop) begin
        held_mark <= cell_mark;
      end
    end
  end

  assign rx_cell.beat_valid        = beat_valid;
  assign rx_cell.beat_sop          = sop;
  assign rx_cell.beat_eop          = eop;
  assign rx_cell.beat_data         = {mark, beat_index, PAYLOAD_W'(0)};
  assign rx_cell.info.mcast        = 1'b0;
  assign rx_cell.info.dest         = cell_dest;
  assign rx_cell.info.fanout       = '0;
  assign rx_cell.info.tclass       = cell_class;
  assign rx_cell.info.vc           = attr_vc;
  assign rx_cell.info.lossless     = attr_lossless;
  assign rx_cell.abort             = 1'b0;
  assign rx_cell.drop_credit_valid = 1'b0;
  assign rx_cell.drop_credit_vc    = '0;

  // Admission: a verdict exactly three cycles after the first beat, and a
  // refusal for a cell that got no address
  logic verdict_pipe_1;
  logic verdict_pipe_2;
  logic verdict_valid;
  logic verdict_no_buffer;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      verdict_pipe_1 <= 1'b0;
      verdict_pipe_2 <= 1'b0;
      verdict_valid  <= 1'b0;
    end else begin
      verdict_pipe_1 <= sop;
      verdict_pipe_2 <= verdict_pipe_1;
      verdict_valid  <= verdict_pipe_2;
    end
    if (verdict_pipe_1) begin
      verdict_no_buffer <= admit.no_buffer;
    end
  end

  assign admit.lookup_queue     = lookup_queue;
  assign admit.verdict_valid    = verdict_valid;
  assign admit.verdict_admit    = verdict_valid && admit_free && !verdict_no_buffer;
  assign admit.verdict_lossless = attr_lossless;
  assign admit.verdict_credit   = attr_credit;
  assign admit.verdict_vc       = attr_vc;
  assign admit.verdict_epoch    = attr_epoch;

  // Cells complete and admitted, in order. The verdict comes no later than
  // the last beat.
  logic cell_admitted;
  logic admitted_now;
  logic complete;

  always_ff @(posedge clk) begin
    if (!rst_n || sop) begin
      cell_admitted <= 1'b0;
    end else if (admit.verdict_admit) begin
      cell_admitted <= 1'b1;
    end
  end

  assign admitted_now = cell_admitted || admit.verdict_admit;
  assign complete     = eop && admitted_now;

  // Scheduler: issues on the two issue phases, each of one cell that the
  // schedulable-count increments have made visible before this cycle
  tally_t [NUM_VOQ-1:0] schedulable;
  logic                 issue_now;
  voq_t                 issue_voq;

  assign issue_now = issue_request && (phase == ISSUE_PHASE_A || phase == ISSUE_PHASE_B);
  assign issue_voq = voq_index(issue_dest, issue_class);

  always_comb begin
    issue.valid    = issue_now;
    issue.plane    = phase == ISSUE_PHASE_B;
    issue.by_input = '0;
    issue.by_output = '0;
    issue.by_input[PORT].valid = issue_now;
    issue.by_input[PORT].dest = issue_dest;
    issue.by_input[PORT].tclass = issue_class;
    issue.by_input[PORT].mcast = 1'b0;
    issue.by_output[issue_dest].valid = issue_now;
    issue.by_output[issue_dest].src = PORT;
    issue.by_output[issue_dest].tclass = issue_class;
    issue.by_output[issue_dest].mcast = 1'b0;
  end

  assume_issue_schedulable :
  assume property (@(posedge clk) !rst_n || !issue_now || schedulable[issue_voq] != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      schedulable <= '0;
    end else begin
      for (int unsigned v = 0; v < NUM_VOQ; v++) begin
        schedulable[v] <= schedulable[v] + tally_t'(count.inc_valid && count.inc_voq == voq_t'(v))
            - tally_t'(issue_now && issue_voq == voq_t'(v));
      end
    end
  end

  // The watched flow never changes
  port_t  held_out;
  class_t held_class;
  voq_t   flow;

  always_ff @(posedge clk) begin
    held_out   <= watch_out;
    held_class <= watch_class;
  end

  assume_flow_constant :
  assume property (@(posedge clk) !started || (watch_out == held_out && watch_class == held_class));

  assign flow = voq_index(held_out, held_class);

  // Marks: mark 1 on at most one cell of the flow, mark 2 on at most one cell
  // of the flow after it, none on any other cell
  logic [TAGS:1] mark_used;
  logic          mark_allowed;
  logic          flow_cell;

  assign flow_cell = voq_index(cell_dest, cell_class) == flow;

  always_comb begin
    mark_allowed = 1'b1;
    if (cell_mark == mark_t'(1)) begin
      mark_allowed = flow_cell && !mark_used[1];
    end else if (cell_mark == mark_t'(2)) begin
      mark_allowed = flow_cell && mark_used[1] && !mark_used[2];
    end else if (cell_mark != '0) begin
      mark_allowed = 1'b0;
    end
  end

  assume_marks :
  assume property (@(posedge clk) !rst_n || !sop || mark_allowed);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mark_used <= '0;
    end else if (sop && cell_mark != '0) begin
      mark_used[cell_mark] <= 1'b1;
    end
  end

  // Flow counts: cells complete, increments and issues, each in order
  logic   flow_complete;
  logic   flow_increment;
  logic   flow_issue;
  tally_t flow_cells;
  tally_t flow_increments;
  tally_t flow_issues;
  port_t  cell_dest_held;
  class_t cell_class_held;

  always_ff @(posedge clk) begin
    if (sop) begin
      cell_dest_held  <= cell_dest;
      cell_class_held <= cell_class;
    end
  end

  assign flow_complete  = complete && voq_index(cell_dest_held, cell_class_held) == flow;
  assign flow_increment = count.inc_valid && count.inc_voq == flow;
  assign flow_issue     = issue_now && issue_voq == flow;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flow_cells      <= '0;
      flow_increments <= '0;
      flow_issues     <= '0;
    end else begin
      flow_cells      <= flow_cells + tally_t'(flow_complete);
      flow_increments <= flow_increments + tally_t'(flow_increment);
      flow_issues     <= flow_issues + tally_t'(flow_issue);
    end
  end

  // Tagged cells: place in the flow, issue, and read-out
  logic   [TAGS:1]             committed;
  tally_t [TAGS:1]             place;
  age_t   [TAGS:1]             waited;
  logic   [TAGS:1]             issued;
  logic   [TAGS:1]             issued_plane;
  age_t   [TAGS:1]             since_issue;
  logic   [TAGS:1]             left;
  logic   [TAGS:1]             leaving;
  logic   [TAGS:1][       1:0] seen;
  logic   [TAGS:1][       1:0] expected;
  logic   [   1:0][BEAT_W-1:0] seen_beat;

  for (genvar p = 0; p < 2; p++) begin : g_plane
    assign seen_beat[p] = readout.beat[p].data[PAYLOAD_W+:BEAT_W];
  end

  for (genvar k = 1; k <= TAGS; k++) begin : g_tag
    logic tag_complete;
    logic tag_issue;

    assign tag_complete = flow_complete && held_mark == mark_t'(k);
    assign tag_issue    = committed[k] && !issued[k] && flow_issue && flow_issues == place[k];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        committed[k]   <= 1'b0;
        issued[k]      <= 1'b0;
        left[k]        <= 1'b0;
        waited[k]      <= '0;
        since_issue[k] <= '0;
      end else begin
        if (tag_complete) begin
          committed[k] <= 1'b1;
          place[k]     <= flow_cells;
        end
        if (committed[k] && waited[k] != '1) begin
          waited[k] <= waited[k] + 1'b1;
        end
        if (tag_issue) begin
          issued[k]       <= 1'b1;
          issued_plane[k] <= issue.plane;
        end
        if (issued[k] && since_issue[k] != '1) begin
          since_issue[k] <= since_issue[k] + 1'b1;
        end
        if (leaving[k]) begin
          left[k] <= 1'b1;
        end
      end
    end

    // Beats of this tag on each plane, and the beats the issue leads us to
    // expect: beat b on the issue's plane IB_RD_LAT + b cycles after it
    for (genvar p = 0; p < 2; p++) begin : g_plane
      assign seen[k][p] = readout.beat[p].valid &&
          readout.beat[p].data[DATA_W-1-:MARK_W] == mark_t'(k);
      assign expected[k][p] = issued[k] && issued_plane[k] == 1'(p) &&
          since_issue[k] >= age_t'(IB_RD_LAT - 1) && since_issue[k] < age_t'(IB_RD_LAT - 1 + BEATS);
    end

    assign leaving[k] = (seen[k][0] && readout.beat[0].sop) || (seen[k][1] && readout.beat[1].sop);

    // The issue at the tagged cell's place reads out exactly that cell, on
    // the issue's plane, beat by beat, unpoisoned
    for (genvar p = 0; p < 2; p++) begin : g_check
      logic [BEAT_W-1:0] beat_due;

      assign beat_due = BEAT_W'(since_issue[k] - age_t'(IB_RD_LAT - 1));

      read_out_when_issued :
      assert property (@(posedge clk) !rst_n || !expected[k][p] ||
                       (seen[k][p] && seen_beat[p] == beat_due &&
                        readout.beat[p].sop == (beat_due == '0) &&
                        readout.beat[p].eop == (beat_due == BEAT_W'(BEATS - 1)) &&
                        readout.beat[p].tclass == held_class && !readout.beat[p].mcast &&
                        !readout.beat[p].poison));

      // No beat of the tagged cell at any other time, so it leaves only for
      // its own issue and never twice
      read_out_only_when_issued :
      assert property (@(posedge clk) !rst_n || !seen[k][p] || expected[k][p]);
    end

    tagged_once :
    assert property (@(posedge clk) !rst_n || !leaving[k] || !left[k]);

    tagged_committed :
    assert property (@(posedge clk) !rst_n || !leaving[k] || committed[k]);

    // Not lost before the scheduler: the cell joins the schedulable count
    // within RELEASE_BOUND cycles unless the count is saturated
    tagged_schedulable :
    assert property (@(posedge clk) !rst_n || !committed[k] ||
                     waited[k] < age_t'(RELEASE_BOUND) || flow_increments > place[k] ||
                     schedulable[flow] >= tally_t'(SCHED_COUNT_MAX));
  end

  // Order of the two tagged cells
  second_after_first :
  assert property (@(posedge clk) !rst_n || !leaving[2] || left[1] || !committed[1]);

  // No increment without a cell behind it
  increment_committed :
  assert property (@(posedge clk) !rst_n || !flow_increment || flow_increments < flow_cells);

`ifdef MCQ_FORMAL_INDUCTION
  // Invariants of the harness alone, for the induction step
  logic tags_consistent;

  always_comb begin
    tags_consistent = 1'b1;
    for (int unsigned k = 1; k <= TAGS; k++) begin
      if ((issued[k] && !committed[k]) || (committed[k] && !mark_used[k]) ||
          (left[k] && !issued[k]) || (committed[k] && place[k] >= flow_cells) ||
          (issued[k] && place[k] >= flow_issues) || (!issued[k] && since_issue[k] != '0) ||
          (!issued[k] && committed[k] && place[k] < flow_issues) ||
          (left[k] != (issued[k] && since_issue[k] >= age_t'(IB_RD_LAT)))) begin
        tags_consistent = 1'b0;
      end
    end
    if (mark_used[2] && !mark_used[1]) begin
      tags_consistent = 1'b0;
    end
    if (committed[1] && committed[2] && place[2] <= place[1]) begin
      tags_consistent = 1'b0;
    end
    if (committed[1] && issued[2] &&
        !(issued[1] && (since_issue[1] > since_issue[2] || since_issue[1] == '1))) begin
      tags_consistent = 1'b0;
    end
    if (flow_issues > flow_increments || flow_increments > flow_cells) begin
      tags_consistent = 1'b0;
    end
  end

  harness_invariants :
  assert property (@(posedge clk) !rst_n || tags_consistent);
`endif

  // Both tagged cells committed and read out, the second in full, and the
  // two taken by consecutive matchings, which forwards the VOQ head
  cover_first_left :
  cover property (@(posedge clk) rst_n && leaving[1]);

  cover_both_left :
  cover property (@(posedge clk) rst_n && left[1] && leaving[2]);

  cover_both_read_out :
  cover property (@(posedge clk) rst_n && left[1] &&
                  since_issue[2] == age_t'(IB_RD_LAT + BEATS - 2));

  cover_back_to_back :
  cover property (@(posedge clk) rst_n && issued[1] && since_issue[1] == age_t'(1) &&
                  g_tag[2].tag_issue);

endmodule
