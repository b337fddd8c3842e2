// Equivalence harness of mcq_match_engine against a reference copy of an
// older revision (mcq_ref_match_engine, made by ref_rtl.sh). Both engines see
// the same free inputs, with the phase counting from reset and snapshots on
// even phases as in the switch, and every output port must match in every
// cycle.
module mcq_match_equiv
  import mcq_pkg::*;
(
    input logic clk,
    input logic rst_n,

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

    input port_mask_t                 early_in_busy,
    input port_mask_t                 early_out_claim,
    input port_t      [NUM_PORTS-1:0] early_out_src,
    input class_t     [NUM_PORTS-1:0] early_out_class,
    input port_mask_t                 late_in_busy,
    input port_mask_t                 late_out_claim,
    input port_t      [NUM_PORTS-1:0] late_out_src,
    input class_t     [NUM_PORTS-1:0] late_out_class
);

  mcq_cfg_if cfg ();
  mcq_snapshot_if snapshot ();
  mcq_snapshot_if ref_snapshot ();
  mcq_mcast_if mcast ();
  mcq_mcast_if ref_mcast ();
  mcq_issue_if issue ();
  mcq_issue_if ref_issue ();

  phase_t phase;

  assign cfg.glb     = glb;
  assign cfg.cls     = cls;
  assign cfg.port    = port;
  assign cfg.port_up = port_up;

  // Same inputs for both engines
  assign snapshot.snap_valid       = snap_valid;
  assign snapshot.req              = req;
  assign snapshot.req_class        = req_class;
  assign snapshot.req_level        = req_level;
  assign snapshot.req_count        = req_count;
  assign snapshot.req_clear        = req_clear;
  assign snapshot.req_cond         = req_cond;
  assign ref_snapshot.snap_valid   = snap_valid;
  assign ref_snapshot.req          = req;
  assign ref_snapshot.req_class    = req_class;
  assign ref_snapshot.req_level    = req_level;
  assign ref_snapshot.req_count    = req_count;
  assign ref_snapshot.req_clear    = req_clear;
  assign ref_snapshot.req_cond     = req_cond;

  assign mcast.early_in_busy       = early_in_busy;
  assign mcast.early_out_claim     = early_out_claim;
  assign mcast.early_out_src       = early_out_src;
  assign mcast.early_out_class     = early_out_class;
  assign mcast.late_in_busy        = late_in_busy;
  assign mcast.late_out_claim      = late_out_claim;
  assign mcast.late_out_src        = late_out_src;
  assign mcast.late_out_class      = late_out_class;
  assign ref_mcast.early_in_busy   = early_in_busy;
  assign ref_mcast.early_out_claim = early_out_claim;
  assign ref_mcast.early_out_src   = early_out_src;
  assign ref_mcast.early_out_class = early_out_class;
  assign ref_mcast.late_in_busy    = late_in_busy;
  assign ref_mcast.late_out_claim  = late_out_claim;
  assign ref_mcast.late_out_src    = late_out_src;
  assign ref_mcast.late_out_class  = late_out_class;

  mcq_match_engine u_engine (
      .clk     (clk),
      .rst_n   (rst_n),
      .phase   (phase),
      .cfg     (cfg),
      .snapshot(snapshot),
      .mcast   (mcast),
      .issue   (issue)
  );

  mcq_ref_match_engine u_ref (
      .clk     (clk),
      .rst_n   (rst_n),
      .phase   (phase),
      .cfg     (cfg),
      .snapshot(ref_snapshot),
      .mcast   (ref_mcast),
      .issue   (ref_issue)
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

  // Every output port, from the cycle after the first reset. The classes of
  // a slot are compared only while it holds a matching, because the store is
  // not reset and differs between the two engines before its first write.
  logic hold_class_same;

  always_comb begin
    hold_class_same = 1'b1;
    for (int unsigned k = 0; k < MAX_INFLIGHT; k++) begin
      if (snapshot.hold_valid[k] && snapshot.hold_class[k] != ref_snapshot.hold_class[k]) begin
        hold_class_same = 1'b0;
      end
    end
  end

  hold_same :
  assert property (@(posedge clk) !started ||
    (snapshot.hold_valid == ref_snapshot.hold_valid && snapshot.hold == ref_snapshot.hold &&
     snapshot.hold_firm == ref_snapshot.hold_firm && hold_class_same));

  mcast_same :
  assert property (@(posedge clk) !started ||
    (mcast.early_valid == ref_mcast.early_valid && mcast.early_slot == ref_mcast.early_slot &&
     mcast.early_uc_request == ref_mcast.early_uc_request &&
     mcast.early_uc_level == ref_mcast.early_uc_level &&
     mcast.late_valid == ref_mcast.late_valid && mcast.late_slot == ref_mcast.late_slot &&
     mcast.late_in_free == ref_mcast.late_in_free &&
     mcast.late_out_free == ref_mcast.late_out_free));

  issue_same :
  assert property (@(posedge clk) !started ||
    (issue.valid == ref_issue.valid && issue.plane == ref_issue.plane &&
     issue.by_output == ref_issue.by_output && issue.by_input == ref_issue.by_input));

  // The late-fill unicast step must take pairs, or the proof says little
  cover_step_used :
  cover property (@(posedge clk) started && rst_n && u_engine.step_in_set != '0);

  cover_step_second_source :
  cover property (@(posedge clk) started && rst_n && u_engine.u_late.accepted[1] != '0);

  cover_step_third_source :
  cover property (@(posedge clk) started && rst_n && u_engine.u_late.accepted[2] != '0);

endmodule
