// Flat-port wrapper of mcq_admission for unit synthesis and timing
module mcq_admission_syn
  import mcq_pkg::*;
(
    input logic  clk,
    input logic  rst_n,
    input port_t port_id,

    input global_cfg_t                   cfg_glb,
    input class_cfg_t  [NUM_CLASSES-1:0] cfg_cls,
    input port_cfg_t   [  NUM_PORTS-1:0] cfg_port,
    input port_mask_t                    cfg_port_up,
    input port_mask_t                    cfg_port_up_next,

    input logic                    cell_beat_valid,
    input logic                    cell_beat_sop,
    input logic                    cell_beat_eop,
    input logic       [DATA_W-1:0] cell_beat_data,
    input cell_info_t              cell_info,
    input logic                    cell_abort,
    input logic                    cell_drop_credit_valid,
    input class_t                  cell_drop_credit_vc,

    output queue_t                  lookup_queue,
    input  logic   [IB_COUNT_W-1:0] lookup_len,
    input  logic                    no_buffer,
    output logic                    verdict_valid,
    output logic                    verdict_admit,
    output logic                    verdict_lossless,
    output logic                    verdict_credit,
    output class_t                  verdict_vc,
    output logic                    verdict_epoch,
    input  logic                    commit_valid,
    input  class_t                  commit_class,
    input  logic                    free_valid,
    input  class_t                  free_class,
    input  logic                    free_lossless,
    input  logic                    free_credit,
    input  class_t                  free_vc,
    input  logic                    free_epoch,
    input  logic                    lost_valid,

    output logic   rx_credit_valid,
    output class_t rx_credit_vc,

    output admission_events_t events_admission
);

  mcq_cfg_if cfg ();
  mcq_cell_if rx_cell ();
  mcq_admit_if admit ();
  mcq_event_if events ();

  assign cfg.glb                   = cfg_glb;
  assign cfg.cls                   = cfg_cls;
  assign cfg.port                  = cfg_port;
  assign cfg.port_up               = cfg_port_up;
  assign cfg.port_up_next          = cfg_port_up_next;

  assign rx_cell.beat_valid        = cell_beat_valid;
  assign rx_cell.beat_sop          = cell_beat_sop;
  assign rx_cell.beat_eop          = cell_beat_eop;
  assign rx_cell.beat_data         = cell_beat_data;
  assign rx_cell.info              = cell_info;
  assign rx_cell.abort             = cell_abort;
  assign rx_cell.drop_credit_valid = cell_drop_credit_valid;
  assign rx_cell.drop_credit_vc    = cell_drop_credit_vc;

  assign lookup_queue              = admit.lookup_queue;
  assign admit.lookup_len          = lookup_len;
  assign admit.no_buffer           = no_buffer;
  assign verdict_valid             = admit.verdict_valid;
  assign verdict_admit             = admit.verdict_admit;
  assign verdict_lossless          = admit.verdict_lossless;
  assign verdict_credit            = admit.verdict_credit;
  assign verdict_vc                = admit.verdict_vc;
  assign verdict_epoch             = admit.verdict_epoch;
  assign admit.commit_valid        = commit_valid;
  assign admit.commit_class        = commit_class;
  assign admit.free_valid          = free_valid;
  assign admit.free_class          = free_class;
  assign admit.free_lossless       = free_lossless;
  assign admit.free_credit         = free_credit;
  assign admit.free_vc             = free_vc;
  assign admit.free_epoch          = free_epoch;
  assign admit.lost_valid          = lost_valid;

  assign events_admission          = events.admission;

  mcq_admission u_admission (
      .clk            (clk),
      .port_id        (port_id),
      .rst_n          (rst_n),
      .cfg            (cfg.unit),
      .rx_cell        (rx_cell.sink),
      .admit          (admit.admission),
      .rx_credit_valid(rx_credit_valid),
      .rx_credit_vc   (rx_credit_vc),
      .events         (events.admission_unit)
  );

endmodule
