// Counted events of one port, from each unit to the CSR
interface mcq_event_if;
  import mcq_pkg::*;

  ingress_events_t   ingress;
  admission_events_t admission;
  buffer_events_t    buffer;
  oq_events_t        oq;
  egress_events_t    egress;

  modport ingress_port(output ingress);
  modport admission_unit(output admission);
  modport buffer_unit(output buffer);
  modport oq_unit(output oq);
  modport egress_unit(output egress);
  modport csr(input ingress, input admission, input buffer, input oq, input egress);
endinterface
