// Input buffer address allocation. An address handed back at once by a
// refused or aborted cell is reused first, then the bump counter hands out
// addresses never used since reset, and after that the free list supplies
// them. The free list is a FIFO of SECDED-coded addresses in a one-read
// one-write RAM, read ahead into a short prefetch so that an address is ready
// in the cycle a first beat arrives.
module mcq_ingress_buffer_alloc
  import mcq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Allocation
    output logic     alloc_ready,
    output ib_addr_t alloc_addr,
    input  logic     alloc_take,
    output logic     first_use,

    // Addresses handed out since reset, all below this count
    output logic [IB_COUNT_W-1:0] used_limit,

    // Returns
    input logic     recycle_valid,
    input ib_addr_t recycle_addr,
    input logic     free_valid,
    input ib_addr_t free_addr,

    // Errors in free-list entries
    output logic lost_valid,
    output logic ptr_corrected,
    output logic ptr_uncorrected,
    output ecc_where_t ptr_where
);

  // A run of bad free-list entries is skipped at one read per cycle while a
  // cell can take an address every BEATS cycles, and a full prefetch of depth
  // D lasts through a run of BEATS * (D - 1) - 1 entries. We size it for a run
  // of IB_SPARE, the most the spares let us lose without refusing a cell that
  // has a credit. The spares also keep the free list from running dry before
  // any address is lost, so the prefetch is full when such a run begins.
  localparam int unsigned PREFETCH_DEPTH = (IB_SPARE + BEATS) / BEATS + 1;
  localparam int unsigned RECYCLE_DEPTH = 2;
  localparam int unsigned PREFETCH_COUNT_W = $clog2(PREFETCH_DEPTH + 1);
  localparam int unsigned RECYCLE_COUNT_W = $clog2(RECYCLE_DEPTH + 1);

  typedef logic [IB_COUNT_W-1:0] count_t;

  // Sources
  logic                            recycle_empty;
  ib_addr_t                        recycle_head;
  logic                            recycle_pop;

  count_t                          bump;
  logic                            bump_ready;
  logic                            bump_take;

  logic                            prefetch_push;
  ib_addr_t                        prefetch_push_addr;
  logic                            prefetch_pop;
  ib_addr_t                        prefetch_head;
  logic                            prefetch_empty;
  logic     [PREFETCH_COUNT_W-1:0] prefetch_count;

  // Both FIFOs are kept from overflow by construction, and their bound
  // checkers flag a push while full.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                            recycle_full;
  logic     [ RECYCLE_COUNT_W-1:0] recycle_count;
  logic                            prefetch_full;
  /* verilator lint_on UNUSEDSIGNAL */

  // Free list
  ib_addr_t                        write_ptr;
  ib_addr_t                        read_ptr;
  count_t                          stored;
  logic     [      PTR_CODE_W-1:0] write_code;
  logic     [      PTR_CODE_W-1:0] read_code;
  logic                            read_issue;
  logic                            read_inflight;
  ib_addr_t                        read_addr;
  logic                            read_single;
  logic                            read_double;

  // Allocation order
  assign bump_ready = bump < count_t'(IB_CELLS);
  assign alloc_ready = !recycle_empty || bump_ready || !prefetch_empty;
  assign alloc_addr = !recycle_empty ? recycle_head : bump_ready ? ib_addr_t'(bump) : prefetch_head;

  assign recycle_pop = alloc_take && !recycle_empty;
  assign bump_take = alloc_take && recycle_empty && bump_ready;
  assign prefetch_pop = alloc_take && recycle_empty && !bump_ready;
  assign first_use = bump_take;
  assign used_limit = bump;

  // Recycled addresses
  mcq_fifo #(
      .WIDTH(IB_ADDR_W),
      .DEPTH(RECYCLE_DEPTH)
  ) u_recycle (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (recycle_valid),
      .push_data(recycle_addr),
      .pop      (recycle_pop),
      .pop_data (recycle_head),
      .empty    (recycle_empty),
      .full     (recycle_full),
      .count    (recycle_count)
  );

  // Bump counter
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bump <= '0;
    end else if (bump_take) begin
      bump <= bump + 1'b1;
    end
  end

  // Free list RAM
  mcq_secded_enc #(
      .DATA_W(IB_ADDR_W)
  ) u_encode (
      .data(free_addr),
      .code(write_code)
  );

  // Enables are held off in reset, when the pointers are not yet valid
  mcq_ram_1r1w #(
      .WIDTH(PTR_CODE_W),
      .DEPTH(IB_CELLS)
  ) u_free_list (
      .clk    (clk),
      .wr_en  (free_valid && rst_n),
      .wr_addr(write_ptr),
      .wr_data(write_code),
      .rd_en  (read_issue && rst_n),
      .rd_addr(read_ptr),
      .rd_data(read_code)
  );

  // Read ahead while the prefetch, counting the read in flight, has room
  assign read_issue = (stored != '0)
      && ((32'(prefetch_count) + 32'(read_inflight)) < PREFETCH_DEPTH);

  // Error location for the log: free-list slot and syndrome
  ib_addr_t read_slot;
  logic [PTR_CODE_W-IB_ADDR_W-1:0] read_syndrome;

  always_ff @(posedge clk) begin
    if (read_issue) begin
      read_slot <= read_ptr;
    end
  end

  for (genvar k = 0; k < PTR_CODE_W - IB_ADDR_W - 1; k++) begin : g_syndrome
    localparam ib_addr_t COVER = IB_ADDR_W'(mcq_secded_pkg::cover_mask(IB_ADDR_W, k));

    assign read_syndrome[k] = ^(read_code[IB_ADDR_W-1:0] & COVER) ^ read_code[IB_ADDR_W+k];
  end

  assign read_syndrome[PTR_CODE_W-IB_ADDR_W-1] = ^read_code;
  assign ptr_where = '{
          address: ECC_ADDR_W'(read_slot),
          beat: ECC_RAM_FREE_LIST,
          lane: '0,
          syndrome: ECC_SYNDROME_W'(read_syndrome)
      };

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr     <= '0;
      read_ptr      <= '0;
      stored        <= '0;
      read_inflight <= 1'b0;
    end else begin
      read_inflight <= read_issue;
      if (free_valid) begin
        write_ptr <= write_ptr + 1'b1;
      end
      if (read_issue) begin
        read_ptr <= read_ptr + 1'b1;
      end
      stored <= stored + count_t'(free_valid) - count_t'(read_issue);
    end
  end

  mcq_secded_dec #(
      .DATA_W(IB_ADDR_W)
  ) u_decode (
      .code      (read_code),
      .data      (read_addr),
      .single_err(read_single),
      .double_err(read_double)
  );

  // An entry with an uncorrectable error is dropped, and admission takes the
  // lost address out of the shared pool.
  assign prefetch_push = read_inflight && !read_double;
  assign prefetch_push_addr = read_addr;
  assign lost_valid = read_inflight && read_double;
  assign ptr_corrected = read_inflight && read_single;
  assign ptr_uncorrected = read_inflight && read_double;

  mcq_fifo #(
      .WIDTH(IB_ADDR_W),
      .DEPTH(PREFETCH_DEPTH)
  ) u_prefetch (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (prefetch_push),
      .push_data(prefetch_push_addr),
      .pop      (prefetch_pop),
      .pop_data (prefetch_head),
      .empty    (prefetch_empty),
      .full     (prefetch_full),
      .count    (prefetch_count)
  );

endmodule
