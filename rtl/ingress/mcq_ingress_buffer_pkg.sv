// Types shared by the input buffer modules
package mcq_ingress_buffer_pkg;
  import mcq_pkg::*;

  // Order counts and barriers wrap at 2^11, twice the buffer, so a wrapping
  // compare of two counts that are at most IB_CELLS apart is exact
  localparam int unsigned BARRIER_W = IB_ADDR_W + 1;

  // Multicast cells with live claims at one input: the matchings in flight,
  // the read-outs that follow them and a few waiting for the free path
  localparam int unsigned REF_ENTRIES = 16;
  localparam int unsigned REF_INDEX_W = $clog2(REF_ENTRIES);
  localparam int unsigned REF_W = 5;

  typedef logic [BARRIER_W-1:0] barrier_t;
  typedef logic [REF_INDEX_W-1:0] ref_index_t;
  typedef logic [IB_COUNT_W-1:0] len_t;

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

  // Fields a link entry carries about the cell it points to: the barrier of a
  // unicast cell, or the fanout and admission fields of a multicast cell
  typedef struct packed {
    cell_attr_t attr;
    port_mask_t fanout;
  } mcast_fields_t;

  localparam int unsigned LINK_FIELDS_W = ($bits(
      mcast_fields_t
  ) > BARRIER_W) ? $bits(
      mcast_fields_t
  ) : BARRIER_W;

  typedef logic [LINK_FIELDS_W-1:0] link_fields_t;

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

  // Count a has reached barrier b, modulo the wrap
  function automatic logic reached(barrier_t count, barrier_t barrier);
    barrier_t difference;
    difference = count - barrier;
    return !difference[BARRIER_W-1];
  endfunction

  // VOQ number of a one-hot grant over all VOQs
  function automatic voq_t voq_of(logic [NUM_VOQ-1:0] one_hot);
    voq_t index;
    index = '0;
    for (int v = 0; v < NUM_VOQ; v++) begin
      if (one_hot[v]) begin
        index = index | voq_t'(v);
      end
    end
    return index;
  endfunction

  // Queue number of a one-hot grant over all queues
  function automatic queue_t queue_of_grant(logic [NUM_QUEUES-1:0] one_hot);
    queue_t index;
    index = '0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (one_hot[q]) begin
        index = index | queue_t'(q);
      end
    end
    return index;
  endfunction

endpackage
