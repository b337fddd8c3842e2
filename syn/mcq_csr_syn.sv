// Flat-port wrapper of mcq_csr for unit synthesis and timing
module mcq_csr_syn
  import mcq_pkg::*;
(
    input logic clk,
    input logic core_rst_n,
    input logic csr_rst_n,
    input logic csr_next_rst_n,

    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [APB_DATA_W-1:0] pwdata,
    input  logic [           3:0] pstrb,
    input  logic [           2:0] pprot,
    output logic [APB_DATA_W-1:0] prdata,
    output logic                  pready,
    output logic                  pslverr,

    output logic irq,

    output global_cfg_t                   cfg_glb,
    output class_cfg_t  [NUM_CLASSES-1:0] cfg_cls,
    output port_cfg_t   [  NUM_PORTS-1:0] cfg_port,
    output port_mask_t                    cfg_port_up,
    output port_mask_t                    cfg_port_up_next,

    input ingress_events_t   [NUM_PORTS-1:0] events_ingress,
    input admission_events_t [NUM_PORTS-1:0] events_admission,
    input buffer_events_t    [NUM_PORTS-1:0] events_buffer,
    input oq_events_t        [NUM_PORTS-1:0] events_oq,
    input egress_events_t    [NUM_PORTS-1:0] events_egress,

    output port_mask_t                 flush_request,
    input  port_mask_t [NUM_PORTS-1:0] flush_buffer_done,
    input  port_mask_t                 flush_oq_done
);

  mcq_cfg_if cfg ();
  mcq_event_if events[NUM_PORTS] ();
  mcq_flush_if flush[NUM_PORTS] ();

  assign cfg_glb          = cfg.glb;
  assign cfg_cls          = cfg.cls;
  assign cfg_port         = cfg.port;
  assign cfg_port_up      = cfg.port_up;
  assign cfg_port_up_next = cfg.port_up_next;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    assign events[p].ingress    = events_ingress[p];
    assign events[p].admission  = events_admission[p];
    assign events[p].buffer     = events_buffer[p];
    assign events[p].oq         = events_oq[p];
    assign events[p].egress     = events_egress[p];

    assign flush[p].buffer_done = flush_buffer_done[p];
    assign flush[p].oq_done     = flush_oq_done[p];
  end

  // Every port's instance carries the same request
  assign flush_request = flush[0].request;

  mcq_csr u_csr (
      .clk           (clk),
      .core_rst_n    (core_rst_n),
      .csr_rst_n     (csr_rst_n),
      .csr_next_rst_n(csr_next_rst_n),
      .paddr         (paddr),
      .psel          (psel),
      .penable       (penable),
      .pwrite        (pwrite),
      .pwdata        (pwdata),
      .pstrb         (pstrb),
      .pprot         (pprot),
      .prdata        (prdata),
      .pready        (pready),
      .pslverr       (pslverr),
      .irq           (irq),
      .cfg           (cfg.csr),
      .events        (events),
      .flush         (flush)
  );

endmodule
