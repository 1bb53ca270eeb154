// Activation intake and lane of the queue state table, from the port to its own calculator.
module cbtm_qstate_activate
  import cbtm_pkg::*;
#(
    parameter  int PARK_DEPTH = 10,
    parameter  int HOLD_SLOTS = 9,
    localparam int PARK_CNT_W = $clog2(PARK_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic run,

          cbtm_act_if.sink act,
    input logic            arrival_out,  // entry-out flag of the offered queue

    // Write-path ops that an activation of the same queue must wait for
    input logic   hold_valid[HOLD_SLOTS],
    input queue_t hold_queue[HOLD_SLOTS],

    input  logic credit,  // route credit for one more entry
    output logic waiting,  // an activation is offered or parked
    input logic   clear_valid,  // entry-out cleared at write-back
    input queue_t clear_queue,

    // Decision, in the cycle of the decision
    output logic take,  // form an entry from the second state copy
    output logic mark,  // set the arrival mark
    output act_t packet,

    // Second state copy, one cycle after take
    input queue_times_t times,
    input contract_t    contract,
    input class_t       cls,
    input group_t       group,
    input gen_t         gen,

    input time_t                  now,
    input logic  [OVERHEAD_W-1:0] overhead,

    // To the activation calculator
    output logic     op_valid,
    output calc_op_t op
);

  typedef logic [PARK_CNT_W-1:0] park_count_t;

  localparam park_count_t PARK_FULL = park_count_t'(PARK_DEPTH);

  function automatic logic held(queue_t queue);
    logic hit;
    hit = 1'b0;
    for (int i = 0; i < HOLD_SLOTS; i++) begin
      hit = hit || (hold_valid[i] && (hold_queue[i] == queue));
    end
    return hit;
  endfunction

  // PARKED ACTIVATIONS
  // An activation that cannot go in its handshake cycle waits here, oldest
  // first, while later activations of other queues pass it. Each slot tracks
  // the entry-out flag of its queue, which only a write-back can clear while
  // the activation waits.
  act_t                  park_packet[PARK_DEPTH];
  logic                  park_out   [PARK_DEPTH];
  logic [PARK_CNT_W-1:0] park_count;
  logic                  ready_q;

  logic                  park_found;
  int                    park_index;
  logic                  park_go;
  logic                  offer;
  logic                  offer_go;
  logic                  push;
  logic                  go_out;

  assign act.ready = ready_q && run;
  assign waiting = act.valid || (park_count != '0);
  assign offer = act.valid && act.ready;

  always_comb begin
    park_found = 1'b0;
    park_index = 0;
    for (int i = PARK_DEPTH - 1; i >= 0; i--) begin
      if (park_count_t'(i) < park_count && !held(park_packet[i].queue)) begin
        park_found = 1'b1;
        park_index = i;
      end
    end
  end

  // DECISION
  // The oldest parked activation that is free goes first. A new one goes in
  // its handshake cycle when the slot is left, which is the unobstructed path.
  assign park_go = run && park_found && (park_out[park_index] || credit);
  assign offer_go = offer && !park_go && !held(act.data.queue) && (arrival_out || credit);
  assign push = offer && !offer_go;

  always_comb begin
    if (park_go) begin
      packet = park_packet[park_index];
      go_out = park_out[park_index];
    end else begin
      packet = act.data;
      go_out = arrival_out;
    end
  end

  assign take = (park_go || offer_go) && !go_out;
  assign mark = (park_go || offer_go) && go_out;

  // PARK UPDATE
  act_t                  next_packet[PARK_DEPTH];
  logic                  next_out   [PARK_DEPTH];
  logic [PARK_CNT_W-1:0] next_count;

  always_comb begin
    for (int i = 0; i < PARK_DEPTH; i++) begin
      next_packet[i] = park_packet[i];
      next_out[i] = park_out[i];
    end
    next_count = park_count;

    if (park_go) begin
      for (int i = 0; i < PARK_DEPTH - 1; i++) begin
        if (i >= park_index) begin
          next_packet[i] = park_packet[i+1];
          next_out[i] = park_out[i+1];
        end
      end
      next_count = next_count - 1'b1;
    end

    if (push) begin
      for (int i = 0; i < PARK_DEPTH; i++) begin
        if (park_count_t'(i) == next_count) begin
          next_packet[i] = act.data;
          next_out[i] = arrival_out;
        end
      end
      next_count = next_count + 1'b1;
    end

    for (int i = 0; i < PARK_DEPTH; i++) begin
      if (clear_valid && next_packet[i].queue == clear_queue) begin
        next_out[i] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      park_count <= '0;
      ready_q    <= 1'b0;
    end else begin
      park_count <= next_count;
      ready_q    <= next_count != PARK_FULL;
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < PARK_DEPTH; i++) begin
      park_packet[i] <= next_packet[i];
      park_out[i]    <= next_out[i];
    end
  end

  // READ STAGE
  logic     read_valid;
  act_t     read_packet;
  calc_op_t op_next;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid <= 1'b0;
    end else begin
      read_valid <= take;
    end
  end

  always_ff @(posedge clk) begin
    read_packet <= packet;
  end

  // OP FORMATION
  always_comb begin
    op_next = '0;
    op_next.kind = CALC_ACTIVATE;
    op_next.queue = read_packet.queue;
    op_next.cls = cls;
    op_next.group = group;
    op_next.gen = gen;
    op_next.now = now;
    op_next.overhead = overhead;
    op_next.times = times;
    op_next.contract = contract;
    op_next.form_entry = 1'b1;
    op_next.arrival = read_packet.arrival;
    op_next.wire_len = read_packet.len + len_t'(WIRE_EXTRA) + len_t'(overhead);
  end

  // OP REGISTER
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      op_valid <= 1'b0;
    end else begin
      op_valid <= read_valid;
    end
  end

  always_ff @(posedge clk) begin
    op <= op_next;
  end

endmodule
