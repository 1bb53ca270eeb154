// Run seed writes, queue state table to dispatch, in step with the state copies.
interface cbtm_seed_if;
  import cbtm_pkg::*;

`pragma diagnostic push
`pragma diagnostic ignore="-Wunused-but-set-variable"
  logic      valid;
  queue_t    queue;
  run_seed_t data;
  queue_t    pending_queue;  // queue of a pick that may start a run
  logic      pending;  // a commit of that queue waits, one cycle later
`pragma diagnostic pop

  modport source(output valid, output queue, output data, input pending_queue, output pending);
  modport sink(input valid, input queue, input data, output pending_queue, input pending);
  modport monitor(
      input valid, input queue, input data, input pending_queue, input pending
  );
endinterface
