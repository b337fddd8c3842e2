// Completion pass of the matching engine. A wrapped wavefront over the NUM_PORTS
// diagonals of the request matrix adds every request whose input and output
// are both still free, which leaves the matching maximal. Diagonal d holds the
// pairs (i, (i + d) mod N), which share no row or column, so a diagonal is one
// parallel step. We rotate every row by the matching's start diagonal as it is
// loaded, so each cycle runs a fixed order of NUM_PORTS / 4 diagonals and the
// logic has no loop. Two banks take alternate matchings.
module mcq_match_complete
  import mcq_pkg::*;
#(
    localparam int unsigned BANKS   = 2,
    localparam int unsigned BLOCKS  = 4,
    localparam int unsigned BLOCK_W = $clog2(BLOCKS)
) (
    input logic clk,

    // Load, in the cycle before the first block
    input logic                                 load_valid,
    input logic                                 load_bank,
    input port_t                                load_start,
    input logic  [NUM_PORTS-1:0][NUM_PORTS-1:0] load_req,

    // One block of diagonals per bank and cycle
    input  logic       [BANKS-1:0]                run_active,
    input  logic       [BANKS-1:0][  BLOCK_W-1:0] run_block,
    input  port_mask_t [BANKS-1:0]                run_in_matched,
    input  port_mask_t [BANKS-1:0]                run_out_matched,
    output port_mask_t [BANKS-1:0]                run_in_set,
    output port_t      [BANKS-1:0][NUM_PORTS-1:0] run_in_dest,
    output port_mask_t [BANKS-1:0]                run_out_set
);

  localparam int unsigned STEPS = NUM_PORTS / BLOCKS;
  localparam int unsigned STEP_W = (STEPS > 1) ? $clog2(STEPS) : 1;

  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] rotated;

  // Rotate right: bit x takes bit (x + amount) mod N
  function automatic port_mask_t rotate_down(port_mask_t value, port_t amount);
    port_mask_t result;
    result = value;
    for (int unsigned b = 0; b < PORT_W; b++) begin
      if (amount[b]) begin
        result = (result >> (1 << b)) | (result << (NUM_PORTS - (1 << b)));
      end
    end
    return result;
  endfunction

  // Rotate left: bit x takes bit (x - amount) mod N
  function automatic port_mask_t rotate_up(port_mask_t value, port_t amount);
    port_mask_t result;
    result = value;
    for (int unsigned b = 0; b < PORT_W; b++) begin
      if (amount[b]) begin
        result = (result << (1 << b)) | (result >> (NUM_PORTS - (1 << b)));
      end
    end
    return result;
  endfunction

  // Row i, column c of the rotated matrix is request (i, (c + start) mod N)
  always_comb begin
    for (int unsigned i = 0; i < NUM_PORTS; i++) begin
      rotated[i] = rotate_down(load_req[i], load_start);
    end
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    logic       [NUM_PORTS-1:0][NUM_PORTS-1:0] rows;
    port_t                                     start;
    port_t                                     shift;
    logic       [    STEPS-1:0][NUM_PORTS-1:0] diagonal;
    port_mask_t                                in_free;
    port_mask_t                                out_free;
    logic       [    STEPS-1:0][NUM_PORTS-1:0] hit;
    port_mask_t                                out_hit;

    always_ff @(posedge clk) begin
      if (load_valid && (load_bank == 1'(b))) begin
        rows  <= rotated;
        start <= load_start;
      end
    end

    // Diagonals of this block. Step s of block k is diagonal k * STEPS + s of
    // the rotated matrix, so the output index is shifted by start + k * STEPS.
    assign shift = start + port_t'(32'(run_block[b]) * STEPS);

    always_comb begin
      for (int unsigned s = 0; s < STEPS; s++) begin
        for (int unsigned i = 0; i < NUM_PORTS; i++) begin
          diagonal[s][i] = 1'b0;
          for (int unsigned k = 0; k < BLOCKS; k++) begin
            if (32'(run_block[b]) == k) begin
              diagonal[s][i] = rows[i][(i+k*STEPS+s)%NUM_PORTS];
            end
          end
        end
      end
    end

    // Wavefront over the block, in rotated output coordinates
    always_comb begin
      in_free  = ~run_in_matched[b] & {NUM_PORTS{run_active[b]}};
      out_free = rotate_down(~run_out_matched[b], shift);
      out_hit  = '0;
      for (int unsigned s = 0; s < STEPS; s++) begin
        for (int unsigned i = 0; i < NUM_PORTS; i++) begin
          hit[s][i] = diagonal[s][i] && in_free[i] && out_free[(i+s)%NUM_PORTS];
          in_free[i] = in_free[i] && !hit[s][i];
          out_free[(i+s)%NUM_PORTS] = out_free[(i+s)%NUM_PORTS] && !hit[s][i];
          out_hit[(i+s)%NUM_PORTS] = out_hit[(i+s)%NUM_PORTS] || hit[s][i];
        end
      end
    end

    // Matches back in output coordinates
    for (genvar i = 0; i < NUM_PORTS; i++) begin : g_input
      logic [STEP_W-1:0] step;

      always_comb begin
        step = '0;
        for (int unsigned s = 0; s < STEPS; s++) begin
          step = step | ({STEP_W{hit[s][i]}} & STEP_W'(s));
        end
      end

      always_comb begin
        run_in_set[b][i] = 1'b0;
        for (int unsigned s = 0; s < STEPS; s++) begin
          run_in_set[b][i] = run_in_set[b][i] | hit[s][i];
        end
      end

      assign run_in_dest[b][i] = port_t'(i) + shift + port_t'(step);
    end

    assign run_out_set[b] = rotate_up(out_hit, shift);
  end

endmodule
