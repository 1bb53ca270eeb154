// Waiting commands, their popped descriptors and the next stage of the dispatch unit.
module cbtm_dispatch_command
  import cbtm_pkg::*;
#(
    parameter int CAPACITY = 8
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  time_t                          now,
    input  logic         [NUM_CLASSES-1:0] class_paused,
    input  logic                           stop,
    input  logic                           pop_rsp_valid,
    input  pop_rsp_t                       pop_rsp,
    input  logic                           rsp_valid,
    input  logic                           rsp_enable,
    input  gen_t                           rsp_gen,
    input  time_t                          rsp_tau,
    input  product_t                       rsp_sustain,
    input  time_t                          rsp_peak_ceil,
    input  spoint_t                        rsp_s_point,
    input  time_t                          rsp_eligible,
    input  logic                           rsp_full,
    input  logic                           rsp_pending,
    input  sched_entry_t                   lookup_pick,
    input  run_command_t                   lookup_run,
    input  logic                           alloc_valid,
    input  run_slot_t                      alloc_slot,
    input  logic                           written_valid,
    input  group_t                         written_group,
    input  spoint_t                        written_s_point,
    input  time_t                          written_eligible,
    input  spoint_t                        written_s_offset,
    input  time_t                          written_e_offset,
    input  logic                           handshake,
    input  logic                           load,
    input  logic                           load_ready,
    input  logic                           load_idle,
    input  logic                           send_back,
    output logic                           command_take,
    output group_t                         take_group,
    output logic                           take_enable,
    output logic                           next_valid,
    output entry_t                         next_entry,
    output time_t                          next_tie,
    output charge_t                        next_charge,
    output logic                           next_pending,
    output queue_t                         next_queue,
    output handle_t                        next_handle,
    output len_t                           next_len,
    output logic                           next_last,
    output len_t                           next_next_len,
    output logic                           next_enable,
    output gen_t                           next_group_gen,
    output time_t                          next_eligible,
    output spoint_t                        next_s_point,
    output time_t                          next_group_eligible,
    output logic                           next_full,
    output time_t                          next_wire,
    output time_t                          next_peak,
    output spoint_t                        next_tail,
    output time_t                          next_tail_ceil,
    output time_t                          next_wire_step,
    output time_t                          next_peak_step,
    output spoint_t                        next_tail_step,
    output time_t                          next_tail_ceil_step,
    output spoint_t                        next_sustain_step,
    output spoint_t                        next_sustain_up_step,
    output logic                           next_lane,
    output logic                           next_ring,
    output run_slot_t                      next_slot,
    output logic                           next_paused,
    output logic                           next_stopped
);

  localparam int FLIGHT_W = $clog2(CAPACITY + 1);
  localparam int SLOT_W = $clog2(CAPACITY);
  localparam int AGE_W = 4;
  // Last pause or stop age at which a command may still be loaded. Ages count
  // from the first cycle the registered mask is high, which is one cycle after
  // the input, and a load shows on the port one cycle later again.
  localparam logic [AGE_W-1:0] PRESENT_CUTOFF = AGE_W'(12);
  localparam time_t STEP = TIME_W'(TICKS_PER_CYCLE);
  localparam time_t BYTE_TICKS = TIME_W'(TICKS_PER_BYTE);
  localparam spoint_t STEP_POINT = {STEP, FRAC_W'(0)};
  localparam spoint_t ROUND_UP = SPOINT_W'((1 << FRAC_W) - 1);

  // Static part of a waiting command
  typedef struct packed {
    sched_entry_t pick;
    logic         pending;    // a commit of the group waits at the lookup
    logic         enable;
    gen_t         gen;
    time_t        tau;
    product_t     sustain;
    time_t        peak_ceil;
  } command_t;

  typedef struct packed {
    spoint_t s_point;
    time_t   eligible;
    logic    full;
  } group_state_t;

  // POP RESPONSES
  // The descriptor store answers after a fixed latency without backpressure.
  // The in-flight limit leaves room here for every pick. Every response is
  // written, also one that passes straight through, so the write enable does
  // not depend on TREADY.
  pop_rsp_t                pop_slots      [CAPACITY];
  logic     [  SLOT_W-1:0] pop_head_index;
  logic     [  SLOT_W-1:0] pop_tail_index;
  logic     [FLIGHT_W-1:0] pop_count;
  logic                    pop_head_valid;
  pop_rsp_t                pop_head;
  logic                    pop_take;
  logic                    pop_push;

  assign pop_head_valid = (pop_count != '0) || pop_rsp_valid;
  assign pop_head = (pop_count != '0) ? pop_slots[pop_head_index] : pop_rsp;
  assign pop_push = pop_rsp_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pop_head_index <= '0;
      pop_tail_index <= '0;
      pop_count      <= '0;
    end else begin
      if (pop_push) begin
        pop_tail_index <= pop_tail_index + 1'b1;
      end
      if (pop_take) begin
        pop_head_index <= pop_head_index + 1'b1;
      end
      pop_count <= pop_count + FLIGHT_W'(pop_push) - FLIGHT_W'(pop_take);
    end
  end

  always_ff @(posedge clk) begin
    if (pop_push) begin
      pop_slots[pop_tail_index] <= pop_rsp;
    end
  end

  // COMMANDS AWAITING THE NEXT STAGE
  // The static part of each waiting command is kept in a RAM. Its group state
  // is kept beside it in flops, where it follows the group state write port.
  // Every lookup response is written, also one that passes straight through,
  // and the head of the next cycle is read in every cycle. A word written to
  // the slot being read is forwarded, because the RAM returns the old word.
  command_t                    incoming;
  group_state_t                incoming_state;
  group_t                      slot_group     [CAPACITY];
  group_state_t                slot_state     [CAPACITY];
  logic         [  SLOT_W-1:0] slot_head;
  logic         [  SLOT_W-1:0] slot_tail;
  logic         [FLIGHT_W-1:0] slot_count;
  logic         [  SLOT_W-1:0] read_slot;
  command_t                    stored;
  logic                        forward_valid;
  command_t                    forward_word;
  logic                        command_valid;
  command_t                    command_head;
  group_state_t                command_state;
  pop_rsp_t                    command_desc;
  logic                        command_ready;
  run_command_t                incoming_run;
  run_command_t                slot_run       [CAPACITY];
  run_command_t                command_run;

  always_comb begin
    incoming_run = lookup_run;
    if (alloc_valid) begin
      incoming_run.lane = 1'b1;
      incoming_run.slot = alloc_slot;
    end
  end

  assign incoming = '{
          pick: lookup_pick,
          pending: rsp_pending,
          enable: rsp_enable,
          gen: rsp_gen,
          tau: rsp_tau,
          sustain: rsp_sustain,
          peak_ceil: rsp_peak_ceil
      };

  always_comb begin
    incoming_state = '{s_point: rsp_s_point, eligible: rsp_eligible, full: rsp_full};
    if (written_valid && written_group == incoming.pick.entry.group) begin
      incoming_state = '{s_point: written_s_point, eligible: written_eligible, full: 1'b0};
    end
  end

  cbtm_ram_1r1w #(
      .DEPTH(CAPACITY),
      .WIDTH($bits(command_t))
  ) u_command_ram (
      .clk    (clk),
      .wr_en  (rsp_valid),
      .wr_addr(slot_tail),
      .wr_data(incoming),
      .rd_en  (1'b1),
      .rd_addr(read_slot),
      .rd_data(stored)
  );

  assign read_slot = command_take ? slot_head + 1'b1 : slot_head;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      forward_valid <= 1'b0;
    end else begin
      forward_valid <= rsp_valid && (slot_tail == read_slot);
    end
  end

  always_ff @(posedge clk) begin
    forward_word <= incoming;
  end

  always_comb begin
    command_valid = (slot_count != '0) || rsp_valid;
    if (slot_count == '0) begin
      command_head  = incoming;
      command_state = incoming_state;
      command_run   = incoming_run;
    end else begin
      command_head  = forward_valid ? forward_word : stored;
      command_state = slot_state[slot_head];
      command_run   = slot_run[slot_head];
      if (written_valid && written_group == slot_group[slot_head]) begin
        command_state = '{s_point: written_s_point, eligible: written_eligible, full: 1'b0};
      end
    end
    command_desc = command_head.pick.desc.valid ? command_head.pick.desc.rsp : pop_head;
    if (command_run.ring) begin
      command_desc.handle = command_run.handle;
      command_desc.len = command_run.len;
      if (command_run.released) begin
        command_desc.next_len = command_run.next_len;
      end
    end
    command_ready = command_valid && (command_head.pick.desc.valid || pop_head_valid);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_head  <= '0;
      slot_tail  <= '0;
      slot_count <= '0;
    end else begin
      if (rsp_valid) begin
        slot_tail <= slot_tail + 1'b1;
      end
      if (command_take) begin
        slot_head <= slot_head + 1'b1;
      end
      slot_count <= slot_count + FLIGHT_W'(rsp_valid) - FLIGHT_W'(command_take);
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < CAPACITY; i++) begin
      if (written_valid && written_group == slot_group[i]) begin
        slot_state[i] <= '{s_point: written_s_point, eligible: written_eligible, full: 1'b0};
      end
    end
    if (rsp_valid) begin
      slot_group[slot_tail] <= incoming.pick.entry.group;
      slot_state[slot_tail] <= incoming_state;
      slot_run[slot_tail]   <= incoming_run;
    end
  end

  // NEXT STAGE
  logic  next_written;
  time_t now_next;
  logic  take_after;
  logic  take_idle;

  assign take_idle = command_ready && (!next_valid || load_idle || send_back);
  assign take_after = command_ready && (!next_valid || load_ready || send_back);
  assign command_take = handshake ? take_after : take_idle;
  assign pop_take = command_take && !command_head.pick.desc.valid;
  assign now_next = now + STEP;
  assign next_written = written_valid && (written_group == next_entry.group);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_valid <= 1'b0;
    end else if (command_take) begin
      next_valid <= 1'b1;
    end else if (load || send_back) begin
      next_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (command_take) begin
      next_entry <= command_head.pick.entry;
      next_tie <= command_head.pick.tie;
      next_charge <= command_head.pick.charge;
      next_pending <= command_head.pending;
      next_queue <= command_desc.queue;
      next_handle <= command_desc.handle;
      next_len <= command_desc.len;
      next_last <= command_desc.last;
      next_next_len <= command_desc.next_len;
      next_enable <= command_head.enable;
      next_group_gen <= command_head.gen;
      next_eligible <= command_head.pick.entry.eligible - now_next;
      next_s_point <= command_state.s_point - {now_next, FRAC_W'(0)};
      next_group_eligible <= command_state.eligible - now_next;
      next_full <= command_state.full;
      next_wire <= TIME_W'(command_head.pick.entry.wire_len) * BYTE_TICKS;
      next_peak <= command_head.peak_ceil;
      next_tail <= SPOINT_W'(command_head.sustain) - {command_head.tau, FRAC_W'(0)};
      next_tail_ceil       <= TIME_W'((SPOINT_W'(command_head.sustain) + ROUND_UP
          - {command_head.tau, FRAC_W'(0)}) >> FRAC_W);
      next_wire_step <= TIME_W'(command_head.pick.entry.wire_len) * BYTE_TICKS - STEP;
      next_peak_step <= command_head.peak_ceil - STEP;
      next_tail_step <= SPOINT_W'(command_head.sustain) - {command_head.tau + STEP, FRAC_W'(0)};
      next_tail_ceil_step  <= TIME_W'((SPOINT_W'(command_head.sustain) + ROUND_UP
          - {command_head.tau + STEP, FRAC_W'(0)}) >> FRAC_W);
      next_sustain_step <= SPOINT_W'(command_head.sustain) - STEP_POINT;
      next_sustain_up_step <= SPOINT_W'(command_head.sustain) + ROUND_UP - STEP_POINT;
      next_lane <= command_run.lane;
      next_ring <= command_run.ring;
      next_slot <= command_run.slot;
    end else begin
      next_eligible       <= next_eligible - STEP;
      next_s_point        <= (next_written ? written_s_offset : next_s_point) - STEP_POINT;
      next_group_eligible <= (next_written ? written_e_offset : next_group_eligible) - STEP;
      next_full           <= next_full && !next_written;
    end
  end

  // PAUSE AND STOP AGES
  logic [AGE_W-1:0] pause_age[NUM_CLASSES];
  logic [AGE_W-1:0] stop_age;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        pause_age[c] <= '0;
      end
      stop_age <= '0;
    end else begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (!class_paused[c]) begin
          pause_age[c] <= '0;
        end else if (pause_age[c] != '1) begin
          pause_age[c] <= pause_age[c] + 1'b1;
        end
      end
      if (!stop) begin
        stop_age <= '0;
      end else if (stop_age != '1) begin
        stop_age <= stop_age + 1'b1;
      end
    end
  end

  assign next_paused = class_paused[next_entry.cls] && (pause_age[next_entry.cls] >= PRESENT_CUTOFF);
  assign next_stopped = stop && (stop_age >= PRESENT_CUTOFF);

  assign take_group = command_head.pick.entry.group;
  assign take_enable = command_head.enable;

endmodule
