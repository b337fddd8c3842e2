// Flat-port wrapper of mcq_output_queue for unit synthesis and timing
module mcq_output_queue_syn
  import mcq_pkg::*;
(
    input logic   clk,
    input logic   rst_n,
    input port_t  port_id,
    input phase_t phase,

    input global_cfg_t                   cfg_glb,
    input class_cfg_t  [NUM_CLASSES-1:0] cfg_cls,
    input port_cfg_t   [  NUM_PORTS-1:0] cfg_port,
    input port_mask_t                    cfg_port_up,

    input logic                       issue_valid,
    input logic                       issue_plane,
    input issue_out_t [NUM_PORTS-1:0] issue_by_output,
    input issue_in_t  [NUM_PORTS-1:0] issue_by_input,

    input xbar_beat_t [1:0] xbar_beat,

    output class_mask_t bp,

    output class_mask_t              cell_avail,
    output logic                     read_ready,
    input  logic                     read_valid,
    input  class_t                   read_class,
    output logic                     beat_valid,
    output logic                     beat_sop,
    output logic                     beat_eop,
    output logic        [DATA_W-1:0] beat_data,
    output class_t                   beat_class,
    output logic                     cell_poison,

    output oq_events_t events_oq,

    input  port_mask_t flush_request,
    output logic       flush_done
);

  mcq_cfg_if cfg ();
  mcq_issue_if issue ();
  mcq_beat_if xbar ();
  mcq_bp_if bp_link ();
  mcq_oq_egress_if egress ();
  mcq_event_if events ();
  mcq_flush_if flush ();

  assign cfg.glb           = cfg_glb;
  assign cfg.cls           = cfg_cls;
  assign cfg.port          = cfg_port;
  assign cfg.port_up       = cfg_port_up;

  assign issue.valid       = issue_valid;
  assign issue.plane       = issue_plane;
  assign issue.by_output   = issue_by_output;
  assign issue.by_input    = issue_by_input;

  assign xbar.beat         = xbar_beat;

  assign bp                = bp_link.bp;

  assign cell_avail        = egress.cell_avail;
  assign read_ready        = egress.read_ready;
  assign egress.read_valid = read_valid;
  assign egress.read_class = read_class;
  assign beat_valid        = egress.beat_valid;
  assign beat_sop          = egress.beat_sop;
  assign beat_eop          = egress.beat_eop;
  assign beat_data         = egress.beat_data;
  assign beat_class        = egress.beat_class;
  assign cell_poison       = egress.cell_poison;

  assign events_oq         = events.oq;

  assign flush.request     = flush_request;
  assign flush_done        = flush.oq_done;

  mcq_output_queue u_output_queue (
      .clk    (clk),
      .port_id(port_id),
      .rst_n  (rst_n),
      .phase  (phase),
      .cfg    (cfg.unit),
      .issue  (issue.sink),
      .xbar   (xbar.dst),
      .bp     (bp_link.oq),
      .egress (egress.oq),
      .events (events.oq_unit),
      .flush  (flush.oq)
  );

endmodule
