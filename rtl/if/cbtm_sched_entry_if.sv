// Scheduler entries: group limiter to scheduler, scheduler to dispatch, dispatch back to the group limiter.
interface cbtm_sched_entry_if;
  import cbtm_pkg::*;

  logic         valid;
  logic         ready;
  sched_entry_t data;

  modport source(output valid, output data, input ready);
  modport sink(input valid, input data, output ready);
  modport monitor(input valid, input ready, input data);
endinterface
