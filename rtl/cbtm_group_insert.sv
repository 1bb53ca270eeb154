// Scheduler insert port shared by the merge register and the admission and return FIFOs.
module cbtm_group_insert
  import cbtm_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      fast_valid,
    input  sched_entry_t              fast_data,
    output logic                      fast_ready,
    input  logic                      queued_valid,
    input  sched_entry_t              queued_data,
    input  logic                      queued_full,
    output logic                      queued_ready,
    input  logic                      head_valid,
    input  sched_entry_t              head_data,
    input  logic                      head_full,
    output logic                      head_ready,
           cbtm_sched_entry_if.source to_sched
);

  // Returned heads and the admission side take turns, and a side whose FIFO
  // is full goes first. A source offered and not yet taken keeps the port,
  // so the offer stays stable.
  typedef enum logic [1:0] {
    FROM_FAST,
    FROM_QUEUED,
    FROM_RETURN
  } source_e;

  source_e source;
  source_e held_source;
  logic    held;
  logic    return_turn;
  logic    admit_side_valid;
  logic    return_first;

  assign admit_side_valid = queued_valid || fast_valid;
  assign return_first = (head_full != queued_full) ? head_full : return_turn;

  always_comb begin
    if (held) begin
      source = held_source;
    end else if (head_valid && (return_first || !admit_side_valid)) begin
      source = FROM_RETURN;
    end else if (queued_valid) begin
      source = FROM_QUEUED;
    end else begin
      source = FROM_FAST;
    end
  end

  always_comb begin
    case (source)
      FROM_RETURN: begin
        to_sched.valid = head_valid;
        to_sched.data  = head_data;
      end
      FROM_QUEUED: begin
        to_sched.valid = queued_valid;
        to_sched.data  = queued_data;
      end
      default: begin
        to_sched.valid = fast_valid;
        to_sched.data  = fast_data;
      end
    endcase
  end

  assign head_ready = to_sched.ready && (source == FROM_RETURN);
  assign queued_ready = to_sched.ready && (source == FROM_QUEUED);
  assign fast_ready = to_sched.ready && (source == FROM_FAST);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held        <= 1'b0;
      held_source <= FROM_FAST;
      return_turn <= 1'b0;
    end else begin
      held        <= to_sched.valid && !to_sched.ready;
      held_source <= source;
      if (to_sched.valid && to_sched.ready && head_valid && admit_side_valid) begin
        return_turn <= (source != FROM_RETURN);
      end
    end
  end

endmodule
