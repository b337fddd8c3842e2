// Event accumulators of one port, one per counter that has a source
//
// Each accumulator counts the events of its counter since its last flush.
// The counter block flushes one group at a time (a class of this port, or
// the port's own error counters), and this block returns the group's
// accumulated values and restarts them in the same cycle.
module mcq_csr_acc
  import mcq_pkg::*;
#(
    parameter int unsigned KINDS     = 8,
    parameter int unsigned GROUP_W   = 4,
    parameter int unsigned ACC_W       = 9,
    parameter int unsigned ECC_ACC_W   = 11,
    parameter int unsigned FLUSH_ACC_W = 20,
    parameter int unsigned VALUE_W     = 20
) (
    input logic clk,
    input logic rst_n,

    // Events of this port, already registered
    input ingress_events_t   ingress,
    input admission_events_t admission,
    input buffer_events_t    buffer,
    input oq_events_t        oq,
    input egress_events_t    egress,

    input  logic                              flush,
    input  logic [GROUP_W-1:0]                flush_group,
    output logic [  KINDS-1:0][  VALUE_W-1:0] flush_value
);

  // Counter kinds of a port and class
  localparam int unsigned RX_CELLS = 0;
  localparam int unsigned TX_CELLS = 1;
  localparam int unsigned CONGESTION_DROPS = 2;
  localparam int unsigned NODEST_DROPS = 3;
  localparam int unsigned QUARANTINE_DROPS = 4;
  localparam int unsigned FLUSH_DROPS = 5;
  localparam int unsigned OQ_POISON_DROPS = 6;
  localparam int unsigned CLASS_RESERVED = 7;

  // Counter kinds of a port
  localparam int unsigned CRC_ERRORS = 0;
  localparam int unsigned FRAMING_ERRORS = 1;
  localparam int unsigned CLASS_ERRORS = 2;
  localparam int unsigned PROTOCOL_ERRORS = 3;
  localparam int unsigned DISABLED_DROPS = 4;
  localparam int unsigned TX_CREDIT_ERRORS = 5;
  localparam int unsigned EGRESS_POISON_DROPS = 6;
  localparam int unsigned ECC_CORRECTED = 7;

  localparam int unsigned PORT_GROUP = NUM_CLASSES;
  localparam int unsigned GROUPS = NUM_CLASSES + 1;
  localparam int unsigned ECC_INC_W = 2;
  localparam int unsigned FLUSH_INC_W = FLUSH_COUNT_W + 1;

  function automatic logic class_event(
      int unsigned kind, class_t tclass, logic rx_cell, class_t rx_class, logic congestion_drop,
      class_t drop_class, logic quarantine_drop, class_t quarantine_class, logic nodest_drop,
      class_t nodest_class, logic oq_poison_drop, class_t oq_poison_class, logic tx_cell,
      class_t tx_class);
    case (kind)
      RX_CELLS: return rx_cell && rx_class == tclass;
      TX_CELLS: return tx_cell && tx_class == tclass;
      CONGESTION_DROPS: return congestion_drop && drop_class == tclass;
      NODEST_DROPS: return nodest_drop && nodest_class == tclass;
      QUARANTINE_DROPS: return quarantine_drop && quarantine_class == tclass;
      OQ_POISON_DROPS: return oq_poison_drop && oq_poison_class == tclass;
      default: return 1'b0;
    endcase
  endfunction

  logic [            KINDS-1:0][  VALUE_W-1:0] group_value          [GROUPS];
  logic [EGRESS_POISON_DROPS:0]                port_hit;
  logic                                        unused_uncorrectable;

  // Uncorrectable errors only raise an interrupt and fill the error logs.
  // Quarantine drops are counted from the input buffer, and the admission
  // flag for them is never set.
  assign unused_uncorrectable = buffer.ecc_uncorrected || buffer.ptr_uncorrected ||
      oq.ecc_uncorrected || (|buffer.ecc_where) || (|buffer.ptr_where) || (|oq.ecc_where) ||
      admission.quarantine_drop;

  // Per class
  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class
    for (genvar k = 0; k < KINDS; k++) begin : g_kind
      if (k == CLASS_RESERVED) begin : g_no_source
        assign group_value[c][k] = '0;
      end else if (k == FLUSH_DROPS) begin : g_flush
        // The input buffer reports a count of cells of one class, and the
        // output queue and a cell cut off at the egress one cell each
        logic [FLUSH_INC_W-1:0] flushed;
        logic [FLUSH_ACC_W-1:0] count;

        assign flushed = ((buffer.flush_class == class_t'(c)) ?
            FLUSH_INC_W'(buffer.flush_count) : '0) + FLUSH_INC_W'(oq.flush_drop[c]) +
            FLUSH_INC_W'(egress.flush_drop && egress.tx_class == class_t'(c));

        mcq_csr_acc_count #(
            .WIDTH(FLUSH_ACC_W),
            .INC_W(FLUSH_INC_W)
        ) u_count (
            .clk      (clk),
            .rst_n    (rst_n),
            .flush    (flush && flush_group == GROUP_W'(c)),
            .increment(flushed),
            .count    (count)
        );

        // The flush accumulators set the group width
        assign group_value[c][k] = count;
      end else begin : g_count
        logic             hit;
        logic [ACC_W-1:0] count;

        assign hit = class_event(
            k,
            class_t'(c),
            admission.rx_cell,
            admission.rx_class,
            admission.congestion_drop,
            admission.drop_class,
            buffer.quarantine_drop,
            buffer.quarantine_class,
            ingress.nodest_drop,
            ingress.nodest_class,
            oq.poison_drop,
            oq.poison_class,
            egress.tx_cell,
            egress.tx_class
        );

        mcq_csr_acc_count #(
            .WIDTH(ACC_W),
            .INC_W(1)
        ) u_count (
            .clk      (clk),
            .rst_n    (rst_n),
            .flush    (flush && flush_group == GROUP_W'(c)),
            .increment(hit),
            .count    (count)
        );

        assign group_value[c][k] = VALUE_W'(count);
      end
    end
  end

  // Per port
  always_comb begin
    port_hit                      = '0;
    port_hit[CRC_ERRORS]          = ingress.crc_err;
    port_hit[FRAMING_ERRORS]      = ingress.framing_err;
    port_hit[CLASS_ERRORS]        = ingress.class_err;
    port_hit[PROTOCOL_ERRORS]     = admission.protocol_err;
    port_hit[DISABLED_DROPS]      = ingress.disabled_drop;
    port_hit[TX_CREDIT_ERRORS]    = egress.credit_err;
    port_hit[EGRESS_POISON_DROPS] = egress.poison_drop;
  end

  for (genvar k = 0; k < KINDS; k++) begin : g_port_kind
    if (k == ECC_CORRECTED) begin : g_ecc
      logic [ECC_INC_W-1:0] corrected;
      logic [ECC_ACC_W-1:0] count;

      assign corrected = ECC_INC_W'(buffer.ecc_corrected) + ECC_INC_W'(buffer.ptr_corrected) +
          ECC_INC_W'(oq.ecc_corrected);

      mcq_csr_acc_count #(
          .WIDTH(ECC_ACC_W),
          .INC_W(ECC_INC_W)
      ) u_count (
          .clk      (clk),
          .rst_n    (rst_n),
          .flush    (flush && flush_group == GROUP_W'(PORT_GROUP)),
          .increment(corrected),
          .count    (count)
      );

      assign group_value[PORT_GROUP][k] = VALUE_W'(count);
    end else begin : g_count
      logic [ACC_W-1:0] count;

      mcq_csr_acc_count #(
          .WIDTH(ACC_W),
          .INC_W(1)
      ) u_count (
          .clk      (clk),
          .rst_n    (rst_n),
          .flush    (flush && flush_group == GROUP_W'(PORT_GROUP)),
          .increment(port_hit[k]),
          .count    (count)
      );

      assign group_value[PORT_GROUP][k] = VALUE_W'(count);
    end
  end

  assign flush_value = group_value[flush_group];

endmodule
