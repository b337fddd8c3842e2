// Testbench count of the free addresses of every input buffer, for leak checks

module mcq_tb_buffer_probe
  import mcq_pkg::*;
#(
    parameter int unsigned PREFETCH_W = 2,
    parameter int unsigned RECYCLE_W  = 2
) (
    input logic [IB_COUNT_W-1:0] bump,
    input logic [IB_COUNT_W-1:0] stored,
    input logic                  read_inflight,
    input logic [PREFETCH_W-1:0] prefetch_count,
    input logic [ RECYCLE_W-1:0] recycle_count
);

  import "DPI-C" context function void mcq_tb_probe_register(input string path);

  export "DPI-C" function mcq_tb_probe_free;

  // Addresses never handed out, in the free list, on their way out of it, and
  // handed back at once by refused cells
  function automatic int mcq_tb_probe_free();
    return int'(IB_CELLS) - int'(bump) + int'(stored) + int'(read_inflight) + int'(prefetch_count)
        + int'(recycle_count);
  endfunction

  initial mcq_tb_probe_register($sformatf("%m"));

endmodule

bind mcq_ingress_buffer_alloc mcq_tb_buffer_probe #(
    .PREFETCH_W($bits(prefetch_count)),
    .RECYCLE_W ($bits(recycle_count))
) u_tb_probe (
    .bump          (bump),
    .stored        (stored),
    .read_inflight (read_inflight),
    .prefetch_count(prefetch_count),
    .recycle_count (recycle_count)
);
