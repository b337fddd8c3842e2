// Input buffer to request aggregation: schedulable-count increments of one input
interface mcq_sched_count_if;
  import mcq_pkg::*;

  // One increment of the schedulable count of a VOQ, for an enqueue while the
  // count is below SCHED_COUNT_MAX or a top-up after an issue took the count
  // below it with cells still uncounted.
  logic inc_valid;
  voq_t inc_voq;

  modport buffer(output inc_valid, output inc_voq);
  modport agg(input inc_valid, input inc_voq);
endinterface
