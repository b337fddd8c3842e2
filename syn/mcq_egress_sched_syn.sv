// Flat-port wrapper of mcq_egress_sched for unit synthesis and timing
module mcq_egress_sched_syn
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
    input port_mask_t                    cfg_port_up_next,

    input  class_mask_t              cell_avail,
    input  logic                     read_ready,
    output logic                     read_valid,
    output class_t                   read_class,
    input  logic                     beat_valid,
    input  logic                     beat_sop,
    input  logic                     beat_eop,
    input  logic        [DATA_W-1:0] beat_data,
    input  class_t                   beat_class,
    input  logic                     cell_poison,

    output logic                tx_valid,
    output logic                tx_sop,
    output logic                tx_eop,
    output class_t              tx_vc,
    output logic   [DATA_W-1:0] tx_data,
    input  logic                tx_credit_valid,
    input  class_t              tx_credit_vc,

    output egress_events_t events_egress
);

  mcq_cfg_if cfg ();
  mcq_oq_egress_if oq ();
  mcq_event_if events ();

  assign cfg.glb          = cfg_glb;
  assign cfg.cls          = cfg_cls;
  assign cfg.port         = cfg_port;
  assign cfg.port_up      = cfg_port_up;
  assign cfg.port_up_next = cfg_port_up_next;

  assign oq.cell_avail    = cell_avail;
  assign oq.read_ready    = read_ready;
  assign read_valid       = oq.read_valid;
  assign read_class       = oq.read_class;
  assign oq.beat_valid    = beat_valid;
  assign oq.beat_sop      = beat_sop;
  assign oq.beat_eop      = beat_eop;
  assign oq.beat_data     = beat_data;
  assign oq.beat_class    = beat_class;
  assign oq.cell_poison   = cell_poison;

  assign events_egress    = events.egress;

  mcq_egress_sched u_egress_sched (
      .clk            (clk),
      .port_id        (port_id),
      .rst_n          (rst_n),
      .phase          (phase),
      .cfg            (cfg.unit),
      .oq             (oq.egress),
      .tx_valid       (tx_valid),
      .tx_sop         (tx_sop),
      .tx_eop         (tx_eop),
      .tx_vc          (tx_vc),
      .tx_data        (tx_data),
      .tx_credit_valid(tx_credit_valid),
      .tx_credit_vc   (tx_credit_vc),
      .events         (events.egress_unit)
  );

endmodule
