// Matching engine to multicast scheduler: early allocation and late fill of one matching
interface mcq_mcast_if;
  import mcq_pkg::*;

  // Early allocation, one cycle per matching
  logic                  early_valid;
  logic [INFLIGHT_W-1:0] early_slot;
  port_mask_t            early_uc_request;
  level_t [NUM_PORTS-1:0] early_uc_level;
  port_mask_t            early_in_busy;
  port_mask_t            early_out_claim;
  port_t [NUM_PORTS-1:0] early_out_src;
  class_t [NUM_PORTS-1:0] early_out_class;

  // Late fill, one cycle per matching, on the opposite cycle parity
  logic                  late_valid;
  logic [INFLIGHT_W-1:0] late_slot;
  port_mask_t            late_in_free;
  port_mask_t            late_out_free;
  port_mask_t            late_in_busy;
  port_mask_t            late_out_claim;
  port_t [NUM_PORTS-1:0] late_out_src;
  class_t [NUM_PORTS-1:0] late_out_class;

  modport engine(
      output early_valid,
      output early_slot,
      output early_uc_request,
      output early_uc_level,
      input early_in_busy,
      input early_out_claim,
      input early_out_src,
      input early_out_class,
      output late_valid,
      output late_slot,
      output late_in_free,
      output late_out_free,
      input late_in_busy,
      input late_out_claim,
      input late_out_src,
      input late_out_class
  );

  modport mcast(
      input early_valid,
      input early_slot,
      input early_uc_request,
      input early_uc_level,
      output early_in_busy,
      output early_out_claim,
      output early_out_src,
      output early_out_class,
      input late_valid,
      input late_slot,
      input late_in_free,
      input late_out_free,
      output late_in_busy,
      output late_out_claim,
      output late_out_src,
      output late_out_class
  );
endinterface
