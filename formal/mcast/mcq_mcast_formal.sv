// Formal harness of mcq_mcast_sched alone. The harness plays the matching
// engine's side of mcq_mcast_if with the engine's timing (an early
// allocation in the cycle after each snapshot, on a matching number that
// advances every even phase, and the late fill 11 cycles later), with free
// unicast summaries, free late free-masks and free holds. Head cells follow
// the input buffer's rules. The properties are those of the bound
// mcq_mcast_sched_chk, which this harness proves.
module mcq_mcast_formal
  import mcq_pkg::*;
#(
    // Inputs and classes that may present a head cell
    parameter int unsigned HEAD_INPUTS  = NUM_PORTS,
    parameter int unsigned HEAD_CLASSES = NUM_CLASSES
) (
    input logic clk,
    input logic rst_n,

    input logic                                                         snap,
    input port_mask_t                                                   uc_request,
    input level_t      [   NUM_PORTS-1:0]                               uc_level,
    input port_mask_t                                                   in_free,
    input port_mask_t                                                   out_free,
    input logic        [MAX_INFLIGHT-1:0]                               hold_valid,
    input logic        [MAX_INFLIGHT-1:0][NUM_PORTS-1:0][NUM_PORTS-1:0] hold,
    input logic        [MAX_INFLIGHT-1:0][NUM_PORTS-1:0][NUM_PORTS-1:0] hold_firm,
    input class_t      [MAX_INFLIGHT-1:0][NUM_PORTS-1:0][NUM_PORTS-1:0] hold_class,
    input global_cfg_t                                                  glb,
    input class_cfg_t  [ NUM_CLASSES-1:0]                               cls,
    input port_cfg_t   [   NUM_PORTS-1:0]                               port,
    input port_mask_t                                                   port_up,

    input class_mask_t [NUM_PORTS-1:0]                  head_valid,
    input ib_addr_t    [NUM_PORTS-1:0][NUM_CLASSES-1:0] head_addr,
    input port_mask_t  [NUM_PORTS-1:0][NUM_CLASSES-1:0] head_fanout,
    input port_mask_t  [NUM_PORTS-1:0][NUM_CLASSES-1:0] order_block,
    input port_mask_t  [NUM_PORTS-1:0][NUM_CLASSES-1:0] order_single,
    input class_mask_t [NUM_PORTS-1:0]                  bp
);

  localparam int unsigned LATE_AFTER_EARLY = 11;

  mcq_cfg_if cfg ();
  mcq_mcast_if mcast ();
  mcq_bp_if backpressure[NUM_PORTS] ();
  mcq_mcast_head_if head[NUM_PORTS] ();

  logic   [NUM_PORTS-1:0] advance_valid;
  class_t [NUM_PORTS-1:0] advance_class;

  assign cfg.glb     = glb;
  assign cfg.cls     = cls;
  assign cfg.port    = port;
  assign cfg.port_up = port_up;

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
      .hold_valid(hold_valid),
      .hold      (hold),
      .hold_firm (hold_firm),
      .hold_class(hold_class),
      .mcast     (mcast),
      .head      (head)
  );

  // Reset in the first cycle, and again whenever the solver likes
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  assume_first_cycle_reset :
  assume property (@(posedge clk) started || !rst_n);

  // A matched hold is a hold of a valid slot, a matching matches an input to
  // one output, and a match stays until its slot is freed
  logic [MAX_INFLIGHT-1:0]                               last_hold_valid;
  logic [MAX_INFLIGHT-1:0][NUM_PORTS-1:0][NUM_PORTS-1:0] last_hold_firm;
  logic                                                  firm_rules;

  always_ff @(posedge clk) begin
    last_hold_valid <= hold_valid;
    last_hold_firm  <= hold_firm;
  end

  always_comb begin
    firm_rules = 1'b1;
    for (int unsigned k = 0; k < MAX_INFLIGHT; k++) begin
      for (int unsigned i = 0; i < NUM_PORTS; i++) begin
        if ((hold_firm[k][i] & ~hold[k][i]) != '0 || $countones(
                hold_firm[k][i]
            ) > 1 || (!hold_valid[k] && hold_firm[k][i] != '0)) begin
          firm_rules = 1'b0;
        end
        if (started && last_hold_valid[k] && hold_valid[k] &&
            (last_hold_firm[k][i] & ~hold_firm[k][i]) != '0) begin
          firm_rules = 1'b0;
        end
      end
    end
  end

  assume_firm_rules :
  assume property (@(posedge clk) firm_rules);

  // Engine timing
  phase_t                                        phase;
  logic   [      INFLIGHT_W-1:0]                 number;
  logic   [LATE_AFTER_EARLY+1:1]                 early_line;
  logic   [LATE_AFTER_EARLY+1:1][INFLIGHT_W-1:0] slot_line;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase      <= '0;
      number     <= '0;
      early_line <= '0;
    end else begin
      phase <= phase + 1'b1;
      if (!phase[0]) begin
        number <= number + 1'b1;
      end
      early_line <= {early_line[LATE_AFTER_EARLY:1], snap && !phase[0]};
    end
    slot_line <= {slot_line[LATE_AFTER_EARLY:1], number};
  end

  assign mcast.early_valid      = early_line[1];
  assign mcast.early_slot       = slot_line[1];
  assign mcast.early_uc_request = early_line[1] ? uc_request : '0;
  assign mcast.early_uc_level   = uc_level;
  assign mcast.late_valid       = early_line[LATE_AFTER_EARLY+1];
  assign mcast.late_slot        = slot_line[LATE_AFTER_EARLY+1];
  assign mcast.late_in_free     = in_free;
  assign mcast.late_out_free    = out_free;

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

  // Not vacuous: a late fill that claims, and a head moved on
  cover_late_claim :
  cover property (@(posedge clk) rst_n && mcast.late_valid && mcast.late_out_claim != '0);

  cover_head_moved :
  cover property (@(posedge clk) rst_n && advance_valid != '0);

endmodule
