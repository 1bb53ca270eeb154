// Unit testbench of the descriptor store against a per-queue model of handles.
module cbtm_desc_store_tb;
  import cbtm_pkg::*;

  localparam int CLK_HALF = 5;
  localparam int RSP_LATENCY = 2;
  localparam int FIELD_W = 16;
  localparam count_t ALL_DESCRIPTORS = COUNT_W'(NUM_DESCRIPTORS);
  localparam count_t NO_LIMIT = '1;
  localparam int NUM_REASONS = 6;
  localparam int OUTPUT_TIMEOUT = 500;

  // Arrival lead of the specification: 19 cycles of 5,000 ticks
  localparam longint ARRIVAL_LEAD = 95_000;

  typedef struct packed {
    handle_t handle;
    len_t    len;
  } item_t;

  typedef struct {
    longint   cycle;
    pop_rsp_t rsp;
    logic     released;
    more_t    more;
    handle_t  next_handle;  // the new head, when rsp.last is clear
    desc_t    link;  // release: the link given
  } rsp_exp_t;

  typedef struct {
    longint      cycle;
    run_slot_t   slot;
    run_number_t run;
    handle_t     handle;
    len_t        len;
    logic        has_next;
    handle_t     next_handle;
    len_t        next_len;
    logic        link_valid;
    logic        has_second;
    handle_t     second_handle;
    logic        second_valid;
  } read_exp_t;

  typedef struct {
    int          delay;
    logic [63:0] data;
  } enq_step_t;

  typedef struct {
    int        delay;
    queue_t    queue;
    pop_kind_e kind;
  } pop_step_t;

  typedef struct {
    int           delay;
    desc_commit_t commit;
  } commit_step_t;

  typedef struct {
    int     delay;
    queue_t queue;
  } dep_step_t;

  typedef struct {
    int     queue;
    longint cycle;
  } popped_t;

  // CLOCK, RESET AND TIME
  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;

  always #CLK_HALF clk = ~clk;

  cbtm_axis_if #(
      .DATA_W(64),
      .USER_W(1)
  ) enq ();
  cbtm_axis_if #(
      .DATA_W(64),
      .USER_W(1)
  ) rej ();
  cbtm_act_if act ();
  cbtm_pop_if pop ();
  cbtm_cfg_if cfg ();
  cbtm_time_if tm ();
  cbtm_count_if cnt ();

  cbtm_desc_store u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .enq  (enq),
      .rej  (rej),
      .act  (act),
      .pop  (pop),
      .cfg  (cfg),
      .tm   (tm),
      .cnt  (cnt)
  );

  assign enq.tuser = 1'b0;
  assign tm.class_paused = '0;
  assign tm.stop = 1'b0;

  // The other units' sweeps are stood in for by a random extra delay
  int ready_delay = 0;
  int ready_wait;

  always @(posedge clk) begin
    cycle  <= cycle + 1;
    tm.now <= tm.now + TIME_W'(TICKS_PER_CYCLE);
    if (!rst_n) begin
      cfg.sys_ready <= 1'b0;
      ready_wait <= 0;
    end else if (cfg.desc_init_done && !cfg.sys_ready) begin
      ready_wait <= ready_wait + 1;
      cfg.sys_ready <= (ready_wait >= ready_delay);
    end
  end

  // MODEL STATE
  item_t model_queue[NUM_QUEUES][$];
  int model_popped[NUM_QUEUES];  // popped and not yet reported departed
  popped_t popped_list[$];  // in pop order
  int popped_total;
  logic model_enable[NUM_QUEUES];
  count_t model_limit[NUM_QUEUES];
  int model_in_use;
  int accepted_last_edge;
  int nonempty[$];
  int nonempty_pos[NUM_QUEUES];
  rsp_exp_t exp_rsp[$];
  read_exp_t exp_read[$];
  desc_t desc_of[handle_t];  // learned from responses, for release links and reads
  logic [63:0] exp_rej[$];
  act_t exp_act[$];
  queue_t exp_drop[$];

  // STIMULUS CONTROL
  enq_step_t enq_plan[$];
  pop_step_t pop_plan[$];
  commit_step_t commit_plan[$];
  dep_step_t dep_plan[$];
  int dep_random_pct = 100;  // chance per cycle of a departure report
  int dep_min_delay = 1;  // cycles from a pop to the earliest report of its departure
  logic dep_held[NUM_QUEUES];  // departures of the queue wait, as under a pause
  int enq_random_pct = 0;  // chance per cycle of a new random enqueue
  int pop_random_pct = 0;
  int release_pct = 0;  // share of pops sent as releases when the link is known
  int read_random_pct = 0;
  int read_urgent_pct = 50;  // share of reads marked urgent
  int read_only_queue = -1;  // reads go to this queue alone when set
  logic heads_past_reads = 1'b0;  // offer head pops while a read waits
  int commit_random_pct = 0;
  int bad_pct = 0;  // out-of-range queue or bad length
  int queue_lo = 0;
  int queue_hi = 0;
  int limit_max = 8;
  int rej_ready_pct = 100;
  int act_ready_pct = 100;
  int drop_ready_pct = 100;
  handle_t handle_next;

  // COUNTERS
  longint enq_handshakes = 0;
  longint pop_handshakes = 0;
  longint releases = 0;
  longint releases_not_last = 0;
  longint reads = 0;
  longint reads_linked = 0;
  longint reads_same_cycle_link = 0;  // linked behind by an enqueue of the read's cycle
  longint reads_second = 0;  // two descriptors behind
  longint reads_second_valid = 0;
  longint reads_same_cycle_second = 0;  // second link written by an enqueue of the read's cycle
  longint reads_unknown_next = 0;  // a descriptor behind that the reader did not count
  longint reads_blocked = 0;  // read held by a head pop
  int urgent_wait = 0;  // cycles the present urgent read has waited
  int urgent_wait_max = 0;
  longint reads_with_release = 0;
  longint links_learned = 0;
  longint links_checked = 0;
  longint more_saturated = 0;
  longint accepts = 0;
  longint rejects = 0;
  longint activations = 0;
  longint lasts = 0;
  longint event_balance = 0;  // rejects minus reject events since the last reset
  longint reason_count[NUM_REASONS];
  longint same_cycle = 0;  // enqueue and pop of one queue in one cycle
  longint same_cycle_empty = 0;  // ... on a queue holding one descriptor
  longint enq_then_pop = 0;
  longint pop_then_enq = 0;
  longint pop_then_pop = 0;
  longint enq_then_enq = 0;
  longint rej_stalls = 0;
  longint act_stalls = 0;
  longint drop_stalls = 0;
  longint drops = 0;
  longint departures = 0;
  longint enq_before_dep = 0;  // enqueue handshake one cycle before a departure of its queue
  longint enq_with_dep = 0;  // ... in the cycle of the departure report
  longint limit_held = 0;  // queue-limit rejects with popped descriptors counted
  longint shared_held = 0;  // shared-limit rejects with popped descriptors counted
  longint last_dep_cycle = -10;
  int last_dep_queue = -1;
  longint last_any_enq_cycle = -10;  // accepted or rejected
  int last_any_enq_queue = -1;
  logic last_enq_rejected = 1'b0;
  longint last_handshake_cycle = 0;
  longint arrivals_wrapped = 0;
  longint last_enq_cycle = -10;
  longint last_pop_cycle = -10;
  int last_enq_queue = -1;
  int last_pop_queue = -1;
  int errors = 0;
  int peak_in_use = 0;
  int rej_wait = 0;  // cycles an expected reject has been outstanding
  int read_queue;  // target of the read on offer
  handle_t read_handle;
  int act_wait = 0;
  int drop_wait = 0;

  function automatic void fail(string msg);
    $error("cycle %0d: %s", cycle, msg);
    errors++;
    if (errors >= 10) begin
      $fatal(1, "too many errors");
    end
  endfunction

  function automatic string act_text(act_t a);
    return $sformatf("queue %0d len %0d arrival %h", a.queue, a.len, a.arrival);
  endfunction

  function automatic string rsp_text(pop_rsp_t r);
    return $sformatf(
        "queue %0d handle %h len %0d last %0d next_len %0d",
        r.queue,
        r.handle,
        r.len,
        r.last,
        r.next_len
    );
  endfunction

  function automatic void nonempty_add(int q);
    nonempty_pos[q] = nonempty.size();
    nonempty.push_back(q);
  endfunction

  function automatic void nonempty_remove(int q);
    int pos = nonempty_pos[q];
    int moved = nonempty[nonempty.size()-1];
    nonempty[pos] = moved;
    nonempty_pos[moved] = pos;
    void'(nonempty.pop_back());
  endfunction

  function automatic void model_reset();
    for (int q = 0; q < NUM_QUEUES; q++) begin
      model_queue[q].delete();
      model_enable[q] = 1'b0;
      model_limit[q]  = '0;
      model_popped[q] = 0;
    end
    popped_list.delete();
    popped_total = 0;
    nonempty.delete();
    exp_rsp.delete();
    exp_read.delete();
    desc_of.delete();
    exp_rej.delete();
    exp_act.delete();
    exp_drop.delete();
    model_in_use = 0;
    accepted_last_edge = 0;
  endfunction

  function automatic time_t expected_arrival(time_t now);
    time_t arrival = now + time_t'(ARRIVAL_LEAD);
    if (arrival < now) arrivals_wrapped++;
    return arrival;
  endfunction

  function automatic reject_reason_e model_reason(int queue_field, int len_field);
    int shared_cap = int'(cfg.global_cfg.shared_limit);
    if (shared_cap > NUM_DESCRIPTORS) begin
      shared_cap = NUM_DESCRIPTORS;
    end
    if (queue_field >= NUM_QUEUES) return REJ_QUEUE_RANGE;
    if (!model_enable[queue_field]) return REJ_QUEUE_DISABLED;
    if (len_field < LEN_MIN || len_field > LEN_MAX) return REJ_LENGTH;
    if (model_queue[queue_field].size() + model_popped[queue_field] >= int'(model_limit[queue_field]))
      return REJ_QUEUE_LIMIT;
    if (model_in_use >= shared_cap) return REJ_SHARED_LIMIT;
    return REJ_NONE;
  endfunction

  function automatic int find_item(int q, handle_t handle);
    foreach (model_queue[q][i]) begin
      if (model_queue[q][i].handle == handle) return i;
    end
    return -1;
  endfunction

  // A descriptor index is learned from the first response that names it, and
  // every later response that names it again must agree.
  function automatic void learn_link(handle_t handle, desc_t desc, string what);
    if (desc_of.exists(handle)) begin
      links_checked++;
      if (desc_of[handle] != desc) begin
        fail($sformatf("%s link %0d, earlier responses gave %0d", what, desc, desc_of[handle]));
      end
    end else begin
      links_learned++;
      desc_of[handle] = desc;
    end
  endfunction

  function automatic more_t model_more(int depth);
    return (depth > MORE_MAX) ? more_t'(MORE_MAX) : more_t'(depth);
  endfunction

  // MONITOR AND SCOREBOARD
  // Handshakes of one edge are applied pop first, then enqueue, then commit.
  function automatic void monitor_edge();
    logic pop_fire = pop.req_valid && pop.req_ready;
    logic enq_fire = enq.tvalid && enq.tready;
    logic commit_fire = cfg.desc_commit_valid && cfg.desc_commit_ready;
    logic read_fire = pop.read_valid && pop.read_ready;
    logic pop_last = 1'b0;
    int   pop_queue = -1;
    int   read_index = -1;
    int   read_popped_depth = 0;
    item_t read_item;

    if (int'(cfg.desc_in_use) != model_in_use - accepted_last_edge) begin
      fail($sformatf(
           "desc_in_use %0d, expected %0d", cfg.desc_in_use, model_in_use - accepted_last_edge));
    end
    accepted_last_edge = 0;

    // A descriptor leaves the limits at the report of its departure, ahead
    // of an enqueue handshaken at the same edge
    if (cnt.dep_valid) begin
      int q = int'(cnt.dep_queue);
      if (model_popped[q] == 0) $fatal(1, "testbench reported a departure of queue %0d", q);
      model_popped[q]--;
      popped_total--;
      model_in_use--;
      departures++;
      if (last_any_enq_cycle == cycle - 1 && last_any_enq_queue == q && last_enq_rejected) begin
        enq_before_dep++;
      end
      last_dep_cycle = cycle;
      last_dep_queue = q;
    end

    if (pop.read_valid && pop.read_urgent) begin
      if (pop.read_ready) begin
        if (urgent_wait > urgent_wait_max) urgent_wait_max = urgent_wait;
        urgent_wait = 0;
      end else begin
        urgent_wait++;
      end
    end

    // A read sees the queue after the pop and the enqueue of its own cycle
    if (read_fire) begin
      reads++;
      read_index = find_item(read_queue, read_handle);
      if (read_index < 0 || !desc_of.exists(read_handle) || desc_of[read_handle] != pop.read_desc)
      begin
        $fatal(1, "testbench read a descriptor it does not know in queue %0d", read_queue);
      end
      read_item = model_queue[read_queue][read_index];
      if (pop_fire) begin
        if (pop.req_kind == POP_HEAD) fail("read accepted with a head pop");
        reads_with_release++;
      end
    end

    if (pop_fire) begin
      pop_rsp_t rsp;
      item_t    head;
      logic     released = (pop.req_kind == POP_RELEASE);
      int       depth;
      pop_queue = int'(pop.req_queue);
      pop_handshakes++;
      if (model_queue[pop_queue].size() == 0) begin
        $fatal(1, "testbench popped empty queue %0d", pop_queue);
      end
      head = model_queue[pop_queue].pop_front();
      depth = model_queue[pop_queue].size();
      rsp.queue = pop.req_queue;
      rsp.handle = released ? '0 : head.handle;
      rsp.len = released ? '0 : head.len;
      rsp.last = (depth == 0);
      rsp.next_len = (rsp.last || released) ? '0 : model_queue[pop_queue][0].len;
      exp_rsp.push_back('{
          cycle: cycle + RSP_LATENCY,
          rsp: rsp,
          released: released,
          more: model_more(depth),
          next_handle: rsp.last ? '0 : model_queue[pop_queue][0].handle,
          link: pop.req_link
      });
      if (released) begin
        releases++;
        if (!rsp.last) begin
          releases_not_last++;
          if (desc_of[model_queue[pop_queue][0].handle] != pop.req_link) begin
            $fatal(1, "testbench released queue %0d with a wrong link", pop_queue);
          end
        end
      end
      if (depth > MORE_MAX) more_saturated++;
      desc_of.delete(head.handle);
      if (read_fire && read_queue == pop_queue) read_index--;
      // A read of the descriptor released now sees no enqueue of this cycle
      if (read_index < 0) read_popped_depth = depth;
      model_popped[pop_queue]++;
      popped_total++;
      popped_list.push_back('{queue: pop_queue, cycle: cycle});
      pop_last = rsp.last;
      if (rsp.last) begin
        nonempty_remove(pop_queue);
      end
      if (last_pop_cycle == cycle - 1 && last_pop_queue == pop_queue) pop_then_pop++;
      if (last_enq_cycle == cycle - 1 && last_enq_queue == pop_queue) enq_then_pop++;
      last_pop_cycle = cycle;
      last_pop_queue = pop_queue;
    end

    if (enq_fire) begin
      int             queue_field = int'(enq.tdata[ENQ_QUEUE_LSB+:FIELD_W]);
      int             len_field = int'(enq.tdata[ENQ_LENGTH_LSB+:FIELD_W]);
      handle_t        handle = enq.tdata[ENQ_HANDLE_LSB+:HANDLE_W];
      reject_reason_e reason = model_reason(queue_field, len_field);
      enq_handshakes++;
      last_handshake_cycle = cycle;
      reason_count[reason]++;
      if (queue_field < NUM_QUEUES && model_popped[queue_field] != 0 && reason == REJ_QUEUE_LIMIT)
      begin
        limit_held++;
      end
      if (popped_total != 0 && reason == REJ_SHARED_LIMIT) shared_held++;
      if (queue_field < NUM_QUEUES && last_dep_cycle == cycle && last_dep_queue == queue_field
          && reason == REJ_NONE) begin
        enq_with_dep++;
      end
      if (queue_field < NUM_QUEUES) begin
        last_any_enq_cycle = cycle;
        last_any_enq_queue = queue_field;
        last_enq_rejected = (reason != REJ_NONE);
      end
      if (reason != REJ_NONE) begin
        logic [63:0] word = '0;
        word[REJ_QUEUE_LSB+:FIELD_W] = FIELD_W'(queue_field);
        word[REJ_REASON_LSB+:8] = reason;
        word[REJ_HANDLE_LSB+:HANDLE_W] = handle;
        exp_rej.push_back(word);
        if (reason != REJ_QUEUE_RANGE) exp_drop.push_back(queue_t'(queue_field));
        rejects++;
        event_balance++;
      end else begin
        logic was_empty = (model_queue[queue_field].size() == 0);
        model_queue[queue_field].push_back('{handle: handle, len: len_t'(len_field)});
        model_in_use++;
        if (model_in_use > peak_in_use) peak_in_use = model_in_use;
        accepted_last_edge = 1;
        accepts++;
        if (was_empty) begin
          exp_act.push_back('{queue: queue_t'(queue_field), len: len_t'(len_field),
                            arrival: expected_arrival(tm.now)});
          nonempty_add(queue_field);
        end
        if (pop_queue == queue_field) begin
          same_cycle++;
          if (pop_last && was_empty) same_cycle_empty++;
        end
        if (last_pop_cycle == cycle - 1 && last_pop_queue == queue_field) pop_then_enq++;
        if (last_enq_cycle == cycle - 1 && last_enq_queue == queue_field) enq_then_enq++;
        last_enq_cycle = cycle;
        last_enq_queue = queue_field;
      end
    end

    // The enqueue of the read's cycle writes its links in the cycle of the
    // RAM read, which marks them valid whatever the reader counted. A
    // descriptor released now gets no link from that enqueue.
    if (read_fire) begin
      int   next = read_index + 1;
      int   size = model_queue[read_queue].size();
      logic has_next = (read_index < 0) ? (read_popped_depth != 0) : (next < size);
      logic has_second = (read_index < 0) ? (read_popped_depth > 1) : (next + 1 < size);
      logic enq_here = enq_fire && (accepted_last_edge != 0) && (read_index >= 0)
                    && (int'(enq.tdata[ENQ_QUEUE_LSB+:FIELD_W]) == read_queue);
      logic link_hit = enq_here && (next == size - 1);
      logic second_hit = enq_here && (next + 1 == size - 1);
      logic link_valid = (pop.read_behind != '0) || link_hit || second_hit;
      logic second_valid = (pop.read_behind > more_t'(1)) || second_hit;
      int   second_index = (read_index < 0) ? 1 : next + 1;
      exp_read.push_back('{
          cycle: cycle + RSP_LATENCY,
          slot: pop.read_slot,
          run: pop.read_run,
          handle: read_item.handle,
          len: read_item.len,
          has_next: has_next,
          next_handle: has_next ? model_queue[read_queue][next].handle : '0,
          next_len: has_next ? model_queue[read_queue][next].len : '0,
          link_valid: link_valid,
          has_second: has_second,
          second_handle: has_second ? model_queue[read_queue][second_index].handle : '0,
          second_valid: second_valid
      });
      if (has_next) reads_linked++;
      if (link_hit) reads_same_cycle_link++;
      if (has_second) reads_second++;
      if (second_valid) reads_second_valid++;
      if (second_hit) reads_same_cycle_second++;
      if (has_next && !link_valid) reads_unknown_next++;
    end

    if (commit_fire) begin
      if (enq_fire) fail("commit and enqueue accepted in one cycle");
      model_enable[cfg.desc_commit.queue] = cfg.desc_commit.enable;
      model_limit[cfg.desc_commit.queue]  = cfg.desc_commit.limit;
    end

    // Outputs
    if (pop.rsp_valid) begin
      if (exp_rsp.size() == 0) begin
        fail("unexpected pop response");
      end else begin
        rsp_exp_t exp = exp_rsp.pop_front();
        if (exp.cycle != cycle)
          fail($sformatf("pop response at latency %0d", cycle - exp.cycle + RSP_LATENCY));
        if (pop.rsp !== exp.rsp) begin
          fail({"pop response: ", rsp_text(pop.rsp), ", expected: ", rsp_text(exp.rsp)});
        end
        if (pop.rsp_released !== exp.released) begin
          fail($sformatf("pop response released %0d, expected %0d", pop.rsp_released,
                         exp.released));
        end
        if (pop.rsp_more !== exp.more) begin
          fail($sformatf("pop response more %0d, expected %0d", pop.rsp_more, exp.more));
        end
        if (!exp.rsp.last) begin
          if (exp.released && pop.rsp_link !== exp.link) begin
            fail($sformatf("release response link %0d, given %0d", pop.rsp_link, exp.link));
          end
          learn_link(exp.next_handle, pop.rsp_link, "pop response");
        end
        if (pop.rsp.last) lasts++;
      end
    end else if (exp_rsp.size() != 0 && exp_rsp[0].cycle <= cycle) begin
      fail("pop response missing");
      void'(exp_rsp.pop_front());
    end

    if (pop.read_rsp_valid) begin
      if (exp_read.size() == 0) begin
        fail("unexpected read response");
      end else begin
        read_exp_t exp = exp_read.pop_front();
        if (exp.cycle != cycle)
          fail($sformatf("read response at latency %0d", cycle - exp.cycle + RSP_LATENCY));
        if (pop.read_rsp.slot !== exp.slot || pop.read_rsp.run !== exp.run
            || pop.read_rsp.handle !== exp.handle || pop.read_rsp.len !== exp.len) begin
          fail($sformatf("read response slot %0d run %0d handle %h len %0d, expected %0d %0d %h %0d",
                         pop.read_rsp.slot, pop.read_rsp.run, pop.read_rsp.handle,
                         pop.read_rsp.len, exp.slot, exp.run, exp.handle, exp.len));
        end
        if (pop.read_rsp.link_valid !== exp.link_valid
            || pop.read_rsp.second_valid !== exp.second_valid) begin
          fail($sformatf("read response valid bits %0d %0d, expected %0d %0d",
                         pop.read_rsp.link_valid, pop.read_rsp.second_valid, exp.link_valid,
                         exp.second_valid));
        end
        if (exp.has_second) begin
          learn_link(exp.second_handle, pop.read_rsp.second_link, "read response second");
        end
        if (exp.has_next) begin
          if (pop.read_rsp.next_len !== exp.next_len) begin
            fail($sformatf("read response next_len %0d, expected %0d", pop.read_rsp.next_len,
                           exp.next_len));
          end
          learn_link(exp.next_handle, pop.read_rsp.link, "read response");
        end
      end
    end else if (exp_read.size() != 0 && exp_read[0].cycle <= cycle) begin
      fail("read response missing");
      void'(exp_read.pop_front());
    end

    if (rej.tvalid && rej.tready) begin
      if (exp_rej.size() == 0) begin
        fail($sformatf("unexpected reject %h", rej.tdata));
      end else begin
        logic [63:0] exp = exp_rej.pop_front();
        if (rej.tdata !== exp) fail($sformatf("reject %h, expected %h", rej.tdata, exp));
      end
    end

    if (act.valid && act.ready) begin
      activations++;
      if (exp_act.size() == 0) begin
        fail({"unexpected activation: ", act_text(act.data)});
      end else begin
        act_t exp = exp_act.pop_front();
        if (act.data !== exp) begin
          fail({"activation: ", act_text(act.data), ", expected: ", act_text(exp)});
        end
      end
    end

    if (cnt.drop_valid && cnt.drop_ready) begin
      drops++;
      if (exp_drop.size() == 0) begin
        fail($sformatf("unexpected drop of queue %0d", cnt.drop_queue));
      end else begin
        queue_t exp = exp_drop.pop_front();
        if (cnt.drop_queue !== exp) fail($sformatf("drop of queue %0d, expected %0d",
                                                   cnt.drop_queue, exp));
      end
    end

    // An expected output that never comes is reported, not waited for
    rej_wait = (exp_rej.size() == 0 || (rej.tvalid && rej.tready)) ? 0 : rej_wait + 1;
    act_wait = (exp_act.size() == 0 || (act.valid && act.ready)) ? 0 : act_wait + 1;
    if (rej_wait == OUTPUT_TIMEOUT) fail($sformatf("reject %h missing", exp_rej[0]));
    if (act_wait == OUTPUT_TIMEOUT) fail({"activation missing: ", act_text(exp_act[0])});
    drop_wait = (exp_drop.size() == 0 || (cnt.drop_valid && cnt.drop_ready)) ? 0 : drop_wait + 1;
    if (drop_wait == OUTPUT_TIMEOUT) fail($sformatf("drop of queue %0d missing", exp_drop[0]));

    if (cfg.reject_event) event_balance--;
    if (enq.tvalid && !enq.tready && cfg.sys_ready) begin
      if (rej.tvalid && !rej.tready) rej_stalls++;
      if (act.valid && !act.ready) act_stalls++;
      if (cnt.drop_valid && !cnt.drop_ready) drop_stalls++;
    end
  endfunction

  // DRIVERS
  function automatic logic [63:0] enq_word(int queue_field, int len_field, handle_t handle);
    logic [63:0] word = '0;
    word[ENQ_QUEUE_LSB+:FIELD_W]   = FIELD_W'(queue_field);
    word[ENQ_LENGTH_LSB+:FIELD_W]  = FIELD_W'(len_field);
    word[ENQ_HANDLE_LSB+:HANDLE_W] = handle;
    return word;
  endfunction

  function automatic handle_t new_handle();
    handle_next++;
    return handle_next;
  endfunction

  function automatic int random_len();
    int pick = $urandom_range(99);
    if (pick < 5) return LEN_MIN;
    if (pick < 10) return LEN_MAX;
    return $urandom_range(LEN_MAX, LEN_MIN);
  endfunction

  function automatic logic [63:0] random_enq_word();
    int queue_field = $urandom_range(queue_hi, queue_lo);
    int len_field = random_len();
    if ($urandom_range(99) < bad_pct) begin
      case ($urandom_range(
          5
      ))
        0: queue_field = NUM_QUEUES;
        1: queue_field = $urandom_range(16'hffff, NUM_QUEUES);
        2: len_field = LEN_MIN - 1;
        3: len_field = LEN_MAX + 1;
        4: len_field = $urandom_range(LEN_MIN - 1);
        default: len_field = $urandom_range(16'hffff, LEN_MAX + 1);
      endcase
    end
    return enq_word(queue_field, len_field, new_handle());
  endfunction

  // A release needs the link of the head, which must have been learned. The
  // last descriptor has none, so it is given a random one.
  function automatic logic release_link(int q, output desc_t link);
    link = desc_t'($urandom());
    if (model_queue[q].size() == 1) return 1'b1;
    if (!desc_of.exists(model_queue[q][1].handle)) return 1'b0;
    link = desc_of[model_queue[q][1].handle];
    return 1'b1;
  endfunction

  // A reader counts at most the descriptors behind the one it reads, and
  // often fewer, as a run slot that has not seen the latest enqueues.
  function automatic more_t read_count(int behind);
    int counted = ($urandom_range(1) == 0) ? behind : $urandom_range(behind);
    return (counted > MORE_MAX) ? more_t'(MORE_MAX) : more_t'(counted);
  endfunction

  // Reads go mostly to the last descriptor of the known front of a queue,
  // as a run slot does.
  function automatic logic read_target(int q, logic avoid_head, output int index);
    int known = 0;
    while (known < model_queue[q].size() && desc_of.exists(model_queue[q][known].handle)) begin
      known++;
    end
    index = ($urandom_range(3) == 0) ? $urandom_range(known - 1) : known - 1;
    if (avoid_head && index == 0) index = known - 1;
    return (known != 0) && !(avoid_head && index == 0);
  endfunction

  task automatic drive_edge();
    logic enq_done = !enq.tvalid || enq.tready;
    logic pop_done = !pop.req_valid || pop.req_ready;
    logic read_done = !pop.read_valid || pop.read_ready;
    logic head_now = 1'b0;  // a head pop is offered in the next cycle
    // head_stall of the next cycle, which the store registers from this one
    logic stall_next = pop.read_valid && pop.read_urgent && !pop.read_ready && cfg.sys_ready;
    int   head_queue = -1;
    logic commit_done = !cfg.desc_commit_valid || cfg.desc_commit_ready;

    rej.tready <= ($urandom_range(99) < rej_ready_pct);
    act.ready  <= ($urandom_range(99) < act_ready_pct);
    cnt.drop_ready <= ($urandom_range(99) < drop_ready_pct);

    if (enq_done) begin
      enq.tvalid <= 1'b0;
      if (enq_plan.size() != 0) begin
        if (enq_plan[0].delay > 0) begin
          enq_plan[0].delay--;
        end else begin
          enq_step_t step = enq_plan.pop_front();
          enq.tvalid <= 1'b1;
          enq.tdata  <= step.data;
        end
      end else if ($urandom_range(99) < enq_random_pct) begin
        enq.tvalid <= 1'b1;
        enq.tdata  <= random_enq_word();
      end
    end

    // A pop is presented only for a queue that holds a descriptor now. A read
    // held by a head pop must go in the next cycle, so no head pop is offered
    // then, since its target could be freed and reused before the read.
    if (pop_done) begin
      int        q = -1;
      pop_kind_e kind = POP_HEAD;
      desc_t     link = '0;
      pop.req_valid <= 1'b0;
      if (pop_plan.size() != 0) begin
        if (pop_plan[0].delay > 0) begin
          pop_plan[0].delay--;
        end else if (model_queue[pop_plan[0].queue].size() != 0) begin
          q = int'(pop_plan[0].queue);
          kind = pop_plan[0].kind;
        end
      end else if (nonempty.size() != 0 && $urandom_range(99) < pop_random_pct) begin
        q = nonempty[$urandom_range(nonempty.size()-1)];
        kind = ($urandom_range(99) < release_pct) ? POP_RELEASE : POP_HEAD;
      end
      if (q >= 0 && kind == POP_RELEASE && !release_link(q, link)) kind = POP_HEAD;
      if (q >= 0 && kind == POP_HEAD && stall_next) q = -1;
      if (q >= 0 && !(kind == POP_HEAD && !read_done && !heads_past_reads)) begin
        if (pop_plan.size() != 0) void'(pop_plan.pop_front());
        pop.req_valid <= 1'b1;
        pop.req_queue <= queue_t'(q);
        pop.req_kind  <= kind;
        pop.req_link  <= link;
        head_now = (kind == POP_HEAD);
        head_queue = q;
      end
    end else begin
      head_now = (pop.req_kind == POP_HEAD);
      head_queue = int'(pop.req_queue);
    end

    if (!read_done) begin
      reads_blocked++;
    end else begin
      pop.read_valid <= 1'b0;
      if (nonempty.size() != 0 && $urandom_range(99) < read_random_pct) begin
        int q = (read_only_queue >= 0) ? read_only_queue : nonempty[$urandom_range(nonempty.size()-1)];
        int index;
        if (read_target(q, head_now && (q == head_queue), index)) begin
          read_queue  = q;
          read_handle = model_queue[q][index].handle;
          pop.read_valid  <= 1'b1;
          pop.read_urgent <= ($urandom_range(99) < read_urgent_pct);
          pop.read_slot   <= run_slot_t'($urandom());
          pop.read_run    <= run_number_t'($urandom());
          pop.read_desc   <= desc_of[read_handle];
          pop.read_behind <= read_count(model_queue[q].size() - index - 1);
        end
      end
    end

    // Departure reports, one per cycle at most, in pop order among queues
    // whose departures are not held
    cnt.dep_valid <= 1'b0;
    cnt.dep_queue <= queue_t'($urandom());
    if (dep_plan.size() != 0) begin
      if (dep_plan[0].delay > 0) begin
        dep_plan[0].delay--;
      end else begin
        int q = int'(dep_plan[0].queue);
        int pos = -1;
        foreach (popped_list[i]) begin
          if (pos < 0 && popped_list[i].queue == q && popped_list[i].cycle < cycle) pos = i;
        end
        if (pos >= 0) begin
          void'(dep_plan.pop_front());
          popped_list.delete(pos);
          cnt.dep_valid <= 1'b1;
          cnt.dep_queue <= queue_t'(q);
        end
      end
    end else if (popped_list.size() != 0 && $urandom_range(99) < dep_random_pct) begin
      int pos = -1;
      foreach (popped_list[i]) begin
        if (pos < 0 && !dep_held[popped_list[i].queue]
            && cycle - popped_list[i].cycle >= longint'(dep_min_delay)) begin
          pos = i;
        end
      end
      if (pos >= 0) begin
        cnt.dep_valid <= 1'b1;
        cnt.dep_queue <= queue_t'(popped_list[pos].queue);
        popped_list.delete(pos);
      end
    end

    if (commit_done) begin
      cfg.desc_commit_valid <= 1'b0;
      if (commit_plan.size() != 0) begin
        if (commit_plan[0].delay > 0) begin
          commit_plan[0].delay--;
        end else begin
          commit_step_t step = commit_plan.pop_front();
          cfg.desc_commit_valid <= 1'b1;
          cfg.desc_commit <= step.commit;
        end
      end else if ($urandom_range(999) < commit_random_pct) begin
        cfg.desc_commit_valid <= 1'b1;
        cfg.desc_commit <= '{
            queue: queue_t'($urandom_range(queue_hi, queue_lo)),
            enable: ($urandom_range(9) != 0),
            limit: count_t'($urandom_range(limit_max))
        };
      end
    end
  endtask

  // No enqueue is taken in a cycle with rst_n low, sys_ready included, which
  // the reset clears only at its edge.
  int reset_cycles_checked = 0;
  int reset_offers_checked = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_cycles_checked++;
      if (enq.tvalid) reset_offers_checked++;
      if (enq.tready) fail("enqueue ready while rst_n is low");
      model_reset();
      event_balance = 0;
      rej_wait = 0;
      act_wait = 0;
      drop_wait = 0;
      enq_plan.delete();
      pop_plan.delete();
      commit_plan.delete();
      dep_plan.delete();
      cnt.dep_valid <= 1'b0;
      enq.tvalid <= 1'b0;
      pop.req_valid <= 1'b0;
      pop.read_valid <= 1'b0;
      cfg.desc_commit_valid <= 1'b0;
      rej.tready <= 1'b0;
      act.ready <= 1'b0;
      cnt.drop_ready <= 1'b0;
    end else begin
      monitor_edge();
      drive_edge();
    end
  end

  // TEST HELPERS
  task automatic tick(int cycles = 1);
    repeat (cycles) @(negedge clk);
  endtask

  function automatic logic busy();
    return (enq_plan.size() != 0) || (pop_plan.size() != 0) || (commit_plan.size() != 0)
        || enq.tvalid || pop.req_valid || cfg.desc_commit_valid || pop.read_valid
        || (exp_rsp.size() != 0) || (exp_read.size() != 0) || (exp_rej.size() != 0)
        || (exp_act.size() != 0)
        || (exp_drop.size() != 0)
        || (dep_plan.size() != 0) || cnt.dep_valid || departure_due();
  endfunction

  function automatic logic departure_due();
    if (dep_random_pct == 0) return 1'b0;
    foreach (popped_list[i]) begin
      if (!dep_held[popped_list[i].queue]) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic settle();
    int waited = 0;
    do begin
      tick();
      waited++;
      if (waited > 100_000) begin
        $fatal(1, "not settled: plans %0d/%0d/%0d, expected rsp %0d rej %0d act %0d drop %0d",
               enq_plan.size(), pop_plan.size(), commit_plan.size(), exp_rsp.size(),
               exp_rej.size(), exp_act.size(), exp_drop.size());
      end
    end while (busy());
    tick(4);
    if (busy()) fail("activity after settling");
  endtask

  task automatic random_off();
    enq_random_pct = 0;
    pop_random_pct = 0;
    commit_random_pct = 0;
    read_random_pct = 0;
  endtask

  task automatic sinks_ready();
    rej_ready_pct = 100;
    act_ready_pct = 100;
    drop_ready_pct = 100;
  endtask

  task automatic plan_enq(int queue_field, int len_field, int delay = 0);
    enq_plan.push_back('{delay: delay, data: enq_word(queue_field, len_field, new_handle())});
  endtask

  task automatic plan_pop(int queue, int delay = 0);
    pop_plan.push_back('{delay: delay, queue: queue_t'(queue), kind: POP_HEAD});
  endtask

  // Sent as a head pop when the link is not known yet
  task automatic plan_release(int queue, int delay = 0);
    pop_plan.push_back('{delay: delay, queue: queue_t'(queue), kind: POP_RELEASE});
  endtask

  task automatic plan_commit(int queue, logic enable, count_t limit, int delay = 0);
    commit_plan.push_back('{delay: delay,
                          commit: '{queue: queue_t'(queue), enable: enable, limit: limit}});
  endtask

  task automatic configure(int first, int last, logic enable, count_t limit);
    for (int q = first; q <= last; q++) begin
      plan_commit(q, enable, limit);
    end
    settle();
  endtask

  task automatic set_shared_limit(count_t limit);
    @(negedge clk);
    cfg.global_cfg.shared_limit = limit;
  endtask

  task automatic drain();
    random_off();
    release_departures();
    pop_random_pct = 100;
    while (nonempty.size() != 0 || popped_list.size() != 0 || busy()) tick();
    pop_random_pct = 0;
    settle();
  endtask

  task automatic release_departures();
    for (int q = 0; q < NUM_QUEUES; q++) dep_held[q] = 1'b0;
    dep_random_pct = 100;
    dep_min_delay = 1;
  endtask

  task automatic plan_dep(int queue, int delay = 0);
    dep_plan.push_back('{delay: delay, queue: queue_t'(queue)});
  endtask

  task automatic apply_reset(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    tick(cycles);
    rst_n = 1'b1;
  endtask

  task automatic expect_count(string what, longint got, longint want);
    if (got != want) fail($sformatf("%s: %0d, expected %0d", what, got, want));
  endtask

  // TESTS
  task automatic test_reset_and_sweep();
    longint start;
    longint done_cycle;
    longint ready_cycle;
    ready_delay = $urandom_range(40, 5);
    apply_reset(5);
    start = cycle;
    // Offered in the first cycle after reset and held through the sweep
    plan_enq(0, 100);
    plan_commit(1, 1'b1, 4);
    plan_enq(1, 100);
    while (!cfg.desc_init_done) begin
      if (enq.tready || cfg.desc_commit_ready) fail("transfer accepted during the sweep");
      tick();
    end
    done_cycle = cycle;
    while (!cfg.sys_ready) begin
      if (enq.tready) fail("enqueue accepted before sys_ready");
      tick();
    end
    ready_cycle = cycle;
    settle();
    $display("init sweep: desc_init_done %0d cycles after reset, sys_ready %0d cycles later",
             done_cycle - start, ready_cycle - done_cycle);
    expect_count("accepted after reset", accepts, 1);
    expect_count("disabled after reset", reason_count[REJ_QUEUE_DISABLED], 1);
    plan_pop(1);
    settle();
  endtask

  task automatic test_reject_reasons();
    configure(0, 3, 1'b1, 4);
    configure(1, 1, 1'b0, 4);
    configure(2, 2, 1'b1, 0);
    configure(3, 3, 1'b1, NO_LIMIT);
    set_shared_limit(NO_LIMIT);
    plan_enq(NUM_QUEUES, 100);
    plan_enq(16'hffff, 5);  // range before length
    plan_enq(1, 100);
    plan_enq(1, 5);  // disabled before length
    plan_enq(0, LEN_MIN - 1);
    plan_enq(0, LEN_MAX + 1);
    plan_enq(0, 0);
    plan_enq(0, 16'hffff);
    plan_enq(0, LEN_MIN);
    plan_enq(0, LEN_MAX);
    plan_enq(2, 100);  // limit 0
    plan_enq(2, 5);  // length before limit
    plan_enq(0, 200);
    plan_enq(0, 300);
    plan_enq(0, 400);  // fifth on a limit of four
    plan_enq(3, 500);
    settle();
    set_shared_limit(count_t'(model_in_use));
    plan_enq(3, 600);  // shared
    plan_enq(0, 700);  // limit before shared
    plan_enq(0, 10);  // length before limit
    settle();
    set_shared_limit('0);
    plan_enq(3, 800);
    settle();
    set_shared_limit(NO_LIMIT);
    for (int r = 1; r < NUM_REASONS; r++) begin
      if (reason_count[r] == 0) fail($sformatf("reject reason %0d not seen", r));
    end
    drain();
  endtask

  task automatic test_limits_and_commits();
    // Limit lowered below the depth
    configure(4, 4, 1'b1, 6);
    for (int i = 0; i < 6; i++) plan_enq(4, 100 + i);
    settle();
    plan_commit(4, 1'b1, 2);
    plan_enq(4, 200, 1);
    for (int i = 0; i < 5; i++) plan_pop(4, 3);
    plan_enq(4, 300, 24);
    plan_enq(4, 301);
    settle();
    // Commit then enqueue in the next cycle, and both offered together
    plan_commit(5, 1'b1, 1);
    plan_enq(5, 400, 1);
    settle();
    plan_commit(6, 1'b1, 2);
    plan_enq(6, 401);
    plan_enq(6, 402);
    plan_enq(6, 403);
    settle();
    // Disabled while holding descriptors, then drained
    plan_commit(6, 1'b0, 2);
    plan_enq(6, 404, 1);
    plan_pop(6, 2);
    plan_pop(6);
    settle();
    drain();
  endtask

  task automatic test_stalls();
    // Reject stream held
    rej_ready_pct = 0;
    for (int i = 0; i < 12; i++) plan_enq(NUM_QUEUES + i, 100);
    tick(30);
    if (enq_plan.size() == 0) fail("enqueue not held by a stalled reject stream");
    rej_ready_pct = 100;
    settle();
    // Activation output held
    configure(16, 31, 1'b1, NO_LIMIT);
    act_ready_pct = 0;
    for (int q = 16; q < 32; q++) plan_enq(q, 1000 + q);
    tick(30);
    if (enq_plan.size() == 0) fail("enqueue not held by a stalled activation output");
    act_ready_pct = 100;
    settle();
    drain();
    if (rej_stalls == 0 || act_stalls == 0) fail("output stalls not seen");
  endtask

  task automatic test_drops();
    longint start;
    longint accepts_before;
    longint handshakes_before;
    longint drops_before = drops;
    sinks_ready();
    set_shared_limit(NO_LIMIT);
    configure(48, 48, 1'b1, NO_LIMIT);
    configure(49, 49, 1'b0, 4);
    configure(50, 50, 1'b1, 1);
    // Every reason with a queue, and one without
    plan_enq(49, 100);  // disabled
    plan_enq(48, LEN_MAX + 1);  // length
    plan_enq(50, 100);
    plan_enq(50, 100);  // queue limit
    plan_enq(NUM_QUEUES, 100);  // range, no drop
    plan_enq(16'hffff, 100);
    settle();
    set_shared_limit(count_t'(model_in_use));
    plan_enq(48, 100);  // shared limit
    settle();
    set_shared_limit(NO_LIMIT);
    expect_count("drops of the reason table", drops - drops_before, 4);

    // Drop stream held: rejects wait, and the enqueue stream is held once
    // the drop FIFO fills
    drop_ready_pct = 0;
    for (int i = 0; i < 12; i++) plan_enq(49, 100 + i);
    tick(30);
    if (enq_plan.size() == 0) fail("enqueue not held by a stalled drop stream");
    drop_ready_pct = 100;
    settle();

    // A good descriptor does not wait for a drop that is not yet taken
    drop_ready_pct = 0;
    plan_enq(49, 100);
    for (int i = 0; i < 20; i++) plan_enq(48, 200 + i);
    handshakes_before = enq_handshakes;
    accepts_before = accepts;
    while (enq_handshakes == handshakes_before) tick();
    start = last_handshake_cycle;
    while (enq_handshakes - handshakes_before < 21 && cycle - start < 100) tick();
    expect_count("cycles from the first to the last of one reject and 20 good enqueues",
                 last_handshake_cycle - start, 20);
    expect_count("good enqueues accepted with drop_ready low", accepts - accepts_before, 20);
    drop_ready_pct = 100;
    settle();

    // A stalled reject stream does not hold the drops back
    rej_ready_pct = 0;
    plan_enq(49, 300);
    plan_enq(49, 301);
    start = drops;
    tick(10);
    expect_count("drops taken while the reject stream is stalled", drops - start, 2);
    rej_ready_pct = 100;
    settle();

    // Random mix with the drop stream stalled at random
    queue_lo = 47;
    queue_hi = 50;
    bad_pct = 20;
    enq_random_pct = 100;
    drop_ready_pct = 30;
    tick(2000);
    random_off();
    sinks_ready();
    settle();
    if (drop_stalls == 0) fail("drop stream stalls not seen");
    drain();
  endtask

  // The arrival lead wraps modulo 2^48
  task automatic test_arrival_wrap();
    longint wrapped_before = arrivals_wrapped;
    configure(52, 60, 1'b1, NO_LIMIT);
    @(negedge clk);
    tm.now = '1 - time_t'(ARRIVAL_LEAD) - time_t'(4 * TICKS_PER_CYCLE);
    for (int q = 52; q <= 60; q++) plan_enq(q, 100);
    settle();
    if (arrivals_wrapped - wrapped_before < 2) fail("arrival lead did not wrap");
    drain();
  endtask

  task automatic test_same_queue();
    localparam int Q = 10;
    longint base;
    configure(Q, Q, 1'b1, NO_LIMIT);
    // Enqueue, pop in the next cycle
    base = enq_then_pop;
    plan_enq(Q, 100);
    plan_pop(Q, 1);
    settle();
    expect_count("enqueue then pop", enq_then_pop - base, 1);
    // One descriptor held, pop and enqueue in one cycle: both see the empty transition
    plan_enq(Q, 110);
    settle();
    base = same_cycle_empty;
    plan_enq(Q, 120);
    plan_pop(Q);
    settle();
    expect_count("same-cycle pop and enqueue on one descriptor", same_cycle_empty - base, 1);
    // Pop, enqueue in the next cycle
    base = pop_then_enq;
    plan_pop(Q);
    plan_enq(Q, 130, 1);
    settle();
    expect_count("pop then enqueue", pop_then_enq - base, 1);
    // Two held, pop and enqueue in one cycle
    plan_enq(Q, 140);
    settle();
    base = same_cycle;
    plan_pop(Q);
    plan_enq(Q, 150);
    settle();
    expect_count("same-cycle pop and enqueue", same_cycle - base, 1);
    // Back-to-back pops down to empty, with an enqueue in between
    plan_enq(Q, 160);
    settle();
    plan_pop(Q);
    plan_pop(Q);
    plan_enq(Q, 170, 1);
    plan_pop(Q);
    plan_pop(Q);
    settle();
    // Random short patterns on one queue
    // Random short patterns on one queue; a planned pop waits for a descriptor
    for (int n = 0; n < 400; n++) begin
      int enqs = $urandom_range(3);
      int pops = $urandom_range(model_queue[Q].size() + enqs);
      for (int i = 0; i < enqs; i++) plan_enq(Q, random_len(), $urandom_range(1));
      for (int i = 0; i < pops; i++) plan_pop(Q, $urandom_range(1));
      settle();
    end
    drain();
  endtask

  task automatic test_release_and_read();
    localparam int Q = 12;
    localparam int DEEP = 40;
    longint saturated_before = more_saturated;
    sinks_ready();
    set_shared_limit(NO_LIMIT);
    bad_pct = 0;
    configure(Q, Q + 1, 1'b1, NO_LIMIT);

    // One deep queue taken down by releases and head pops, with reads ahead
    for (int i = 0; i < DEEP; i++) plan_enq(Q, random_len());
    settle();
    release_pct = 80;
    read_random_pct = 80;
    pop_random_pct = 40;
    while (nonempty.size() != 0) tick();
    random_off();
    settle();
    expect_count("pops with more saturated", more_saturated - saturated_before,
                 DEEP - 1 - MORE_MAX);

    // Enqueues, releases and reads of two queues in the same cycles
    queue_lo = Q;
    queue_hi = Q + 1;
    enq_random_pct = 60;
    pop_random_pct = 50;
    read_random_pct = 90;
    tick(5000);
    random_off();
    settle();
    drain();
    release_pct = 0;
  endtask

  // Head pops of one queue in every cycle beside reads of another. An urgent
  // read is taken in the cycle after it waited, and head pops still take
  // every other cycle. A read without the mark waits until the pops stop.
  task automatic test_read_beside_pops();
    localparam int QA = 30;
    localparam int QB = 31;
    localparam int POPS = 100;
    longint reads_before;
    longint pops_before;
    longint start;
    sinks_ready();
    set_shared_limit(NO_LIMIT);
    bad_pct = 0;
    configure(QA, QB, 1'b1, NO_LIMIT);
    for (int i = 0; i < 2 * POPS + 4; i++) plan_enq(QA, random_len());
    for (int i = 0; i < 40; i++) plan_enq(QB, random_len());
    settle();
    plan_pop(QB);
    settle();

    heads_past_reads = 1'b1;
    read_only_queue = QB;
    read_urgent_pct = 100;
    urgent_wait = 0;
    urgent_wait_max = 0;
    reads_before = reads;
    pops_before = pop_handshakes;
    start = cycle;
    for (int i = 0; i < POPS; i++) plan_pop(QA);
    read_random_pct = 100;
    while (pop_plan.size() != 0) tick();
    read_random_pct = 0;
    settle();
    $display("urgent reads beside head pops: %0d reads, %0d pops in %0d cycles, longest wait %0d",
             reads - reads_before, pop_handshakes - pops_before, cycle - start, urgent_wait_max);
    if (urgent_wait_max > 1) fail($sformatf("an urgent read waited %0d cycles", urgent_wait_max));
    if (reads - reads_before < POPS - 2) fail("urgent reads did not take every other cycle");
    if (cycle - start > 2 * POPS + 20) fail("head pops lost more than every other cycle");

    read_urgent_pct = 0;
    reads_before = reads;
    for (int i = 0; i < POPS; i++) plan_pop(QA);
    read_random_pct = 100;
    tick(2);
    while (pop_plan.size() != 0) tick();
    if (reads - reads_before > 1) fail("a read without the mark went ahead of a head pop");
    read_random_pct = 0;
    settle();
    heads_past_reads = 1'b0;
    read_only_queue = -1;
    read_urgent_pct = 50;
    drain();
  endtask

  // Picks returned by a pause keep their descriptors popped, and these count
  // toward the depth limit and the shared limit until their departures
  task automatic test_popped_accounting();
    localparam int Q = 20;
    localparam int OTHER = 21;
    longint limit_before;
    longint shared_before;
    longint accepts_before;
    sinks_ready();
    set_shared_limit(NO_LIMIT);
    bad_pct = 0;
    configure(Q, Q, 1'b1, 4);
    configure(OTHER, OTHER, 1'b1, NO_LIMIT);

    // Four held, three picked and paused: the queue is at its limit
    dep_held[Q] = 1'b1;
    for (int i = 0; i < 4; i++) plan_enq(Q, 100 + i);
    settle();
    for (int i = 0; i < 3; i++) plan_pop(Q);
    settle();
    limit_before = reason_count[REJ_QUEUE_LIMIT];
    plan_enq(Q, 200);
    plan_enq(Q, 201, 3);
    settle();
    expect_count("queue-limit rejects with three picks paused",
                 reason_count[REJ_QUEUE_LIMIT] - limit_before, 2);
    expect_count("desc_in_use with three picks paused", cfg.desc_in_use, model_in_use);

    // An enqueue handshaken one cycle before the departure report still
    // counts the descriptor, one in the cycle of the report does not
    limit_before = reason_count[REJ_QUEUE_LIMIT];
    accepts_before = accepts;
    plan_enq(Q, 300, 2);
    plan_dep(Q, 3);
    settle();
    expect_count("enqueue before the departure report", reason_count[REJ_QUEUE_LIMIT] - limit_before,
                 1);
    expect_count("accepts before the departure report", accepts - accepts_before, 0);
    plan_enq(Q, 301);
    settle();
    accepts_before = accepts;
    plan_enq(Q, 302, 2);
    plan_dep(Q, 2);
    settle();
    expect_count("enqueue in the cycle of the departure report", accepts - accepts_before, 1);
    expect_count("queue-limit rejects of the two cases", reason_count[REJ_QUEUE_LIMIT] - limit_before,
                 1);

    // The shared limit counts the paused picks the same way
    set_shared_limit(count_t'(model_in_use));
    shared_before = reason_count[REJ_SHARED_LIMIT];
    accepts_before = accepts;
    plan_enq(OTHER, 400);
    plan_enq(OTHER, 401, 2);
    plan_dep(Q, 3);
    settle();
    expect_count("shared-limit rejects with picks paused",
                 reason_count[REJ_SHARED_LIMIT] - shared_before, 1);
    expect_count("accepts after a paused pick departs", accepts - accepts_before, 1);
    set_shared_limit(NO_LIMIT);
    drain();

    // Random: small depth limits, a nearly full shared limit, and queues
    // whose departures are held for a while, as under a pause
    queue_lo = 24;
    queue_hi = 27;
    configure(24, 27, 1'b1, 3);
    for (int block = 0; block < 60; block++) begin
      for (int q = 24; q <= 27; q++) dep_held[q] = ($urandom_range(2) == 0);
      enq_random_pct = $urandom_range(100, 50);
      pop_random_pct = $urandom_range(80, 20);
      dep_random_pct = $urandom_range(100, 10);
      dep_min_delay = $urandom_range(12, 1);
      set_shared_limit(count_t'(model_in_use + $urandom_range(3)));
      tick(100);
    end
    random_off();
    set_shared_limit(NO_LIMIT);
    drain();
    $display("popped accounting: %0d queue-limit and %0d shared-limit rejects with picks outstanding, enqueues before and in the cycle of a departure report %0d and %0d",
             limit_held, shared_held, enq_before_dep, enq_with_dep);
    if (limit_held < 10 || shared_held < 3 || enq_before_dep == 0 || enq_with_dep == 0) begin
      fail("popped accounting cases not reached");
    end
  endtask

  task automatic measure_rates(string name, int cycles, longint want_activations);
    longint enq_start = enq_handshakes;
    longint pop_start = pop_handshakes;
    longint act_start = exp_act.size() + activations;
    longint enq_count;
    longint pop_count;
    tick(cycles);
    enq_count = enq_handshakes - enq_start;
    pop_count = pop_handshakes - pop_start;
    $display("rate %-28s enqueue %0.3f/cycle, pop %0.3f/cycle over %0d cycles", name,
             real'(enq_count) / cycles, real'(pop_count) / cycles, cycles);
    expect_count({name, " enqueues"}, enq_count, cycles);
    expect_count({name, " pops"}, pop_count, cycles);
    if (want_activations >= 0) begin
      expect_count({name, " activations"}, exp_act.size() + activations - act_start,
                   want_activations);
    end
  endtask

  task automatic test_rates();
    localparam int WINDOW = 2000;
    int many = (NUM_QUEUES < 256) ? NUM_QUEUES : 256;
    sinks_ready();
    set_shared_limit(NO_LIMIT);
    bad_pct = 0;
    // Many queues, each with a backlog
    configure(0, many - 1, 1'b1, NO_LIMIT);
    for (int q = 0; q < many; q++) begin
      for (int i = 0; i < 4; i++) plan_enq(q, random_len());
    end
    settle();
    queue_lo = 0;
    queue_hi = many - 1;
    enq_random_pct = 100;
    pop_random_pct = 100;
    tick(20);
    measure_rates("many queues, backlogged", WINDOW, -1);
    drain();
    // One queue, backlogged
    queue_lo = 7;
    queue_hi = 7;
    for (int i = 0; i < 8; i++) plan_enq(7, random_len());
    settle();
    enq_random_pct = 100;
    pop_random_pct = 100;
    tick(20);
    measure_rates("one queue, backlogged", WINDOW, 0);
    drain();
    // One queue holding one descriptor: every pop and enqueue is an empty transition
    plan_enq(7, random_len());
    settle();
    enq_random_pct = 100;
    pop_random_pct = 100;
    tick(20);
    measure_rates("one queue, depth one", WINDOW, WINDOW);
    drain();
  endtask

  task automatic test_exhaustion();
    localparam int SPREAD = 8;
    longint start;
    int room;
    sinks_ready();
    configure(0, SPREAD - 1, 1'b1, NO_LIMIT);
    set_shared_limit(NO_LIMIT);
    for (int i = 0; i < NUM_DESCRIPTORS; i++) plan_enq(i % SPREAD, random_len());
    settle();
    expect_count("descriptors in use", model_in_use, NUM_DESCRIPTORS);
    start = reason_count[REJ_SHARED_LIMIT];
    plan_enq(0, 100);
    settle();
    expect_count("rejects with no free descriptor", reason_count[REJ_SHARED_LIMIT] - start, 1);
    // A descriptor popped in one cycle and reported departed in the next is
    // taken by an enqueue of another queue in that cycle
    for (int i = 0; i < 32; i++) begin
      plan_pop(i % SPREAD);
      plan_enq((i + 1) % SPREAD, 100 + i, (i == 0) ? 2 : 0);
    end
    settle();
    expect_count("rejects after a departure", reason_count[REJ_SHARED_LIMIT] - start, 1);
    // Sustained at exhaustion
    queue_lo = 0;
    queue_hi = SPREAD - 1;
    bad_pct = 0;
    enq_random_pct = 100;
    pop_random_pct = 100;
    tick(3000);
    random_off();
    settle();
    // Shared limit under the current use
    set_shared_limit(count_t'(NUM_DESCRIPTORS / 2));
    pop_random_pct = 100;
    while (model_in_use > NUM_DESCRIPTORS / 2 - 16) tick();
    pop_random_pct = 0;
    settle();
    room  = NUM_DESCRIPTORS / 2 - model_in_use;
    start = reason_count[REJ_SHARED_LIMIT];
    for (int i = 0; i < 32; i++) plan_enq(i % SPREAD, 100 + i);
    settle();
    expect_count("shared limit rejects", reason_count[REJ_SHARED_LIMIT] - start, 32 - room);
    set_shared_limit(NO_LIMIT);
    // Random traffic close to exhaustion, through the recycle FIFO
    for (int i = model_in_use; i < NUM_DESCRIPTORS - 64; i++) plan_enq(i % SPREAD, random_len());
    settle();
    random_phase("near exhaustion", 0, SPREAD - 1, NUM_DESCRIPTORS, 10_000, 1'b0);
    expect_count("descriptors in use after drain", model_in_use, 0);
  endtask

  task automatic random_phase(string name, int first, int last, int limit, int cycles,
                              logic with_reset);
    int reset_at = with_reset ? $urandom_range(cycles - 100, 100) : -1;
    peak_in_use = model_in_use;
    queue_lo = first;
    queue_hi = last;
    limit_max = limit;
    bad_pct = 8;
    // Blocks that fill, drain or balance the queues
    for (int c = 0; c < cycles; c += 100) begin
      case ($urandom_range(
          4
      ))
        0, 1: begin
          enq_random_pct = $urandom_range(100, 70);
          pop_random_pct = $urandom_range(40, 5);
        end
        2: begin
          enq_random_pct = $urandom_range(50, 10);
          pop_random_pct = $urandom_range(100, 80);
        end
        default: begin
          enq_random_pct = $urandom_range(100, 40);
          pop_random_pct = $urandom_range(100, 30);
        end
      endcase
      commit_random_pct = $urandom_range(20, 1);
      release_pct = $urandom_range(90);
      dep_random_pct = $urandom_range(100, 30);
      dep_min_delay = $urandom_range(8, 1);
      for (int q = first; q <= last && q < first + 8; q++) dep_held[q] = ($urandom_range(7) == 0);
      read_random_pct = $urandom_range(1) ? 0 : $urandom_range(90, 10);
      rej_ready_pct = $urandom_range(1) ? 100 : $urandom_range(100, 10);
      act_ready_pct = $urandom_range(1) ? 100 : $urandom_range(100, 10);
      drop_ready_pct = $urandom_range(1) ? 100 : $urandom_range(100, 10);
      if ($urandom_range(3) == 0) begin
        set_shared_limit(count_t'(model_in_use + $urandom_range(20)));
      end else begin
        set_shared_limit(NO_LIMIT);
      end
      tick(100);
      if (reset_at >= c && reset_at < c + 100) begin
        $display("reset at cycle %0d with %0d descriptors in use", cycle, model_in_use);
        apply_reset($urandom_range(8, 1));
        tick(NUM_QUEUES + 64);
        random_off();
        configure(first, last, 1'b1, count_t'(limit));
      end
    end
    random_off();
    sinks_ready();
    set_shared_limit(NO_LIMIT);
    release_pct = 0;
    settle();
    $display("random phase: %s, queues %0d to %0d, %0d cycles, peak %0d descriptors in use", name,
             first, last, cycles, peak_in_use);
    drain();
  endtask

  // An enqueue on offer when rst_n falls while sys_ready is still high
  task automatic test_reset_offer();
    int waited = 0;
    configure(2, 2, 1'b1, 4);
    sinks_ready();
    plan_enq(2, 100);
    while (!enq.tvalid && waited < 100) begin
      tick();
      waited++;
    end
    if (!enq.tvalid || !cfg.sys_ready) fail("reset offer: no enqueue on offer with sys_ready high");
    rst_n = 1'b0;
    tick(3);
    rst_n = 1'b1;
    tick(NUM_QUEUES + 64);
    settle();
  endtask

  task automatic final_checks();
    int pool_free;
    settle();
    expect_count("descriptors in use at the end", model_in_use, 0);
    expect_count("desc_in_use at the end", cfg.desc_in_use, 0);
    pool_free = NUM_DESCRIPTORS - int'(u_dut.u_free.fresh) + int'(u_dut.u_free.stored)
              + int'(u_dut.u_free.reading) + int'(u_dut.u_free.spare_count);
    expect_count("free descriptors at the end", pool_free, NUM_DESCRIPTORS);
    expect_count("rejects without a reject event", event_balance, 0);
    if (reset_offers_checked == 0) fail("no enqueue was on offer in a reset cycle");
    if (same_cycle_empty == 0 || same_cycle == 0 || enq_then_pop == 0 || pop_then_enq == 0
        || pop_then_pop == 0 || enq_then_enq == 0) begin
      fail("a same-queue ordering case was not reached");
    end
    if (releases_not_last == 0 || reads_linked == 0 || reads_same_cycle_link == 0
        || reads_blocked == 0 || reads_with_release == 0 || more_saturated == 0
        || links_checked == 0 || reads_second == 0 || reads_second_valid == 0
        || reads_same_cycle_second == 0 || reads_unknown_next == 0) begin
      fail("a release or read case was not reached");
    end
    $display("releases %0d (not last %0d), more saturated %0d", releases, releases_not_last,
             more_saturated);
    $display(
        "reads %0d (linked %0d, linked in the read's cycle %0d, held %0d cycles, with a release %0d)",
        reads, reads_linked, reads_same_cycle_link, reads_blocked, reads_with_release);
    $display(
        "second links: two behind %0d, marked valid %0d, written in the read's cycle %0d, links not counted %0d",
        reads_second, reads_second_valid, reads_same_cycle_second, reads_unknown_next);
    $display("descriptor links learned %0d, checked again %0d", links_learned, links_checked);
    $display("enqueues %0d (accepted %0d, rejected %0d), pops %0d, activations %0d, last %0d",
             enq_handshakes, accepts, rejects, pop_handshakes, activations, lasts);
    $display("rejects by reason: range %0d, disabled %0d, length %0d, queue limit %0d, shared %0d",
             reason_count[REJ_QUEUE_RANGE], reason_count[REJ_QUEUE_DISABLED],
             reason_count[REJ_LENGTH], reason_count[REJ_QUEUE_LIMIT],
             reason_count[REJ_SHARED_LIMIT]);
    $display(
        "same queue: same cycle %0d (one descriptor %0d), enqueue-pop %0d, pop-enqueue %0d, pop-pop %0d, enqueue-enqueue %0d",
        same_cycle, same_cycle_empty, enq_then_pop, pop_then_enq, pop_then_pop, enq_then_enq);
    $display("output stalls: reject %0d cycles, activation %0d cycles, drop %0d cycles", rej_stalls,
             act_stalls, drop_stalls);
    $display("drops %0d, departures %0d, arrivals wrapped %0d", drops, departures,
             arrivals_wrapped);
    $display("reset cycles %0d, with an enqueue on offer %0d", reset_cycles_checked,
             reset_offers_checked);
  endtask

  initial begin
    int seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    $display("descriptor store test: %0d queues, %0d descriptors, seed %0d", NUM_QUEUES,
             NUM_DESCRIPTORS, seed);
    for (int r = 0; r < NUM_REASONS; r++) reason_count[r] = 0;
    handle_next = $urandom();
    tm.now = {$urandom(), $urandom()};
    cfg.global_cfg = '0;
    cfg.global_cfg.shared_limit = NO_LIMIT;
    cfg.desc_commit = '0;
    enq.tdata = '0;
    pop.req_queue = '0;
    pop.req_kind = POP_HEAD;
    pop.req_link = '0;
    pop.read_valid = 1'b0;
    pop.read_urgent = 1'b0;
    pop.read_slot = '0;
    pop.read_run = '0;
    pop.read_desc = '0;
    pop.read_behind = '0;
    cnt.dep_valid = 1'b0;
    cnt.dep_queue = '0;
    release_departures();
    model_reset();

    test_reset_and_sweep();
    test_reset_offer();
    test_reject_reasons();
    test_limits_and_commits();
    test_stalls();
    test_drops();
    test_arrival_wrap();
    test_same_queue();
    test_release_and_read();
    test_read_beside_pops();
    test_popped_accounting();
    test_rates();
    test_exhaustion();
    random_phase("few queues", 0, 3, 6, 20_000, 1'b0);
    configure(0, NUM_QUEUES - 1, 1'b1, 64);
    random_phase("many queues", 0, NUM_QUEUES - 1, 64, 20_000, 1'b1);
    random_phase("few queues after reset", 40, 43, 3, 10_000, 1'b0);
    final_checks();

    if (errors != 0) $fatal(1, "TEST FAILED with %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
