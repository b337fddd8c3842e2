// One beat per plane: input buffer read-out to crossbar, and crossbar to output queue
interface mcq_beat_if;
  import mcq_pkg::*;

  // Index 0 is plane A, index 1 is plane B
  xbar_beat_t [1:0] beat;

  modport src(output beat);
  modport dst(input beat);
endinterface
