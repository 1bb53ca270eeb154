// Time base, pause and stop masks, wire account and pick gate.
module cbtm_wire
  import cbtm_pkg::*;
#(
    parameter logic [47:0] NOW_AT_RESET = '0
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                  [7:0] pfc_pause,
    input logic                        global_stop,
          cbtm_wire_if.wire_unit       wire_link,
          cbtm_cfg_if.user             cfg,
          cbtm_time_if.driver          tm
);

  localparam time_t STEP = TIME_W'(TICKS_PER_CYCLE);
  localparam int PENDING_W = 32;
  localparam logic [PENDING_W-1:0] BYTE_TICKS = TICKS_PER_BYTE;

  // TIME BASE
  time_t now;
  time_t now_next;

  assign now_next = now + STEP;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      now <= NOW_AT_RESET;
    end else begin
      now <= now_next;
    end
  end

  assign tm.now = now;

  // PAUSE AND STOP
  logic [NUM_CLASSES-1:0] paused_next;
  logic [NUM_CLASSES-1:0] class_paused;
  logic                   stop;

  always_comb begin
    paused_next = '0;
    for (int p = 0; p < 8; p++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (pfc_pause[p] && cfg.global_cfg.pause_map[p] == 3'(unsigned'(c))) begin
          paused_next[c] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      class_paused <= '0;
      stop         <= 1'b0;
    end else begin
      class_paused <= paused_next;
      stop         <= global_stop;
    end
  end

  assign tm.class_paused = class_paused;
  assign tm.stop = stop;

  // WIRE ACCOUNT
  // wire_free is kept no earlier than now, so an idle wire never wraps into
  // the ahead window and the projection below stays meaningful. The launch
  // carries the output handshake, which arrives late in the cycle, so it only
  // selects the next wire_free, and the pending wire time takes the launch one
  // cycle later from a register.
  time_t                 wire_free;
  time_t                 wire_free_offset;
  time_t                 wire_free_held;
  time_t                 launch_end;
  logic  [PENDING_W-1:0] pending;
  logic  [PENDING_W-1:0] pending_now;  // pending with the last launch taken off
  logic  [PENDING_W-1:0] reserve_ticks;
  logic  [PENDING_W-1:0] launch_ticks;
  logic  [PENDING_W-1:0] cancel_ticks;
  logic                  launched;
  logic  [PENDING_W-1:0] launched_ticks;

  assign reserve_ticks = wire_link.reserve_valid ?
      PENDING_W'(wire_link.reserve_wire) * BYTE_TICKS : '0;
  assign launch_ticks = PENDING_W'(wire_link.launch_wire) * BYTE_TICKS;
  assign cancel_ticks = wire_link.cancel_valid ?
      PENDING_W'(wire_link.cancel_wire) * BYTE_TICKS : '0;
  assign launch_end = wire_link.launch_time + TIME_W'(launch_ticks);
  assign pending_now = launched ? pending - launched_ticks : pending;

  assign wire_free_offset = wire_free - now_next;
  assign wire_free_held = (wire_free_offset >= AHEAD_WINDOW) ? now_next : wire_free;

  // The stamp takes wire_free as an offset from now, kept here beside it so
  // that both follow one hold rule. Dispatch sends the launch end as an
  // offset too, which keeps a second wide add off this path.
  time_t wire_ahead;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wire_free  <= NOW_AT_RESET;
      wire_ahead <= '0;
      pending    <= '0;
      launched   <= 1'b0;
    end else begin
      wire_free <= wire_link.launch_valid ? launch_end : wire_free_held;
      if (wire_link.launch_valid) begin
        wire_ahead <= wire_link.launch_ahead;
      end else begin
        wire_ahead <= (wire_free_offset >= AHEAD_WINDOW) ? '0 : wire_free_offset;
      end
      pending   <= pending_now + reserve_ticks - cancel_ticks;
      launched  <= wire_link.launch_valid;
    end
  end

  always_ff @(posedge clk) begin
    launched_ticks <= launch_ticks;
  end

  // PICK GATE
  // The projected wire end is wire_free plus every pick not yet launched,
  // this cycle's reserve included. The gap opened by a launch in this cycle
  // reaches the gate one cycle late. A wire end that the window counts as
  // behind is taken as now_next, and that select comes after the sum so
  // that the window test stays off the adder path, which starts at the
  // wire_free register.
  time_t reach;
  time_t reach_held;
  time_t reach_gate;
  logic  pick_allowed;

  assign reach = wire_free + TIME_W'(pending_now) + TIME_W'(reserve_ticks) - now_next;
  assign reach_held = TIME_W'(pending_now) + TIME_W'(reserve_ticks);
  assign reach_gate = (wire_free_offset >= AHEAD_WINDOW) ? reach_held : reach;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pick_allowed <= 1'b0;
    end else begin
      pick_allowed <= !global_stop && ($signed(reach_gate) < $signed(TIME_W'(cfg.global_cfg.lookahead)));
    end
  end

  assign wire_link.pick_allowed = pick_allowed;
  assign wire_link.wire_ahead = wire_ahead;

endmodule
