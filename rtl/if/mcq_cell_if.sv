// Ingress port to admission and input buffer: framed cells that passed the header checks
interface mcq_cell_if;
  import mcq_pkg::*;

  // Beat stream. Exactly four beats per cell, idle cycles allowed anywhere.
  // info is valid with beat_sop and held to beat_eop, except that fanout may
  // lose outputs until then. Its value with beat_eop is final.
  logic              beat_valid;
  logic              beat_sop;
  logic              beat_eop;
  logic [DATA_W-1:0] beat_data;
  cell_info_t        info;

  // A framing error killed the cell in progress (its first beat was already
  // forwarded). May coincide with the first beat of the next cell.
  logic              abort;

  // A cell dropped by the port before forwarding, charged by the sender on vc
  logic              drop_credit_valid;
  class_t            drop_credit_vc;

  modport port(
      output beat_valid,
      output beat_sop,
      output beat_eop,
      output beat_data,
      output info,
      output abort,
      output drop_credit_valid,
      output drop_credit_vc
  );

  modport sink(
      input beat_valid,
      input beat_sop,
      input beat_eop,
      input beat_data,
      input info,
      input abort,
      input drop_credit_valid,
      input drop_credit_vc
  );
endinterface
