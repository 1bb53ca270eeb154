// Counter events from the units to the register block.
interface cbtm_count_if;
  import cbtm_pkg::*;

  // Dispatch, one per output handshake
  logic   dep_valid;
  queue_t dep_queue;
  len_t   dep_wire;  // wire bytes as the contracts count them

  // Queue state table, one per late departure processed
  logic   late_valid;
  queue_t late_queue;

  // Descriptor store, one per reject of a queue in range
  logic   drop_valid;
  logic   drop_ready;
  queue_t drop_queue;

  modport dispatch(output dep_valid, output dep_queue, output dep_wire);
  modport qstate(output late_valid, output late_queue);
  modport desc(output drop_valid, output drop_queue, input drop_ready, input dep_valid, input dep_queue);
  modport counters(
      input dep_valid, input dep_queue, input dep_wire,
      input late_valid, input late_queue,
      input drop_valid, input drop_queue, output drop_ready
  );
  modport monitor(
      input dep_valid, input dep_queue, input dep_wire,
      input late_valid, input late_queue,
      input drop_valid, input drop_queue, input drop_ready
  );
endinterface
