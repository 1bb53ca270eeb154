// One run slot: its ring, its chain and the due dates formed ahead.
module cbtm_run_slot
  import cbtm_pkg::*;
  import cbtm_run_pkg::*;
#(
    parameter int KEYS = 6  // due dates formed ahead of the picks
) (
    input logic              clk,
    input logic              rst_n,
    input time_t             now,
    input logic [LEAD_W-1:0] lead,
    input run_slot_t         slot,

    // Allocation, with the starting pick's state
    input logic      start,
    input desc_t     start_link,
    input more_t     start_more,
    input entry_t    start_entry,
    input run_seed_t start_seed,
    input run_point_t start_point,  // seed S as an offset from now
    input logic      start_group_enable,
    input time_t     start_group_eligible,
    input logic      finish,
    // Restart of the chain from the exact state of a ring entry
    input logic          restart,
    input ring_pointer_t restart_entry,
    input run_point_t    restart_point,  // S as an offset from now
    input logic          restart_full,
    input time_t         restart_eligible,
    output logic         restarting,  // entries keyed before the restart are not stepped again yet
    output logic         restart_ok,
    // Departure of a ring entry later than its exact E
    input  logic          departed,  // exact state written for late_entry + 1
    input  logic          late,
    input  ring_pointer_t late_entry,
    input  run_offset_t   late_amount,  // departure less exact E
    input  logic          restart_marked,
    output logic          late_taken,  // absorbed by a shift of the chain and keys
    input logic      active,
    input logic      free,
    input tau_t      tau,
    input logic      grouped,
    input time_t     group_eligible,

    // Read-ahead
    output logic        read_valid,
    output desc_t       read_desc,
    output run_number_t read_run,
    output more_t       read_behind,
    output logic        read_short,
    input  logic        read_ready,
    input  logic        read_rsp_valid,
    input  read_rsp_t   read_rsp,

    // Responses toward the multipliers, ring RAM writes and refills
    output logic          written_valid,
    output ring_pointer_t written_pointer,
    output run_number_t   written_run,
    output ring_entry_t   written_entry,
    input  logic          store_valid,
    input  ring_pointer_t store_pointer,
    input  run_number_t   store_run,
    input  ring_entry_t   store_entry,
    output logic          store_accept,
    output logic          refill_request,
    output ring_pointer_t refill_pointer,
    input  logic          refill_grant,
    input  logic          refill_valid,
    input  ring_pointer_t refill_word_pointer,
    input  ring_entry_t   refill_word,

    // Next packet and its key
    output logic        head_valid,
    output handle_t     head_handle,
    output len_t        head_len,
    output logic        head_link_valid,
    output desc_t       head_link,
    output len_t        head_next_len,
    output product_t    head_sustain,
    output product_t    head_peak,
    output logic        key_valid,
    output run_offset_t key_due,
    output logic        key_ready,
    output logic        key_close,
    output logic        next_valid,  // the entry behind the head is complete
    output logic        next_key_valid,
    output run_offset_t next_key_due,
    output logic        next_key_ready,
    input  logic        pick,

    // Pop and release responses, departures
    input logic  more_valid,
    input more_t more,
    input logic  more_from_pop,
    input desc_t more_link,
    input logic  depart,

    output logic          idle,
    output ring_pointer_t keyed  // entries from the head on keyed or on their way
);

  localparam int KEY_COUNT_W = $clog2(KEYS + 1);
  localparam int ISSUE_STAGES = 4;  // issue to key write
  localparam int PICKED_DEPTH = 8;  // products kept of picked entries
  localparam int PICKED_W = $clog2(PICKED_DEPTH);
  localparam run_offset_t STEP = RUN_OFFSET_W'(TICKS_PER_CYCLE);

  function automatic run_offset_t to_offset(time_t x);
    return run_offset_t'($signed(x));
  endfunction

  // STEP ISSUE
  // The chain runs ahead of the picks. A step is issued two cycles before
  // it is made, with the products of the entry behind the last one keyed,
  // while fewer than KEYS entries from the head on are keyed or on their
  // way. Its due date and gates are kept until the entry is picked. A
  // restart loads the chain with the exact state of an entry that has not
  // departed, steps it again from there and replaces the keys of the
  // entries that are not yet picked.

  ring_pointer_t issue_pointer;  // ring entry keyed by the next step
  ring_pointer_t picked_pointer;
  logic          look_valid;
  product_t      look_sustain;
  product_t      look_peak;
  logic          look_picked;  // the entry stepped next is picked already
  logic          look_ready;
  product_t      picked_sustain[PICKED_DEPTH];
  product_t      picked_peak   [PICKED_DEPTH];
  ring_pointer_t restart_lag;
  logic          issue;
  logic    [1:0] issue_pipe;  // step in two cycles, in one cycle
  logic    [1:0] key_pipe;  // key in two cycles, in one cycle
  ring_pointer_t key_entry[ISSUE_STAGES];  // entry keyed by each step in flight
  ring_pointer_t restart_edge;  // next entry to key when the restart came
  ring_pointer_t look_pointer;
  logic signed [RING_INDEX_W:0] keyed_ahead;
  logic signed [RING_INDEX_W:0] key_place;
  logic          key_write;
  run_offset_t   key_eligible;
  logic          chain_due_valid;
  logic          chain_made;
  logic          chain_kept;
  logic          chain_bounded;
  logic          chain_shifting;
  run_offset_t   chain_shifting_amount;
  logic          keys_shift;
  run_offset_t   keys_shift_amount;
  run_offset_t   chain_due;
  run_offset_t   chain_eligible;
  logic          chain_close;
  product_t      op_sustain;
  product_t      op_peak;
  run_offset_t   op_group;
`pragma diagnostic push
`pragma diagnostic ignore="-Wunused-but-set-variable"
  logic [KEY_COUNT_W-1:0] key_count;  // for the checker
  logic          head_popped;  // no rewinds yet
  ring_index_t   head_index;
  logic          chain_valid;  // chain state below is not read here
  logic          chain_stepped;
  run_point_t    chain_point;
  run_offset_t   chain_eligible_tau;
  run_offset_t   chain_bound;
  logic          chain_eligible_ready;
  logic          chain_group_ready;
`pragma diagnostic pop

  cbtm_run_ring u_ring (
      .clk            (clk),
      .rst_n          (rst_n),
      .slot           (slot),
      .start          (start),
      .start_link     (start_link),
      .start_more     (start_more),
      .finish         (finish),
      .read_valid     (read_valid),
      .read_desc      (read_desc),
      .read_run       (read_run),
      .read_behind    (read_behind),
      .read_short     (read_short),
      .read_ready     (read_ready),
      .read_rsp_valid (read_rsp_valid),
      .read_rsp       (read_rsp),
      .written_valid      (written_valid),
      .written_pointer    (written_pointer),
      .written_run        (written_run),
      .written_entry      (written_entry),
      .store_valid        (store_valid),
      .store_pointer      (store_pointer),
      .store_run          (store_run),
      .store_entry        (store_entry),
      .store_accept       (store_accept),
      .refill_request     (refill_request),
      .refill_pointer     (refill_pointer),
      .refill_grant       (refill_grant),
      .refill_valid       (refill_valid),
      .refill_word_pointer(refill_word_pointer),
      .refill_word        (refill_word),
      .head_valid     (head_valid),
      .head_popped    (head_popped),
      .head_index     (head_index),
      .head_handle    (head_handle),
      .head_len       (head_len),
      .head_link_valid(head_link_valid),
      .head_link      (head_link),
      .head_next_len  (head_next_len),
      .head_sustain   (head_sustain),
      .head_peak      (head_peak),
      .second_valid   (next_valid),
      .pick           (pick),
      .look_pointer   (look_pointer),
      .look_valid     (look_valid),
      .look_sustain   (look_sustain),
      .look_peak      (look_peak),
      .picked_pointer (picked_pointer),
      .more_valid     (more_valid),
      .more           (more),
      .more_from_pop  (more_from_pop),
      .more_link      (more_link),
      .depart         (depart),
      .rewind         (1'b0),
      .rewind_index   ('0),
      .idle           (idle)
  );

  // Step issue
  // The first step, with the starting packet's products, is issued at
  // the allocation and keys ring entry 0. A restart issues its first step
  // in its own cycle when the entry's products are in, and steps in flight
  // are dropped.
  assign look_pointer = restart ? restart_entry : issue_pointer - 1'b1;
  assign look_picked = $signed(look_pointer - picked_pointer) < 0;
  assign look_ready = look_picked ? (picked_pointer - look_pointer) <= ring_pointer_t'(PICKED_DEPTH)
      : look_valid;
  // This cycle's pick counts, so an entry keyed as the head leaves frees
  // its place for the next issue at once. With the loop of six cycles from
  // issue to pick, six keys then carry a pick in every cycle.
  assign keyed_ahead = $signed(issue_pointer - picked_pointer) - $signed(
      (RING_INDEX_W + 1)'(pick)
  );
  assign issue = start || (active && look_ready
      && (restart || keyed_ahead < $signed((RING_INDEX_W + 1)'(KEYS))));
  assign restarting = $signed(restart_edge - issue_pointer) > 0;

  // PICKED PRODUCTS
  // A restart steps the picked packets that have not departed again, from
  // the products kept here at their picks. The ring holds only the last
  // one.
  always_ff @(posedge clk) begin
    if (pick) begin
      picked_sustain[picked_pointer[PICKED_W-1:0]] <= head_sustain;
      picked_peak[picked_pointer[PICKED_W-1:0]]    <= head_peak;
    end
  end

  // A restart needs the products of every picked entry from its own on, and
  // the head keeps its key when nothing picked is left to depart, because a
  // restart never forms its own entry's key.
  assign restart_lag = picked_pointer - restart_entry;
  assign restart_ok = (restart_lag != '0 || key_valid)
      && restart_lag <= ring_pointer_t'(PICKED_DEPTH);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_pointer <= '0;
      restart_edge  <= '0;
      issue_pipe    <= '0;
      key_pipe      <= '0;
    end else begin
      issue_pipe   <= {issue_pipe[0], issue};
      key_pipe     <= {key_pipe[0], issue_pipe[1]};
      if (start) begin
        issue_pointer <= ring_pointer_t'(1);
        restart_edge  <= ring_pointer_t'(1);
      end else if (restart) begin
        issue_pointer <= restart_entry + ring_pointer_t'(1) + ring_pointer_t'(issue);
        restart_edge  <= issue_pointer;
      end else begin
        if (issue) begin
          issue_pointer <= issue_pointer + 1'b1;
        end
        // The edge follows the issue pointer outside a restart, so the
        // signed compare never sees a wrapped distance.
        if (!restarting) begin
          restart_edge <= issue_pointer;
        end
      end
      // A restart drops only the step that would meet its load. Steps made
      // before it still key their entries, because they are lower bounds
      // from an older exact state and keep the head keyed while the restart
      // steps the picked packets again.
      if (start || restart || free) begin
        issue_pipe <= {1'b0, start || (restart && issue)};
      end
      if (start || free) begin
        key_pipe <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      key_entry[0] <= '0;
    end else if (restart) begin
      key_entry[0] <= restart_entry + 1'b1;
    end else begin
      key_entry[0] <= issue_pointer;
    end
    for (int i = 1; i < ISSUE_STAGES; i++) begin
      key_entry[i] <= key_entry[i-1];
    end
  end

  always_comb begin
    if (start) begin
      op_sustain = start_entry.prod_sustain;
      op_peak    = start_entry.prod_peak;
      op_group   = to_offset(start_group_eligible - now);
    end else if (look_picked) begin
      op_sustain = picked_sustain[look_pointer[PICKED_W-1:0]];
      op_peak    = picked_peak[look_pointer[PICKED_W-1:0]];
      op_group   = to_offset(group_eligible - now);
    end else begin
      op_sustain = look_sustain;
      op_peak    = look_peak;
      op_group   = to_offset(group_eligible - now);
    end
  end

  // LATE DEPARTURES
  // Outside a restart the chain is not floored at now, so it is the
  // recurrence with every packet departing at its own E, and it commutes with
  // moving S and E by the same whole number of ticks. When a ring entry
  // departs delta after its exact E, the chain's step of that entry restarted
  // the bucket, and no step from that entry on took its bound from the floor,
  // the chain state for the next entry is the exact one less delta in both S
  // and E. The chain and every key are then moved by delta in place of a
  // restart. A group, a point kept by the bucket or a restart under way
  // leaves the restart to do it. Steps made while a restart is marked or
  // under way are floored at now again, because the chain is behind then.
  logic [RING_DEPTH-1:0] step_valid;
  logic [RING_DEPTH-1:0] step_kept;
  ring_pointer_t         step_entry[RING_DEPTH];
  ring_pointer_t         made_entry;
  ring_index_t           late_index;
  logic                  bounded_valid;
  ring_pointer_t         bounded_entry;  // last entry stepped from the floor
  logic                  bounded_before;
  logic                  floor;
  logic [2:0]            floor_pipe;  // floored issues not yet recorded

  assign floor = !start && !look_picked && (restart_marked || restarting);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      floor_pipe <= '0;
    end else begin
      floor_pipe <= {floor_pipe[1:0], issue && floor};
    end
  end

  assign made_entry = key_entry[2] - 1'b1;
  assign late_index = late_entry[RING_INDEX_W-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step_valid <= '0;
    end else if (start) begin
      step_valid <= '0;
    end else if (chain_made) begin
      step_valid[made_entry[RING_INDEX_W-1:0]] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (chain_made) begin
      step_kept[made_entry[RING_INDEX_W-1:0]]  <= chain_kept;
      step_entry[made_entry[RING_INDEX_W-1:0]] <= made_entry;
    end
  end

  assign bounded_before = !bounded_valid || $signed(bounded_entry - late_entry) < 0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bounded_valid <= 1'b0;
    end else if (start) begin
      bounded_valid <= 1'b0;
    end else if (chain_made && chain_bounded) begin
      bounded_valid <= 1'b1;
    end else if (departed && bounded_before) begin
      bounded_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (chain_made && chain_bounded) begin
      bounded_entry <= made_entry;
    end
  end

  assign late_taken = late && active && !grouped && !restart_marked && !restarting
      && step_valid[late_index] && step_entry[late_index] == late_entry && !step_kept[late_index]
      && bounded_before && floor_pipe == '0 && late_amount > 0;

  // The keys take the shift one cycle after the chain registers, together
  // with the key of the last step made before it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      keys_shift <= 1'b0;
    end else begin
      keys_shift <= chain_shifting && !start && !free;
    end
  end

  always_ff @(posedge clk) begin
    keys_shift_amount <= chain_shifting_amount;
  end

  cbtm_run_chain u_chain (
      .clk             (clk),
      .rst_n           (rst_n),
      .tau             (start ? start_seed.tau : tau),
      .lead            (lead),
      .load            (start || restart),
      .load_keep       (!start),
      .load_point      (start ? start_point : restart_point),
      .load_full       (start ? start_seed.full : restart_full),
      .load_eligible   (to_offset((start ? start_entry.eligible : restart_eligible) - now)),
      .step            (issue_pipe[1]),
      .next_sustain    (op_sustain),
      .next_peak       (op_peak),
      .next_group_valid(start ? start_group_enable : grouped),
      .next_group      (op_group),
      .next_floor      (floor),
      .shift           (late_taken),
      .shift_amount    (late_amount),
      .valid           (chain_valid),
      .stepped         (chain_stepped),
      .point           (chain_point),
      .eligible        (chain_eligible),
      .eligible_tau    (chain_eligible_tau),
      .departure_bound (chain_bound),
      .made            (chain_made),
      .kept            (chain_kept),
      .bounded         (chain_bounded),
      .shifting        (chain_shifting),
      .shifting_amount (chain_shifting_amount),
      .due_valid       (chain_due_valid),
      .due             (chain_due),
      .eligible_ready  (chain_eligible_ready),
      .group_ready     (chain_group_ready),
      .close           (chain_close)
  );

  // The due stage is one cycle behind the chain registers and already
  // counts that cycle. E~ is taken one cycle after the step to stand
  // beside it, and loses that cycle at the push.
  always_ff @(posedge clk) begin
    key_eligible <= chain_eligible;
  end

  assign keyed = issue_pointer - picked_pointer;

  // A key goes to its entry's place counted from the head after this
  // cycle's pick, and is dropped when that entry is picked already.
  assign key_place = $signed(key_entry[ISSUE_STAGES-1] - picked_pointer) - $signed(
      (RING_INDEX_W + 1)'(pick)
  );
  assign key_write = key_pipe[1] && chain_due_valid && key_place >= 0;

  cbtm_run_keys #(
      .DEPTH(KEYS)
  ) u_keys (
      .clk          (clk),
      .rst_n        (rst_n),
      .lead         (lead),
      .clear        (start || free),
      .write         (key_write),
      .write_place   (KEY_COUNT_W'(unsigned'(key_place))),
      .write_due     (chain_due),
      .write_eligible(key_eligible - STEP),
      .write_close   (chain_close),
      .pop           (pick),
      .shift         (keys_shift),
      .shift_amount  (keys_shift_amount),
      .head_valid    (key_valid),
      .head_due      (key_due),
      .head_ready    (key_ready),
      .head_close    (key_close),
      .second_valid  (next_key_valid),
      .second_due    (next_key_due),
      .second_ready  (next_key_ready),
      .count         (key_count)
  );

endmodule
