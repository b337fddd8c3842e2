// Control and status: APB4 registers, port state, counters and interrupts
//
// The APB front end hands each transfer to the register block or to the
// counter block, whichever owns the address. Events from every port are
// registered once here and feed both the counters and the interrupt causes.
// Everything in this unit is reset by csr_rst_n only, and core_rst_n only
// takes port_up down.
module mcq_csr
  import mcq_pkg::*;
(
    input logic clk,
    input logic core_rst_n,
    input logic csr_rst_n,

    // APB4 slave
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

    mcq_cfg_if.csr   cfg,
    mcq_event_if.csr events[NUM_PORTS]
);

  logic                                req_valid;
  logic                                req_commit;
  logic                                req_write;
  logic              [ APB_ADDR_W-1:2] req_addr;
  logic              [ APB_DATA_W-1:0] req_wdata;
  logic              [            3:0] req_strb;
  logic                                regs_rsp_valid;
  logic              [ APB_DATA_W-1:0] regs_rsp_rdata;
  logic                                regs_rsp_error;
  logic                                counters_rsp_valid;
  logic              [ APB_DATA_W-1:0] counters_rsp_rdata;
  logic                                counters_rsp_error;
  logic                                rsp_valid;
  logic              [ APB_DATA_W-1:0] rsp_rdata;
  logic                                rsp_error;
  logic              [            2:0] unused_pprot;

  ingress_events_t   [  NUM_PORTS-1:0] ingress_q;
  admission_events_t [  NUM_PORTS-1:0] admission_q;
  buffer_events_t    [  NUM_PORTS-1:0] buffer_q;
  oq_events_t        [  NUM_PORTS-1:0] oq_q;
  egress_events_t    [  NUM_PORTS-1:0] egress_q;
  port_mask_t                          protocol_error;
  port_mask_t                          tx_credit_error;
  port_mask_t                          ecc_uncorrectable;
  port_mask_t                          ecc_corrected;

  global_cfg_t                         glb;
  class_cfg_t        [NUM_CLASSES-1:0] cls;
  port_cfg_t         [  NUM_PORTS-1:0] port;
  port_mask_t                          port_up;
  logic                                core_rst_n_q;
  logic                                core_reset_start;

  assign unused_pprot = pprot;

  // APB front end
  mcq_csr_apb u_apb (
      .clk       (clk),
      .rst_n     (csr_rst_n),
      .paddr     (paddr),
      .psel      (psel),
      .penable   (penable),
      .pwrite    (pwrite),
      .pwdata    (pwdata),
      .pstrb     (pstrb),
      .prdata    (prdata),
      .pready    (pready),
      .pslverr   (pslverr),
      .req_valid (req_valid),
      .req_commit(req_commit),
      .req_write (req_write),
      .req_addr  (req_addr),
      .req_wdata (req_wdata),
      .req_strb  (req_strb),
      .rsp_valid (rsp_valid),
      .rsp_rdata (rsp_rdata),
      .rsp_error (rsp_error)
  );

  // One block answers each request
  assign rsp_valid = regs_rsp_valid || counters_rsp_valid;
  assign rsp_rdata = counters_rsp_valid ? counters_rsp_rdata : regs_rsp_rdata;
  assign rsp_error = counters_rsp_valid ? counters_rsp_error : regs_rsp_error;

  // Event capture
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_events
    always_ff @(posedge clk) begin
      if (!csr_rst_n) begin
        ingress_q[p]   <= '0;
        admission_q[p] <= '0;
        buffer_q[p]    <= '0;
        oq_q[p]        <= '0;
        egress_q[p]    <= '0;
      end else begin
        ingress_q[p]   <= events[p].ingress;
        admission_q[p] <= events[p].admission;
        buffer_q[p]    <= events[p].buffer;
        oq_q[p]        <= events[p].oq;
        egress_q[p]    <= events[p].egress;
      end
    end

    assign protocol_error[p] = admission_q[p].protocol_err;
    assign tx_credit_error[p] = egress_q[p].credit_err;
    assign ecc_uncorrectable[p] = buffer_q[p].ecc_uncorrected || buffer_q[p].ptr_uncorrected ||
        oq_q[p].ecc_uncorrected;
    assign ecc_corrected[p] = buffer_q[p].ecc_corrected || buffer_q[p].ptr_corrected ||
        oq_q[p].ecc_corrected;
  end

  // Registers and interrupts
  mcq_csr_regs u_regs (
      .clk              (clk),
      .rst_n            (csr_rst_n),
      .req_valid        (req_valid),
      .req_commit       (req_commit),
      .req_write        (req_write),
      .req_addr         (req_addr),
      .req_wdata        (req_wdata),
      .req_strb         (req_strb),
      .rsp_valid        (regs_rsp_valid),
      .rsp_rdata        (regs_rsp_rdata),
      .rsp_error        (regs_rsp_error),
      .protocol_error   (|protocol_error),
      .tx_credit_error  (|tx_credit_error),
      .ecc_uncorrectable(|ecc_uncorrectable),
      .ecc_corrected    (|ecc_corrected),
      .port_up          (port_up),
      .glb              (glb),
      .cls              (cls),
      .port             (port),
      .irq              (irq)
  );

  // Counters
  mcq_csr_counters u_counters (
      .clk      (clk),
      .rst_n    (csr_rst_n),
      .ingress  (ingress_q),
      .admission(admission_q),
      .buffer   (buffer_q),
      .oq       (oq_q),
      .egress   (egress_q),
      .req_valid(req_valid),
      .req_write(req_write),
      .req_addr (req_addr),
      .rsp_valid(counters_rsp_valid),
      .rsp_rdata(counters_rsp_rdata),
      .rsp_error(counters_rsp_error)
  );

  // Port state
  always_ff @(posedge clk) begin
    if (!csr_rst_n) begin
      core_rst_n_q <= 1'b0;
    end else begin
      core_rst_n_q <= core_rst_n;
    end
  end

  assign core_reset_start = !core_rst_n && core_rst_n_q;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_state
    mcq_csr_port_state u_port_state (
        .clk             (clk),
        .rst_n           (csr_rst_n),
        .core_rst_n      (core_rst_n),
        .core_reset_start(core_reset_start),
        .enable          (port[p].enable),
        .up_min          (glb.port_up_min),
        .port_up         (port_up[p])
    );
  end

  // Configuration to the units
  assign cfg.glb = glb;
  assign cfg.cls = cls;
  assign cfg.port = port;
  assign cfg.port_up = port_up;

endmodule
