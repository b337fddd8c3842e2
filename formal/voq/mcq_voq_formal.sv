// Formal harness of request aggregation and the matching engine together.
// The solver drives the buffers' count increments, back-pressure and
// configuration, and the engine's issues close the loop. One VOQ, held
// constant by the solver, is followed: its cells are counted from the
// increments, and no issue may take a cell from it that it does not hold.
// Two matchings of one slot taking the single cell of a VOQ is the case
// this is written for.
module mcq_voq_formal
  import mcq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input port_t  watch_in,
    input port_t  watch_out,
    input class_t watch_class,

    input logic        [  NUM_PORTS-1:0] inc_valid,
    input voq_t        [  NUM_PORTS-1:0] inc_voq,
    input class_mask_t [  NUM_PORTS-1:0] bp,
    input global_cfg_t                   glb,
    input class_cfg_t  [NUM_CLASSES-1:0] cls,
    input port_cfg_t   [  NUM_PORTS-1:0] port,
    input port_mask_t                    port_up
);

  localparam int unsigned CELLS_W = SCHED_COUNT_W + 1;

  mcq_cfg_if cfg ();
  mcq_sched_count_if count[NUM_PORTS] ();
  mcq_bp_if backpressure[NUM_PORTS] ();
  mcq_snapshot_if snapshot ();
  mcq_mcast_if mcast ();
  mcq_issue_if issue ();

  phase_t phase;

  assign cfg.glb     = glb;
  assign cfg.cls     = cls;
  assign cfg.port    = port;
  assign cfg.port_up = port_up;

  // Quarantine and port flush are left out: they zero counts
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    assign count[p].inc_valid     = inc_valid[p];
    assign count[p].inc_voq       = inc_voq[p];
    assign count[p].freeze_valid  = 1'b0;
    assign count[p].freeze_voq    = '0;
    assign count[p].release_valid = 1'b0;
    assign count[p].release_voq   = '0;
    assign backpressure[p].bp     = bp[p];
  end

  // Unicast only: the multicast scheduler claims nothing
  assign mcast.early_in_busy   = '0;
  assign mcast.early_out_claim = '0;
  assign mcast.early_out_src   = '0;
  assign mcast.early_out_class = '0;
  assign mcast.late_in_busy    = '0;
  assign mcast.late_out_claim  = '0;
  assign mcast.late_out_src    = '0;
  assign mcast.late_out_class  = '0;

  mcq_slot_timer u_timer (
      .clk  (clk),
      .rst_n(rst_n),
      .phase(phase)
  );

  mcq_request_agg u_agg (
      .clk     (clk),
      .rst_n   (rst_n),
      .phase   (phase),
      .cfg     (cfg),
      .count   (count),
      .bp      (backpressure),
      .snapshot(snapshot),
      .issue   (issue),
      .flush   ('0)
  );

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

  // The watched VOQ never changes
  port_t  held_in;
  port_t  held_out;
  class_t held_class;

  always_ff @(posedge clk) begin
    held_in    <= watch_in;
    held_out   <= watch_out;
    held_class <= watch_class;
  end

  assume_voq_constant :
  assume property (@(posedge clk) !started ||
                   (watch_in == held_in && watch_out == held_out && watch_class == held_class));

  // Cells of the watched VOQ counted and not yet issued
  logic               arrive;
  logic               leave;
  logic [CELLS_W-1:0] cells;

  assign arrive = inc_valid[held_in] && inc_voq[held_in] == voq_index(held_out, held_class);
  assign leave  = issue.valid && issue.by_input[held_in].valid && !issue.by_input[held_in].mcast &&
      issue.by_input[held_in].dest == held_out && issue.by_input[held_in].tclass == held_class;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cells <= '0;
    end else begin
      cells <= cells + CELLS_W'(arrive) - CELLS_W'(leave);
    end
  end

  // The buffer raises the count only while it is below its ceiling
  assume_count_ceiling :
  assume property (@(posedge clk) !rst_n || !arrive || 32'(cells) < SCHED_COUNT_MAX);

  // No issue takes a cell the VOQ does not hold
  issue_holds_cell :
  assert property (@(posedge clk) !rst_n || !leave || cells != '0);

  // The harness count is the design's count of the watched VOQ
  cells_counted :
  assert property (@(posedge clk) !rst_n ||
                   32'(cells) == 32'(u_agg.sched_count[held_in][held_out][held_class]));

  // The corner case by name: a VOQ that held one cell at the issue of one
  // matching, with no increment since, is not taken by the next matching two
  // cycles later
  logic [1:0] leave_history;
  logic [1:0] arrive_history;
  logic [1:0][CELLS_W-1:0] cells_history;
  logic watched_request;
  logic [1:0] request_history;

  assign watched_request = snapshot.snap_valid && snapshot.req[held_in][held_out] &&
      snapshot.req_class[held_in][held_out] == held_class && cells == CELLS_W'(1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      leave_history   <= '0;
      arrive_history  <= '0;
      request_history <= '0;
    end else begin
      leave_history   <= {leave_history[0], leave};
      arrive_history  <= {arrive_history[0], arrive};
      request_history <= {request_history[0], watched_request && !arrive && !leave};
    end
    cells_history <= {cells_history[0], cells};
  end

  one_cell_one_matching :
  assert property (@(posedge clk) !rst_n || !leave || !leave_history[1] ||
                   cells_history[1] != CELLS_W'(1) || arrive_history != '0);

  // Not vacuous: a one-cell VOQ requested by two consecutive matchings, one
  // cell taken, and two matchings in flight for the VOQ
  cover_one_cell_requested_twice :
  cover property (@(posedge clk) rst_n && watched_request && request_history[1] &&
                  !arrive_history[0] && !leave_history[0]);

  cover_single_cell_issued :
  cover property (@(posedge clk) rst_n && leave && cells == CELLS_W'(1));

  cover_two_cells_issued :
  cover property (@(posedge clk) rst_n && leave && cells == CELLS_W'(2));

endmodule
