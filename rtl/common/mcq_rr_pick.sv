// Round-robin choice: the first requester at or after ptr, wrapping past N-1
//
// We place the requests at or after ptr in the low half of a double-width
// vector and all requests in the high half, then keep the lowest set bit with
// a log-depth prefix OR. A ptr of N or more masks the low half, so the choice
// starts from index 0.
module mcq_rr_pick #(
    parameter  int unsigned N     = 4,
    localparam int unsigned PTR_W = $clog2(N)
) (
    input  logic [    N-1:0] req,
    input  logic [PTR_W-1:0] ptr,
    output logic [    N-1:0] grant
);

  if (N < 2) begin : g_size_check
    $error("mcq_rr_pick: N must be at least 2");
  end

  logic [  N-1:0] at_or_after;
  logic [2*N-1:0] wide_req;
  logic [2*N-1:0] below;
  logic [2*N-1:0] wide_grant;

  // Thermometer mask
  always_comb begin
    for (int unsigned i = 0; i < N; i++) begin
      at_or_after[i] = (i >= 32'(ptr));
    end
  end

  assign wide_req = {req, req & at_or_after};

  // Prefix OR of all lower bits
  always_comb begin
    below = wide_req << 1;
    for (int unsigned shift = 1; shift < 2 * N; shift = shift * 2) begin
      below = below | (below << shift);
    end
  end

  assign wide_grant = wide_req & ~below;
  assign grant = wide_grant[N-1:0] | wide_grant[2*N-1:N];

endmodule
