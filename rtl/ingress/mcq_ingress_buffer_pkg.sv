// Types shared by the input buffer modules
package mcq_ingress_buffer_pkg;
  import mcq_pkg::*;

  // Per-buffer reference count: claims of every output plus one for the queue
  localparam int unsigned REF_W = $clog2(NUM_PORTS + 2);

  // Owner tag of a buffer: the queue holding it
  typedef struct packed {
    logic   valid;
    queue_t queue_index;
  } owner_tag_t;

  // What admission needs back when the buffer is freed
  typedef struct packed {
    logic   lossless;
    logic   credit;
    class_t vc;
    logic   epoch;
  } cell_attr_t;

  // A cell whose last beat is in the banks
  typedef struct packed {
    ib_addr_t   addr;
    queue_t     queue_index;
    logic       mcast;
    port_mask_t fanout;
    class_t     tclass;
    cell_attr_t attr;
  } commit_t;

  function automatic queue_t queue_of(logic mcast, port_t dest, class_t tclass);
    if (mcast) begin
      return queue_t'(NUM_VOQ) + queue_t'(tclass);
    end
    return queue_t'(voq_index(dest, tclass));
  endfunction

endpackage
