// Dispatch to wire-time unit: pick gate, wire account and departures.
interface cbtm_wire_if;
  import cbtm_pkg::*;

  logic  pick_allowed;  // lookahead and stop, registered
  time_t wire_ahead;  // wire_free - now, registered

  logic  reserve_valid;  // a pick adds its wire time to the projection
  len_t  reserve_wire;

  logic  launch_valid;  // output handshake
  time_t launch_time;
  len_t  launch_wire;
  time_t launch_ahead;  // a + 64 w less the next cycle's now

  logic  cancel_valid;  // a pick went back to its heap unlaunched
  len_t  cancel_wire;

  modport dispatch(
      input pick_allowed,
      input wire_ahead,
      output reserve_valid,
      output reserve_wire,
      output launch_valid,
      output launch_time,
      output launch_wire,
      output launch_ahead,
      output cancel_valid,
      output cancel_wire
  );
  modport wire_unit(
      output pick_allowed,
      output wire_ahead,
      input reserve_valid,
      input reserve_wire,
      input launch_valid,
      input launch_time,
      input launch_wire,
      input launch_ahead,
      input cancel_valid,
      input cancel_wire
  );
  modport monitor(
      input pick_allowed,
      input wire_ahead,
      input reserve_valid,
      input reserve_wire,
      input launch_valid,
      input launch_time,
      input launch_wire,
      input launch_ahead,
      input cancel_valid,
      input cancel_wire
  );
endinterface
