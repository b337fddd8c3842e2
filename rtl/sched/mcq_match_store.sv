// Snapshot store of the matching engine. Requests and classes are kept per
// in-flight slot for the whole flight. The grant steps and the live masks read
// requests, level bit planes and the requests that were not clear by output
// from a second store of four copies only, because the last grant step and
// the completion load of a matching run at most seven cycles after its
// snapshot. At the completion load the slot's requests are cut to those the
// matching can still take, which releases its pending holds on the others.
// Conditional requests are kept through the load for the late-fill unicast
// step, and so are the marks of those that were not clear. Beside each mark
// we keep whether the snapshot counted more than one cell. Which requests are
// conditional is kept by the claims record.
module mcq_match_store
  import mcq_pkg::*;
#(
    localparam int unsigned BANKS = 2,
    localparam int unsigned COPIES = 4,
    parameter int unsigned MASK_LANES = 3
) (
    input logic clk,

    // Snapshot write, by input and by output
    input logic                                       write,
    input logic       [INFLIGHT_W-1:0]                write_slot,
    input logic       [ NUM_PORTS-1:0][NUM_PORTS-1:0] write_req,
    input class_t     [ NUM_PORTS-1:0][NUM_PORTS-1:0] write_class,
    input port_mask_t [ NUM_PORTS-1:0]                write_column,
    input port_mask_t [ NUM_PORTS-1:0]                write_thin,
    input port_mask_t [ NUM_PORTS-1:0][  LEVEL_W-1:0] write_level_bit,
    input logic       [ NUM_PORTS-1:0][NUM_PORTS-1:0] write_cond_thin,
    input logic       [ NUM_PORTS-1:0][NUM_PORTS-1:0] write_many,
    input port_mask_t [ NUM_PORTS-1:0]                write_many_column,

    // Every slot, for the holds, and the requests kept in the next cycle
    output logic   [MAX_INFLIGHT-1:0][NUM_PORTS-1:0][NUM_PORTS-1:0] req,
    output logic   [MAX_INFLIGHT-1:0][NUM_PORTS-1:0][NUM_PORTS-1:0] req_next,
    output class_t [MAX_INFLIGHT-1:0][NUM_PORTS-1:0][NUM_PORTS-1:0] tclass,
    output logic   [MAX_INFLIGHT-1:0][NUM_PORTS-1:0][NUM_PORTS-1:0] cond_thin,
    output logic   [MAX_INFLIGHT-1:0][NUM_PORTS-1:0][NUM_PORTS-1:0] many,

    // Grant steps of each bank, by copy within the bank
    input  logic       [BANKS-1:0]                             grant_copy,
    output port_mask_t [BANKS-1:0][NUM_PORTS-1:0]              grant_req,
    output port_mask_t [BANKS-1:0][NUM_PORTS-1:0][LEVEL_W-1:0] grant_level_bit,

    // Live mask lanes
    input  logic       [MASK_LANES-1:0][INFLIGHT_W-1:0] lane_slot,
    output port_mask_t [MASK_LANES-1:0][ NUM_PORTS-1:0] lane_thin,
    output port_mask_t [MASK_LANES-1:0][ NUM_PORTS-1:0] lane_many,

    // Completion load, and the requests it drops
    input  logic                                 load,
    input  logic [INFLIGHT_W-1:0]                load_slot,
    output logic [ NUM_PORTS-1:0][NUM_PORTS-1:0] load_req,
    input  logic [ NUM_PORTS-1:0][NUM_PORTS-1:0] load_drop,

    // Issue
    input  logic   [INFLIGHT_W-1:0]                issue_slot,
    output class_t [ NUM_PORTS-1:0][NUM_PORTS-1:0] issue_class
);

  localparam int unsigned COPY_W = $clog2(COPIES);

  if (COPIES != 2 * BANKS) begin : g_copies_check
    $error("mcq_match_store: %0d copies for %0d banks", COPIES, BANKS);
  end

  port_mask_t [COPIES-1:0][NUM_PORTS-1:0]              columns;
  port_mask_t [COPIES-1:0][NUM_PORTS-1:0]              thin;
  port_mask_t [COPIES-1:0][NUM_PORTS-1:0]              thin_many;
  port_mask_t [COPIES-1:0][NUM_PORTS-1:0][LEVEL_W-1:0] level_bits;

  // Written once per matching and never reset, because every read is of a
  // slot that a snapshot has written. The load and the snapshot never share
  // a slot.
  for (genvar k = 0; k < MAX_INFLIGHT; k++) begin : g_next
    always_comb begin
      req_next[k] = req[k];
      if (write && write_slot == INFLIGHT_W'(k)) begin
        req_next[k] = write_req;
      end
      if (load && load_slot == INFLIGHT_W'(k)) begin
        req_next[k] = req[k] & ~load_drop;
      end
    end
  end

  always_ff @(posedge clk) begin
    req <= req_next;
  end

  always_ff @(posedge clk) begin
    if (write) begin
      tclass[write_slot]                 <= write_class;
      cond_thin[write_slot]              <= write_cond_thin;
      many[write_slot]                   <= write_many;
      columns[write_slot[COPY_W-1:0]]    <= write_column;
      thin[write_slot[COPY_W-1:0]]       <= write_thin;
      thin_many[write_slot[COPY_W-1:0]]  <= write_many_column;
      level_bits[write_slot[COPY_W-1:0]] <= write_level_bit;
    end
  end

  for (genvar l = 0; l < MASK_LANES; l++) begin : g_lane
    assign lane_thin[l] = thin[lane_slot[l][COPY_W-1:0]];
    assign lane_many[l] = thin_many[lane_slot[l][COPY_W-1:0]];
  end

  // A bank only sees slots of its own parity
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    logic [COPY_W-1:0] copy;

    assign copy               = {grant_copy[b], 1'(b)};
    assign grant_req[b]       = columns[copy];
    assign grant_level_bit[b] = level_bits[copy];
  end

  assign load_req    = req[load_slot];
  assign issue_class = tclass[issue_slot];

endmodule
