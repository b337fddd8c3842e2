// SECDED wrapper driven by the C++ harness: one 64-bit lane code and one
// cell pointer code, each encoded, corrupted by a flip mask and decoded
module mcq_secded_tb
  import mcq_pkg::*;
(
    input  logic [     LANE_W-1:0] lane_data,
    input  logic [LANE_CODE_W-1:0] lane_flip,
    output logic [LANE_CODE_W-1:0] lane_code,
    output logic [     LANE_W-1:0] lane_decoded,
    output logic                   lane_single_err,
    output logic                   lane_double_err,

    input  logic [ IB_ADDR_W-1:0] ptr_data,
    input  logic [PTR_CODE_W-1:0] ptr_flip,
    output logic [PTR_CODE_W-1:0] ptr_code,
    output logic [ IB_ADDR_W-1:0] ptr_decoded,
    output logic                  ptr_single_err,
    output logic                  ptr_double_err
);

  // Code widths must match the package
  if (mcq_secded_pkg::code_width(LANE_W) != LANE_CODE_W) begin : g_lane_width
    $error("lane code width %0d differs from LANE_CODE_W", mcq_secded_pkg::code_width(LANE_W));
  end
  if (mcq_secded_pkg::code_width(IB_ADDR_W) != PTR_CODE_W) begin : g_ptr_width
    $error("pointer code width %0d differs from PTR_CODE_W", mcq_secded_pkg::code_width(IB_ADDR_W));
  end

  // Lane
  mcq_secded_enc #(
      .DATA_W(LANE_W)
  ) u_lane_enc (
      .data(lane_data),
      .code(lane_code)
  );

  mcq_secded_dec #(
      .DATA_W(LANE_W)
  ) u_lane_dec (
      .code      (lane_code ^ lane_flip),
      .data      (lane_decoded),
      .single_err(lane_single_err),
      .double_err(lane_double_err)
  );

  // Pointer
  mcq_secded_enc #(
      .DATA_W(IB_ADDR_W)
  ) u_ptr_enc (
      .data(ptr_data),
      .code(ptr_code)
  );

  mcq_secded_dec #(
      .DATA_W(IB_ADDR_W)
  ) u_ptr_dec (
      .code      (ptr_code ^ ptr_flip),
      .data      (ptr_decoded),
      .single_err(ptr_single_err),
      .double_err(ptr_double_err)
  );

endmodule
