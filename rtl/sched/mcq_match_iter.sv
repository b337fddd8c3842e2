// One iteration bank of the matching engine. A bank runs the iSLIP iterations
// of every second matching: the grant step of iteration k + 1 shares a cycle
// with the accept step of iteration k, and an input that received any grant in
// iteration k sits out the grant step of iteration k + 1 because it is about to
// accept one. The accept step drops grants from outputs that the previous
// accept matched. Iteration-1 accepts move the shared round-robin pointers.
// Grant requests arrive with the live mask of their matching applied. The
// accept step needs no mask of its own, because a mask never grows, so a
// pair unmasked at the grant is still unmasked at the accept.
module mcq_match_iter
  import mcq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Grant step. Requests and level bit planes come by output, [output][input].
    input logic                                    grant_active,
    input logic                                    grant_first,
    input port_mask_t [NUM_PORTS-1:0]              grant_req,
    input port_mask_t [NUM_PORTS-1:0][LEVEL_W-1:0] grant_level_bit,
    input port_mask_t                              grant_in_matched,
    input port_mask_t                              grant_out_matched,
    input port_t      [NUM_PORTS-1:0]              grant_ptr,

    // Accept step
    input  logic                       accept_active,
    input  logic                       accept_first,
    input  port_mask_t                 accept_out_matched,
    input  port_t      [NUM_PORTS-1:0] accept_ptr,
    output port_mask_t                 accept_in_set,
    output port_t      [NUM_PORTS-1:0] accept_in_dest,
    output port_mask_t                 accept_out_set,

    // Pointer moves
    output port_mask_t                 grant_ptr_write,
    output port_t      [NUM_PORTS-1:0] grant_ptr_next,
    output port_mask_t                 accept_ptr_write,
    output port_t      [NUM_PORTS-1:0] accept_ptr_next
);

  // New grants by output, [output][input]
  port_mask_t [NUM_PORTS-1:0] grant_new;
  port_t      [NUM_PORTS-1:0] grant_new_index;
  port_mask_t [  LEVEL_W-1:0] grant_new_level_bit;
  port_mask_t [NUM_PORTS-1:0] grant_new_by_input;

  // Grants of the last grant step: by input for the accept arbiters, the
  // granted input per output for the pointers, and the granted level planes
  port_mask_t [NUM_PORTS-1:0] granted;
  port_t      [NUM_PORTS-1:0] granted_index;
  port_mask_t [  LEVEL_W-1:0] granted_level_bit;
  port_mask_t                 grants_received;
  port_mask_t                 grant_in_open;

  // Accept choices by input, [input][output]
  port_mask_t [NUM_PORTS-1:0] choice;

  function automatic port_t index_of(port_mask_t one_hot);
    port_t index;
    index = '0;
    for (int unsigned i = 0; i < NUM_PORTS; i++) begin
      index = index | ({PORT_W{one_hot[i]}} & port_t'(i));
    end
    return index;
  endfunction

  // Inputs open to the grant step
  always_comb begin
    for (int unsigned i = 0; i < NUM_PORTS; i++) begin
      grants_received[i] = |granted[i];
    end
  end

  assign grant_in_open = ~grant_in_matched & (grant_first ? '1 : ~grants_received);

  // Grant step, one arbiter per output
  for (genvar j = 0; j < NUM_PORTS; j++) begin : g_grant
    port_mask_t column;
    logic       output_open;

    assign output_open = grant_active && !grant_out_matched[j];
    assign column = grant_req[j] & grant_in_open & {NUM_PORTS{output_open}};

    mcq_match_arbiter u_arbiter (
        .req      (column),
        .level_bit(grant_level_bit[j]),
        .ptr      (grant_ptr[j]),
        .grant    (grant_new[j])
    );

    assign grant_new_index[j] = index_of(grant_new[j]);

    // Level of the granted request
    for (genvar b = 0; b < LEVEL_W; b++) begin : g_level
      assign grant_new_level_bit[b][j] = |(grant_new[j] & grant_level_bit[j][b]);
    end

    for (genvar i = 0; i < NUM_PORTS; i++) begin : g_turn
      assign grant_new_by_input[i][j] = grant_new[j][i];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      granted           <= '0;
      granted_index     <= '0;
      granted_level_bit <= '0;
    end else begin
      granted           <= grant_new_by_input;
      granted_index     <= grant_new_index;
      granted_level_bit <= grant_new_level_bit;
    end
  end

  // Accept step, one arbiter per input
  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_accept
    port_mask_t offers;

    assign offers = granted[i] & ~accept_out_matched & {NUM_PORTS{accept_active}};

    mcq_match_arbiter u_arbiter (
        .req      (offers),
        .level_bit(granted_level_bit),
        .ptr      (accept_ptr[i]),
        .grant    (choice[i])
    );

    assign accept_in_set[i]    = |choice[i];
    assign accept_in_dest[i]   = index_of(choice[i]);
    assign accept_ptr_write[i] = accept_first && accept_in_set[i];
    assign accept_ptr_next[i]  = accept_in_dest[i] + 1'b1;
  end

  // Outputs taken by this accept step. A taken output was granted to exactly
  // the input that accepted it.
  always_comb begin
    accept_out_set = '0;
    for (int unsigned i = 0; i < NUM_PORTS; i++) begin
      accept_out_set = accept_out_set | choice[i];
    end
  end

  assign grant_ptr_write = accept_out_set & {NUM_PORTS{accept_first}};

  for (genvar j = 0; j < NUM_PORTS; j++) begin : g_pointer
    assign grant_ptr_next[j] = granted_index[j] + 1'b1;
  end

endmodule
