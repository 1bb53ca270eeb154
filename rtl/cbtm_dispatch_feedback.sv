// Departure report, feedback and the hold of the dispatch unit.
module cbtm_dispatch_feedback
  import cbtm_pkg::*;
(
    input  logic         clk,
    input  logic         rst_n,
    input  logic         handshake,
    input  queue_t       queue,
    input  class_t       cls,
    input  gen_t         gen,
    input  len_t         wire_len,
    input  time_t        eligible,
    input  product_t     sustain,
    input  product_t     peak,
    input  charge_t      charge,
    input  logic         pending,
    input  logic         last,
    input  len_t         next_len,
    input  time_t        departure,
    input  logic         lane,
    input  logic         depart_final,
    input  queue_times_t lane_times,
    input  logic         lane_late,
    input  logic         end_go,
    input  feedback_t    end_data,
    output logic         report_valid,
    output queue_t       report_queue,
    output time_t        report_departure,
    output len_t         departed_wire,
    output logic         update_valid,
    output class_t       update_class,
    output charge_t      update_charge,
    output logic         update_pending,
    output logic         hold_full_next,
    output logic         fb_valid,
    output feedback_t    fb_data
);

  // FEEDBACK AND DEPARTURE REPORT
  // The report leaves one cycle after the handshake, and so does the
  // feedback unless the hold below has entries. The data registers load in
  // every cycle, so only the valid flop sees TREADY. A run-end op is not
  // reported as a departure.
  feedback_t feedback_data;
  logic      end_op_valid;
  feedback_t end_op_data;
  class_t    departed_class;
  charge_t   departed_charge;
  logic      departed_pending;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      report_valid <= 1'b0;
      end_op_valid <= 1'b0;
      update_valid <= 1'b0;
    end else begin
      report_valid <= handshake;
      end_op_valid <= end_go;
      update_valid <= report_valid;
    end
  end

  always_ff @(posedge clk) begin
    departed_wire <= wire_len;
    departed_class <= cls;
    departed_charge <= charge;
    departed_pending <= pending;
    update_class <= departed_class;
    update_charge <= departed_charge;
    update_pending <= departed_pending;
    feedback_data <= '{
        queue: queue,
        gen: gen,
        departure: departure,
        eligible: eligible,
        prod_sustain: sustain,
        prod_peak: peak,
        last: last,
        next_len: next_len,
        run: lane && !depart_final,
        exact: lane,
        run_end: 1'b0,
        times: lane ? lane_times : '0,
        late: lane && lane_late
    };
    if (end_go) begin
      end_op_data <= end_data;
    end
  end

  // FEEDBACK HOLD
  // A run-end op goes out beside the departures instead of waiting for a
  // cycle without a handshake, which a full wire may not give for many
  // cycles. The port carries one feedback per cycle, so whatever finds it
  // taken waits here in arrival order and drains in cycles without a
  // departure. Only an end op beside a departure makes the hold grow.
  localparam int HOLD_DEPTH = 4;
  localparam int HOLD_W = $clog2(HOLD_DEPTH + 1);

  feedback_t              hold_data      [HOLD_DEPTH];
  feedback_t              hold_data_next [HOLD_DEPTH];
  logic      [HOLD_W-1:0] hold_count;
  logic      [HOLD_W-1:0] hold_count_next;
  logic      [  HOLD_W:0] offered;  // held, departure and end op in this cycle

  function automatic feedback_t offered_item(int place);
    if (place < int'(hold_count)) return hold_data[place];
    if (place == int'(hold_count) && report_valid) return feedback_data;
    return end_op_data;
  endfunction

  always_comb begin
    offered = (HOLD_W + 1)'(hold_count) + (HOLD_W + 1)'(report_valid) + (HOLD_W + 1)'(end_op_valid);
    hold_count_next = (offered == '0) ? '0 : HOLD_W'(offered - 1'b1);
    for (int i = 0; i < HOLD_DEPTH; i++) begin
      hold_data_next[i] = offered_item(i + 1);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_count <= '0;
    end else begin
      hold_count <= hold_count_next;
    end
  end

  always_ff @(posedge clk) begin
    hold_data <= hold_data_next;
  end

  assign report_queue = feedback_data.queue;
  assign report_departure = feedback_data.departure;
  assign hold_full_next = hold_count_next == HOLD_W'(unsigned'(HOLD_DEPTH));
  assign fb_valid = offered != '0;
  assign fb_data = offered_item(0);

endmodule
