// Miter of the match engine against the engine of an earlier revision, whose
// modules formal/equiv/reference.sh renames to ref_match_*
module mcq_match_equiv
  import mcq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input global_cfg_t                   cfg_glb,
    input class_cfg_t  [NUM_CLASSES-1:0] cfg_cls,
    input port_cfg_t   [  NUM_PORTS-1:0] cfg_port,
    input port_mask_t                    cfg_port_up,

    input logic                                        snap_valid,
    input logic         [NUM_PORTS-1:0][NUM_PORTS-1:0] req,
    input class_t       [NUM_PORTS-1:0][NUM_PORTS-1:0] req_class,
    input level_t       [NUM_PORTS-1:0][NUM_PORTS-1:0] req_level,
    input sched_count_t [NUM_PORTS-1:0][NUM_PORTS-1:0] req_count,
    input logic         [NUM_PORTS-1:0][NUM_PORTS-1:0] req_clear,
    input logic         [NUM_PORTS-1:0][NUM_PORTS-1:0] req_cond,

    input port_mask_t                 early_in_busy,
    input port_mask_t                 early_out_claim,
    input port_t      [NUM_PORTS-1:0] early_out_src,
    input class_t     [NUM_PORTS-1:0] early_out_class,
    input port_mask_t                 late_in_busy,
    input port_mask_t                 late_out_claim,
    input port_t      [NUM_PORTS-1:0] late_out_src,
    input class_t     [NUM_PORTS-1:0] late_out_class
);

  typedef struct packed {
    logic [MAX_INFLIGHT-1:0]                                 hold_valid;
    logic [MAX_INFLIGHT-1:0][NUM_PORTS-1:0][NUM_PORTS-1:0]   hold;
    logic [MAX_INFLIGHT-1:0][NUM_PORTS-1:0][NUM_PORTS-1:0]   hold_firm;
    class_t [MAX_INFLIGHT-1:0][NUM_PORTS-1:0][NUM_PORTS-1:0] hold_class;
    logic                                                    early_valid;
    logic [INFLIGHT_W-1:0]                                   early_slot;
    port_mask_t                                              early_uc_request;
    level_t [NUM_PORTS-1:0]                                  early_uc_level;
    logic                                                    late_valid;
    logic [INFLIGHT_W-1:0]                                   late_slot;
    port_mask_t                                              late_in_free;
    port_mask_t                                              late_out_free;
    logic                                                    issue_valid;
    logic                                                    issue_plane;
    issue_out_t [NUM_PORTS-1:0]                              issue_by_output;
    issue_in_t [NUM_PORTS-1:0]                               issue_by_input;
  } outputs_t;

  phase_t   phase;
  outputs_t reference;
  outputs_t candidate;

  `define MCQ_MATCH_EQUIV_PORTS(o) \
      .clk             (clk), \
      .rst_n           (rst_n), \
      .phase           (phase), \
      .cfg_glb         (cfg_glb), \
      .cfg_cls         (cfg_cls), \
      .cfg_port        (cfg_port), \
      .cfg_port_up     (cfg_port_up), \
      .snap_valid      (snap_valid), \
      .req             (req), \
      .req_class       (req_class), \
      .req_level       (req_level), \
      .req_count       (req_count), \
      .req_clear       (req_clear), \
      .req_cond        (req_cond), \
      .hold_valid      (o.hold_valid), \
      .hold            (o.hold), \
      .hold_firm       (o.hold_firm), \
      .hold_class      (o.hold_class), \
      .early_valid     (o.early_valid), \
      .early_slot      (o.early_slot), \
      .early_uc_request(o.early_uc_request), \
      .early_uc_level  (o.early_uc_level), \
      .early_in_busy   (early_in_busy), \
      .early_out_claim (early_out_claim), \
      .early_out_src   (early_out_src), \
      .early_out_class (early_out_class), \
      .late_valid      (o.late_valid), \
      .late_slot       (o.late_slot), \
      .late_in_free    (o.late_in_free), \
      .late_out_free   (o.late_out_free), \
      .late_in_busy    (late_in_busy), \
      .late_out_claim  (late_out_claim), \
      .late_out_src    (late_out_src), \
      .late_out_class  (late_out_class), \
      .issue_valid     (o.issue_valid), \
      .issue_plane     (o.issue_plane), \
      .issue_by_output (o.issue_by_output), \
      .issue_by_input  (o.issue_by_input)

  ref_match_engine_syn u_reference (`MCQ_MATCH_EQUIV_PORTS(reference));
  mcq_match_engine_syn u_candidate (`MCQ_MATCH_EQUIV_PORTS(candidate));

  // The phase counts from reset, as in the switch. With a free phase the
  // live masks read store copies out of step, and the unreset copies make
  // even two copies of one engine differ.
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase <= '0;
    end else begin
      phase <= phase + 1'b1;
    end
  end

  assume_first_cycle_reset :
  assume property (@(posedge clk) started || !rst_n);

  holds_equal :
  assert property (@(posedge clk) !started ||
    (candidate.hold_valid == reference.hold_valid && candidate.hold == reference.hold &&
     candidate.hold_firm == reference.hold_firm));

  // The classes are read only under hold_valid, and the store that keeps
  // them has no reset, so the two copies may differ in an empty slot
  logic classes_same;

  always_comb begin
    classes_same = 1'b1;
    for (int unsigned k = 0; k < MAX_INFLIGHT; k++) begin
      if (reference.hold_valid[k] && candidate.hold_class[k] != reference.hold_class[k]) begin
        classes_same = 1'b0;
      end
    end
  end

  classes_equal :
  assert property (@(posedge clk) !started || classes_same);

  others_equal :
  assert property (@(posedge clk) !started ||
    ({candidate.early_valid, candidate.early_slot, candidate.early_uc_request,
      candidate.early_uc_level, candidate.late_valid, candidate.late_slot, candidate.late_in_free,
      candidate.late_out_free, candidate.issue_valid, candidate.issue_plane,
      candidate.issue_by_output, candidate.issue_by_input} ==
     {reference.early_valid, reference.early_slot, reference.early_uc_request,
      reference.early_uc_level, reference.late_valid, reference.late_slot, reference.late_in_free,
      reference.late_out_free, reference.issue_valid, reference.issue_plane,
      reference.issue_by_output, reference.issue_by_input}));

endmodule
