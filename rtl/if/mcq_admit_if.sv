// Admission to input buffer of one port: queue lengths, verdicts, commits and frees
interface mcq_admit_if;
  import mcq_pkg::*;

  // Queue length lookup, answered combinationally from the buffer's counters.
  // The length counts cells committed and not yet taken by a matching.
  queue_t                  lookup_queue;
  logic   [IB_COUNT_W-1:0] lookup_len;

  // The cell whose first beat arrived in the previous cycle got no address
  logic                    no_buffer;

  // Verdict on the cell in progress, exactly three cycles after its first beat
  // unless the cell was aborted before. The buffer stores the lossless, credit,
  // vc and epoch fields with an admitted cell and returns them when it is freed.
  logic                    verdict_valid;
  logic                    verdict_admit;
  logic                    verdict_lossless;
  logic                    verdict_credit;
  class_t                  verdict_vc;
  logic                    verdict_epoch;

  // Cell linked into its queue after its last beat was written
  logic                    commit_valid;
  class_t                  commit_class;

  // Buffer freed after its last beat was read out
  logic                    free_valid;
  class_t                  free_class;
  logic                    free_lossless;
  logic                    free_credit;
  class_t                  free_vc;
  logic                    free_epoch;

  // A free-list entry was lost to an uncorrectable error
  logic                    lost_valid;

  modport admission(
      output lookup_queue,
      input lookup_len,
      input no_buffer,
      output verdict_valid,
      output verdict_admit,
      output verdict_lossless,
      output verdict_credit,
      output verdict_vc,
      output verdict_epoch,
      input commit_valid,
      input commit_class,
      input free_valid,
      input free_class,
      input free_lossless,
      input free_credit,
      input free_vc,
      input free_epoch,
      input lost_valid
  );

  modport buffer(
      input lookup_queue,
      output lookup_len,
      output no_buffer,
      input verdict_valid,
      input verdict_admit,
      input verdict_lossless,
      input verdict_credit,
      input verdict_vc,
      input verdict_epoch,
      output commit_valid,
      output commit_class,
      output free_valid,
      output free_class,
      output free_lossless,
      output free_credit,
      output free_vc,
      output free_epoch,
      output lost_valid
  );
endinterface
