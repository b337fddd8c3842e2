// Egress scheduler of one port. A class is eligible with a complete cell in
// the output queue, a downstream credit and its enable. Strict classes win by
// level and then class number, the rest share by deficit weighted round robin
// in whole cells, and a rate pacer gates every cell start. The choice is made
// one cycle ahead from registered state and at most one cell starts in two
// cycles, so the choice never acts on state older than its own last start.
module mcq_egress_sched
  import mcq_pkg::*;
(
    input  logic                                  clk,
    input  port_t                                 port_id,
    input  logic                                  rst_n,
    input  phase_t                                phase,
           mcq_cfg_if.unit                        cfg,
           mcq_oq_egress_if.egress                oq,
    output logic                                  tx_valid,
    output logic                                  tx_sop,
    output logic                                  tx_eop,
    output logic                    [CLASS_W-1:0] tx_vc,
    output logic                    [ DATA_W-1:0] tx_data,
    input  logic                                  tx_credit_valid,
    input  logic                    [CLASS_W-1:0] tx_credit_vc,
           mcq_event_if.egress_unit               events
);

  localparam int unsigned DEFICIT_W = QUANTUM_W + 1;
  localparam int unsigned PACER_W = RATE_W + 1;
  localparam logic [PACER_W-1:0] ONE_CELL = PACER_W'(RATE_FULL);
  localparam logic [PACER_W-1:0] PACER_MAX = PACER_W'(2 * RATE_FULL);

  typedef logic [TX_CREDIT_W-1:0] credit_t;
  typedef logic [DEFICIT_W-1:0] deficit_t;

  // Port state
  logic port_up;
  logic port_up_next;
  logic port_up_seen;
  logic port_rise;

  // Credits
  credit_t [NUM_CLASSES-1:0] credit;
  credit_t [NUM_CLASSES-1:0] loaded;
  credit_t [NUM_CLASSES-1:0] loaded_less_one;
  logic [NUM_CLASSES-1:0] credit_full;
  logic [NUM_CLASSES-1:0] credit_near_full;
  logic [NUM_CLASSES-1:0] credit_error;

  // Eligibility
  class_mask_t strict_mask;
  class_mask_t eligible;
  class_mask_t strict_eligible;
  class_mask_t rr_eligible;
  class_mask_t visit_eligible;
  class_mask_t quantum_nonzero;
  logic [NUM_CLASSES-1:0][QUANTUM_W-1:0] quantum_less_one;

  // Strict choice
  logic [NUM_CLASSES-1:0] level_present;
  level_t top_level;
  class_mask_t at_top_level;
  class_t strict_class;

  // Round robin
  deficit_t [NUM_CLASSES-1:0] deficit;
  deficit_t [NUM_CLASSES-1:0] deficit_visit;
  class_t rr_ptr;
  class_t rr_ptr_next;
  class_mask_t visit_grant;
  class_t visit_class;
  logic rr_continue;

  // Registered choice
  logic choice_valid;
  class_t choice_class;
  logic choice_rr;
  deficit_t choice_deficit;

  // Start
  logic start;
  logic start_seen;
  logic [PACER_W-1:0] pacer;
  logic [PACER_W:0] pacer_sum;
  logic pacer_ready;

  // Transmit
  logic first_beat;
  logic refund;
  logic cell_keep;
  logic cell_dropping;
  logic unused_phase;

  // Events of the first beat
  logic first_tx_cell;
  logic first_poison_drop;
  logic first_flush_drop;
  class_t first_class;

  assign unused_phase = ^phase;

  // Port state
  assign port_up = cfg.port_up[port_id];
  assign port_up_next = cfg.port_up_next[port_id];
  assign port_rise = port_up && !port_up_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      port_up_seen <= 1'b0;
    end else begin
      port_up_seen <= port_up;
    end
  end

  // Credits. The full and near-full flags are kept in flops so that one
  // adder per class settles every case, including a return in the cycle a
  // cell takes or gives back a credit.
  assign first_beat = oq.beat_valid && oq.beat_sop;
  assign refund = first_beat && oq.cell_poison && port_up;

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_credit
    logic take;
    logic give_back;
    logic returned;
    logic settled_full;
    logic [1:0] raise;
    credit_t credit_next;

    assign take = start && (choice_class == class_t'(c));
    assign give_back = refund && (oq.beat_class == class_t'(c)) && (take || !credit_full[c]);
    assign returned = port_up && tx_credit_valid && (tx_credit_vc == class_t'(c));

    // Full after the take and the give-back alone
    assign settled_full = (take == give_back) ? credit_full[c] : (give_back && credit_near_full[c]);
    assign credit_error[c] = returned && settled_full;
    assign raise = 2'(give_back) + 2'(returned && !settled_full);
    assign credit_next = credit[c] + credit_t'(raise) - credit_t'(take);

    always_ff @(posedge clk) begin
      if (!rst_n || !port_up) begin
        credit[c] <= '0;
        loaded[c] <= '0;
        loaded_less_one[c] <= '0;
        credit_full[c] <= 1'b0;
        credit_near_full[c] <= 1'b0;
      end else if (port_rise) begin
        credit[c] <= cfg.cls[c].tx_credits;
        loaded[c] <= cfg.cls[c].tx_credits;
        loaded_less_one[c] <= cfg.cls[c].tx_credits - 1'b1;
        credit_full[c] <= 1'b1;
        credit_near_full[c] <= 1'b0;
      end else begin
        credit[c] <= credit_next;
        credit_full[c] <= (credit_next == loaded[c]);
        credit_near_full[c] <= (credit_next == loaded_less_one[c]);
      end
    end
  end

  // Eligibility
  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      strict_mask[c] = cfg.cls[c].strict;
      eligible[c] = port_up && oq.cell_avail[c] && cfg.glb.class_enable[c] && (credit[c] != '0);
      visit_eligible[c] = eligible[c] && !cfg.cls[c].strict && quantum_nonzero[c];
    end
  end

  assign strict_eligible = eligible & strict_mask;
  assign rr_eligible = eligible & ~strict_mask;

  // Strict choice: highest level present, then the highest class at it
  always_comb begin
    level_present = '0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (strict_eligible[c]) begin
        level_present[cfg.cls[c].level] = 1'b1;
      end
    end
    top_level = '0;
    for (int l = 0; l < NUM_CLASSES; l++) begin
      if (level_present[l]) begin
        top_level = level_t'(l);
      end
    end
    strict_class = '0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      at_top_level[c] = strict_eligible[c] && (cfg.cls[c].level == top_level);
      if (at_top_level[c]) begin
        strict_class = class_t'(c);
      end
    end
  end

  // Round robin. The class under the pointer keeps sending while it has
  // deficit left. Otherwise the next eligible class is visited and takes its
  // quantum, which is at least one cell because classes with a zero quantum
  // are never visited.
  assign rr_continue = rr_eligible[rr_ptr] && (deficit[rr_ptr] != '0);
  assign rr_ptr_next = rr_ptr + 1'b1;

  mcq_rr_pick #(
      .N(NUM_CLASSES)
  ) u_visit_pick (
      .req  (visit_eligible),
      .ptr  (rr_ptr_next),
      .grant(visit_grant)
  );

  always_comb begin
    visit_class = '0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (visit_grant[c]) begin
        visit_class = class_t'(c);
      end
    end
  end

  // The visit adds the quantum and pays one cell in a single add, so the
  // quantum less one is kept in flops, and the zero test with it so that both
  // see the same register write. A zero quantum is never visited.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      quantum_less_one <= '0;
      quantum_nonzero  <= '0;
    end else begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        quantum_less_one[c] <= cfg.cls[c].quantum - 1'b1;
        quantum_nonzero[c]  <= (cfg.cls[c].quantum != '0);
      end
    end
  end

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_visit
    logic [DEFICIT_W:0] sum;

    assign sum = deficit[c] + DEFICIT_W'(quantum_less_one[c]);
    assign deficit_visit[c] = sum[DEFICIT_W] ? '1 : sum[DEFICIT_W-1:0];
  end

  // Choice, one cycle ahead of the start
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      choice_valid <= 1'b0;
      choice_class <= '0;
      choice_rr <= 1'b0;
      choice_deficit <= '0;
    end else begin
      choice_valid <= (strict_eligible != '0) || rr_continue || (visit_grant != '0);
      if (strict_eligible != '0) begin
        choice_class <= strict_class;
        choice_rr <= 1'b0;
      end else if (rr_continue) begin
        choice_class <= rr_ptr;
        choice_rr <= 1'b1;
        choice_deficit <= deficit[rr_ptr] - 1'b1;
      end else begin
        choice_class <= visit_class;
        choice_rr <= 1'b1;
        choice_deficit <= deficit_visit[visit_class];
      end
    end
  end

  // Start. The cycle after a start is skipped, because the choice shown in
  // it was made before the start took its credit and deficit. The choice is a
  // cycle old, so a class cleared in CLASS_ENABLE since is masked here.
  assign pacer_ready = (pacer >= ONE_CELL);
  assign oq.read_valid = choice_valid && pacer_ready && port_up && !start_seen
      && cfg.glb.class_enable[choice_class];
  assign oq.read_class = choice_class;
  assign start = oq.read_valid && oq.read_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_seen <= 1'b0;
    end else begin
      start_seen <= start;
    end
  end

  // Deficits. A class without a complete cell loses what it had left.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      deficit <= '0;
      rr_ptr  <= '0;
    end else begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (start && choice_rr && (choice_class == class_t'(c))) begin
          deficit[c] <= choice_deficit;
        end else if (!oq.cell_avail[c]) begin
          deficit[c] <= '0;
        end
      end
      if (start && choice_rr) begin
        rr_ptr <= choice_class;
      end
    end
  end

  // Pacer. A poisoned cell gives back the cell it paid.
  assign pacer_sum = (PACER_W + 1)'(pacer) + (PACER_W + 1)'(cfg.port[port_id].rate_inc)
      + (refund ? (PACER_W + 1)'(ONE_CELL) : '0) - (start ? (PACER_W + 1)'(ONE_CELL) : '0);

  always_ff @(posedge clk) begin
    if (!rst_n || !port_up) begin
      pacer <= '0;
    end else begin
      pacer <= (pacer_sum > (PACER_W + 1)'(PACER_MAX)) ? PACER_MAX : pacer_sum[PACER_W-1:0];
    end
  end

  // Transmit. A poisoned cell is suppressed whole, and so is a cell whose
  // first beat would leave in a cycle where port_up is low. The first beat is
  // on the pins a cycle after this decision, so we check port_up_next as well
  // as port_up, which keeps the pins in flops.
  assign cell_keep = port_up && port_up_next;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cell_dropping <= 1'b0;
    end else if (first_beat) begin
      cell_dropping <= oq.cell_poison || !cell_keep;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tx_valid <= 1'b0;
      tx_sop   <= 1'b0;
      tx_eop   <= 1'b0;
      tx_vc    <= '0;
    end else begin
      tx_valid <= oq.beat_valid && !(first_beat ? (oq.cell_poison || !cell_keep) : cell_dropping);
      tx_sop   <= first_beat && !oq.cell_poison && cell_keep;
      tx_eop   <= oq.beat_valid && oq.beat_eop && !cell_dropping;
      if (oq.beat_valid) begin
        tx_vc <= oq.beat_class;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (oq.beat_valid) begin
      tx_data <= oq.beat_data;
    end
  end

  // Events, one cycle after the pins
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_tx_cell     <= 1'b0;
      first_poison_drop <= 1'b0;
      first_flush_drop  <= 1'b0;
      first_class       <= '0;
    end else begin
      first_tx_cell     <= first_beat && !oq.cell_poison && cell_keep;
      first_poison_drop <= first_beat && oq.cell_poison;
      first_flush_drop  <= first_beat && !oq.cell_poison && !cell_keep;
      first_class       <= oq.beat_class;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      events.egress <= '0;
    end else begin
      events.egress.tx_cell <= first_tx_cell;
      events.egress.tx_class <= first_class;
      events.egress.poison_drop <= first_poison_drop;
      events.egress.credit_err <= (credit_error != '0);
      events.egress.flush_drop <= first_flush_drop;
    end
  end

endmodule
