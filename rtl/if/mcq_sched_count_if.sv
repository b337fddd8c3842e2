// Input buffer to request aggregation: schedulable-count increments of one input
interface mcq_sched_count_if;
  import mcq_pkg::*;

  // One increment of the schedulable count of a VOQ, for an enqueue while the
  // count is below SCHED_COUNT_MAX or a top-up after an issue took the count
  // below it with cells still uncounted.
  logic inc_valid;
  voq_t inc_voq;

  // Quarantine of a VOQ: freeze stops its requests at once and keeps its count
  // for the matchings in flight, and release clears the count and lifts the
  // freeze once the reclaim is done
  logic freeze_valid;
  voq_t freeze_voq;
  logic release_valid;
  voq_t release_voq;

  modport buffer(
      output inc_valid,
      output inc_voq,
      output freeze_valid,
      output freeze_voq,
      output release_valid,
      output release_voq
  );
  modport agg(
      input inc_valid,
      input inc_voq,
      input freeze_valid,
      input freeze_voq,
      input release_valid,
      input release_voq
  );
endinterface
