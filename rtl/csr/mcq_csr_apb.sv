// APB4 slave front end of the register block
//
// We capture a transfer on the first cycle psel is seen while idle, which is
// normally its setup cycle, and hand it to the register and counter blocks as
// a one-cycle request. Their response is registered here, so pready, pslverr
// and prdata come straight from flops. Writes are committed on the clock edge
// that completes the transfer, so a write takes effect exactly when software
// sees it done. pready and pslverr stay low for the whole register reset,
// because their flops also clear on next_rst_n, the input of the reset
// register, a cycle before rst_n falls.
module mcq_csr_apb
  import mcq_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic next_rst_n,

    // APB4 slave
    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [APB_DATA_W-1:0] pwdata,
    input  logic [           3:0] pstrb,
    output logic [APB_DATA_W-1:0] prdata,
    output logic                  pready,
    output logic                  pslverr,

    // Request to the register and counter blocks
    output logic                  req_valid,
    output logic                  req_commit,
    output logic                  req_write,
    output logic [APB_ADDR_W-1:2] req_addr,
    output logic [APB_DATA_W-1:0] req_wdata,
    output logic [           3:0] req_strb,

    // Response, high for one cycle per request
    input logic                  rsp_valid,
    input logic [APB_DATA_W-1:0] rsp_rdata,
    input logic                  rsp_error
);

  typedef enum logic [1:0] {
    APB_IDLE,
    APB_BUSY,
    APB_DONE
  } apb_state_e;

  apb_state_e                  state;
  logic                        ready_q;
  logic                        error_q;
  logic       [APB_DATA_W-1:0] rdata_q;
  logic                        unused_penable;
  logic       [           1:0] unused_byte_offset;

  // penable is not needed to find the access phase, because a transfer
  // always moves from setup to access, and a transfer still waiting when
  // the register reset ends is picked up in its access phase.
  assign unused_penable = penable;
  assign unused_byte_offset = paddr[1:0];

  // Transfer sequencing
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state     <= APB_IDLE;
      req_valid <= 1'b0;
      rdata_q   <= '0;
    end else begin
      req_valid <= 1'b0;
      rdata_q   <= '0;
      case (state)
        APB_IDLE: begin
          if (psel) begin
            state     <= APB_BUSY;
            req_valid <= 1'b1;
          end
        end
        APB_BUSY: begin
          if (rsp_valid) begin
            state   <= APB_DONE;
            rdata_q <= (rsp_error || req_write) ? '0 : rsp_rdata;
          end
        end
        APB_DONE: begin
          state <= APB_IDLE;
        end
        default: begin
          state <= APB_IDLE;
        end
      endcase
    end
  end

  // Completion. A flop set on the last edge before the register reset would
  // show pready in its first cycle, so these two clear on the coming reset
  // as well as on the reset itself.
  always_ff @(posedge clk) begin
    if (!rst_n || !next_rst_n) begin
      ready_q <= 1'b0;
      error_q <= 1'b0;
    end else begin
      ready_q <= (state == APB_BUSY) && rsp_valid;
      error_q <= (state == APB_BUSY) && rsp_valid && rsp_error;
    end
  end

  // Request capture
  always_ff @(posedge clk) begin
    if (state == APB_IDLE && psel) begin
      req_write <= pwrite;
      req_addr  <= paddr[APB_ADDR_W-1:2];
      req_wdata <= pwdata;
      req_strb  <= pstrb;
    end
  end

  assign req_commit = (state == APB_DONE);

  assign pready = ready_q;
  assign pslverr = error_q;
  assign prdata = rdata_q;

endmodule
