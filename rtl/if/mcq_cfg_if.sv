// Register configuration and port state, from the CSR to every unit
interface mcq_cfg_if;
  import mcq_pkg::*;

  global_cfg_t                    glb;
  class_cfg_t [NUM_CLASSES-1:0]   cls;
  port_cfg_t [NUM_PORTS-1:0]      port;

  // Port operational: enabled, core out of reset and the minimum low time of
  // port_up served
  port_mask_t                     port_up;

  // The value port_up takes on the next edge, so that a unit can register an
  // output gated by port_up
  port_mask_t                     port_up_next;

  modport csr(output glb, output cls, output port, output port_up, output port_up_next);
  modport unit(input glb, input cls, input port, input port_up, input port_up_next);
endinterface
