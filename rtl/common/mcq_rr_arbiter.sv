// Round-robin arbiter: mcq_rr_pick with its own pointer, which moves to one
// past the grant when advance is asserted and a grant exists
module mcq_rr_arbiter #(
    parameter  int unsigned N     = 4,
    localparam int unsigned PTR_W = $clog2(N)
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic [N-1:0] req,
    input  logic         advance,
    output logic [N-1:0] grant
);

  logic [PTR_W-1:0] ptr;
  logic [PTR_W-1:0] grant_index;
  logic [PTR_W-1:0] next_ptr;

  mcq_rr_pick #(
      .N(N)
  ) u_pick (
      .req  (req),
      .ptr  (ptr),
      .grant(grant)
  );

  // One-hot to index
  always_comb begin
    grant_index = '0;
    for (int unsigned i = 0; i < N; i++) begin
      grant_index = grant_index | ({PTR_W{grant[i]}} & PTR_W'(i));
    end
  end

  assign next_ptr = (32'(grant_index) == N - 1) ? '0 : grant_index + 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ptr <= '0;
    end else if (advance && (grant != '0)) begin
      ptr <= next_ptr;
    end
  end

endmodule
