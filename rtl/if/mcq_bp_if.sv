// Output queue back-pressure of one output, per class
interface mcq_bp_if;
  import mcq_pkg::*;

  class_mask_t bp;

  modport oq(output bp);
  modport agg(input bp);
endinterface
