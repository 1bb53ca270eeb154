// Time base and wire account of the wire-time and pause unit.
module cbtm_wire_checker
  import cbtm_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input time_t now,
    input time_t wire_free,
    input time_t wire_ahead,
    input logic launch_valid,
    input time_t launch_time,
    input logic reserve_valid,
    input logic [31:0] pending
);

  localparam time_t STEP = TIME_W'(TICKS_PER_CYCLE);

  function automatic logic not_before(time_t x, time_t y, time_t reference);
    time_t dx;
    time_t dy;
    dx = x - reference;
    dy = y - reference;
    return {dx < AHEAD_WINDOW, dx} >= {dy < AHEAD_WINDOW, dy};
  endfunction

  time_t now_last;

  always_ff @(posedge clk) begin
    now_last <= now;
  end

  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> now == now_last + STEP)
  else $error("now does not advance by one cycle of ticks");

  assert property (@(posedge clk) disable iff (!rst_n) launch_valid |-> not_before(
      launch_time, wire_free, now
  ) && not_before(
      launch_time, now, now
  ))
  else $error("departure starts before the end of the previous frame or before now");

  assert property (@(posedge clk) disable iff (!rst_n) wire_ahead == wire_free - now)
  else $error("wire end offset differs from the wire end");

  assert property (@(posedge clk) disable iff (!rst_n)
      launch_valid && !reserve_valid |-> pending != '0)
  else $error("launch without a reserved pick");

endmodule
