// Assertions for mcq_csr: APB handshake, interrupt state and port_up
module mcq_csr_chk
  import mcq_pkg::*;
(
    input logic clk,
    input logic core_rst_n,
    input logic csr_rst_n,
    input logic csr_next_rst_n,

    input logic [APB_ADDR_W-1:0] paddr,
    input logic                  psel,
    input logic                  penable,
    input logic                  pwrite,
    input logic [APB_DATA_W-1:0] pwdata,
    input logic [           3:0] pstrb,
    input logic                  pready,
    input logic                  pslverr,

    input logic [4:0] irq_status,
    input logic [4:0] irq_clear,
    input logic [4:0] irq_enable,
    input logic       irq,

    input port_cfg_t  [NUM_PORTS-1:0] port,
    input logic       [ UP_MIN_W-1:0] port_up_min,
    input port_mask_t                 port_up,
    input port_mask_t                 port_up_next,
    input port_mask_t                 port_down,
    input port_mask_t                 flush_request,
    input port_mask_t                 flush_any_done,

    input port_mask_t [ECC_LOGS-1:0]                ecc_error,
    input ecc_where_t [ECC_LOGS-1:0][NUM_PORTS-1:0] ecc_where,

    input logic long_register_reset
);

  // Assertions armed after each reset, and those about reset from its first
  // cycle
  logic csr_armed;
  logic csr_reset_seen;
  logic core_reset_seen;

  mcq_reset_arm_chk u_csr_arm (
      .clk  (clk),
      .rst_n(csr_rst_n),
      .armed(csr_armed)
  );

  mcq_reset_arm_chk #(
      .DURING_RESET(1'b1)
  ) u_csr_reset_seen (
      .clk  (clk),
      .rst_n(csr_rst_n),
      .armed(csr_reset_seen)
  );

  mcq_reset_arm_chk #(
      .DURING_RESET(1'b1)
  ) u_core_reset_seen (
      .clk  (clk),
      .rst_n(core_rst_n),
      .armed(core_reset_seen)
  );

  // Slave side
  ready_only_in_access :
  assert property (@(posedge clk) disable iff (!csr_reset_seen) pready |-> psel && penable)
  else $error("mcq_csr: pready outside an access phase");

  error_only_with_ready :
  assert property (@(posedge clk) disable iff (!csr_reset_seen) pslverr |-> pready)
  else $error("mcq_csr: pslverr without pready");

  no_completion_in_reset :
  assert property (@(posedge clk) disable iff (!csr_reset_seen) !csr_rst_n |-> !pready)
  else $error("mcq_csr: transfer completed during register reset");

  // pready and pslverr clear on csr_next_rst_n, which is only right if it is
  // the input of the register that drives csr_rst_n
  next_reset_leads :
  assert property (@(posedge clk) disable iff (!csr_reset_seen) csr_rst_n == $past(csr_next_rst_n))
  else $error("mcq_csr: csr_rst_n is not csr_next_rst_n of the cycle before");

  // Master side, which the slave relies on
  enable_only_when_selected :
  assert property (@(posedge clk) disable iff (!csr_armed) penable |-> psel)
  else $error("mcq_csr: penable without psel");

  access_follows_setup :
  assert property (@(posedge clk) disable iff (!csr_armed) psel && !penable |=> psel && penable)
  else $error("mcq_csr: setup phase not followed by access phase");

  transfer_held_until_ready :
  assert property (@(posedge clk) disable iff (!csr_armed)
      psel && penable && !pready |=> psel && penable && $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ) && $stable(
      pstrb
  ))
  else $error("mcq_csr: transfer changed before pready");

  // Interrupts
  for (genvar i = 0; i < 5; i++) begin : g_irq
    cause_held_until_cleared :
    assert property (@(posedge clk) disable iff (!csr_armed)
        irq_status[i] && !irq_clear[i] |=> irq_status[i])
    else $error("mcq_csr: interrupt cause %0d fell without a clear", i);
  end

  irq_follows_status :
  assert property (@(posedge clk) disable iff (!csr_armed) csr_rst_n |=> irq == $past(
      |(irq_status & irq_enable)
  ))
  else $error("mcq_csr: irq does not follow IRQ_STATUS and IRQ_ENABLE");

  // Port state
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    up_only_when_enabled_and_running :
    assert property (@(posedge clk) disable iff (!csr_armed)
        !port[p].enable || !core_rst_n |=> !port_up_next[p])
    else $error("mcq_csr: port_up of port %0d high while disabled or in core reset", p);

    up_cleared_by_core_reset :
    assert property (@(posedge clk) disable iff (!core_reset_seen) !core_rst_n |=> !port_up[p])
    else $error("mcq_csr: port_up of port %0d high after a core reset cycle", p);

    // The units register their pins with port_up_next
    up_follows_next :
    assert property (@(posedge clk) disable iff (!core_reset_seen) core_rst_n |=> port_up[p] == $past(
        port_up_next[p]
    ))
    else $error("mcq_csr: port_up of port %0d differs from port_up_next of the cycle before", p);

    // Disable sequence
    flush_only_while_down :
    assert property (@(posedge clk) disable iff (!csr_armed)
        flush_request[p] |-> !port_up[p] && !port_down[p])
    else $error("mcq_csr: flush of port %0d while it is up or reported disabled", p);

    up_only_from_down :
    assert property (@(posedge clk) disable iff (!csr_armed) $rose(
        port_up_next[p]
    ) |-> $past(
        port_down[p]
    ))
    else $error("mcq_csr: port_up of port %0d rose before its disable sequence ended", p);

    // Low time counted here from each fall seen, through both resets. The
    // state decides the rise two cycles before port_up follows, so the rise is
    // held against PORT_UP_MIN of that cycle. A long register reset loads the
    // design's count with less than the low time counted here, so the check
    // holds through it. Before the first fall seen the check waits. The first
    // cycle shows the power-up value of port_up, so a fall from it does not
    // count.
    logic        started;
    logic        up_seen;
    logic        fall_seen;
    logic        core_reset_in_low;
    logic        csr_reset_in_low;
    logic        long_reset_in_low;
    int unsigned low_cycles;

    initial started = 1'b0;
    initial up_seen = 1'b0;
    initial fall_seen = 1'b0;
    initial long_reset_in_low = 1'b0;

    always @(posedge clk) begin
      started <= 1'b1;
      up_seen <= started && port_up[p];
      if (up_seen && !port_up[p]) fall_seen <= 1'b1;
      if (port_up[p]) begin
        low_cycles        <= 0;
        core_reset_in_low <= 1'b0;
        csr_reset_in_low  <= 1'b0;
        long_reset_in_low <= 1'b0;
      end else begin
        if (low_cycles != '1) low_cycles <= low_cycles + 1;
        if (!core_rst_n) core_reset_in_low <= 1'b1;
        if (!csr_rst_n) csr_reset_in_low <= 1'b1;
        if (long_register_reset) long_reset_in_low <= 1'b1;
      end
    end

    up_after_low_time :
    assert property (@(posedge clk) fall_seen && !port_up[p] ##1 port_up[p] |-> low_cycles >= $past(
        port_up_min, 2
    ))
    else $error("mcq_csr: port_up of port %0d rose after %0d low cycles", p, low_cycles);

    cover_rise_after_core_reset :
    cover property (@(posedge clk) fall_seen && core_reset_in_low && !port_up[p] ##1 port_up[p]);

    cover_rise_after_register_reset :
    cover property (@(posedge clk) fall_seen && csr_reset_in_low && !port_up[p] ##1 port_up[p]);

    cover_rise_after_long_register_reset :
    cover property (@(posedge clk) long_reset_in_low && !port_up[p] ##1 port_up[p]);

    int unsigned sequence_cycles;

    always_ff @(posedge clk) begin
      if (!csr_rst_n || port_up[p] || port_down[p]) begin
        sequence_cycles <= 0;
      end else begin
        sequence_cycles <= sequence_cycles + 1;
      end
    end

    drain_before_flush :
    assert property (@(posedge clk) disable iff (!csr_armed) $rose(
        flush_request[p]
    ) |-> sequence_cycles >= FLUSH_DRAIN_CYCLES)
    else $error("mcq_csr: flush of port %0d started before the drain time", p);

    request_waits_for_answers :
    assert property (@(posedge clk) disable iff (!csr_armed) $rose(
        flush_request[p]
    ) |-> !flush_any_done[p])
    else $error("mcq_csr: flush of port %0d raised while an answer is still high", p);
  end

  cover_long_register_reset :
  cover property (@(posedge clk) long_register_reset && csr_rst_n);

  // Memory errors of each source
  cover_ecc_input_data_corrected :
  cover property (@(posedge clk) disable iff (!csr_armed) ecc_error[ECC_LOG_IB_DATA_CORRECTED] != '0);

  cover_ecc_input_data_uncorrectable :
  cover property (@(posedge clk) disable iff (!csr_armed) ecc_error[ECC_LOG_IB_DATA_UNCORRECTABLE] != '0);

  cover_ecc_input_pointer_corrected :
  cover property (@(posedge clk) disable iff (!csr_armed) ecc_error[ECC_LOG_IB_PTR_CORRECTED] != '0);

  cover_ecc_input_pointer_uncorrectable :
  cover property (@(posedge clk) disable iff (!csr_armed) ecc_error[ECC_LOG_IB_PTR_UNCORRECTABLE] != '0);

  cover_ecc_output_data_corrected :
  cover property (@(posedge clk) disable iff (!csr_armed) ecc_error[ECC_LOG_OQ_DATA_CORRECTED] != '0);

  cover_ecc_output_data_uncorrectable :
  cover property (@(posedge clk) disable iff (!csr_armed) ecc_error[ECC_LOG_OQ_DATA_UNCORRECTABLE] != '0);

  // Pointer errors of each pointer RAM
  logic free_list_error;
  logic link_error;

  always_comb begin
    free_list_error = 1'b0;
    link_error      = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (ecc_error[ECC_LOG_IB_PTR_CORRECTED][p]) begin
        free_list_error |= ecc_where[ECC_LOG_IB_PTR_CORRECTED][p].beat == ECC_RAM_FREE_LIST;
        link_error |= ecc_where[ECC_LOG_IB_PTR_CORRECTED][p].beat == ECC_RAM_LINK;
      end
      if (ecc_error[ECC_LOG_IB_PTR_UNCORRECTABLE][p]) begin
        free_list_error |= ecc_where[ECC_LOG_IB_PTR_UNCORRECTABLE][p].beat == ECC_RAM_FREE_LIST;
        link_error |= ecc_where[ECC_LOG_IB_PTR_UNCORRECTABLE][p].beat == ECC_RAM_LINK;
      end
    end
  end

  cover_ecc_free_list_pointer :
  cover property (@(posedge clk) disable iff (!csr_armed) free_list_error);

  cover_ecc_link_pointer :
  cover property (@(posedge clk) disable iff (!csr_armed) link_error);

endmodule
