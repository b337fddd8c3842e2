// Flush step of a port disable, between the CSR and the units of one port
interface mcq_flush_if;
  import mcq_pkg::*;

  // Four-phase handshake per flushed port q. The CSR holds request[q] until
  // every done of q is high, and raises it again only after all have fallen.
  // A unit keeps its done high until request[q] falls, then lowers it on the
  // next edge. request has the same value in every port's instance.
  port_mask_t request;

  // Input buffer of this port: bit q, its share of the flush of port q is done
  port_mask_t buffer_done;

  // Output queue of this port: its own flush is done
  logic       oq_done;

  modport csr(output request, input buffer_done, input oq_done);
  modport buffer(input request, output buffer_done);
  modport oq(input request, output oq_done);
endinterface
