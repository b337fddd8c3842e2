// Moselle-CIOQ switch top. Every port's ingress, input buffer, output queue and
// egress sit in one generate loop, the scheduler, crossbar and registers are
// shared. Only flat ports leave this level.
module mcq_top
  import mcq_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic preset_n,

    // Receive streams and lossless credit return
    input  logic [NUM_PORTS-1:0]              rx_valid,
    input  logic [NUM_PORTS-1:0]              rx_sop,
    input  logic [NUM_PORTS-1:0]              rx_eop,
    input  logic [NUM_PORTS-1:0][CLASS_W-1:0] rx_vc,
    input  logic [NUM_PORTS-1:0][ DATA_W-1:0] rx_data,
    output logic [NUM_PORTS-1:0]              rx_credit_valid,
    output logic [NUM_PORTS-1:0][CLASS_W-1:0] rx_credit_vc,

    // Transmit streams and downstream credits
    output logic [NUM_PORTS-1:0]              tx_valid,
    output logic [NUM_PORTS-1:0]              tx_sop,
    output logic [NUM_PORTS-1:0]              tx_eop,
    output logic [NUM_PORTS-1:0][CLASS_W-1:0] tx_vc,
    output logic [NUM_PORTS-1:0][ DATA_W-1:0] tx_data,
    input  logic [NUM_PORTS-1:0]              tx_credit_valid,
    input  logic [NUM_PORTS-1:0][CLASS_W-1:0] tx_credit_vc,

    output logic [NUM_PORTS-1:0] port_up,

    // APB4 register access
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

    output logic irq
);

  logic   core_sync_rst_n;
  logic   csr_sync_rst_n;
  logic   slot_timer_rst_n;
  logic   request_agg_rst_n;
  logic   match_engine_rst_n;
  logic   mcast_sched_rst_n;
  logic   crossbar_rst_n;
  logic   csr_core_rst_n;
  logic   csr_rst_n;
  logic   csr_next_rst_n;
  phase_t phase;

  // Reset synchronizers
  mcq_reset_sync u_core_reset_sync (
      .clk      (clk),
      .rst_in_n (rst_n),
      .rst_out_n(core_sync_rst_n)
  );

  mcq_reset_sync u_csr_reset_sync (
      .clk      (clk),
      .rst_in_n (preset_n),
      .rst_out_n(csr_sync_rst_n)
  );

  // Reset registers of the shared units. Every unit has its own, all at the
  // same depth, so the units and the slot phase leave reset in the same cycle.
  mcq_reset_leaf u_slot_timer_reset (
      .clk      (clk),
      .rst_in_n (core_sync_rst_n),
      .rst_out_n(slot_timer_rst_n)
  );

  mcq_reset_leaf u_request_agg_reset (
      .clk      (clk),
      .rst_in_n (core_sync_rst_n),
      .rst_out_n(request_agg_rst_n)
  );

  mcq_reset_leaf u_match_engine_reset (
      .clk      (clk),
      .rst_in_n (core_sync_rst_n),
      .rst_out_n(match_engine_rst_n)
  );

  mcq_reset_leaf u_mcast_sched_reset (
      .clk      (clk),
      .rst_in_n (core_sync_rst_n),
      .rst_out_n(mcast_sched_rst_n)
  );

  mcq_reset_leaf u_crossbar_reset (
      .clk      (clk),
      .rst_in_n (core_sync_rst_n),
      .rst_out_n(crossbar_rst_n)
  );

  mcq_reset_leaf u_csr_core_reset (
      .clk      (clk),
      .rst_in_n (core_sync_rst_n),
      .rst_out_n(csr_core_rst_n)
  );

  mcq_reset_leaf u_csr_reset (
      .clk      (clk),
      .rst_in_n (csr_sync_rst_n),
      .rst_out_n(csr_rst_n)
  );

  // The register block also takes the input of its reset register, which is
  // the synchronizer output while the reset registers are one stage deep
  if (RESET_DIST_STAGES != 1) begin : g_csr_next_reset
    $error("csr_next_rst_n is taken before a one-stage reset register");
  end

  assign csr_next_rst_n = csr_sync_rst_n;

  mcq_slot_timer u_slot_timer (
      .clk  (clk),
      .rst_n(slot_timer_rst_n),
      .phase(phase)
  );

  // Shared links
  mcq_cfg_if cfg ();
  mcq_snapshot_if snapshot ();
  mcq_issue_if issue ();
  mcq_mcast_if mcast ();
  mcq_sched_count_if sched_count[NUM_PORTS] ();
  mcq_bp_if oq_bp[NUM_PORTS] ();
  mcq_mcast_head_if mcast_head[NUM_PORTS] ();
  mcq_beat_if readout[NUM_PORTS] ();
  mcq_beat_if xbar_out[NUM_PORTS] ();
  mcq_event_if events[NUM_PORTS] ();
  mcq_flush_if flush[NUM_PORTS] ();

  assign port_up = cfg.port_up;

  // Per-port units
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    mcq_cell_if rx_cell ();
    mcq_admit_if admit ();
    mcq_oq_egress_if oq_egress ();
    logic buffer_reinit;
    logic ingress_port_rst_n;
    logic admission_reg_rst_n;
    logic admission_rst_n;
    logic ingress_buffer_rst_n;
    logic output_queue_rst_n;
    logic egress_sched_rst_n;

    // Reset registers of this port's units
    mcq_reset_leaf u_ingress_port_reset (
        .clk      (clk),
        .rst_in_n (core_sync_rst_n),
        .rst_out_n(ingress_port_rst_n)
    );

    mcq_reset_leaf u_admission_reset (
        .clk      (clk),
        .rst_in_n (core_sync_rst_n),
        .rst_out_n(admission_reg_rst_n)
    );

    mcq_reset_leaf u_ingress_buffer_reset (
        .clk      (clk),
        .rst_in_n (core_sync_rst_n),
        .rst_out_n(ingress_buffer_rst_n)
    );

    mcq_reset_leaf u_output_queue_reset (
        .clk      (clk),
        .rst_in_n (core_sync_rst_n),
        .rst_out_n(output_queue_rst_n)
    );

    mcq_reset_leaf u_egress_sched_reset (
        .clk      (clk),
        .rst_in_n (core_sync_rst_n),
        .rst_out_n(egress_sched_rst_n)
    );

    // A flush of this port clears admission together with the input buffer
    assign admission_rst_n = admission_reg_rst_n && !buffer_reinit;

    mcq_ingress_port u_ingress_port (
        .clk     (clk),
        .port_id (port_t'(p)),
        .rst_n   (ingress_port_rst_n),
        .rx_valid(rx_valid[p]),
        .rx_sop  (rx_sop[p]),
        .rx_eop  (rx_eop[p]),
        .rx_vc   (rx_vc[p]),
        .rx_data (rx_data[p]),
        .cfg     (cfg.unit),
        .rx_cell (rx_cell.port),
        .events  (events[p].ingress_port)
    );

    mcq_admission u_admission (
        .clk            (clk),
        .port_id        (port_t'(p)),
        .rst_n          (admission_rst_n),
        .cfg            (cfg.unit),
        .rx_cell        (rx_cell.sink),
        .admit          (admit.admission),
        .rx_credit_valid(rx_credit_valid[p]),
        .rx_credit_vc   (rx_credit_vc[p]),
        .events         (events[p].admission_unit)
    );

    mcq_ingress_buffer u_ingress_buffer (
        .clk       (clk),
        .port_id   (port_t'(p)),
        .rst_n     (ingress_buffer_rst_n),
        .phase     (phase),
        .cfg       (cfg.unit),
        .rx_cell   (rx_cell.sink),
        .admit     (admit.buffer),
        .issue     (issue.sink),
        .count     (sched_count[p].buffer),
        .readout   (readout[p].src),
        .mcast_head(mcast_head[p].buffer),
        .flush     (flush[p].buffer),
        .events    (events[p].buffer_unit),
        .reinit    (buffer_reinit)
    );

    mcq_output_queue u_output_queue (
        .clk    (clk),
        .port_id(port_t'(p)),
        .rst_n  (output_queue_rst_n),
        .phase  (phase),
        .cfg    (cfg.unit),
        .issue  (issue.sink),
        .xbar   (xbar_out[p].dst),
        .bp     (oq_bp[p].oq),
        .egress (oq_egress.oq),
        .flush  (flush[p].oq),
        .events (events[p].oq_unit)
    );

    mcq_egress_sched u_egress_sched (
        .clk            (clk),
        .port_id        (port_t'(p)),
        .rst_n          (egress_sched_rst_n),
        .phase          (phase),
        .cfg            (cfg.unit),
        .oq             (oq_egress.egress),
        .tx_valid       (tx_valid[p]),
        .tx_sop         (tx_sop[p]),
        .tx_eop         (tx_eop[p]),
        .tx_vc          (tx_vc[p]),
        .tx_data        (tx_data[p]),
        .tx_credit_valid(tx_credit_valid[p]),
        .tx_credit_vc   (tx_credit_vc[p]),
        .events         (events[p].egress_unit)
    );
  end

  // Scheduler
  mcq_request_agg u_request_agg (
      .clk     (clk),
      .rst_n   (request_agg_rst_n),
      .phase   (phase),
      .cfg     (cfg.unit),
      .count   (sched_count),
      .bp      (oq_bp),
      .snapshot(snapshot.agg),
      .issue   (issue.sink),
      .flush   (flush[0].request)
  );

  mcq_match_engine u_match_engine (
      .clk     (clk),
      .rst_n   (match_engine_rst_n),
      .phase   (phase),
      .cfg     (cfg.unit),
      .snapshot(snapshot.engine),
      .mcast   (mcast.engine),
      .issue   (issue.engine)
  );

  mcq_mcast_sched u_mcast_sched (
      .clk       (clk),
      .rst_n     (mcast_sched_rst_n),
      .cfg       (cfg.unit),
      .bp        (oq_bp),
      .hold_valid(snapshot.hold_valid),
      .hold      (snapshot.hold),
      .hold_firm (snapshot.hold_firm),
      .hold_class(snapshot.hold_class),
      .mcast     (mcast.mcast),
      .head      (mcast_head)
  );

  mcq_crossbar u_crossbar (
      .clk    (clk),
      .rst_n  (crossbar_rst_n),
      .issue  (issue.sink),
      .readout(readout),
      .xbar   (xbar_out)
  );

  // Registers
  mcq_csr u_csr (
      .clk           (clk),
      .core_rst_n    (csr_core_rst_n),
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
