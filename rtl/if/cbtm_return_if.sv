// Entries that dispatch gives back to the group limiter, for their heap or their parked list.
interface cbtm_return_if;
  import cbtm_pkg::*;

  logic    valid;
  logic    ready;
  return_t data;

  modport source(output valid, output data, input ready);
  modport sink(input valid, input data, output ready);
  modport monitor(input valid, input ready, input data);
endinterface
