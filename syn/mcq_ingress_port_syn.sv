// Flat-port wrapper of mcq_ingress_port for unit synthesis and timing
module mcq_ingress_port_syn
  import mcq_pkg::*;
(
    input logic  clk,
    input logic  rst_n,
    input port_t port_id,

    input global_cfg_t                   cfg_glb,
    input class_cfg_t  [NUM_CLASSES-1:0] cfg_cls,
    input port_cfg_t   [  NUM_PORTS-1:0] cfg_port,
    input port_mask_t                    cfg_port_up,

    input logic                rx_valid,
    input logic                rx_sop,
    input logic                rx_eop,
    input class_t              rx_vc,
    input logic   [DATA_W-1:0] rx_data,

    output logic                    cell_beat_valid,
    output logic                    cell_beat_sop,
    output logic                    cell_beat_eop,
    output logic       [DATA_W-1:0] cell_beat_data,
    output cell_info_t              cell_info,
    output logic                    cell_abort,
    output logic                    cell_drop_credit_valid,
    output class_t                  cell_drop_credit_vc,

    output ingress_events_t events_ingress
);

  mcq_cfg_if cfg ();
  mcq_cell_if rx_cell ();
  mcq_event_if events ();

  assign cfg.glb                = cfg_glb;
  assign cfg.cls                = cfg_cls;
  assign cfg.port               = cfg_port;
  assign cfg.port_up            = cfg_port_up;

  assign cell_beat_valid        = rx_cell.beat_valid;
  assign cell_beat_sop          = rx_cell.beat_sop;
  assign cell_beat_eop          = rx_cell.beat_eop;
  assign cell_beat_data         = rx_cell.beat_data;
  assign cell_info              = rx_cell.info;
  assign cell_abort             = rx_cell.abort;
  assign cell_drop_credit_valid = rx_cell.drop_credit_valid;
  assign cell_drop_credit_vc    = rx_cell.drop_credit_vc;

  assign events_ingress         = events.ingress;

  mcq_ingress_port u_ingress_port (
      .clk     (clk),
      .port_id (port_id),
      .rst_n   (rst_n),
      .rx_valid(rx_valid),
      .rx_sop  (rx_sop),
      .rx_eop  (rx_eop),
      .rx_vc   (rx_vc),
      .rx_data (rx_data),
      .cfg     (cfg.unit),
      .rx_cell (rx_cell.port),
      .events  (events.ingress_port)
  );

endmodule
