// Output queue to egress scheduler of one port
interface mcq_oq_egress_if;
  import mcq_pkg::*;

  // Classes holding a complete cell not yet read. A read lowers the count
  // behind this mask by the next cycle.
  class_mask_t       cell_avail;

  // Cell read, accepted when read_ready
  logic              read_ready;
  logic              read_valid;
  class_t            read_class;

  // Four beats back to back per read. cell_poison is valid with beat_sop and
  // marks a cell with an uncorrectable error in any beat.
  logic              beat_valid;
  logic              beat_sop;
  logic              beat_eop;
  logic [DATA_W-1:0] beat_data;
  class_t            beat_class;
  logic              cell_poison;

  modport oq(
      output cell_avail,
      output read_ready,
      input read_valid,
      input read_class,
      output beat_valid,
      output beat_sop,
      output beat_eop,
      output beat_data,
      output beat_class,
      output cell_poison
  );

  modport egress(
      input cell_avail,
      input read_ready,
      output read_valid,
      output read_class,
      input beat_valid,
      input beat_sop,
      input beat_eop,
      input beat_data,
      input beat_class,
      input cell_poison
  );
endinterface
