// Control and status: APB4 registers, port state, counters and interrupts
//
// The APB front end hands each transfer to the register block or to the
// counter block, whichever owns the address. Events from every port are
// registered once here and feed both the counters and the interrupt causes.
// Everything in this unit is reset by csr_rst_n only. core_rst_n takes
// port_up down and ends a disable sequence, because the core reset empties the
// queues itself. csr_next_rst_n is the input of the register that drives
// csr_rst_n, and it only lets pready and pslverr clear a cycle early.
module mcq_csr
  import mcq_pkg::*;
(
    input logic clk,
    input logic core_rst_n,
    input logic csr_rst_n,
    input logic csr_next_rst_n,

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
    mcq_event_if.csr events[NUM_PORTS],
    mcq_flush_if.csr flush [NUM_PORTS]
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
  port_mask_t                          port_up_next;
  port_mask_t                          port_down;
  port_mask_t                          flush_request;
  port_mask_t                          flush_all_done;
  port_mask_t                          flush_any_done;
  port_mask_t  [  NUM_PORTS-1:0]       buffer_done;
  port_mask_t                          oq_done;

  port_mask_t  [   ECC_LOGS-1:0]       ecc_log_error;
  ecc_where_t  [   ECC_LOGS-1:0][NUM_PORTS-1:0] ecc_log_where;
  logic        [   ECC_LOGS-1:0]       ecc_log_valid;
  logic        [   ECC_LOGS-1:0]       ecc_log_overflow;
  port_t       [   ECC_LOGS-1:0]       ecc_log_port;
  ecc_where_t  [   ECC_LOGS-1:0]       ecc_log_location;
  logic        [   ECC_LOGS-1:0]       ecc_log_clear;

  assign unused_pprot = pprot;

  // APB front end
  mcq_csr_apb u_apb (
      .clk       (clk),
      .rst_n     (csr_rst_n),
      .next_rst_n(csr_next_rst_n),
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

    // A read with an uncorrectable lane is logged only as uncorrectable
    assign ecc_log_error[ECC_LOG_IB_DATA_CORRECTED][p] = buffer_q[p].ecc_corrected &&
        !buffer_q[p].ecc_uncorrected;
    assign ecc_log_error[ECC_LOG_IB_DATA_UNCORRECTABLE][p] = buffer_q[p].ecc_uncorrected;
    assign ecc_log_error[ECC_LOG_IB_PTR_CORRECTED][p] = buffer_q[p].ptr_corrected &&
        !buffer_q[p].ptr_uncorrected;
    assign ecc_log_error[ECC_LOG_IB_PTR_UNCORRECTABLE][p] = buffer_q[p].ptr_uncorrected;
    assign ecc_log_error[ECC_LOG_OQ_DATA_CORRECTED][p] = oq_q[p].ecc_corrected &&
        !oq_q[p].ecc_uncorrected;
    assign ecc_log_error[ECC_LOG_OQ_DATA_UNCORRECTABLE][p] = oq_q[p].ecc_uncorrected;
    assign ecc_log_where[ECC_LOG_IB_DATA_CORRECTED][p] = buffer_q[p].ecc_where;
    assign ecc_log_where[ECC_LOG_IB_DATA_UNCORRECTABLE][p] = buffer_q[p].ecc_where;
    assign ecc_log_where[ECC_LOG_IB_PTR_CORRECTED][p] = buffer_q[p].ptr_where;
    assign ecc_log_where[ECC_LOG_IB_PTR_UNCORRECTABLE][p] = buffer_q[p].ptr_where;
    assign ecc_log_where[ECC_LOG_OQ_DATA_CORRECTED][p] = oq_q[p].ecc_where;
    assign ecc_log_where[ECC_LOG_OQ_DATA_UNCORRECTABLE][p] = oq_q[p].ecc_where;
  end

  // Error logs
  for (genvar n = 0; n < ECC_LOGS; n++) begin : g_ecc_log
    mcq_csr_ecc_log u_ecc_log (
        .clk     (clk),
        .rst_n   (csr_rst_n),
        .error   (ecc_log_error[n]),
        .where   (ecc_log_where[n]),
        .clear   (ecc_log_clear[n]),
        .valid   (ecc_log_valid[n]),
        .overflow(ecc_log_overflow[n]),
        .port    (ecc_log_port[n]),
        .location(ecc_log_location[n])
    );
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
      .port_down        (port_down),
      .ecc_log_valid    (ecc_log_valid),
      .ecc_log_overflow (ecc_log_overflow),
      .ecc_log_port     (ecc_log_port),
      .ecc_log_location (ecc_log_location),
      .ecc_log_clear    (ecc_log_clear),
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

  // Flush handshake. Every input buffer and the port's own output queue
  // answer the flush of a port, and their done bits are registered before the
  // 33-input AND.
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_flush_done
    assign buffer_done[p] = flush[p].buffer_done;
    assign oq_done[p] = flush[p].oq_done;
    assign flush[p].request = flush_request;
  end

  always_ff @(posedge clk) begin
    if (!csr_rst_n) begin
      flush_all_done <= '0;
      flush_any_done <= '0;
    end else begin
      for (int q = 0; q < NUM_PORTS; q++) begin
        logic all_done;
        logic any_done;
        all_done = oq_done[q];
        any_done = oq_done[q];
        for (int i = 0; i < NUM_PORTS; i++) begin
          all_done = all_done && buffer_done[i][q];
          any_done = any_done || buffer_done[i][q];
        end
        flush_all_done[q] <= all_done;
        flush_any_done[q] <= any_done;
      end
    end
  end

  // Register reset length
  //
  // This is a shift register, not a counter, because it must become known
  // within PRESET_LOW_CYCLES cycles of reset from unknown power-up state. A
  // counter that only counts during the reset would stay unknown.
  logic [PRESET_LOW_CYCLES-1:0] preset_low_shift;
  logic                         long_register_reset;

  always_ff @(posedge clk) begin
    if (csr_rst_n) begin
      preset_low_shift <= '0;
    end else begin
      preset_low_shift <= {preset_low_shift[PRESET_LOW_CYCLES-2:0], 1'b1};
    end
  end

  assign long_register_reset = preset_low_shift[PRESET_LOW_CYCLES-1];

  // Port state
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_state
    mcq_csr_port_state u_port_state (
        .clk                (clk),
        .rst_n              (csr_rst_n),
        .core_rst_n         (core_rst_n),
        .long_register_reset(long_register_reset),
        .enable             (port[p].enable),
        .up_min             (glb.port_up_min),
        .flush_all_done     (flush_all_done[p]),
        .flush_any_done     (flush_any_done[p]),
        .port_up            (port_up[p]),
        .port_up_next       (port_up_next[p]),
        .flush_request      (flush_request[p]),
        .port_down          (port_down[p])
    );
  end

  // Configuration to the units
  assign cfg.glb = glb;
  assign cfg.cls = cls;
  assign cfg.port = port;
  assign cfg.port_up = port_up;
  assign cfg.port_up_next = port_up_next;

endmodule
