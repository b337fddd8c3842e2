// Assertions for mcq_rr_pick. The pick has no clock, so these are deferred
// immediate assertions, checked once the inputs have settled.
module mcq_rr_pick_chk #(
    parameter  int unsigned N     = 4,
    localparam int unsigned PTR_W = $clog2(N)
) (
    input logic [    N-1:0] req,
    input logic [PTR_W-1:0] ptr,
    input logic [    N-1:0] grant
);

  always_comb begin
    grant_one_hot :
    assert final ($onehot0(grant))
    else $error("mcq_rr_pick: grant %b not one-hot", grant);

    grant_requested :
    assert final ((grant & ~req) == '0)
    else $error("mcq_rr_pick: grant %b outside req %b", grant, req);

    grant_when_requested :
    assert final ((req == '0) || (grant != '0))
    else $error("mcq_rr_pick: req %b with ptr %0d and no grant", req, ptr);
  end

endmodule
