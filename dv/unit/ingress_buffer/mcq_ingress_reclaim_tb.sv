// Quarantine and reclaim walk testbench: random owner tags, busy RAM cycles,
// link errors during a walk and arrivals for frozen queues, against a model
module mcq_ingress_reclaim_tb;
  import mcq_pkg::*;
  import mcq_ingress_buffer_pkg::*;
  import mcq_unit_random_pkg::*;

  // Ends a failing run with a non-zero exit status
  import "DPI-C" function void exit(int code);

  localparam int unsigned ROUNDS_DEFAULT = 12;
  localparam int unsigned ROUND_LIMIT = 40000;
  localparam int unsigned SETTLE_CYCLES = 32;
  localparam int unsigned TARGETS = 3;

  typedef logic [IB_COUNT_W-1:0] count_t;

  logic                             clk = 1'b0;
  logic                             rst_n;

  // Design ports
  logic                             error_valid;
  queue_t                           error_queue;
  logic            [NUM_QUEUES-1:0] quarantined;
  logic                             freeze_valid;
  queue_t                           freeze_queue;
  logic                             release_valid;
  queue_t                           release_queue;
  logic                             drop_valid;
  ib_addr_t                         drop_addr;
  class_t                           drop_class;
  cell_attr_t                       drop_attr;
  count_t                           used_limit;
  logic                             tag_port_free;
  logic                             tag_read;
  logic                             tag_clear;
  ib_addr_t                         tag_addr;
  owner_tag_t                       tag_data;
  logic                             attr_port_free;
  logic                             attr_read;
  ib_addr_t                         attr_addr;
  cell_attr_t                       attr_data;
  logic                             free_busy;
  logic                             free_valid;
  ib_addr_t                         free_addr;
  class_t                           free_class;
  cell_attr_t                       free_attr;

  // RAM models and reference state
  owner_tag_t                       tags               [  IB_CELLS];
  cell_attr_t                       attrs              [  IB_CELLS];
  bit                               owned              [  IB_CELLS];
  bit                               freed              [  IB_CELLS];
  bit                               dropped_out        [  IB_CELLS];
  bit                               drop_pending       [  IB_CELLS];
  bit                               model_frozen       [NUM_QUEUES];
  longint                           frozen_at          [NUM_QUEUES];
  bit                               released_seen      [NUM_QUEUES];
  class_t                           drop_class_of      [  IB_CELLS];
  cell_attr_t                       drop_attr_of       [  IB_CELLS];
  logic                             error_taken;
  queue_t                           error_taken_queue;

  longint unsigned                  rng;
  longint                           cycle = 0;
  int                               failures = 0;
  int                               walk_frees = 0;
  int                               arrival_frees = 0;
  int                               stale_tags = 0;
  bit                               checks_done = 1'b0;

  mcq_ingress_reclaim u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .error_valid   (error_valid),
      .error_queue   (error_queue),
      .quarantined   (quarantined),
      .freeze_valid  (freeze_valid),
      .freeze_queue  (freeze_queue),
      .release_valid (release_valid),
      .release_queue (release_queue),
      .drop_valid    (drop_valid),
      .drop_addr     (drop_addr),
      .drop_class    (drop_class),
      .drop_attr     (drop_attr),
      .used_limit    (used_limit),
      .tag_port_free (tag_port_free),
      .tag_read      (tag_read),
      .tag_clear     (tag_clear),
      .tag_addr      (tag_addr),
      .tag_data      (tag_data),
      .attr_port_free(attr_port_free),
      .attr_read     (attr_read),
      .attr_addr     (attr_addr),
      .attr_data     (attr_data),
      .free_busy     (free_busy),
      .free_valid    (free_valid),
      .free_addr     (free_addr),
      .free_class    (free_class),
      .free_attr     (free_attr)
  );

  always #5 clk = ~clk;

  function automatic int unsigned below(int unsigned bound);
    return int'(next_random(rng) % longint'(bound));
  endfunction

  task automatic fail(string reason);
    $display("FAIL mcq_ingress_reclaim_tb: %s (cycle %0d)", reason, cycle);
    failures++;
    if (failures > 10) begin
      exit(1);
    end
  endtask

  // One-port tag RAM and one-read attribute RAM, read data one cycle later
  always_ff @(posedge clk) begin
    cycle <= cycle + 1;
    error_taken <= rst_n && error_valid;
    error_taken_queue <= error_queue;
    if (tag_read) begin
      tag_data <= tags[tag_addr];
    end else begin
      tag_data <= '{valid: 1'($urandom), queue_index: queue_t'($urandom)};
    end
    if (tag_clear) begin
      tags[tag_addr].valid <= 1'b0;
    end
    if (attr_read) begin
      attr_data <= attrs[attr_addr];
    end else begin
      attr_data <= cell_attr_t'($urandom);
    end
  end

  // Port rules and the reference of every free
  always @(negedge clk) begin
    if (rst_n) begin
      if (error_taken && !model_frozen[error_taken_queue]) begin
        model_frozen[error_taken_queue] = 1'b1;
        frozen_at[error_taken_queue] = cycle;
      end
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (quarantined[q] != model_frozen[q]) begin
          fail($sformatf("queue %0d quarantine %0d, model %0d", q, quarantined[q], model_frozen[q]
               ));
          model_frozen[q] = quarantined[q];
        end
      end
      if ((tag_read || tag_clear) && !tag_port_free) fail("owner tag access in a busy cycle");
      if (tag_read && tag_clear) fail("tag read and clear in one cycle");
      if (attr_read && !attr_port_free) fail("attribute read in a busy cycle");
      if (free_valid && free_busy) fail("free while the free path is busy");
      if (free_valid) begin
        if (drop_pending[free_addr]) begin
          drop_pending[free_addr] = 1'b0;
          if (free_class != drop_class_of[free_addr] || free_attr != drop_attr_of[free_addr])
            fail($sformatf("arrival at %0d freed with other fields", free_addr));
          arrival_frees++;
        end else begin
          if (!owned[free_addr])
            fail($sformatf("address %0d freed without an owner in quarantine", free_addr));
          if (freed[free_addr]) fail($sformatf("address %0d freed twice", free_addr));
          if (tags[free_addr].valid)
            fail($sformatf("address %0d freed before its tag was cleared", free_addr));
          if (free_class != tags[free_addr].queue_index[CLASS_W-1:0])
            fail($sformatf("address %0d freed with class %0d", free_addr, free_class));
          if (free_attr != attrs[free_addr])
            fail($sformatf("address %0d freed with other attributes", free_addr));
          freed[free_addr] = 1'b1;
          walk_frees++;
        end
      end
      if (release_valid) begin
        if (!model_frozen[release_queue])
          fail($sformatf("queue %0d released while not frozen", release_queue));
        if (cycle - frozen_at[release_queue] < longint'(SETTLE_CYCLES))
          fail($sformatf(
               "queue %0d released %0d cycles after its error",
               release_queue,
               cycle - frozen_at[release_queue]
               ));
        for (int a = 0; a < IB_CELLS; a++) begin
          if (owned[a] && tags[a].queue_index == release_queue && !freed[a])
            fail($sformatf("queue %0d released with buffer %0d not freed", release_queue, a));
        end
        model_frozen[release_queue]  = 1'b0;
        released_seen[release_queue] = 1'b1;
      end
    end
  end

  // Random cycles taken by the rest of the buffer
  always_ff @(posedge clk) begin
    tag_port_free  <= below(8) < 3;
    attr_port_free <= below(4) != 0;
    free_busy      <= below(4) == 0;
  end

  task automatic step();
    @(posedge clk);
    #1;
  endtask

  // Raises one link error for queue q in the next cycle
  task automatic link_error(queue_t q);
    error_valid = 1'b1;
    error_queue = q;
    step();
    error_valid = 1'b0;
  endtask

  // A cell for a frozen queue commits and is handed to the reclaim
  task automatic arrival(queue_t q, ib_addr_t address);
    drop_valid             = 1'b1;
    drop_addr              = address;
    drop_class             = q[CLASS_W-1:0];
    drop_attr              = cell_attr_t'($urandom);
    drop_class_of[address] = drop_class;
    drop_attr_of[address]  = drop_attr;
    drop_pending[address]  = 1'b1;
    step();
    drop_valid = 1'b0;
  endtask

  function automatic queue_t random_queue();
    return queue_t'(below(NUM_QUEUES));
  endfunction

  // One round: tags for random queues below the limit, stale valid tags of the
  // targets above it, errors on the targets, one of them during the walk
  task automatic round(int index);
    queue_t target[TARGETS];
    int unsigned limit;
    int waited;
    int unsigned arrivals;

    limit = 1 + below(IB_CELLS);
    used_limit = count_t'(limit);
    for (int t = 0; t < TARGETS; t++) begin
      target[t] = random_queue();
    end
    for (int a = 0; a < IB_CELLS; a++) begin
      tags[a]         = '{valid: below(3) != 0, queue_index: random_queue()};
      attrs[a]        = cell_attr_t'($urandom);
      freed[a]        = 1'b0;
      drop_pending[a] = 1'b0;
      if (below(4) == 0) tags[a].queue_index = target[below(TARGETS)];
      if (a >= int'(limit) && below(2) == 0) begin
        tags[a] = '{valid: 1'b1, queue_index: target[below(TARGETS)]};
        stale_tags++;
      end
    end
    for (int q = 0; q < NUM_QUEUES; q++) begin
      released_seen[q] = 1'b0;
    end
    for (int a = 0; a < IB_CELLS; a++) begin
      owned[a] = 1'b0;
      for (int t = 0; t < TARGETS; t++) begin
        owned[a] |= a < int'(limit) && tags[a].valid && tags[a].queue_index == target[t];
      end
    end

    link_error(target[0]);
    repeat (below(8)) step();
    link_error(target[0]);
    if (index % 2 == 0) begin
      repeat (below(20)) step();
      link_error(target[1]);
    end

    // Wait into the walk, then break the last target and send arrivals
    repeat (SETTLE_CYCLES + below(400)) step();
    link_error(target[TARGETS-1]);
    if (index % 2 != 0) begin
      link_error(target[1]);
    end
    arrivals = 0;
    for (int a = int'(limit); a < IB_CELLS && arrivals < 4; a++) begin
      if (!tags[a].valid) begin
        repeat (4) step();
        arrival(target[below(TARGETS)], ib_addr_t'(a));
        arrivals++;
      end
    end

    waited = 0;
    while (quarantined != '0 && waited < ROUND_LIMIT) begin
      step();
      waited++;
    end
    repeat (4) step();
    if (quarantined != '0)
      fail($sformatf("round %0d: quarantine not over after %0d cycles", index, waited));
    for (int t = 0; t < TARGETS; t++) begin
      if (!released_seen[target[t]])
        fail($sformatf("round %0d: queue %0d never released", index, target[t]));
    end
    for (int a = 0; a < IB_CELLS; a++) begin
      if (owned[a] && !freed[a])
        fail($sformatf("round %0d: buffer %0d of a quarantined queue not freed", index, a));
      if (drop_pending[a]) fail($sformatf("round %0d: arrival at %0d not freed", index, a));
      if (a >= int'(limit) && freed[a])
        fail($sformatf("round %0d: buffer %0d above the bump count freed", index, a));
    end
    $display("round %0d: limit %0d, %0d cycles to release", index, limit, waited);
  endtask

  initial begin
    string seed_name;
    int rounds;
    if (!$value$plusargs("seed=%s", seed_name)) seed_name = "reclaim_walk";
    if (!$value$plusargs("rounds=%d", rounds)) rounds = ROUNDS_DEFAULT;
    rng = seed_from_name(seed_name);
    error_valid = 1'b0;
    error_queue = '0;
    drop_valid = 1'b0;
    drop_addr = '0;
    drop_class = '0;
    drop_attr = '0;
    used_limit = '0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      model_frozen[q] = 1'b0;
      frozen_at[q]    = 0;
    end
    for (int a = 0; a < IB_CELLS; a++) begin
      tags[a] = '0;
      drop_pending[a] = 1'b0;
    end
    rst_n = 1'b0;
    repeat (4) step();
    rst_n = 1'b1;
    step();
    for (int r = 0; r < rounds; r++) begin
      round(r);
    end
    $display(
        "%0d buffers freed by walks, %0d arrivals freed, %0d stale tags above the bump count left alone",
        walk_frees, arrival_frees, stale_tags);
    if (walk_frees == 0 || arrival_frees == 0 || stale_tags == 0) fail("a case was not exercised");
    checks_done = 1'b1;
    if (failures == 0) begin
      $display("PASS ingress_reclaim_walk");
    end else begin
      $display("FAIL ingress_reclaim_walk: %0d failures", failures);
      exit(1);
    end
    $finish;
  end

endmodule
