module cbtm_group_tb;
  import cbtm_pkg::*;

  // CONSTANTS
  localparam time_t START = 48'hFFFF_FFFF_FFFF - 48'd49_999_999;  // wraps after 10,000 cycles
  localparam int WATCHDOG_CYCLES = 300_000;
  localparam int STALL_CYCLES = 20_000;
  localparam int PICK_DEPTH = 8;
  localparam int UPD_DELAY = 2;
  localparam int RSP_EDGES = 4;  // check in cycle c, response sampled at the edge ending cycle c + 3
  localparam longint LEAD = longint'(RELEASE_LEAD_RESET);
  localparam longint LOOKAHEAD = longint'(LOOKAHEAD_RESET);
  localparam longint CYCLE_TICKS = longint'(TICKS_PER_CYCLE);
  localparam longint PARK_MARGIN = 4 * CYCLE_TICKS;
  localparam longint LIVE_MARGIN = 2 * CYCLE_TICKS;
  localparam int SETTLE = 2;
  localparam int DECIDE = 6;  // admission decision made by then
  localparam int ORDER_SLACK = 2;  // inputs taken this close together may merge in either order
  localparam int BOUNCE_SLACK = 4;
  localparam int PAUSE_SETTLE = 4;
  localparam int TIE_SLACK = 3;
  localparam int EARLY = 32;  // cycles of a stay kept for the check against charges ahead in the output
  localparam int CONTRACT_SLACK = 8;
  localparam int OUTPUT_SLACK = 16;  // an entry taken from its list may still wait this long at the output
  localparam int PASS_BOUND = 64;
  // Commit bound of doc/interface.rst, "Group parking": a lone commit applies
  // within APPLY_BOUND cycles of its record and its group going quiet, and
  // every other commit pending in that time adds APPLY_PER_COMMIT cycles.
  localparam int APPLY_BOUND = 32;
  localparam int APPLY_PER_COMMIT = 8;
  localparam int STATUS_TIMEOUT = 64;
  localparam int SETTLE_TIMEOUT = 600 + 8 * NUM_GROUPS;  // status reads of every pending group take 4 cycles each
  localparam int RESUME_BOUND = 48;
  localparam int SCRUB_BOUND = NUM_GROUPS * 1024 + 64;  // one visit per group in every sweep
  localparam int LIVE_BOUND = 64 + 8 * NUM_GROUPS;

  typedef enum int {
    SRC_DIRECT,
    SRC_RELEASED,
    SRC_PAUSED,
    SRC_BOUNCED
  } source_e;

  typedef enum int {
    MODE_DISABLED,
    MODE_ENABLED,
    MODE_UNSURE
  } mode_e;

  typedef struct {
    bit           valid;
    sched_entry_t item;
    source_e      source;
    int           key;  // edge of the first admission
    int           admit_edge;  // edge of this admission or return
    int           seq;  // per-source sequence number
    time_t        tie_low;
    mode_e        mode;
    bit           parked_sure;
    longint       min_excess;  // lowest projected excess over now + R during the stay
    longint       decide_excess;
    longint       early_excess[EARLY];  // the same in each of the first cycles of the stay
  } held_t;

  typedef struct {
    group_t  group;
    class_t  cls;
    int      admit_edge;
    int      leave_edge;
    bit      direct;  // sent by admission without parking
    charge_t charge;
  } leave_t;

  typedef struct {
    sched_entry_t item;
    int           check_edge;
    bit           has_rsp;
    logic         enable;
    logic         pending;
    bit           counted;  // looked up without a pending commit, so it holds back the switch
    time_t        tau;
    product_t     sustain;
    time_t        peak_ceil;
    spoint_t      s_point;
    time_t        eligible;
    logic         full;
    gen_t         gen;
  } pick_t;

  typedef struct {
    int      due_cycle;
    group_t  group;
    spoint_t s_point;
    time_t   eligible;
    class_t  cls;
    charge_t charge;
    logic    enabled;
    time_t   tau;
    logic    pending;
  } upd_t;

  typedef struct {
    group_t group;
    int     req_edge;
    bit     must_applied;
    bit     directed;
  } status_req_t;

  // CLOCK, RESET AND DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  cbtm_entry_if direct ();
  cbtm_entry_if released ();
  cbtm_return_if returned ();
  cbtm_calc_if activation ();
  cbtm_sched_entry_if to_sched ();
  cbtm_group_if grp ();
  cbtm_cfg_if cfg ();
  cbtm_time_if tm ();

`ifdef GROUP_MODEL
  cbtm_group_model u_group (
`else
  cbtm_group u_group (
`endif
      .clk       (clk),
      .rst_n     (rst_n),
      .direct    (direct),
      .released  (released),
      .returned  (returned),
      .activation(activation),
      .to_sched  (to_sched),
      .grp       (grp),
      .cfg       (cfg),
      .tm        (tm)
  );

  logic sys_ready;

  always_ff @(posedge clk) begin
    sys_ready <= rst_n && cfg.group_init_done;
  end

  assign cfg.sys_ready = sys_ready;

  // BENCH STATE
  int cycle = 0;
  int errors = 0;
  int last_progress = 0;
  string test_name = "group";

  // queue map and traffic
  group_t queue_group[NUM_QUEUES];
  class_t queue_class[NUM_QUEUES];
  bit queue_active[NUM_QUEUES];
  bit queue_busy[NUM_QUEUES];
  int entry_key[NUM_QUEUES];
  int offer_percent = 0;
  int long_frame_percent = 10;
  int frame_override = 0;
  // A paced class takes the direct input alone, at paced_rate entries per
  // cycle, and the released input offers the other classes.
  int paced_class = -1;
  real paced_rate = 0.0;
  real paced_credit = 0.0;

  // reference of entries held the limiter
  held_t held[NUM_QUEUES];
  int source_seq[2] = '{0, 0};
  int last_disabled_seq[2] = '{-1, -1};
  bit disable_order_check = 1'b0;  // set by the disable drain case alone

  // scheduler and dispatch stand-ins
  sched_entry_t pool[NUM_CLASSES][$];
  pick_t picks[$];
  bit stage_valid = 1'b0;
  pick_t stage;
  time_t stage_stamp;
  time_t wire_free;
  upd_t upd_line[$];
  int sched_ready_percent = 75;
  int pick_percent = 90;
  int depart_percent = 80;
  int bounce_percent = 0;
  bit freeze_picks = 1'b0;
  bit freeze_output = 1'b0;
  bit return_busy = 1'b0;
  logic [NUM_CLASSES-1:0] starve_classes = '0;  // never picked, as if higher classes of other groups took every pick

  // directed timing: held departure updates, an entry offered and a class
  // resumed in a chosen cycle
  bit upd_hold = 1'b0;
  int timer_watch = -1;  // group whose timer inserts are checked against E_p, or -1
  int timer_watch_class = 0;
  int timer_watch_inserts = 0;
  int upd_release_cycle = -1;
  int inject_cycle = -1;
  int inject_queue = -1;
  int resume_cycle = -1;
  int resume_class = 0;
  int leave_cycle[NUM_QUEUES];
  time_t leave_now[NUM_QUEUES];
  charge_t leave_charge[NUM_QUEUES];

  // group reference
  group_cfg_t cfg_active[NUM_GROUPS];
  group_cfg_t cfg_prev[NUM_GROUPS];
  group_cfg_t cfg_new[NUM_GROUPS];
  gen_t gen_active[NUM_GROUPS];
  bit pending[NUM_GROUPS];
  int record_edge[NUM_GROUPS];
  int applied_edge[NUM_GROUPS];
  bit zero_since_record[NUM_GROUPS];
  int outstanding[NUM_GROUPS];
  int zero_from[NUM_GROUPS];
  int last_zero[NUM_GROUPS];  // last cycle with no lookup of the group outstanding
  int pending_seen[NUM_GROUPS];  // last cycle at which the limiter was seen holding a commit
  int waiting_groups[NUM_GROUPS];  // groups with a commit pending at some time since the group's commit was recorded
  bit waited_with[NUM_GROUPS][NUM_GROUPS];
  int commits_applied = 0;

  // group state kept by the dispatch stand-in
  spoint_t disp_s[NUM_GROUPS];
  time_t disp_e[NUM_GROUPS];
  bit disp_full[NUM_GROUPS];

  // Upper bounds of the limiter's S_g and E_g. A commit that lowers tau
  // raises S_g by up to the difference and E_g to ceil(S_g), which the
  // stand-in's own state never sees.
  spoint_t upper_s[NUM_GROUPS];
  time_t upper_e[NUM_GROUPS];

  // A commit is applied only while no pick of its group looked up without
  // the commit pending is out, and the others go back, so the first pick
  // looked up under a new generation reads every earlier departure and the
  // commit's conversion. The stand-in then takes S_g, E_g
  // and full from that lookup, as dispatch does.
  gen_t disp_gen[NUM_GROUPS];

  // group state as written to the limiter
  spoint_t lim_s[NUM_GROUPS];
  time_t lim_e[NUM_GROUPS];
  spoint_t lim_s_prev[NUM_GROUPS];
  time_t lim_e_prev[NUM_GROUPS];
  bit lim_known[NUM_GROUPS];
  bit lim_known_prev[NUM_GROUPS];
  bit pristine[NUM_GROUPS];  // no departure update since reset, so full must still be set
  bit floor_known[NUM_GROUPS];  // lim_e holds the limiter's E_g or less
  int write_edge[NUM_GROUPS];
  longint unsigned charges[NUM_GROUPS][NUM_CLASSES];
  // state and charges before the first write of the last SETTLE window
  time_t window_e[NUM_GROUPS];
  bit window_known[NUM_GROUPS];
  bit window_single[NUM_GROUPS];  // one write in the window, so the state before it is exact
  int window_edge[NUM_GROUPS];
  longint unsigned retired[NUM_GROUPS][NUM_CLASSES];
  int eligible_since[NUM_GROUPS];
  // ceil(S_g) + tau_g of the last departure update, kept across commits
  // that leave it unchanged, for the scrubber's full flag
  bit scrub_known[NUM_GROUPS];
  time_t scrub_full_at[NUM_GROUPS];
  int scrub_checks = 0;

  // release lead and lookahead as the limiter sees them, and as requested
  longint lead = LEAD;
  longint lookahead = LOOKAHEAD;
  longint lead_request = LEAD;
  longint lookahead_request = LOOKAHEAD;

  // pause
  logic [NUM_CLASSES-1:0] pause_request = '0;
  int paused_since[NUM_CLASSES];
  int unpaused_since[NUM_CLASSES];
  bit stop_request = 1'b0;

  // commits and status
  group_commit_t commit_queue[$];
  status_req_t status_wait[$];
  status_req_t status_issue[$];
  int status_gap = 4;
  bit auto_status = 1'b1;
  bit directed_status_done = 1'b0;
  logic directed_pending;
  gen_t directed_gen;

  // statistics
  int admitted = 0;
  int left_total = 0;
  int departures = 0;
  int bounces = 0;
  int pause_returns = 0;
  int lookups = 0;
  int status_reads = 0;
  int leaves_gc[NUM_GROUPS][NUM_CLASSES];
  int departs_gc[NUM_GROUPS][NUM_CLASSES];
  charge_t last_charge_gc[NUM_GROUPS][NUM_CLASSES];
  int parked_returns = 0;
  int live_wait_max = 0;
  int resets_done = 0;
  leave_t recent_leaves[$];

  // MESSAGES
  // Each kind of error, its text with every number replaced by #, is printed
  // three times and counted after that.
  int error_kinds[string];

  task automatic fail(string msg);
    string kind;
    bit in_number;
    errors++;
    kind = "";
    in_number = 1'b0;
    for (int i = 0; i < msg.len(); i++) begin
      if (msg[i] >= "0" && msg[i] <= "9" || in_number && (msg[i] >= "a" && msg[i] <= "f")) begin
        if (!in_number) kind = {kind, "#"};
        in_number = 1'b1;
      end else begin
        kind = {kind, string'(msg[i])};
        in_number = 1'b0;
      end
    end
    if (!error_kinds.exists(kind)) error_kinds[kind] = 0;
    error_kinds[kind]++;
    if (error_kinds[kind] <= 3) $display("ERROR cycle %0d: %s", cycle, msg);
  endtask

  // +trace_group=N prints every event of group N
  int trace_group = -1;

  initial begin
    if (!$value$plusargs("trace_group=%d", trace_group)) trace_group = -1;
  end

  function automatic void trace(int g, string msg);
    if (g == trace_group) $display("TRACE cycle %0d now %0h group %0d: %s", cycle, tm.now, g, msg);
  endfunction

  function automatic string where_of(sched_entry_t item);
    return $sformatf("group %0d class %0d queue %0d", item.entry.group, item.entry.cls,
                     item.entry.queue);
  endfunction

  // ARITHMETIC
  // Written from the rules of the specification, apart from the RTL.
  function automatic longint ahead(time_t x, time_t reference);
    time_t d;
    d = x - reference;
    return longint'($signed(d));
  endfunction

  function automatic longint spoint_diff(spoint_t x, spoint_t y);
    spoint_t d;
    d = x - y;
    return $signed(d);
  endfunction

  function automatic time_t spoint_ceil(spoint_t s);
    spoint_t r;
    r = s + spoint_t'(16'hFFFF);
    return time_t'(r >> FRAC_W);
  endfunction

  function automatic time_t time_max(time_t x, time_t y);
    return ahead(x, y) >= 0 ? x : y;
  endfunction

  function automatic product_t product_of(len_t w, interval_t interval);
    return product_t'(64'(w) * 64'(interval));
  endfunction

  function automatic longint unsigned ceil_ticks(product_t p);
    return (64'(p) + 64'hFFFF) >> FRAC_W;
  endfunction

  function automatic charge_t charge_of(group_cfg_t c, len_t w);
    if (!c.enable) return '0;
    return charge_t'(ceil_ticks(product_of(w, c.sustain)));
  endfunction

  function automatic tau_t tau_of(group_cfg_t c);
    logic [127:0] p;
    p = 128'(c.burst) * 128'(c.sustain);
    return tau_t'(p >> FRAC_W);
  endfunction

  function automatic logic [LIMIT_W-1:0] limit_of(group_cfg_t c);
    logic [127:0] p;
    p = 128'(591_104) * 128'(c.sustain) + 128'(16'hFFFF);
    return LIMIT_W'(p >> FRAC_W);
  endfunction

  // Interval for a 64-byte frame (84 wire bytes) every given number of cycles
  function automatic interval_t interval_for(int cycles_per_frame);
    longint unsigned raw;
    raw = (64'(cycles_per_frame) * 5000 * 65536) / 84;
    if (raw < INTERVAL_MIN) raw = INTERVAL_MIN;
    if (raw > INTERVAL_MAX) raw = INTERVAL_MAX;
    return interval_t'(raw);
  endfunction

  function automatic group_cfg_t contract(logic enable, int cycles_per_frame, int burst_bytes,
                                         bit peak_half);
    group_cfg_t c;
    c.enable = enable;
    c.sustain = interval_for(cycles_per_frame);
    c.peak = peak_half ? c.sustain >> 1 : c.sustain;
    if (c.peak < INTERVAL_MIN) c.peak = INTERVAL_MIN;
    c.burst = burst_t'(burst_bytes);
    return c;
  endfunction

  // GROUP MODE
  function automatic mode_e mode_of(group_t g);
    if (pending[g] || cycle - applied_edge[g] <= CONTRACT_SLACK) return MODE_UNSURE;
    return cfg_active[g].enable ? MODE_ENABLED : MODE_DISABLED;
  endfunction

  function automatic time_t lim_eligible_floor(group_t g, time_t now);
    time_t e;
    if (!floor_known[g]) return now;
    e = (cycle - write_edge[g] <= SETTLE) ? lim_e_prev[g] : lim_e[g];
    return time_max(e, now);
  endfunction

  // Lower bound of the projected eligible time of an entry of class c, less
  // now + R. It counts the classes from 0 to c. Right after a write the
  // limiter may still hold the state before it, so the bound is the lower of
  // the two states, each with its own charges.
  function automatic longint park_excess(group_t g, class_t c, time_t now);
    longint unsigned q;
    longint unsigned r;
    longint new_state;
    longint old_state;
    time_t e;
    q = 0;
    r = 0;
    for (int k = 0; k <= int'(c); k++) begin
      if (!tm.class_paused[k] && cycle - unpaused_since[k] > PAUSE_SETTLE) begin
        q += charges[g][k];
        r += retired[g][k];
      end
    end
    e = floor_known[g] ? lim_e[g] : now;
    new_state = ahead(time_max(e, now), now) + longint'(q) - lead;
    if (cycle - window_edge[g] > SETTLE) return new_state;
    e = window_known[g] ? window_e[g] : now;
    old_state = ahead(time_max(e, now), now) + longint'(q) - lead;
    if (window_single[g]) old_state += longint'(r);
    return old_state < new_state ? old_state : new_state;
  endfunction

  // Upper bound of the same, with paused classes counted
  function automatic longint live_excess(group_t g, class_t c, time_t now);
    longint unsigned q;
    q = 0;
    for (int k = 0; k <= int'(c); k++) q += charges[g][k];
    if (!floor_known[g]) return longint'(q) - lead;
    return ahead(time_max(lim_e[g], now), now) + longint'(q) - lead;
  endfunction

  // RESET OF THE REFERENCE
  task automatic clear_reference();
    for (int q = 0; q < NUM_QUEUES; q++) begin
      held[q].valid = 1'b0;
      queue_busy[q] = 1'b0;
    end
    for (int c = 0; c < NUM_CLASSES; c++) begin
      pool[c].delete();
      paused_since[c] = 0;
      unpaused_since[c] = 0;
    end
    picks.delete();
    upd_line.delete();
    recent_leaves.delete();
    upd_hold = 1'b0;
    upd_release_cycle = -1;
    inject_cycle = -1;
    inject_queue = -1;
    resume_cycle = -1;
    starve_classes = '0;
    for (int q = 0; q < NUM_QUEUES; q++) leave_cycle[q] = -1;
    status_wait.delete();
    status_issue.delete();
    commit_queue.delete();
    stage_valid = 1'b0;
    return_busy = 1'b0;
    wire_free = START;
    source_seq = '{0, 0};
    last_disabled_seq = '{-1, -1};
    for (int g = 0; g < NUM_GROUPS; g++) begin
      cfg_active[g] = '0;
      cfg_prev[g] = '0;
      cfg_new[g] = '0;
      gen_active[g] = '0;
      pending[g] = 1'b0;
      record_edge[g] = -1_000_000;
      waiting_groups[g] = 0;
      waited_with[g] = '{default: 1'b0};
      applied_edge[g] = -1_000_000;
      zero_since_record[g] = 1'b1;
      outstanding[g] = 0;
      zero_from[g] = 0;
      last_zero[g] = 0;
      pending_seen[g] = -1_000_000;
      disp_s[g] = '0;
      disp_e[g] = '0;
      disp_full[g] = 1'b1;
      upper_s[g] = '0;
      upper_e[g] = '0;
      disp_gen[g] = '0;
      lim_s[g] = '0;
      lim_e[g] = '0;
      lim_s_prev[g] = '0;
      lim_e_prev[g] = '0;
      lim_known[g] = 1'b0;
      lim_known_prev[g] = 1'b0;
      pristine[g] = 1'b1;
      floor_known[g] = 1'b0;
      write_edge[g] = -1_000_000;
      window_e[g] = '0;
      window_known[g] = 1'b0;
      window_single[g] = 1'b0;
      window_edge[g] = -1_000_000;
      eligible_since[g] = -1;
      scrub_known[g] = 1'b0;
      scrub_full_at[g] = '0;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        charges[g][c] = 0;
        retired[g][c] = 0;
      end
    end
  endtask

  // ENTRIES
  function automatic entry_t make_entry(queue_t q, time_t now);
    entry_t e;
    e.queue = q;
    e.cls = queue_class[q];
    e.group = queue_group[q];
    e.gen = gen_t'($urandom);
    e.wire_len = ($urandom_range(0, 99) < long_frame_percent) ? len_t'($urandom_range(85, 1538))
        : len_t'(84);
    if (frame_override != 0) e.wire_len = len_t'(frame_override);
    e.eligible = now;
    e.due = now + time_t'($urandom_range(0, 400_000));
    e.prod_sustain = product_t'({$urandom, $urandom});
    e.prod_peak = product_t'({$urandom, $urandom});
    return e;
  endfunction

  function automatic int free_queue(int only_class = -1, int skip_class = -1);
    int candidates[$];
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (!queue_active[q] || queue_busy[q]) continue;
      if (only_class >= 0 && int'(queue_class[q]) != only_class) continue;
      if (skip_class >= 0 && int'(queue_class[q]) == skip_class) continue;
      candidates.push_back(q);
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(0, candidates.size() - 1)];
  endfunction

  task automatic admit(sched_entry_t item, source_e source, time_t now);
    queue_t q;
    group_t g;
    held_t x;
    q = item.entry.queue;
    g = item.entry.group;
    if (held[q].valid) fail($sformatf("queue %0d given in twice", q));
    x.valid = 1'b1;
    x.item = item;
    x.source = source;
    x.admit_edge = cycle;
    x.key = (source == SRC_DIRECT || source == SRC_RELEASED) ? cycle : entry_key[q];
    if (source == SRC_DIRECT || source == SRC_RELEASED) entry_key[q] = cycle;
    x.seq = 0;
    if (source == SRC_DIRECT || source == SRC_RELEASED) begin
      x.seq = source_seq[source];
      source_seq[source]++;
    end
    x.tie_low = now;
    x.mode = mode_of(g);
    x.parked_sure = (source == SRC_BOUNCED) && x.mode == MODE_ENABLED;
    x.min_excess = park_excess(g, item.entry.cls, now);
    x.decide_excess = x.min_excess;
    for (int i = 0; i < EARLY; i++) x.early_excess[i] = x.min_excess;
    held[q] = x;
    trace(g, $sformatf("in q %0d class %0d source %0d w %0d key %0d mode %0d excess %0d", q,
                       item.entry.cls, source, item.entry.wire_len, x.key, x.mode, x.min_excess));
    last_progress = cycle;
  endtask

  // TO_SCHED CHECKS
  task automatic check_leave(sched_entry_t item, time_t now);
    queue_t q;
    group_t g;
    class_t c;
    held_t x;
    mode_e mode;
    q = item.entry.queue;
    g = item.entry.group;
    c = item.entry.cls;
    if (!held[q].valid) begin
      fail($sformatf("to_sched %s was not given in, or left twice", where_of(item)));
      return;
    end
    x = held[q];
    mode = mode_of(g);
    trace(g, $sformatf("out q %0d class %0d charge %0d tie %0h source %0d key %0d min excess %0d parked %0b",
                       q, c, item.charge, item.tie, x.source, x.key, x.min_excess, x.parked_sure));

    // fields kept
    if (item.entry != x.item.entry) begin
      fail($sformatf("to_sched %s entry changed: %p, given %p", where_of(item), item.entry,
                     x.item.entry));
    end
    if (x.source == SRC_DIRECT || x.source == SRC_RELEASED) begin
      if (item.desc.valid) fail($sformatf("to_sched %s carries a descriptor it was not given",
                                          where_of(item)));
      if (ahead(item.tie, x.tie_low) < 0 ||
          ahead(item.tie, x.tie_low) > TIE_SLACK * CYCLE_TICKS) begin
        fail($sformatf("to_sched %s tie %0h, admitted at now %0h", where_of(item), item.tie,
                       x.tie_low));
      end
    end else begin
      if (item.tie != x.item.tie) fail($sformatf("to_sched %s tie %0h, returned with %0h",
                                                 where_of(item), item.tie, x.item.tie));
      if (item.desc != x.item.desc) fail($sformatf("to_sched %s descriptor changed",
                                                   where_of(item)));
    end

    // charge
    if (x.source == SRC_PAUSED) begin
      if (item.charge != x.item.charge) begin
        fail($sformatf("to_sched %s paused return charge %0d, returned with %0d", where_of(item),
                       item.charge, x.item.charge));
      end
    end else begin
      charge_t expect_active;
      bit ok;
      expect_active = charge_of(cfg_active[g], item.entry.wire_len);
      ok = item.charge == expect_active;
      if (mode == MODE_UNSURE) begin
        ok = ok || item.charge == charge_of(cfg_prev[g], item.entry.wire_len);
        ok = ok || pending[g] && item.charge == charge_of(cfg_new[g], item.entry.wire_len);
      end
      if (!ok && x.admit_edge < applied_edge[g] &&
          item.charge == charge_of(cfg_prev[g], item.entry.wire_len)) begin
        fail($sformatf("to_sched %s admitted before the commit at cycle %0d charged %0d under its admission contract, expected %0d under the contract active at its send",
                       where_of(item), applied_edge[g], item.charge, expect_active));
      end else if (!ok) begin
        fail($sformatf("to_sched %s charge %0d, expected %0d (w %0d, enable %0b)", where_of(item),
                       item.charge, expect_active, item.entry.wire_len, cfg_active[g].enable));
      end
    end

    // disabled groups pass in order of each input
    if ((x.source == SRC_DIRECT || x.source == SRC_RELEASED) && x.mode == MODE_DISABLED &&
        mode == MODE_DISABLED) begin
      if (x.seq <= last_disabled_seq[x.source]) begin
        fail($sformatf("to_sched %s of a disabled group left out of input order", where_of(item)));
      end
      last_disabled_seq[x.source] = x.seq;
    end

    if (x.source != SRC_PAUSED) begin
      // must park
      if (x.mode == MODE_ENABLED && mode == MODE_ENABLED && x.min_excess > PARK_MARGIN) begin
        fail($sformatf(
             "to_sched %s left although its group could not send it (E_p at least %0d ticks beyond now + R since it came in)",
             where_of(item), x.min_excess));
      end

      // An entry of the same list sent by admission ahead of this one counts
      // in its decision, even while it still waits in the limiter's output.
      if ((x.source == SRC_DIRECT || x.source == SRC_RELEASED) && x.mode == MODE_ENABLED &&
          mode == MODE_ENABLED && cycle - x.admit_edge < EARLY && !tm.class_paused[c] &&
          cycle - unpaused_since[c] > PAUSE_SETTLE) begin
        longint best;
        longint ahead_charge;
        best = 64'sh7FFF_FFFF_FFFF_FFFF;
        ahead_charge = 0;
        for (int off = 0; off < cycle - x.admit_edge; off++) begin
          longint extra;
          extra = 0;
          foreach (recent_leaves[i]) begin
            if (recent_leaves[i].group == g && recent_leaves[i].cls == c && recent_leaves[i].direct &&
                recent_leaves[i].admit_edge + ORDER_SLACK < x.admit_edge &&
                recent_leaves[i].leave_edge > x.admit_edge + off)
              extra += longint'(recent_leaves[i].charge);
          end
          if (x.early_excess[off] + extra < best) begin
            best = x.early_excess[off] + extra;
            ahead_charge = extra;
          end
        end
        if (ahead_charge != 0 && best > PARK_MARGIN) begin
          fail($sformatf(
               "to_sched %s left although entries of its list sent ahead of it put E_p at least %0d ticks beyond now + R (%0d ticks of their charges still in the limiter)",
               where_of(item), best, ahead_charge));
        end
      end

      // paused class stays parked
      if (tm.class_paused[c] && cycle - paused_since[c] >= OUTPUT_SLACK && x.parked_sure &&
          mode == MODE_ENABLED && x.mode == MODE_ENABLED) begin
        fail($sformatf("to_sched %s returned from its parked list while class %0d is paused",
                       where_of(item), c));
      end

      // list order within (group, class)
      for (int y = 0; y < NUM_QUEUES; y++) begin
        held_t o;
        if (y == q || !held[y].valid) continue;
        o = held[y];
        if (o.item.entry.group != g || o.item.entry.cls != c || o.source == SRC_PAUSED) continue;
        // A disabled group's entries leave their list in order, so a new
        // entry never passes one parked before the group was disabled.
        if (disable_order_check && (x.source == SRC_DIRECT || x.source == SRC_RELEASED) &&
            x.mode == MODE_DISABLED &&
            mode == MODE_DISABLED && o.mode != MODE_DISABLED && o.source != SRC_BOUNCED &&
            o.admit_edge + ORDER_SLACK < x.admit_edge) begin
          fail($sformatf("to_sched %s of a disabled group passed queue %0d, parked in its list before the group was disabled",
                         where_of(item), y));
        end
        if (o.mode != x.mode || x.mode == MODE_UNSURE) continue;
        if (x.source != SRC_BOUNCED && o.source != SRC_BOUNCED) begin
          if (o.key + ORDER_SLACK < x.key || o.source == x.source && o.key < x.key) begin
            fail($sformatf("to_sched %s overtook queue %0d of the same group and class",
                           where_of(item), y));
          end
        end else if (x.source != SRC_BOUNCED && o.source == SRC_BOUNCED && x.mode == MODE_ENABLED)
        begin
          if (x.key > o.key + ORDER_SLACK &&
              (o.admit_edge + BOUNCE_SLACK <= x.admit_edge ||
               x.parked_sure && o.admit_edge + OUTPUT_SLACK <= cycle)) begin
            fail($sformatf("to_sched %s left ahead of bounced queue %0d admitted before it",
                           where_of(item), y));
          end
        end
      end

      // pending commit holds the group
      if (pending[g] && !zero_since_record[g] && cycle - record_edge[g] > SETTLE &&
          (x.parked_sure && cycle - record_edge[g] > OUTPUT_SLACK || x.key > record_edge[g] + SETTLE))
      begin
        fail($sformatf("to_sched %s left while a commit of its group is pending", where_of(item)));
      end

      charges[g][c] += item.charge;
      if (x.parked_sure || cycle - x.admit_edge > DECIDE) parked_returns++;
    end

    leaves_gc[g][c]++;
    last_charge_gc[g][c] = item.charge;
    leave_cycle[q] = cycle;
    leave_now[q] = now;
    leave_charge[q] = item.charge;
    while (recent_leaves.size() != 0 && cycle - recent_leaves[0].leave_edge > 2 * EARLY)
      void'(recent_leaves.pop_front());
    recent_leaves.push_back('{group: g, cls: c, admit_edge: x.admit_edge, leave_edge: cycle,
                              direct: (x.source == SRC_DIRECT || x.source == SRC_RELEASED) &&
                                      !x.parked_sure && x.mode == MODE_ENABLED &&
                                      cycle - x.admit_edge <= DECIDE + OUTPUT_SLACK,
                              charge: item.charge});
    eligible_since[g] = -1;
    held[q].valid = 1'b0;
    pool[c].push_back(item);
    left_total++;
    last_progress = cycle;
  endtask

  // LOOKUP CHECKS
  task automatic observe_apply(group_t g, string how);
    // The commit was applied after the last cycle it was seen pending, so a
    // lookup must have been outstanding in none of the cycles since then.
    if (zero_since_record[g] && last_zero[g] < pending_seen[g]) begin
      fail($sformatf("group %0d commit applied (seen by %s) with lookups outstanding in every cycle since it was last seen pending at cycle %0d",
                     g, how, pending_seen[g]));
    end
    if (!zero_since_record[g]) begin
      fail($sformatf("group %0d commit applied (seen by %s) while a lookup of the group was outstanding since the commit",
                     g, how));
    end
    if (!(tau_of(cfg_active[g]) == 0 && tau_of(cfg_new[g]) == 0 && cfg_active[g].enable &&
          cfg_new[g].enable && ahead(scrub_full_at[g], tm.now) < 0))
      scrub_known[g] = 1'b0;
    if (!disp_full[g] && tau_of(cfg_active[g]) > tau_of(cfg_new[g])) begin
      upper_s[g] += spoint_t'(tau_of(cfg_active[g]) - tau_of(cfg_new[g])) << FRAC_W;
      upper_e[g] = time_max(upper_e[g], spoint_ceil(upper_s[g]));
    end
    cfg_prev[g] = cfg_active[g];
    cfg_active[g] = cfg_new[g];
    gen_active[g] = gen_active[g] + 1'b1;
    pending[g] = 1'b0;
    applied_edge[g] = cycle;
    trace(g, $sformatf("apply seen by %s, gen %0d", how, gen_active[g]));
    lim_known[g] = 1'b0;
    lim_known_prev[g] = 1'b0;
    commits_applied++;
  endtask

  task automatic check_response(inout pick_t p, input time_t now);
    group_t g;
    group_cfg_t c;
    len_t w;
    bit old_contract;
    g = p.item.entry.group;
    w = p.item.entry.wire_len;
    lookups++;
    trace(g, $sformatf("rsp q %0d enable %0b gen %0d pending %0b tau %0d sustain %0h S %0h E %0h full %0b",
                       p.item.entry.queue, grp.rsp_enable, grp.rsp_gen, grp.rsp_pending, grp.rsp_tau,
                       grp.rsp_sustain, grp.rsp_s_point, grp.rsp_eligible, grp.rsp_full));
    if (cycle - p.check_edge != RSP_EDGES) begin
      fail($sformatf("lookup of group %0d answered %0d cycles after the check, expected 3", g,
                     cycle - p.check_edge - 1));
    end

    if (pending[g] && grp.rsp_gen == gen_active[g] + 1'b1 && !grp.rsp_pending) begin
      observe_apply(g, "lookup");
    end
    old_contract = 1'b0;
    if (grp.rsp_gen == gen_active[g]) begin
      c = cfg_active[g];
    end else if (grp.rsp_gen == gen_active[g] - 1'b1 && p.check_edge <= applied_edge[g]) begin
      c = cfg_prev[g];
      old_contract = 1'b1;
    end else begin
      fail($sformatf("lookup of group %0d generation %0d, expected %0d", g, grp.rsp_gen,
                     gen_active[g]));
      c = cfg_active[g];
    end

    // contract fields
    if (grp.rsp_enable !== c.enable) fail($sformatf("lookup of group %0d enable %0b, expected %0b",
                                                  g, grp.rsp_enable, c.enable));
    if (grp.rsp_tau !== time_t'(tau_of(c)))
      fail($sformatf("lookup of group %0d tau %0d, expected %0d", g, grp.rsp_tau, tau_of(c)));
    if (grp.rsp_sustain !== product_of(w, c.sustain))
      fail($sformatf("lookup of group %0d w %0d sustain product %0h, expected %0h", g, w,
                     grp.rsp_sustain, product_of(w, c.sustain)));
    if (grp.rsp_peak_ceil !== time_t'(ceil_ticks(product_of(w, c.peak))))
      fail($sformatf("lookup of group %0d w %0d peak %0d, expected %0d", g, w, grp.rsp_peak_ceil,
                     ceil_ticks(product_of(w, c.peak))));

    // pending flag
    if (pending[g] && grp.rsp_pending === 1'b1 && p.check_edge > pending_seen[g])
      pending_seen[g] = p.check_edge;
    if (!old_contract) begin
      if (pending[g] && p.check_edge > record_edge[g] && grp.rsp_pending !== 1'b1)
        fail($sformatf("lookup of group %0d made while its commit is pending, rsp_pending 0", g));
      if (!pending[g] && p.check_edge > applied_edge[g] + 1 && record_edge[g] < applied_edge[g] &&
          grp.rsp_pending !== 1'b0)
        fail($sformatf("lookup of group %0d without a pending commit, rsp_pending 1", g));
    end

    // group state
    if (pristine[g]) begin
      if (grp.rsp_full !== 1'b1) fail($sformatf("lookup of group %0d full 0 before any departure",
                                                g));
    end else if (!pending[g] && !old_contract && cycle - applied_edge[g] > CONTRACT_SLACK) begin
      bit known;
      spoint_t s;
      time_t e;
      bit use_prev;
      use_prev = write_edge[g] == cycle - 1;
      known = lim_known[g];
      s = lim_s[g];
      e = lim_e[g];
      // A write in the response cycle itself may be missed, and the state
      // before it is unknown right after a commit.
      if (known && grp.rsp_full === 1'b0 &&
          (grp.rsp_s_point !== s || grp.rsp_eligible !== e)) begin
        if (!(use_prev && (!lim_known_prev[g] || grp.rsp_s_point === lim_s_prev[g] &&
              grp.rsp_eligible === lim_e_prev[g]))) begin
          fail($sformatf("lookup of group %0d S %0h E %0h, expected S %0h E %0h", g,
                         grp.rsp_s_point, grp.rsp_eligible, s, e));
        end
      end
      if (known && !use_prev && grp.rsp_full === 1'b1 &&
          ahead(spoint_ceil(s) + time_t'(tau_of(c)), now) > 4 * CYCLE_TICKS) begin
        fail($sformatf("lookup of group %0d full, although S + tau lies %0d ticks ahead", g,
                       ahead(spoint_ceil(s) + time_t'(tau_of(c)), now)));
      end
    end

    // scrubbed to full within a sweep
    if (c.enable && scrub_known[g] && !pristine[g] && !pending[g] && !old_contract &&
        write_edge[g] < cycle - 1 && ahead(scrub_full_at[g], now) < -longint'(SCRUB_BOUND) * CYCLE_TICKS)
    begin
      scrub_checks++;
      if (grp.rsp_full !== 1'b1)
        fail($sformatf("lookup of group %0d not full although ceil(S_g) + tau_g has been behind now for %0d cycles",
                       g, -ahead(scrub_full_at[g], now) / CYCLE_TICKS));
    end

    p.has_rsp = 1'b1;
    p.enable = grp.rsp_enable;
    p.pending = grp.rsp_pending;
    // The pick was counted by the pending flag as this bench saw it, and the
    // answer settles it for the pick made in the cycle of the record.
    if (p.counted && grp.rsp_pending === 1'b1) begin
      p.counted = 1'b0;
      outstanding[g]--;
    end else if (!p.counted && grp.rsp_pending === 1'b0) begin
      p.counted = 1'b1;
      outstanding[g]++;
    end
    p.tau = grp.rsp_tau;
    p.sustain = grp.rsp_sustain;
    p.peak_ceil = grp.rsp_peak_ceil;
    p.s_point = grp.rsp_s_point;
    p.eligible = grp.rsp_eligible;
    p.full = grp.rsp_full;
    p.gen = grp.rsp_gen;
  endtask

  // STATUS CHECKS
  task automatic check_status(status_req_t r);
    group_t g;
    logic p;
    gen_t gen;
    g = r.group;
    p = cfg.group_status_pending;
    gen = cfg.group_status_gen;
    status_reads++;
    trace(g, $sformatf("status pending %0b gen %0d asked at %0d, bench pending %0b gen %0d", p, gen,
                       r.req_edge, pending[g], gen_active[g]));
    if (r.directed) begin
      directed_pending = p;
      directed_gen = gen;
      directed_status_done = 1'b1;
    end
    if (!pending[g]) begin
      if (p !== 1'b0 || gen !== gen_active[g]) begin
        if (!(cycle - applied_edge[g] <= CONTRACT_SLACK + STATUS_TIMEOUT &&
              r.req_edge <= applied_edge[g] + 1 && p === 1'b1 && gen === gen_active[g] - 1'b1))
          fail($sformatf("GROUP_STATUS of group %0d pending %0b gen %0d, expected 0 and %0d", g, p,
                         gen, gen_active[g]));
      end
      return;
    end
    if (p === 1'b1) begin
      if (r.req_edge > pending_seen[g]) pending_seen[g] = r.req_edge;
      if (gen !== gen_active[g]) fail($sformatf(
                                      "GROUP_STATUS of group %0d pending with gen %0d, expected %0d",
                                      g, gen, gen_active[g]));
      if (r.must_applied) fail($sformatf(
                               "GROUP_STATUS of group %0d still pending %0d cycles after its commit and %0d after its last lookup closed",
                               g, r.req_edge - record_edge[g], r.req_edge - zero_from[g]));
    end else if (r.req_edge <= record_edge[g] + 1) begin
      // asked around the commit, so the answer may come before or after it
      if (gen === gen_active[g] + 1'b1) observe_apply(g, "GROUP_STATUS");
      else if (gen !== gen_active[g])
        fail($sformatf("GROUP_STATUS of group %0d gen %0d, expected %0d or %0d", g, gen,
                       gen_active[g], gen_active[g] + 1'b1));
    end else begin
      if (!zero_since_record[g]) fail($sformatf(
                                      "GROUP_STATUS of group %0d not pending while a lookup has been outstanding since the commit",
                                      g));
      if (gen !== gen_active[g] + 1'b1) fail($sformatf(
                                             "GROUP_STATUS of group %0d applied with gen %0d, expected %0d",
                                             g, gen, gen_active[g] + 1'b1));
      observe_apply(g, "GROUP_STATUS");
    end
  endtask

  // PHASE HELPERS
  // A second commit to a group whose first is not yet seen applied could
  // count once or twice, so a commit waits for that unless it replaces on purpose.
  task automatic commit_group(group_t g, group_cfg_t c, bit replace = 1'b0);
    group_commit_t gc;
    int start;
    start = cycle;
    while (!replace && (pending[g] || queued_for(g))) begin
      @(posedge clk);
      if (cycle - start > SETTLE_TIMEOUT) begin
        fail($sformatf("commit of group %0d not seen applied within %0d cycles", g, SETTLE_TIMEOUT));
        if (pending[g]) observe_apply(g, "timeout");
        start = cycle;
      end
    end
    gc.group = g;
    gc.cfg = c;
    gc.derived.tau = tau_of(c);
    gc.derived.debt_limit = limit_of(c);
    commit_queue.push_back(gc);
  endtask

  function automatic bit queued_for(group_t g);
    foreach (commit_queue[i]) if (commit_queue[i].group == g) return 1'b1;
    return 1'b0;
  endfunction

  task automatic wait_commits();
    int start;
    start = cycle;
    while (commit_queue.size() != 0 || cfg.group_commit_valid) begin
      @(posedge clk);
      if (cycle - start > 1000) begin
        fail("commit not taken within 1,000 cycles");
        return;
      end
    end
  endtask

  task automatic settle_commits();
    int start;
    bit any;
    start = cycle;
    do begin
      @(posedge clk);
      any = 1'b0;
      for (int g = 0; g < NUM_GROUPS; g++) any |= pending[g];
      if (cycle - start > SETTLE_TIMEOUT) begin
        fail($sformatf("commits not seen applied within %0d cycles", SETTLE_TIMEOUT));
        for (int g = 0; g < NUM_GROUPS; g++) if (pending[g]) observe_apply(group_t'(g), "timeout");
        return;
      end
    end while (any || commit_queue.size() != 0);
  endtask

  task automatic read_status(group_t g, output logic p, output gen_t gen);
    int start;
    directed_status_done = 1'b0;
    status_issue.push_back('{group: g, req_edge: 0, must_applied: 1'b0, directed: 1'b1});
    start = cycle;
    while (!directed_status_done) begin
      @(posedge clk);
      if (cycle - start > 2 * STATUS_TIMEOUT) begin
        fail($sformatf("directed GROUP_STATUS read of group %0d not answered", g));
        p = 1'bx;
        gen = 'x;
        return;
      end
    end
    p = directed_pending;
    gen = directed_gen;
  endtask

  function automatic int count_inside(int g);
    int n;
    n = 0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (held[q].valid && (g < 0 || held[q].item.entry.group == g)) n++;
    end
    return n;
  endfunction

  function automatic int count_class(int g, int c);
    int n;
    n = 0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (held[q].valid && held[q].item.entry.group == g && held[q].item.entry.cls == c) n++;
    end
    return n;
  endfunction

  // Wait until the group's eligible time, raised by any commit since its last
  // departure, has passed
  task automatic wait_group_eligible(group_t g);
    while (!disp_full[g] && ahead(upper_e[g], tm.now) >= 0) @(posedge clk);
    repeat (8) @(posedge clk);
  endtask

  function automatic int count_pool();
    int n;
    n = stage_valid + picks.size() + return_busy;
    for (int c = 0; c < NUM_CLASSES; c++) n += pool[c].size();
    return n;
  endfunction

  function automatic bit all_idle();
    if (count_inside(-1) != 0 || count_pool() != 0 || upd_line.size() != 0) return 1'b0;
    for (int q = 0; q < NUM_QUEUES; q++) if (queue_busy[q]) return 1'b0;
    return !direct.valid && !released.valid;
  endfunction

  task automatic drain(string what, int limit);
    int start;
    offer_percent = 0;
    start = cycle;
    while (!all_idle()) begin
      @(posedge clk);
      if (cycle - start > limit) begin
        fail($sformatf("%s: not drained after %0d cycles (%0d in the limiter, %0d in the stand-ins)",
                       what, limit, count_inside(-1), count_pool()));
        return;
      end
    end
  endtask

  // A quarter of the groups, so that each class list of a group serves several queues
  task automatic set_map_dense();
    int groups;
    groups = NUM_GROUPS >= 4 ? NUM_GROUPS / 4 : 1;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      queue_group[q] = group_t'(q % groups);
      queue_class[q] = class_t'((q / groups) % NUM_CLASSES);
      queue_active[q] = 1'b1;
    end
  endtask

  task automatic set_map_default();
    for (int q = 0; q < NUM_QUEUES; q++) begin
      queue_group[q] = group_t'(q % NUM_GROUPS);
      queue_class[q] = class_t'((q / NUM_GROUPS) % NUM_CLASSES);
      queue_active[q] = 1'b1;
    end
  endtask

  // MAIN LOOP
  // Every DUT output is sampled at the clock edge and every input is driven
  // with a nonblocking assignment, so both sides see the values of the cycle
  // that just ended.
  initial begin
    direct.valid = 1'b0;
    direct.data = '0;
    released.valid = 1'b0;
    released.data = '0;
    returned.valid = 1'b0;
    returned.data = '0;
    activation.op_valid = 1'b0;
    activation.op = '0;
    activation.res_valid = 1'b0;
    activation.res = '0;
    to_sched.ready = 1'b0;
    grp.check_valid = 1'b0;
    grp.check_group = '0;
    grp.check_wire = '0;
    grp.upd_valid = 1'b0;
    grp.upd_group = '0;
    grp.upd_s_point = '0;
    grp.upd_eligible = '0;
    grp.upd_class = '0;
    grp.upd_charge = '0;
    grp.upd_pending = 1'b0;
    cfg.global_cfg = '{
        overhead: '0,
        release_lead: RELEASE_LEAD_RESET,
        lookahead: LOOKAHEAD_RESET,
        pause_map: {3'd7, 3'd6, 3'd5, 3'd4, 3'd3, 3'd2, 3'd1, 3'd0},
        shared_limit: count_t'(NUM_DESCRIPTORS)
    };
    cfg.group_commit_valid = 1'b0;
    cfg.group_commit = '0;
    cfg.group_status_req = 1'b0;
    cfg.group_status_group = '0;
    tm.now = START;
    tm.class_paused = '0;
    tm.stop = 1'b0;
    clear_reference();
    set_map_default();
  end

  int reset_edges = 0;
  bit ready_reported = 1'b0;
  int status_gap_count = 0;
  int status_rr = 0;

  always @(posedge clk) begin
    time_t now;
    cycle <= cycle + 1;
    now = tm.now;

    if (!rst_n) begin
      reset_edges++;
      if (reset_edges > 1 && to_sched.valid === 1'b1) fail("to_sched valid in reset");
      tm.now <= START;
      direct.valid <= 1'b0;
      released.valid <= 1'b0;
      returned.valid <= 1'b0;
      grp.check_valid <= 1'b0;
      grp.upd_valid <= 1'b0;
      cfg.group_commit_valid <= 1'b0;
      cfg.group_status_req <= 1'b0;
      to_sched.ready <= 1'b0;
    end else begin
      reset_edges = 0;
      tm.now <= now + time_t'(TICKS_PER_CYCLE);

      if (!sys_ready) begin
        if (to_sched.valid === 1'b1) fail("to_sched valid during the init sweep");
        if (direct.valid && direct.ready || released.valid && released.ready)
          fail("entry taken during the init sweep");
      end

      // INPUT HANDSHAKES
      if (direct.valid && direct.ready) begin
        admit('{entry: direct.data, tie: '0, charge: '0, desc: '0}, SRC_DIRECT, now);
        admitted++;
      end
      if (released.valid && released.ready) begin
        admit('{entry: released.data, tie: '0, charge: '0, desc: '0}, SRC_RELEASED, now);
        admitted++;
      end
      if (returned.valid && returned.ready) begin
        group_t g;
        g = returned.data.item.entry.group;
        if (returned.data.bounce) begin
          charges[g][returned.data.item.entry.cls] -= returned.data.item.charge;
          admit(returned.data.item, SRC_BOUNCED, now);
        end else begin
          admit(returned.data.item, SRC_PAUSED, now);
        end
        if (!returned.data.pending) outstanding[g]--;
        return_busy = 1'b0;
      end

      // TO_SCHED
      if (to_sched.valid === 1'b1 && to_sched.ready) check_leave(to_sched.data, now);

`ifndef GROUP_MODEL
      // TIMER OF THE WATCHED GROUP
      // A timer must not be set later than E_p of the model, because the group
      // can send from then on and the timer is what asks for its pass.
      if (timer_watch >= 0 && u_group.u_timer.timer_in.valid && u_group.u_timer.timer_in.ready
          && group_t'(u_group.u_timer.timer_in.data.queue) == group_t'(timer_watch)) begin
        group_t g;
        longint unsigned q;
        time_t e_p;
        longint late;
        g = group_t'(timer_watch);
        q = 0;
        for (int k = 0; k <= timer_watch_class; k++) q += charges[g][k];
        e_p = time_max(lim_e[g], now) + time_t'(q);
        late = ahead(u_group.u_timer.timer_in.data.eligible, e_p);
        timer_watch_inserts++;
        trace(g, $sformatf("timer set at %0h, E_p of the model %0h, %0d ticks later", u_group.u_timer.timer_in.data.eligible,
                           e_p, late));
        if (!floor_known[g]) fail($sformatf("timer from the charges: E_g of group %0d unknown at the timer insert", g));
        else if (late > 0)
          fail($sformatf("timer from the charges: group %0d timer set %0d ticks (%0d cycles) after E_p at cycle %0d",
                         g, late, late / CYCLE_TICKS, cycle));
      end
`endif

      // LOOKUP RESPONSES
      if (grp.rsp_valid === 1'b1) begin
        int index;
        index = -1;
        for (int i = 0; i < picks.size(); i++) begin
          if (!picks[i].has_rsp) begin
            index = i;
            break;
          end
        end
        if (index < 0) begin
          fail("lookup response in a cycle with no lookup outstanding");
        end else begin
          pick_t answered;
          answered = picks[index];
          check_response(answered, now);
          picks[index] = answered;
        end
      end
      foreach (picks[i]) begin
        if (!picks[i].has_rsp && cycle - picks[i].check_edge > RSP_EDGES) begin
          fail($sformatf("lookup of group %0d not answered", picks[i].item.entry.group));
          picks[i].has_rsp = 1'b1;
          picks[i].enable = 1'b0;
          picks[i].pending = 1'b0;
        end
      end

      // COMMIT AND STATUS
      if (cfg.group_commit_valid && cfg.group_commit_ready) begin
        group_t g;
        g = cfg.group_commit.group;
        if (!pending[g]) begin
          zero_since_record[g] = outstanding[g] == 0;
          waiting_groups[g] = 0;
          waited_with[g] = '{default: 1'b0};
        end
        pending[g] = 1'b1;
        cfg_new[g] = cfg.group_commit.cfg;
        record_edge[g] = cycle;
        trace(g, $sformatf("commit enable %0b sustain %0h burst %0d, outstanding %0d",
                           cfg.group_commit.cfg.enable, cfg.group_commit.cfg.sustain,
                           cfg.group_commit.cfg.burst, outstanding[g]));
        void'(commit_queue.pop_front());
        last_progress = cycle;
      end
      if (sys_ready && cfg.group_init_done && cfg.group_commit_ready !== 1'b1 && !ready_reported)
      begin
        fail("group_commit_ready low after the init sweep (reported once)");
        ready_reported = 1'b1;
      end

      if (cfg.group_status_valid === 1'b1) begin
        if (status_wait.size() == 0) fail("GROUP_STATUS answer without a request");
        else check_status(status_wait.pop_front());
      end
      if (status_wait.size() != 0 && cycle - status_wait[0].req_edge > STATUS_TIMEOUT) begin
        fail($sformatf("GROUP_STATUS request for group %0d not answered within %0d cycles",
                       status_wait[0].group, STATUS_TIMEOUT));
        if (status_wait[0].directed) begin
          directed_pending = 1'bx;
          directed_gen = 'x;
          directed_status_done = 1'b1;
        end
        void'(status_wait.pop_front());
      end

      // GROUP BOOKKEEPING
      // The commit unit serves every ready group once per round, so a commit
      // may wait behind every commit recorded after it as well as before it.
      for (int g = 0; g < NUM_GROUPS; g++) begin
        if (!pending[g]) continue;
        for (int k = 0; k < NUM_GROUPS; k++) begin
          if (pending[k] && !waited_with[g][k]) begin
            waited_with[g][k] = 1'b1;
            waiting_groups[g]++;
          end
        end
      end
      for (int g = 0; g < NUM_GROUPS; g++) begin
        if (outstanding[g] == 0) begin
          zero_since_record[g] = 1'b1;
          last_zero[g] = cycle;
          if (zero_from[g] < 0) zero_from[g] = cycle;
        end else begin
          zero_from[g] = -1;
        end
      end
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (!tm.class_paused[c]) paused_since[c] = cycle + 1;
        if (tm.class_paused[c]) unpaused_since[c] = cycle + 1;
      end

      // PARKING AND LIVENESS
      begin
        longint excess[NUM_GROUPS][NUM_CLASSES];
        int waiting[NUM_GROUPS];  // highest class with an entry that must come back, or -1
        for (int g = 0; g < NUM_GROUPS; g++) begin
          for (int c = 0; c < NUM_CLASSES; c++) excess[g][c] = park_excess(group_t'(g), class_t'(c), now);
          waiting[g] = -1;
        end
        for (int q = 0; q < NUM_QUEUES; q++) begin
          group_t g;
          class_t k;
          if (!held[q].valid) continue;
          g = held[q].item.entry.group;
          k = held[q].item.entry.cls;
          if (excess[g][k] < held[q].min_excess) held[q].min_excess = excess[g][k];
          if (cycle - held[q].admit_edge < EARLY) held[q].early_excess[cycle - held[q].admit_edge] = excess[g][k];
          if (cycle - held[q].admit_edge <= DECIDE && excess[g][k] < held[q].decide_excess)
            held[q].decide_excess = excess[g][k];
          if (cycle - held[q].admit_edge == DECIDE && held[q].mode == MODE_ENABLED &&
              mode_of(g) == MODE_ENABLED && held[q].decide_excess > PARK_MARGIN &&
              held[q].source != SRC_PAUSED)
            held[q].parked_sure = 1'b1;
          if (held[q].source != SRC_PAUSED && cycle - held[q].admit_edge > DECIDE &&
              !tm.class_paused[k] && cycle - unpaused_since[k] > PAUSE_SETTLE &&
              (waiting[g] < 0 || int'(k) < waiting[g]))
            waiting[g] = int'(k);
          if ((held[q].mode == MODE_DISABLED || held[q].source == SRC_PAUSED) &&
              record_edge[g] < held[q].admit_edge &&
              cycle - held[q].admit_edge == PASS_BOUND) begin
            fail($sformatf("%s passed in %0d cycles ago and has not left (%s)",
                           where_of(held[q].item), PASS_BOUND,
                           held[q].source == SRC_PAUSED ? "paused return" : "disabled group"));
          end
        end
        for (int g = 0; g < NUM_GROUPS; g++) begin
          bit live;
          live = waiting[g] >= 0 && mode_of(group_t'(g)) == MODE_ENABLED && lim_known[g] &&
              cycle - write_edge[g] > SETTLE && tau_of(cfg_active[g]) == 0 &&
              live_excess(group_t'(g), class_t'(waiting[g]), now) <= -LIVE_MARGIN;
          if (!live) begin
            eligible_since[g] = -1;
          end else if (eligible_since[g] < 0) begin
            eligible_since[g] = cycle;
          end else begin
            if (cycle - eligible_since[g] > live_wait_max) live_wait_max = cycle - eligible_since[g];
            if (cycle - eligible_since[g] == LIVE_BOUND) begin
              fail($sformatf(
                   "group %0d eligible for %0d cycles with parked entries in unpaused classes and nothing returned",
                   g, LIVE_BOUND));
            end
          end
        end
      end

      // DISPATCH STAND-IN: DEPARTURE
      if (stage_valid && !freeze_output && $urandom_range(0, 99) < depart_percent) begin
        group_t g;
        time_t a;
        upd_t u;
        g = stage.item.entry.group;
        a = time_max(stage_stamp, now);
        wire_free = a + time_t'(64 * int'(stage.item.entry.wire_len));
        if (stage.enable) begin
          spoint_t base;
          spoint_t restart;
          restart = {a, 16'h0} - {time_t'(stage.tau), 16'h0};
          base = (disp_full[g] || spoint_diff(restart, disp_s[g]) > 0) ? restart : disp_s[g];
          disp_s[g] = base + spoint_t'(stage.sustain);
          disp_e[g] = time_max(a + stage.peak_ceil, spoint_ceil(disp_s[g]));
          disp_full[g] = 1'b0;
          upper_s[g] = disp_s[g];
          upper_e[g] = disp_e[g];
        end
        // A disabled group's state is not updated, so its update writes back
        // what the lookup read.
        u.due_cycle = cycle + UPD_DELAY;
        u.group = g;
        u.s_point = stage.enable ? disp_s[g] : stage.s_point;
        u.eligible = stage.enable ? disp_e[g] : stage.eligible;
        u.cls = stage.item.entry.cls;
        u.charge = stage.item.charge;
        u.enabled = stage.enable;
        u.tau = stage.tau;
        u.pending = stage.pending;
        upd_line.push_back(u);
        stage_valid = 1'b0;
        departures++;
        departs_gc[g][stage.item.entry.cls]++;
        queue_busy[stage.item.entry.queue] = 1'b0;
        last_progress = cycle;
      end

      // DISPATCH STAND-IN: UPDATE WRITE
      grp.upd_valid <= 1'b0;
      if (upd_release_cycle >= 0 && cycle >= upd_release_cycle) begin
        upd_hold = 1'b0;
        upd_release_cycle = -1;
      end
      if (!upd_hold && upd_line.size() != 0 && upd_line[0].due_cycle <= cycle) begin
        upd_t u;
        u = upd_line.pop_front();
        grp.upd_valid <= 1'b1;
        grp.upd_group <= u.group;
        grp.upd_s_point <= u.s_point;
        grp.upd_eligible <= u.eligible;
        grp.upd_class <= u.cls;
        grp.upd_charge <= u.charge;
        grp.upd_pending <= u.pending;
        trace(u.group, $sformatf("upd class %0d charge %0d S %0h E %0h enabled %0b", u.cls, u.charge,
                                 u.s_point, u.eligible, u.enabled));
        if (cycle - window_edge[u.group] > SETTLE) begin
          window_e[u.group] = lim_e[u.group];
          window_known[u.group] = floor_known[u.group];
          window_single[u.group] = 1'b1;
          for (int c = 0; c < NUM_CLASSES; c++) retired[u.group][c] = 0;
        end else begin
          window_single[u.group] = 1'b0;
        end
        window_edge[u.group] = cycle;
        retired[u.group][u.cls] += u.charge;
        charges[u.group][u.cls] -= u.charge;
        if (u.enabled) begin
          lim_s_prev[u.group] = lim_s[u.group];
          lim_e_prev[u.group] = lim_e[u.group];
          lim_known_prev[u.group] = lim_known[u.group];
          lim_s[u.group] = u.s_point;
          lim_e[u.group] = u.eligible;
          lim_known[u.group] = 1'b1;
          floor_known[u.group] = 1'b1;
          scrub_known[u.group] = 1'b1;
          scrub_full_at[u.group] = spoint_ceil(u.s_point) + u.tau;
          write_edge[u.group] = cycle;
        end
        pristine[u.group] = 1'b0;
        if (!u.pending) outstanding[u.group]--;
      end

      // DISPATCH STAND-IN: LOAD
      if (!stage_valid && !freeze_output && !tm.stop && !return_busy && picks.size() != 0 &&
          picks[0].has_rsp) begin
        pick_t p;
        group_t g;
        bit bounce;
        bit paused_return;
        p = picks.pop_front();
        g = p.item.entry.group;
        if (p.gen != disp_gen[g]) begin
          disp_s[g] = p.s_point;
          disp_e[g] = p.eligible;
          disp_full[g] = p.full;
          disp_gen[g] = p.gen;
          upper_s[g] = p.s_point;
          upper_e[g] = p.full ? now : p.eligible;
        end
        paused_return = tm.class_paused[p.item.entry.cls];
        bounce = p.pending ||
            p.enable && !disp_full[g] && ahead(disp_e[g], now) > lookahead ||
            p.enable && $urandom_range(0, 99) < bounce_percent;
        if (paused_return || bounce) begin
          return_t r;
          r.item = p.item;
          r.bounce = !paused_return;
          r.pending = p.pending;
          r.group_eligible = disp_full[g] ? now : disp_e[g];  // a full group counts as E_g = now
          returned.valid <= 1'b1;
          returned.data <= r;
          trace(g, $sformatf("return q %0d bounce %0b E_g %0h", p.item.entry.queue, r.bounce,
                             r.group_eligible));
          return_busy = 1'b1;
          if (paused_return) pause_returns++;
          else bounces++;
        end else begin
          stage = p;
          stage_valid = 1'b1;
          stage_stamp = time_max(wire_free, now);
          if (p.enable && !disp_full[g]) stage_stamp = time_max(stage_stamp, disp_e[g]);
        end
      end
      if (!return_busy) returned.valid <= 1'b0;

      // DISPATCH STAND-IN: PICK
      grp.check_valid <= 1'b0;
      if (!freeze_picks && picks.size() < PICK_DEPTH &&
          $urandom_range(0, 99) < pick_percent) begin
        longint projected;
        projected = ahead(time_max(wire_free, now), now);
        foreach (picks[i]) projected += 64 * longint'(picks[i].item.entry.wire_len);
        if (stage_valid) projected += 64 * longint'(stage.item.entry.wire_len);
        if (projected <= lookahead) begin
          for (int c = 0; c < NUM_CLASSES; c++) begin
            int best;
            if (tm.class_paused[c] || starve_classes[c] || pool[c].size() == 0) continue;
            best = 0;
            for (int i = 1; i < pool[c].size(); i++) begin
              longint d;
              d = longint'($signed(pool[c][i].entry.due - pool[c][best].entry.due));
              if (d < 0 ||
                  d == 0 && longint'($signed(pool[c][i].tie - pool[c][best].tie)) < 0)
                best = i;
            end
            begin
              pick_t p;
              p.item = pool[c][best];
              pool[c].delete(best);
              if (!p.item.desc.valid) begin
                p.item.desc.valid = 1'b1;
                p.item.desc.rsp.queue = p.item.entry.queue;
                p.item.desc.rsp.handle = $urandom;
                p.item.desc.rsp.len = p.item.entry.wire_len - len_t'(WIRE_EXTRA);
                p.item.desc.rsp.last = 1'b1;
                p.item.desc.rsp.next_len = '0;
              end
              p.check_edge = cycle;
              p.has_rsp = 1'b0;
              p.counted = !pending[p.item.entry.group];
              picks.push_back(p);
              if (p.counted) outstanding[p.item.entry.group]++;
              trace(p.item.entry.group, $sformatf("check q %0d w %0d", p.item.entry.queue,
                                                  p.item.entry.wire_len));
              grp.check_valid <= 1'b1;
              grp.check_group <= p.item.entry.group;
              grp.check_wire <= p.item.entry.wire_len;
            end
            break;
          end
        end
      end

      // SCHEDULER STAND-IN
      to_sched.ready <= $urandom_range(0, 99) < sched_ready_percent;

      // SOURCES
      if (direct.valid && direct.ready) direct.valid <= 1'b0;
      if (released.valid && released.ready) released.valid <= 1'b0;
      if (sys_ready && inject_cycle >= 0 && cycle >= inject_cycle &&
          !(direct.valid && !direct.ready)) begin
        queue_busy[inject_queue] = 1'b1;
        direct.valid <= 1'b1;
        direct.data <= make_entry(queue_t'(inject_queue), now);
        inject_cycle = -1;
      end else if (sys_ready && paced_class >= 0) begin
        if (paced_credit < 1.0) paced_credit += paced_rate;
        if (!(direct.valid && !direct.ready) && paced_credit >= 1.0) begin
          int q;
          q = free_queue(paced_class, -1);
          if (q >= 0) begin
            queue_busy[q] = 1'b1;
            direct.valid <= 1'b1;
            direct.data <= make_entry(queue_t'(q), now);
            paced_credit -= 1.0;
          end
        end
        if (!(released.valid && !released.ready) && $urandom_range(0, 99) < offer_percent) begin
          int q;
          q = free_queue(-1, paced_class);
          if (q >= 0) begin
            queue_busy[q] = 1'b1;
            released.valid <= 1'b1;
            released.data <= make_entry(queue_t'(q), now);
          end
        end
      end else if (sys_ready) begin
        if (!(direct.valid && !direct.ready) && $urandom_range(0, 99) < offer_percent) begin
          int q;
          q = free_queue();
          if (q >= 0) begin
            queue_busy[q] = 1'b1;
            direct.valid <= 1'b1;
            direct.data <= make_entry(queue_t'(q), now);
          end
        end
        if (!(released.valid && !released.ready) && $urandom_range(0, 99) < offer_percent) begin
          int q;
          q = free_queue();
          if (q >= 0) begin
            queue_busy[q] = 1'b1;
            released.valid <= 1'b1;
            released.data <= make_entry(queue_t'(q), now);
          end
        end
      end

      // COMMIT DRIVER
      if (cfg.group_commit_valid && cfg.group_commit_ready) cfg.group_commit_valid <= 1'b0;
      if (sys_ready && commit_queue.size() != 0 &&
          !(cfg.group_commit_valid && !cfg.group_commit_ready)) begin
        cfg.group_commit_valid <= 1'b1;
        cfg.group_commit <= commit_queue[0];
      end else if (cfg.group_commit_valid && cfg.group_commit_ready) begin
        cfg.group_commit_valid <= 1'b0;
      end

      // STATUS DRIVER
      cfg.group_status_req <= 1'b0;
      status_gap_count++;
      if (sys_ready && (status_issue.size() != 0 || auto_status && status_gap_count >= status_gap))
      begin
        status_req_t r;
        if (status_issue.size() != 0) begin
          r = status_issue.pop_front();
        end else begin
          int g;
          g = -1;
          for (int i = 0; i < NUM_GROUPS; i++) begin
            int k;
            k = (status_rr + i) % NUM_GROUPS;
            if (pending[k]) begin
              g = k;
              break;
            end
          end
          if (g < 0) g = $urandom_range(0, NUM_GROUPS - 1);
          status_rr = (g + 1) % NUM_GROUPS;
          r.group = group_t'(g);
          r.directed = 1'b0;
        end
        status_gap_count = 0;
        r.req_edge = cycle;
        begin
          int waiting_commits;
          int bound;
          waiting_commits = 0;
          for (int k = 0; k < NUM_GROUPS; k++) waiting_commits += pending[k];
          if (waiting_groups[r.group] > waiting_commits) waiting_commits = waiting_groups[r.group];
          bound = APPLY_BOUND + APPLY_PER_COMMIT * (waiting_commits - 1);
          r.must_applied = pending[r.group] && zero_from[r.group] >= 0 &&
              cycle - zero_from[r.group] > bound && cycle - record_edge[r.group] > bound;
        end
        status_wait.push_back(r);
        cfg.group_status_req <= 1'b1;
        cfg.group_status_group <= r.group;
      end

      // PAUSE AND STOP
      if (resume_cycle >= 0 && cycle >= resume_cycle) begin
        pause_request[resume_class] = 1'b0;
        resume_cycle = -1;
      end
      tm.class_paused <= pause_request;
      tm.stop <= stop_request;

      // RELEASE LEAD AND LOOKAHEAD
      cfg.global_cfg.release_lead <= LEAD_W'(lead_request);
      cfg.global_cfg.lookahead <= LEAD_W'(lookahead_request);
      lead = lead_request;
      lookahead = lookahead_request;

      // WATCHDOG
      if (all_idle()) last_progress = cycle;
      if (cycle - last_progress > STALL_CYCLES) begin
        fail($sformatf("watchdog: nothing moved for %0d cycles with %0d entries in the limiter",
                       STALL_CYCLES, count_inside(-1)));
        last_progress = cycle;
      end
    end
  end

  initial begin
    #(2 * WATCHDOG_CYCLES);
    $display("FAIL %s: watchdog after %0d cycles, %0d errors", test_name, WATCHDOG_CYCLES, errors);
    $fatal(1, "watchdog");
  end

  // RESET
  task automatic do_reset(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    #0;
    clear_reference();
    pause_request = '0;
    stop_request = 1'b0;
    freeze_picks = 1'b0;
    freeze_output = 1'b0;
    lead_request = LEAD;
    lookahead_request = LOOKAHEAD;
    @(negedge clk);
    rst_n = 1'b1;
    wait (sys_ready);
    @(posedge clk);
  endtask

  // PHASES
  task automatic phase_first_access();
    logic p;
    gen_t gen;
    // entry, commit and status read in the first cycle after the sweep
    offer_percent = 100;
    commit_group(group_t'(NUM_GROUPS - 1), contract(1'b1, 20, 0, 1'b0));
    status_issue.push_back('{group: group_t'(0), req_edge: 0, must_applied: 1'b0, directed: 1'b0});
    repeat (2) @(posedge clk);
    offer_percent = 0;
    read_status(group_t'(0), p, gen);
    if (p !== 1'b0 || gen !== 0) fail($sformatf("GROUP_STATUS after reset pending %0b gen %0d", p, gen));
    settle_commits();
    drain("first access", 2000);
    commit_group(group_t'(NUM_GROUPS - 1), '0);
    settle_commits();
    repeat (20) @(posedge clk);
  endtask

  task automatic phase_disabled();
    offer_percent = 60;
    repeat (1500) @(posedge clk);
    drain("disabled groups", 2000);
  endtask

  task automatic phase_random(int cycles);
    // contracts: fast, over rate, bursty, peak below sustain
    for (int g = 0; g < NUM_GROUPS; g++) begin
      case (g % 4)
        0: commit_group(group_t'(g), contract(1'b1, 2, 0, 1'b0));
        1: commit_group(group_t'(g), contract(1'b1, 40 + 4 * (g % 13), 0, 1'b0));
        2: commit_group(group_t'(g), contract(1'b1, 15, 0, 1'b1));
        default: commit_group(group_t'(g), contract(1'b1, 30, 4000 + 100 * g, 1'b0));
      endcase
    end
    settle_commits();
    repeat (40) @(posedge clk);
    set_map_dense();
    offer_percent = 50;
    bounce_percent = 3;
    for (int t = 0; t < cycles; t += 100) begin
      repeat (100) @(posedge clk);
      if ($urandom_range(0, 9) == 0) pause_request[$urandom_range(0, NUM_CLASSES - 1)] ^= 1'b1;
      if ($urandom_range(0, 29) == 0) stop_request = !stop_request;
      if ($urandom_range(0, 3) == 0) begin
        group_t g;
        g = group_t'($urandom_range(0, NUM_GROUPS - 1));
        if (!pending[g] && !queued_for(g))
          commit_group(g, contract($urandom_range(0, 7) != 0, $urandom_range(2, 80),
                                   $urandom_range(0, 1) ? 0 : $urandom_range(0, 20000),
                                   $urandom_range(0, 1)));
      end
    end
    pause_request = '0;
    stop_request = 1'b0;
    bounce_percent = 0;
    offer_percent = 0;
    for (int g = 0; g < NUM_GROUPS; g++) commit_group(group_t'(g), '0);
    settle_commits();
    drain("random traffic", 20_000);
    set_map_default();
  endtask

  // A long class 0 frame in the heap parks the entries of class 1. With both
  // classes paused, class 2 must drain past the frame's charge while class 1
  // stays parked, and class 1 must get a head back soon after its resume.
  task automatic phase_paused_class();
    group_t g;
    int left_before;
    int departures_before;
    g = group_t'(1 % NUM_GROUPS);
    for (int q = 0; q < NUM_QUEUES; q++) queue_active[q] = 1'b0;
    for (int k = 0; k < 16 && k < NUM_QUEUES; k++) begin
      queue_group[k] = g;
      queue_class[k] = class_t'(k < 8 ? 1 % NUM_CLASSES : 2 % NUM_CLASSES);
    end
    commit_group(g, contract(1'b1, 10, 0, 1'b0));
    settle_commits();
    wait_group_eligible(g);

    // the class 0 frame, whose charge alone exceeds R
    freeze_picks = 1'b1;
    queue_group[16] = g;
    queue_class[16] = class_t'(0);
    queue_active[16] = 1'b1;
    frame_override = 1538;
    offer_percent = 100;
    repeat (4) @(posedge clk);
    offer_percent = 0;
    queue_active[16] = 1'b0;
    repeat (8) @(posedge clk);
    frame_override = 0;
    if (pool[0].size() != 1) fail("paused class: the long class 0 frame did not reach the scheduler");

    // class 1 parks behind it
    for (int k = 0; k < 8; k++) queue_active[k] = 1'b1;
    offer_percent = 100;
    repeat (20) @(posedge clk);
    offer_percent = 0;
    for (int k = 0; k < 8; k++) queue_active[k] = 1'b0;
    repeat (8) @(posedge clk);
    if (pool[1 % NUM_CLASSES].size() != 0)
      fail("paused class: a class 1 entry reached the scheduler while the class 0 frame held the group");
    pause_request[1 % NUM_CLASSES] = 1'b1;
    pause_request[0] = 1'b1;
    repeat (8) @(posedge clk);
    freeze_picks = 1'b0;

    // class 2 must drain while class 1 stays parked
    for (int k = 8; k < 16; k++) queue_active[k] = 1'b1;
    offer_percent = 100;
    repeat (20) @(posedge clk);
    offer_percent = 0;
    for (int k = 8; k < 16; k++) queue_active[k] = 1'b0;
    begin
      int start;
      bit busy;
      start = cycle;
      do begin
        @(posedge clk);
        busy = 1'b0;
        for (int q = 8; q < 16; q++) busy |= queue_busy[q];
      end while (busy && cycle - start < 4000);
      if (busy) fail("paused class: class 2 did not drain within 4,000 cycles while classes 0 and 1 were paused");
    end
    if (count_class(g, 1 % NUM_CLASSES) != 8)
      fail($sformatf("paused class: %0d class 1 entries parked, expected 8", count_class(g, 1 % NUM_CLASSES)));

    // resume with dispatch frozen: the head must come back without a departure
    freeze_picks = 1'b1;
    freeze_output = 1'b1;
    repeat (300) @(posedge clk);
    left_before = leaves_gc[g][1 % NUM_CLASSES];
    departures_before = departures;
    pause_request[1 % NUM_CLASSES] = 1'b0;
    repeat (RESUME_BOUND) @(posedge clk);
    if (leaves_gc[g][1 % NUM_CLASSES] == left_before)
      fail($sformatf("paused class: group %0d class 1 got no parked head back within %0d cycles of its resume",
                     g, RESUME_BOUND));
    if (departures != departures_before) fail("paused class: a departure happened while frozen");
    freeze_picks = 1'b0;
    freeze_output = 1'b0;
    pause_request = '0;
    drain("paused class", 20_000);
    commit_group(g, '0);
    settle_commits();
    set_map_default();
  endtask

  // Pending commit with a pick outstanding, a replaced commit, then a disable with parked entries
  task automatic phase_pending();
    group_t g;
    logic p;
    gen_t gen0;
    gen_t gen;
    int start;
    int inside_at_disable;
    g = group_t'(2 % NUM_GROUPS);
    for (int q = 0; q < NUM_QUEUES; q++) queue_active[q] = 1'b0;
    for (int k = 0; k < 32 && k < NUM_QUEUES; k++) begin
      queue_group[k] = g;
      queue_class[k] = class_t'(k < 16 ? 1 : 2);
    end
    commit_group(g, contract(1'b1, 10, 0, 1'b0));
    settle_commits();
    wait_group_eligible(g);
    read_status(g, p, gen0);

    // hold the first command in the output stage
    freeze_output = 1'b1;
    freeze_picks = 1'b1;
    for (int k = 0; k < 20; k++) queue_active[k] = 1'b1;
    offer_percent = 100;
    repeat (16) @(posedge clk);
    offer_percent = 0;
    freeze_picks = 1'b0;
    start = cycle;
    while (picks.size() == 0 && cycle - start < 200) @(posedge clk);
    freeze_picks = 1'b1;
    repeat (8) @(posedge clk);
    if (picks.size() == 0) fail("pending: no pick of the group to hold");

    // commit while the pick is outstanding
    commit_group(g, contract(1'b1, 20, 0, 1'b0), 1'b1);
    wait_commits();
    freeze_picks = 1'b0;
    repeat (60) @(posedge clk);
    read_status(g, p, gen);
    if (p !== 1'b1 || gen !== gen0)
      fail($sformatf("pending: GROUP_STATUS pending %0b gen %0d with a pick outstanding, expected 1 and %0d",
                     p, gen, gen0));
    commit_group(g, contract(1'b1, 25, 0, 1'b0), 1'b1);
    wait_commits();
    offer_percent = 100;
    for (int k = 0; k < 32; k++) queue_active[k] = 1'b1;
    repeat (40) @(posedge clk);
    offer_percent = 0;
    read_status(g, p, gen);
    if (p !== 1'b1 || gen !== gen0)
      fail($sformatf("pending: GROUP_STATUS pending %0b gen %0d after the replacing commit, expected 1 and %0d",
                     p, gen, gen0));

    // release the held pick, the commit applies once the bounces are back
    freeze_output = 1'b0;
    repeat (APPLY_BOUND + 40) @(posedge clk);
    read_status(g, p, gen);
    if (p !== 1'b0 || gen !== gen0 + 8'd1)
      fail($sformatf("pending: GROUP_STATUS pending %0b gen %0d after the group went quiet, expected 0 and %0d",
                     p, gen, gen0 + 8'd1));

    // disable with parked entries
    freeze_picks = 1'b1;
    repeat (60) @(posedge clk);
    inside_at_disable = count_inside(g);
    if (inside_at_disable == 0) fail("pending: no entry parked before the disable");
    commit_group(g, contract(1'b0, 25, 0, 1'b0));
    wait_commits();
    start = cycle;
    while (count_inside(g) != 0 && cycle - start < 64 + 4 * inside_at_disable) @(posedge clk);
    if (count_inside(g) != 0)
      fail($sformatf("pending: %0d of %0d parked entries still in the limiter %0d cycles after the disable",
                     count_inside(g), inside_at_disable, cycle - start));
    for (int c = 1; c <= 2; c++) if (leaves_gc[g][c] != 0 && last_charge_gc[g][c] != 0)
      fail($sformatf("pending: drained entry of class %0d charged %0d", c, last_charge_gc[g][c]));
    freeze_picks = 1'b0;
    drain("pending", 20_000);
    set_map_default();
  endtask

  // Picks bounced at the load go ahead of the entries parked after them
  task automatic phase_bounce();
    group_t g;
    int start;
    int bounces_before;
    g = group_t'(3 % NUM_GROUPS);
    for (int q = 0; q < NUM_QUEUES; q++) queue_active[q] = 1'b0;
    for (int k = 0; k < 12; k++) begin
      queue_group[k] = g;
      queue_class[k] = class_t'(1);
    end
    commit_group(g, contract(1'b1, 10, 0, 1'b0));
    settle_commits();
    wait_group_eligible(g);
    freeze_picks = 1'b1;
    freeze_output = 1'b1;
    for (int k = 0; k < 12; k++) queue_active[k] = 1'b1;
    offer_percent = 100;
    repeat (12) @(posedge clk);
    offer_percent = 0;
    for (int k = 0; k < 12; k++) queue_active[k] = 1'b0;
    // Admission can take more than the twelve cycles of offers, so the picks
    // start once the first entries have reached the heap.
    start = cycle;
    while (pool[1].size() == 0 && cycle - start < 200) @(posedge clk);
    freeze_picks = 1'b0;
    start = cycle;
    while (pool[1].size() != 0 && cycle - start < 200) @(posedge clk);
    freeze_picks = 1'b1;
    if (count_inside(g) == 0) fail("bounce: nothing parked behind the picks");
    bounces_before = bounces;
    bounce_percent = 100;
    freeze_output = 1'b0;
    start = cycle;
    while (picks.size() != 0 && cycle - start < 200) @(posedge clk);
    bounce_percent = 0;
    if (bounces == bounces_before) fail("bounce: no pick bounced");
    freeze_picks = 1'b0;
    drain("bounce", 20_000);
    commit_group(g, '0);
    settle_commits();
    set_map_default();
  endtask

  // Every group over its rate at once
  task automatic phase_overload();
    int left_start;
    int returns_start;
    int departures_start;
    int window;
    real rate;
    set_map_default();
    for (int g = 0; g < NUM_GROUPS; g++) begin
      commit_group(group_t'(g), contract(1'b1, NUM_GROUPS + NUM_GROUPS / 8, 0, 1'b0));
    end
    settle_commits();
    repeat (40) @(posedge clk);
    long_frame_percent = 0;
    sched_ready_percent = 90;
    depart_percent = 100;
    pick_percent = 100;
    offer_percent = 100;
    repeat (3000) @(posedge clk);
    window = 5000;
    left_start = left_total;
    returns_start = parked_returns;
    departures_start = departures;
    repeat (window) @(posedge clk);
    rate = real'(parked_returns - returns_start) / real'(window);
    $display("overload: %0d groups over rate, %0d returns from parking, %0d entries to the scheduler, %0d departures in %0d cycles, %0.3f returns per cycle",
             NUM_GROUPS, parked_returns - returns_start, left_total - left_start,
             departures - departures_start, window, rate);
    if (parked_returns - returns_start == 0) fail("overload: no parked entry returned");
    offer_percent = 0;
    long_frame_percent = 10;
    sched_ready_percent = 75;
    depart_percent = 80;
    pick_percent = 90;
    for (int g = 0; g < NUM_GROUPS; g++) commit_group(group_t'(g), '0);
    settle_commits();
    drain("overload", 20_000);
  endtask

  // A starved class 1 whose charges exceed R must not hold back class 0
  task automatic phase_starved_class();
    group_t g;
    int before_count;
    int start;
    g = group_t'(4 % NUM_GROUPS);
    for (int q = 0; q < NUM_QUEUES; q++) queue_active[q] = 1'b0;
    for (int k = 0; k < 16; k++) begin
      queue_group[k] = g;
      queue_class[k] = class_t'(k < 8 ? 1 : 0);
    end
    commit_group(g, contract(1'b1, 10, 0, 1'b0));
    settle_commits();
    wait_group_eligible(g);
    frame_override = 84;
    starve_classes[1] = 1'b1;
    for (int k = 0; k < 8; k++) queue_active[k] = 1'b1;
    offer_percent = 100;
    repeat (12) @(posedge clk);
    offer_percent = 0;
    for (int k = 0; k < 8; k++) queue_active[k] = 1'b0;
    repeat (DECIDE + 16) @(posedge clk);
    if (charges[g][1] <= LEAD)
      fail($sformatf("starved class: class 1 of group %0d holds only %0d ticks of charges in the heap",
                     g, charges[g][1]));
    before_count = leaves_gc[g][0];
    for (int k = 8; k < 16; k++) queue_active[k] = 1'b1;
    offer_percent = 100;
    repeat (12) @(posedge clk);
    offer_percent = 0;
    for (int k = 8; k < 16; k++) queue_active[k] = 1'b0;
    start = cycle;
    while (leaves_gc[g][0] - before_count < 3 && cycle - start < 64) @(posedge clk);
    if (leaves_gc[g][0] - before_count < 3)
      fail($sformatf("starved class: class 0 of group %0d sent %0d entries in 64 cycles while a starved class 1 held %0d ticks of charges",
                     g, leaves_gc[g][0] - before_count, charges[g][1]));
    starve_classes = '0;
    frame_override = 0;
    drain("starved class", 20_000);
    commit_group(g, '0);
    settle_commits();
    set_map_default();
  endtask

  // Class 0 of a 150 Gb/s group asks for part of its rate in 64-byte frames
  // and keeps parking behind its own older entries, while class 1 stays
  // backlogged. Class 1 must get the rest of the group's rate, because its
  // projection counts only the class 0 charges in flight.
  task automatic phase_class_share(real class0_gbps);
    localparam real GBPS_PER_BYTE_TICK = 12_800.0;  // 8 bits a byte, 0.625 ps a tick
    localparam real WIRE_BYTES = 84.0;
    localparam int WARMUP = 6000;
    localparam int WINDOW = 12_000;
    group_t g;
    group_cfg_t c;
    int first[2];
    real rate[2];
    real group_rate;
    g = group_t'(6 % NUM_GROUPS);
    for (int q = 0; q < NUM_QUEUES; q++) queue_active[q] = 1'b0;
    for (int k = 0; k < 64; k++) begin
      queue_group[k] = g;
      queue_class[k] = class_t'(k % 2);
    end
    c.enable = 1'b1;
    c.sustain = interval_t'(longint'(GBPS_PER_BYTE_TICK / 150.0 * 65536.0));
    c.peak = INTERVAL_MIN;
    c.burst = burst_t'(20_000);
    group_rate = 65536.0 / real'(c.sustain) * GBPS_PER_BYTE_TICK;
    commit_group(g, c);
    settle_commits();
    wait_group_eligible(g);

    // class 0 paced on the direct input, class 1 offered whenever a queue is free
    frame_override = int'(WIRE_BYTES);
    sched_ready_percent = 100;
    void'($value$plusargs("share_ready=%d", sched_ready_percent));  // a slower scheduler port
    depart_percent = 100;
    pick_percent = 100;
    for (int k = 0; k < 64; k++) queue_active[k] = 1'b1;
    paced_class = 0;
    paced_rate = class0_gbps / GBPS_PER_BYTE_TICK / WIRE_BYTES * real'(CYCLE_TICKS);
    paced_credit = 0.0;
    offer_percent = 100;
    repeat (WARMUP) @(posedge clk);
    for (int k = 0; k < 2; k++) first[k] = departs_gc[g][k];
    repeat (WINDOW) @(posedge clk);
    for (int k = 0; k < 2; k++) begin
      rate[k] = real'(departs_gc[g][k] - first[k]) * WIRE_BYTES / real'(WINDOW * CYCLE_TICKS) *
          GBPS_PER_BYTE_TICK;
    end
    $display("class share: group %0d at %0.3f Gb/s, class 0 offered %0.3f Gb/s, class 0 %0.3f Gb/s, class 1 %0.3f Gb/s over %0d cycles",
             g, group_rate, class0_gbps, rate[0], rate[1], WINDOW);

    // 99 % of a rate is the share used by the parking tests
    if (rate[0] < 0.99 * class0_gbps)
      fail($sformatf("class share: class 0 of group %0d got %0.3f Gb/s of the %0.3f Gb/s it asked for",
                     g, rate[0], class0_gbps));
    if (rate[0] + rate[1] < 0.99 * group_rate)
      fail($sformatf("class share: class 1 of group %0d got %0.3f Gb/s beside %0.3f Gb/s of class 0, so the group delivered %0.3f of its %0.3f Gb/s",
                     g, rate[1], rate[0], rate[0] + rate[1], group_rate));

    paced_class = -1;
    offer_percent = 0;
    frame_override = 0;
    sched_ready_percent = 75;
    depart_percent = 80;
    pick_percent = 90;
    drain("class share", 20_000);
    commit_group(g, '0);
    settle_commits();
    set_map_default();
  endtask

  // A slow group holds parked entries in two classes while its queues stay
  // backlogged, and is then disabled. No new entry of the group may pass an
  // entry parked before the switch (checked at every leave), and the lists
  // must drain at the rate of the return path, not of the old contract.
  task automatic phase_disable_drain();
    localparam int QUEUES = 48;
    localparam int CYCLES_PER_FRAME = 40;
    group_t g;
    int parked;
    int switch_edge;
    int start;
    g = group_t'(5 % NUM_GROUPS);
    disable_order_check = 1'b1;
    for (int q = 0; q < NUM_QUEUES; q++) queue_active[q] = 1'b0;
    for (int k = 0; k < QUEUES; k++) begin
      queue_group[k] = g;
      queue_class[k] = class_t'(k % 2);
    end
    commit_group(g, contract(1'b1, CYCLES_PER_FRAME, 0, 1'b0));
    settle_commits();
    wait_group_eligible(g);
    frame_override = 84;
    sched_ready_percent = 100;
    depart_percent = 100;
    pick_percent = 100;
    for (int k = 0; k < QUEUES; k++) queue_active[k] = 1'b1;
    offer_percent = 100;
    repeat (800) @(posedge clk);

    parked = 0;
    for (int q = 0; q < QUEUES; q++) if (held[q].valid && cycle - held[q].admit_edge > DECIDE) parked++;
    if (parked < QUEUES / 2)
      fail($sformatf("disable drain: only %0d entries of group %0d parked before the switch", parked, g));
    commit_group(g, '0);
    wait_commits();
    while (pending[g]) @(posedge clk);
    switch_edge = applied_edge[g];

    // every entry admitted before the switch has left
    start = cycle;
    while (cycle - start < 2000) begin
      bit any;
      any = 1'b0;
      for (int q = 0; q < QUEUES; q++) begin
        if (held[q].valid && held[q].admit_edge < switch_edge) any = 1'b1;
      end
      if (!any) break;
      @(posedge clk);
    end
    $display("disable drain: group %0d had %0d parked entries, the last entry parked before the switch left %0d cycles after it",
             g, parked, cycle - switch_edge);
    // The old contract would send them in parked * CYCLES_PER_FRAME cycles.
    // The drain is not held to it, so it must take less than a tenth of that,
    // with the pipeline and the commit switch on top.
    if (cycle - switch_edge > parked * CYCLES_PER_FRAME / 10 + 64)
      fail($sformatf("disable drain: %0d parked entries of group %0d took %0d cycles to leave after the switch",
                     parked, g, cycle - switch_edge));
    repeat (400) @(posedge clk);

    offer_percent = 0;
    frame_override = 0;
    sched_ready_percent = 75;
    depart_percent = 80;
    pick_percent = 90;
    drain("disable drain", 20_000);
    set_map_default();
  endtask

  // Offer the entry of queue q in the given cycle, or as soon after as the
  // input is free
  task automatic inject(int q, int at);
    inject_queue = q;
    inject_cycle = at;
  endtask

  task automatic wait_held_or_left(int q, int since, int limit);
    int start;
    start = cycle;
    while (!held[q].valid && leave_cycle[q] <= since && cycle - start < limit) @(posedge clk);
  endtask

  // Judge an entry of group g that left on to_sched after the write of
  // E_g at write_at. It must have stayed parked while E_g lay beyond now + R.
  task automatic judge_hazard(string what, int q, group_t g, time_t e_new, int offset);
    longint excess;
    if (leave_cycle[q] < 0) return;
    excess = ahead(e_new, leave_now[q]) - lead;
    trace(g, $sformatf("%s offset %0d left at cycle %0d, excess %0d", what, offset, leave_cycle[q],
                       excess));
    if (excess > PARK_MARGIN)
      fail($sformatf("%s: group %0d class %0d queue %0d sent at cycle %0d with E_g %0d ticks beyond now + R (offset %0d cycles)",
                     what, g, queue_class[q], q, leave_cycle[q], excess, offset));
  endtask

  // An entry that reaches the limiter around a departure update of its group.
  // The departed entry's charge leaves the sums as E_g rises, so only a read
  // of the state that misses the write sends the new entry at once.
  task automatic phase_stale_admission(bit from_full = 1'b0);
    group_t g;
    string what;
    g = group_t'(5 % NUM_GROUPS);
    what = from_full ? "stale full flag at admission" : "stale admission";
    for (int q = 0; q < NUM_QUEUES; q++) queue_active[q] = 1'b0;
    for (int k = 0; k < 2; k++) begin
      queue_group[k] = g;
      queue_class[k] = class_t'(1);
    end
    commit_group(g, contract(1'b1, 400, 0, 1'b0));
    settle_commits();
    frame_override = 84;
    for (int offset = -8; offset <= 4; offset++) begin
      int start;
      int written;
      int measured;
      time_t e_new;
      if (from_full) restart_group(g, contract(1'b1, 400, 0, 1'b0));
      wait_group_eligible(g);
      upd_hold = 1'b1;
      start = cycle;
      inject(0, cycle);
      while (upd_line.size() == 0 && cycle - start < 300) @(posedge clk);
      if (upd_line.size() == 0) begin
        fail({what, ": the first entry did not depart"});
        upd_hold = 1'b0;
        break;
      end
      start = cycle;
      upd_release_cycle = cycle + 10;
      inject(1, cycle + 10 + offset);
      while ((write_edge[g] < start || inject_cycle >= 0) && cycle - start < 100) @(posedge clk);
      written = write_edge[g];
      e_new = lim_e[g];
      wait_held_or_left(1, start, 100);
      measured = held[1].valid ? held[1].admit_edge - written - 1 : offset;
      start = cycle;
      while (held[1].valid && cycle - start < 1000) @(posedge clk);
      judge_hazard(what, 1, g, e_new, measured);
      if (held[1].valid) fail({what, ": the parked entry did not come back within 1,000 cycles"});
      drain(what, 5000);
    end
    frame_override = 0;
    commit_group(g, '0);
    settle_commits();
    set_map_default();
  endtask

  // A class 1 entry parked behind a class 0 charge while class 1 is paused,
  // and the class resumed around the departure update of the class 0 entry
  task automatic phase_stale_return(bit from_full = 1'b0);
    group_t g;
    string what;
    g = group_t'(6 % NUM_GROUPS);
    what = from_full ? "stale full flag at return" : "stale return";
    for (int q = 0; q < NUM_QUEUES; q++) queue_active[q] = 1'b0;
    for (int k = 0; k < 2; k++) begin
      queue_group[k] = g;
      queue_class[k] = class_t'(k);
    end
    commit_group(g, contract(1'b1, 400, 0, 1'b0));
    settle_commits();
    frame_override = 84;
    for (int offset = -8; offset <= 6; offset++) begin
      int start;
      int written;
      time_t e_new;
      if (from_full) restart_group(g, contract(1'b1, 400, 0, 1'b0));
      wait_group_eligible(g);
      pause_request[1] = 1'b1;
      repeat (PAUSE_SETTLE + 4) @(posedge clk);
      freeze_picks = 1'b1;
      upd_hold = 1'b1;
      start = cycle;
      inject(0, cycle);
      while (leave_cycle[0] <= start && cycle - start < 100) @(posedge clk);
      start = cycle;
      inject(1, cycle);
      wait_held_or_left(1, start, 100);
      repeat (DECIDE + 4) @(posedge clk);
      if (!held[1].valid) fail({what, ": the class 1 entry was not parked behind the class 0 charge"});
      freeze_picks = 1'b0;
      start = cycle;
      while (upd_line.size() == 0 && cycle - start < 300) @(posedge clk);
      if (upd_line.size() == 0) begin
        fail({what, ": the class 0 entry did not depart"});
        upd_hold = 1'b0;
        pause_request = '0;
        break;
      end
      start = cycle;
      upd_release_cycle = cycle + 10;
      resume_class = 1;
      resume_cycle = cycle + 10 + offset;
      while ((write_edge[g] < start || resume_cycle >= 0) && cycle - start < 100) @(posedge clk);
      written = write_edge[g];
      e_new = lim_e[g];
      start = cycle;
      while (held[1].valid && cycle - start < 1000) @(posedge clk);
      judge_hazard(what, 1, g, e_new, offset);
      if (held[1].valid) fail({what, ": the parked entry did not come back within 1,000 cycles"});
      pause_request = '0;
      drain(what, 5000);
    end
    frame_override = 0;
    commit_group(g, '0);
    settle_commits();
    set_map_default();
  endtask

  // Reset the limiter and enable one group again, so that the group is full
  // when its first departure update is written
  task automatic restart_group(group_t g, group_cfg_t c);
    do_reset(4);
    resets_done++;
    commit_group(g, c);
    settle_commits();
  endtask

  // Two departure updates of a group in consecutive cycles: a small charge of
  // class 1, then a large one of class 0. Every state that the limiter holds
  // in one cycle puts the class 1 entry offered around them beyond now + R,
  // and only a read that takes the first write and misses the second, or
  // misses both, with their charges retired, sends it at once.
  task automatic phase_back_to_back_updates();
    group_t g;
    g = group_t'(10 % NUM_GROUPS);
    for (int q = 0; q < NUM_QUEUES; q++) queue_active[q] = 1'b0;
    for (int k = 0; k < 3; k++) begin
      queue_group[k] = g;
      queue_class[k] = class_t'(k == 1 ? 0 : 1);
    end
    restart_group(g, contract(1'b1, 8, 0, 1'b0));
    for (int offset = -8; offset <= 4; offset++) begin
      int start;
      time_t e_new;
      wait_group_eligible(g);
      upd_hold = 1'b1;

      // small charge departs first, large one second, both updates held
      start = cycle;
      frame_override = 84;
      inject(0, cycle);
      while (upd_line.size() < 1 && cycle - start < 300) @(posedge clk);
      frame_override = 1538;
      inject(1, cycle);
      while (upd_line.size() < 2 && cycle - start < 600) @(posedge clk);
      if (upd_line.size() < 2) begin
        fail("back-to-back updates: the two entries did not depart");
        upd_hold = 1'b0;
        break;
      end

      // release both writes and offer the class 1 entry around them
      start = cycle;
      frame_override = 84;
      upd_release_cycle = cycle + 10;
      inject(2, cycle + 10 + offset);
      while ((upd_hold || upd_line.size() != 0 || inject_cycle >= 0) && cycle - start < 100) @(posedge clk);
      e_new = lim_e[g];
      wait_held_or_left(2, start, 100);
      start = cycle;
      while (held[2].valid && cycle - start < 1000) @(posedge clk);
      judge_hazard("back-to-back updates", 2, g, e_new, offset);
      if (held[2].valid) fail("back-to-back updates: the parked entry did not come back within 1,000 cycles");
      drain("back-to-back updates", 5000);
    end
    frame_override = 0;
    commit_group(g, '0);
    settle_commits();
    set_map_default();
  endtask

  // A group with a large burst tolerance and a fast peak rate: a class 1
  // entry parks behind the charge of a class 0 jumbo frame, which puts E_p
  // about 12,000 cycles ahead. The departure of the jumbo retires that charge
  // and leaves E_g only its peak term ahead, so the group can send the class 1
  // entry some 90 cycles later, long before a timer armed from the old E_p.
  task automatic phase_burst_return();
    group_t g;
    group_cfg_t bursty;
    int start;
    int open_cycle;
    int waited;
    g = group_t'(11 % NUM_GROUPS);
    for (int q = 0; q < NUM_QUEUES; q++) queue_active[q] = 1'b0;
    for (int k = 0; k < 2; k++) begin
      queue_group[k] = g;
      queue_class[k] = class_t'(k);
    end
    bursty = contract(1'b1, 109, 20_000, 1'b0);
    bursty.peak = INTERVAL_MIN;
    restart_group(g, bursty);

    // jumbo of class 0 in the heap, class 1 entry parked behind its charge
    freeze_picks = 1'b1;
    start = cycle;
    frame_override = 9236;
    inject(0, cycle);
    while (leave_cycle[0] < start && cycle - start < 100) @(posedge clk);
    frame_override = 84;
    inject(1, cycle);
    wait_held_or_left(1, start, 100);
    repeat (DECIDE + 8) @(posedge clk);
    if (!held[1].valid) begin
      fail("burst return: the class 1 entry was not parked behind the jumbo charge");
      freeze_picks = 1'b0;
      drain("burst return", 30_000);
      frame_override = 0;
      return;
    end

    // departure of the jumbo, then the first cycle in which class 1 fits
    freeze_picks = 1'b0;
    while (write_edge[g] < start && cycle - start < 2000) @(posedge clk);
    if (write_edge[g] < start) fail("burst return: the jumbo did not depart");
    while (held[1].valid && live_excess(g, class_t'(1), tm.now) > -LIVE_MARGIN) @(posedge clk);
    open_cycle = cycle;
    while (held[1].valid && cycle - open_cycle < 16_000) @(posedge clk);
    waited = cycle - open_cycle;
    $display("INFO burst return: the parked class 1 entry left %0d cycles after its group could send it", waited);
    if (waited > LIVE_BOUND)
      fail($sformatf("burst return: group %0d class 1 queue 1 stayed parked %0d cycles after E_p came within R (bound %0d)",
                     g, waited, LIVE_BOUND));
    drain("burst return", 30_000);
    frame_override = 0;
    commit_group(g, '0);
    settle_commits();
    set_map_default();
  endtask

  // A class 0 jumbo departs and leaves E_g 48 cycles ahead. Once E_g comes
  // within R, a class 0 entry goes to the heap, where it stays, and a class 1
  // entry parks behind its charge of 24 cycles. The pass that finds no room
  // arms the group timer from the charges, which must be set at E_p.
  task automatic phase_charge_timer();
    group_t g;
    int start;
    int open_cycle;
    g = group_t'(12 % NUM_GROUPS);
    for (int q = 0; q < NUM_QUEUES; q++) queue_active[q] = 1'b0;
    for (int k = 0; k < 3; k++) begin
      queue_group[k] = g;
      queue_class[k] = class_t'(k == 2 ? 1 : 0);
    end
    commit_group(g, contract(1'b1, 24, 0, 1'b0));
    settle_commits();
    wait_group_eligible(g);

    // first departure puts E_g ahead by two frame times
    start = cycle;
    frame_override = 168;
    inject(0, cycle);
    while (write_edge[g] < start && cycle - start < 300) @(posedge clk);
    if (write_edge[g] < start) fail("timer from the charges: the first entry did not depart");
    frame_override = 84;
    while (ahead(lim_e[g], tm.now) > LEAD - 2 * CYCLE_TICKS && cycle - start < 300) @(posedge clk);

    // class 0 entry held in the heap, class 1 entry parked behind it
    freeze_picks = 1'b1;
    timer_watch = g;
    timer_watch_class = 1;
    timer_watch_inserts = 0;
    start = cycle;
    inject(1, cycle);
    while (leave_cycle[1] <= start && cycle - start < 100) @(posedge clk);
    start = cycle;
    inject(2, cycle);
    wait_held_or_left(2, start, 100);
    repeat (DECIDE + 2) @(posedge clk);
    if (!held[2].valid) fail("timer from the charges: the class 1 entry was not parked");

    // the entry leaves once E_p comes within R
    while (held[2].valid && live_excess(g, class_t'(1), tm.now) > 0 && cycle - start < 1000) @(posedge clk);
    open_cycle = cycle;
    while (held[2].valid && cycle - open_cycle < 1000) @(posedge clk);
    $display("INFO timer from the charges: %0d timer inserts, the parked entry left %0d cycles after E_p came within R",
             timer_watch_inserts, cycle - open_cycle);
    if (held[2].valid) fail("timer from the charges: the parked entry did not come back within 1,000 cycles");
`ifndef GROUP_MODEL
    if (timer_watch_inserts == 0) fail("timer from the charges: no timer was set for the group");
`endif
    timer_watch = -1;
    freeze_picks = 1'b0;
    drain("timer from the charges", 5000);
    frame_override = 0;
    commit_group(g, '0);
    settle_commits();
    set_map_default();
  endtask

  // A class 0 jumbo in the heap keeps twelve class 1 entries parked. The
  // pause of class 0 opens the group with room for all twelve while the
  // scheduler port refuses, so the first walk fills the return FIFO and
  // stops. Once the port takes heads again, the next pass of the group must
  // start within the return-pass bound, without waiting for the heads of
  // the first walk to leave the FIFO.
  task automatic phase_heads_waiting();
    group_t g;
    int start;
    int most_queued;
    int longest_wait;
    g = group_t'(13 % NUM_GROUPS);
    for (int q = 0; q < NUM_QUEUES; q++) queue_active[q] = 1'b0;
    for (int k = 0; k < 13; k++) begin
      queue_group[k] = g;
      queue_class[k] = class_t'(k == 0 ? 0 : 1);
    end
    commit_group(g, contract(1'b1, 2, 0, 1'b0));
    settle_commits();
    wait_group_eligible(g);

    // jumbo of class 0 in the heap
    freeze_picks = 1'b1;
    start = cycle;
    frame_override = 9236;
    inject(0, cycle);
    while (leave_cycle[0] < start && cycle - start < 100) @(posedge clk);
    if (leave_cycle[0] < start) fail("heads waiting: the class 0 jumbo did not reach the scheduler");

    // class 1 parks behind its charge
    frame_override = 84;
    for (int k = 1; k < 13; k++) queue_active[k] = 1'b1;
    offer_percent = 100;
    repeat (30) @(posedge clk);
    offer_percent = 0;
    for (int k = 1; k < 13; k++) queue_active[k] = 1'b0;
    repeat (DECIDE + 8) @(posedge clk);
    if (count_class(g, 1) != 12)
      fail($sformatf("heads waiting: %0d class 1 entries parked, expected 12", count_class(g, 1)));

    // the port refuses while the first walk fills the return FIFO
    sched_ready_percent = 0;
    pause_request[0] = 1'b1;
    most_queued = 0;
    repeat (40) begin
      @(posedge clk);
`ifndef GROUP_MODEL
      if (int'(u_group.u_return.out_count) > most_queued) most_queued = int'(u_group.u_return.out_count);
`endif
    end

    // the port takes every head from here on
    sched_ready_percent = 100;
    longest_wait = 0;
    start = cycle;
    while (count_class(g, 1) != 0 && cycle - start < 400) begin
      @(posedge clk);
`ifndef GROUP_MODEL
      if (int'(u_group.u_group_checker.pass_wait[g]) > longest_wait)
        longest_wait = int'(u_group.u_group_checker.pass_wait[g]);
`endif
    end
    $display("INFO heads waiting: %0d heads in the return FIFO, longest wait for a pass %0d counted cycles",
             most_queued, longest_wait);
    if (count_class(g, 1) != 0) fail("heads waiting: the class 1 entries did not leave within 400 cycles");
`ifndef GROUP_MODEL
    if (most_queued < 7) fail($sformatf("heads waiting: the first walk left only %0d heads in the return FIFO", most_queued));
    if (longest_wait > 9)
      fail($sformatf("heads waiting: group %0d waited %0d counted cycles for a return pass (bound 9)", g, longest_wait));
`endif

    sched_ready_percent = 75;
    pause_request = '0;
    freeze_picks = 1'b0;
    drain("heads waiting", 30_000);
    frame_override = 0;
    commit_group(g, '0);
    settle_commits();
    set_map_default();
  endtask

  // A group that asks for a return pass while admission holds a charged send
  // of it is held. While the port refuses, passes of fifteen other groups,
  // whose entries park behind class 1 jumbos in their heaps, move the
  // round-robin pointer past it. Once the held send leaves, the held group
  // must be the next group the return pipeline takes, ahead of the
  // requesting groups above the pointer.
  task automatic phase_held_take();
    localparam int HELD = 1;
    localparam int OTHERS = 15;
    localparam int OTHER_QUEUES = 8;  // class 1 entries per other group
    group_t g;
    group_t others[OTHERS];
    int start;
    int ready_cycle;
    int take_cycle;
    int other_takes;
    int stream_takes;
    bit held_seen;
    g = group_t'(HELD % NUM_GROUPS);
    for (int q = 0; q < NUM_QUEUES; q++) queue_active[q] = 1'b0;
    others[0] = group_t'(0);
    for (int i = 1; i < OTHERS; i++) others[i] = group_t'((i + 1) % NUM_GROUPS);

    // queue 0 jumbo, 1 class 0, 2 class 1 of the held group, then per other
    // group one jumbo and its class 1 entries
    queue_group[0] = g;
    queue_class[0] = class_t'(1);
    queue_group[1] = g;
    queue_class[1] = class_t'(0);
    queue_group[2] = g;
    queue_class[2] = class_t'(1);
    for (int i = 0; i < OTHERS; i++) begin
      queue_group[16+i] = others[i];
      queue_class[16+i] = class_t'(1);
      for (int k = 0; k < OTHER_QUEUES; k++) begin
        queue_group[32+i*OTHER_QUEUES+k] = others[i];
        queue_class[32+i*OTHER_QUEUES+k] = class_t'(1);
      end
    end
    commit_group(g, contract(1'b1, 2, 0, 1'b0));
    for (int i = 0; i < OTHERS; i++) commit_group(others[i], contract(1'b1, 2, 0, 1'b0));
    settle_commits();
    wait_group_eligible(g);
    for (int i = 0; i < OTHERS; i++) wait_group_eligible(others[i]);

    // class 1 jumbos held in the heaps
    freeze_picks = 1'b1;
    frame_override = 9236;
    for (int i = 0; i <= OTHERS; i++) begin
      int q;
      q = i == 0 ? 0 : 16 + i - 1;
      start = cycle;
      inject(q, cycle);
      while (leave_cycle[q] < start && cycle - start < 100) @(posedge clk);
      if (leave_cycle[q] < start) fail($sformatf("held take: the jumbo of queue %0d did not reach the scheduler", q));
    end
    frame_override = 84;

    // the port refuses, a class 0 send waits in the admission FIFO, and a
    // class 1 entry of the same group parks and asks for a pass
    sched_ready_percent = 0;
    repeat (4) @(posedge clk);
    start = cycle;
    inject(1, cycle);
    repeat (DECIDE + 4) @(posedge clk);
    if (!held[1].valid || leave_cycle[1] >= start) fail("held take: the class 0 entry left although the port refuses");
    start = cycle;
    inject(2, cycle);
    held_seen = 1'b0;
    repeat (DECIDE + 4) begin
      @(negedge clk);
`ifndef GROUP_MODEL
      if (u_group.u_return.admit_hold[g]) held_seen = 1'b1;
`endif
    end
    if (count_class(g, 1) != 1) fail("held take: the class 1 entry of the held group did not park");
`ifndef GROUP_MODEL
    if (!held_seen) fail($sformatf("held take: group %0d not held by admission", g));
`endif

    // passes of the other groups move the pointer on
    for (int q = 32; q < 32 + OTHERS * OTHER_QUEUES; q++) queue_active[q] = 1'b1;
    offer_percent = 100;
    stream_takes = 0;
    repeat (30) begin
      @(negedge clk);
`ifndef GROUP_MODEL
      if (u_group.u_return.pass_take && u_group.u_return.take_group != g) stream_takes++;
`endif
    end

    // the held send leaves, and the held group is taken next
    sched_ready_percent = 100;
    ready_cycle = -1;
    take_cycle = -1;
    other_takes = 0;
    start = cycle;
    while (take_cycle < 0 && cycle - start < 200) begin
      @(negedge clk);
`ifndef GROUP_MODEL
      if (ready_cycle >= 0 && u_group.u_return.pass_take) begin
        if (u_group.u_return.take_group == g) take_cycle = cycle;
        else other_takes++;
      end
      if (ready_cycle < 0 && to_sched.valid && to_sched.ready && to_sched.data.entry.queue == queue_t'(1))
        ready_cycle = cycle;
`else
      take_cycle = cycle;
`endif
    end
    offer_percent = 0;
`ifndef GROUP_MODEL
    $display("INFO held take: %0d passes of other groups before the send left, the held group taken %0d cycles after it left, behind %0d passes of other groups",
             stream_takes, take_cycle < 0 ? -1 : take_cycle - ready_cycle, other_takes);
    if (stream_takes < OTHERS) fail($sformatf("held take: only %0d passes of other groups while the group was held", stream_takes));
    if (ready_cycle < 0) fail("held take: the held class 0 send did not leave");
    else if (take_cycle < 0) fail($sformatf("held take: group %0d not taken within 200 cycles of its send leaving", g));
    else if (other_takes != 0)
      fail($sformatf("held take: group %0d taken behind %0d passes of other groups once ready", g, other_takes));
`endif

    sched_ready_percent = 75;
    freeze_picks = 1'b0;
    drain("held take", 30_000);
    frame_override = 0;
    commit_group(g, '0);
    for (int i = 0; i < OTHERS; i++) commit_group(others[i], '0);
    settle_commits();
    set_map_default();
  endtask

  // WAIT FOR A RETURN PASS
  // Follows a parked entry of group g until it leaves, with the longest wait
  // for a return pass that the group checker counted, and the cycles from
  // the first cycle in which the model's E_p of its class lies within R.
  localparam int OPEN_LEAVE_BOUND = 24;  // pass bound of 9 plus the walk and the output FIFO

  task automatic watch_return(string what, group_t g, int q, int limit);
    int start;
    int open_cycle;
    int longest_wait;
    start = cycle;
    open_cycle = -1;
    longest_wait = 0;
    while (held[q].valid && cycle - start < limit) begin
      @(posedge clk);
      if (open_cycle < 0 && live_excess(g, queue_class[q], tm.now) <= 0) open_cycle = cycle;
`ifndef GROUP_MODEL
      if (int'(u_group.u_group_checker.pass_wait[g]) > longest_wait)
        longest_wait = int'(u_group.u_group_checker.pass_wait[g]);
`endif
    end
    $display("INFO %s: E_p within R from cycle %0d, the parked entry left %0d cycles later, longest wait for a pass %0d counted cycles",
             what, open_cycle - start, held[q].valid ? -1 : cycle - open_cycle, longest_wait);
    if (open_cycle < 0) fail($sformatf("%s: E_p of group %0d never came within R", what, g));
    else if (held[q].valid)
      fail($sformatf("%s: group %0d queue %0d still parked %0d cycles after E_p came within R", what, g, q,
                     cycle - open_cycle));
    else if (cycle - open_cycle > OPEN_LEAVE_BOUND)
      fail($sformatf("%s: group %0d queue %0d left %0d cycles after E_p came within R (bound %0d)", what, g, q,
                     cycle - open_cycle, OPEN_LEAVE_BOUND));
`ifndef GROUP_MODEL
    if (longest_wait > 9)
      fail($sformatf("%s: group %0d waited %0d counted cycles for a return pass (bound 9)", what, g, longest_wait));
`endif
  endtask

  task automatic end_directed(string what, group_t g);
    freeze_picks = 1'b0;
    depart_percent = 80;
    drain(what, 30_000);
    frame_override = 0;
    commit_group(g, '0);
    settle_commits();
    lead_request = LEAD;
    repeat (2) @(posedge clk);
    lookahead_request = LOOKAHEAD;
    repeat (2) @(posedge clk);
    set_map_default();
  endtask

  // A class 0 entry in the heap holds a charge of 180 cycles, above R, so
  // the class 0 entry parked behind it gets no timer. A write that raises R
  // to 200 cycles brings it within R with no departure or timer.
  task automatic phase_lead_raise();
    group_t g;
    int start;
    g = group_t'(14 % NUM_GROUPS);
    for (int q = 0; q < NUM_QUEUES; q++) queue_active[q] = 1'b0;
    for (int k = 0; k < 2; k++) begin
      queue_group[k] = g;
      queue_class[k] = class_t'(0);
    end
    commit_group(g, contract(1'b1, 180, 0, 1'b0));
    settle_commits();
    wait_group_eligible(g);
    sched_ready_percent = 100;

    freeze_picks = 1'b1;
    frame_override = 84;
    start = cycle;
    inject(0, cycle);
    while (leave_cycle[0] < start && cycle - start < 100) @(posedge clk);
    if (leave_cycle[0] < start) fail("lead raise: the first entry did not reach the scheduler");
    start = cycle;
    inject(1, cycle);
    wait_held_or_left(1, start, 100);
    repeat (DECIDE + 16) @(posedge clk);
    if (!held[1].valid) fail("lead raise: the second entry was not parked");
`ifndef GROUP_MODEL
    if (u_group.armed[g]) fail("lead raise: a timer was set although the charges exceed R");
`endif

    lookahead_request = 1_200_000;
    repeat (2) @(posedge clk);
    lead_request = 1_000_000;
    watch_return("lead raise", g, 1, 1000);
    end_directed("lead raise", g);
  endtask

  // A class 0 departure pushes E_g ahead at the peak rate. Once E_g lies
  // within R, a class 0 entry goes to its heap with a charge of 180 cycles
  // and a class 1 entry parks behind it, so a pass sets the timer from the
  // charges. The class 0 entry then departs, and E_g moves on by its peak
  // product, half its charge, so the group comes within R 90 cycles before
  // that timer.
  task automatic phase_late_timer();
    group_t g;
    int start;
    g = group_t'(15 % NUM_GROUPS);
    for (int q = 0; q < NUM_QUEUES; q++) queue_active[q] = 1'b0;
    for (int k = 0; k < 3; k++) begin
      queue_group[k] = g;
      queue_class[k] = class_t'(k == 2 ? 1 : 0);
    end
    lookahead_request = 1_200_000;
    repeat (2) @(posedge clk);
    lead_request = 1_000_000;
    commit_group(g, contract(1'b1, 180, 20_000, 1'b1));
    settle_commits();
    wait_group_eligible(g);
    sched_ready_percent = 100;
    depart_percent = 100;

    // E_g ahead by more than R
    start = cycle;
    frame_override = 300;
    inject(0, cycle);
    while (write_edge[g] < start && cycle - start < 300) @(posedge clk);
    if (write_edge[g] < start) fail("late timer: the first entry did not depart");
    frame_override = 84;
    while (ahead(lim_e[g], tm.now) > lead - 2 * CYCLE_TICKS && cycle - start < 1000) @(posedge clk);

    // class 0 entry in the heap, class 1 entry parked behind its charge
    freeze_picks = 1'b1;
    start = cycle;
    inject(1, cycle);
    while (leave_cycle[1] <= start && cycle - start < 100) @(posedge clk);
    start = cycle;
    inject(2, cycle);
    wait_held_or_left(2, start, 100);
    repeat (DECIDE + 8) @(posedge clk);
    if (!held[2].valid) fail("late timer: the class 1 entry was not parked");
`ifndef GROUP_MODEL
    if (!u_group.armed[g] || !u_group.u_return.tight[g])
      fail("late timer: no timer set from the charges");
`endif

    // departure of the class 0 entry
    start = cycle;
    freeze_picks = 1'b0;
    while (write_edge[g] < start && cycle - start < 100) @(posedge clk);
    if (write_edge[g] < start) fail("late timer: the class 0 entry did not depart");
    freeze_picks = 1'b1;
    if (live_excess(g, class_t'(1), tm.now) <= 0)
      fail("late timer: the departure left the group within R at once");
    watch_return("late timer", g, 2, 1000);
    end_directed("late timer", g);
  endtask

  // Two class 1 entries park under a contract that charges 180 cycles each,
  // and a commit then cuts the charge to 60 cycles. The pass that sends the
  // first one sets its timer from the stored charge, and stage 6 charges 60.
  // The group comes within R for the second entry 120 cycles before that
  // timer.
  task automatic phase_recharge_timer();
    group_t g;
    int start;
    g = group_t'(16 % NUM_GROUPS);
    for (int q = 0; q < NUM_QUEUES; q++) queue_active[q] = 1'b0;
    for (int k = 0; k < 3; k++) begin
      queue_group[k] = g;
      queue_class[k] = class_t'(1);
    end
    lookahead_request = 1_200_000;
    repeat (2) @(posedge clk);
    lead_request = 1_000_000;
    commit_group(g, contract(1'b1, 180, 0, 1'b0));
    settle_commits();
    wait_group_eligible(g);
    sched_ready_percent = 100;
    depart_percent = 100;

    // E_g far beyond R
    start = cycle;
    frame_override = 200;
    inject(0, cycle);
    while (write_edge[g] < start && cycle - start < 300) @(posedge clk);
    if (write_edge[g] < start) fail("recharge timer: the first entry did not depart");
    if (ahead(lim_e[g], tm.now) <= lead + 40 * CYCLE_TICKS) fail("recharge timer: E_g not far beyond R");

    // two entries park with the charge of the first contract
    freeze_picks = 1'b1;
    frame_override = 84;
    for (int q = 1; q < 3; q++) begin
      start = cycle;
      inject(q, cycle);
      wait_held_or_left(q, start, 100);
    end
    repeat (DECIDE + 4) @(posedge clk);
    if (count_class(g, 1) != 2) fail("recharge timer: the two entries were not parked");
    commit_group(g, contract(1'b1, 60, 0, 1'b0));
    settle_commits();
    if (count_class(g, 1) != 2) fail("recharge timer: an entry left before E_g came within R");

    // the first entry goes out on the group timer, and the second one waits
    start = cycle;
    while (held[1].valid && cycle - start < 1000) @(posedge clk);
    if (held[1].valid) fail("recharge timer: the first entry did not leave");
    if (leave_charge[1] != charge_of(cfg_active[g], len_t'(84)))
      fail($sformatf("recharge timer: the first entry left with charge %0d", leave_charge[1]));
    watch_return("recharge timer", g, 2, 1000);
    end_directed("recharge timer", g);
  endtask

  // A commit that takes away the burst tolerance of a group in debt moves E_g
  // far ahead. An entry that reaches the limiter once GROUP_STATUS shows the
  // commit applied must stay parked until E_g comes within R.
  task automatic phase_stale_commit();
    group_t g;
    group_cfg_t bursty;
    group_cfg_t cut;
    g = group_t'(9 % NUM_GROUPS);
    for (int q = 0; q < NUM_QUEUES; q++) queue_active[q] = 1'b0;
    for (int k = 0; k < 11; k++) begin
      queue_group[k] = g;
      queue_class[k] = class_t'(1);
    end
    bursty = contract(1'b1, 40, 4000, 1'b1);
    cut = contract(1'b1, 40, 0, 1'b1);
    frame_override = 84;
    for (int delay = 0; delay < 4; delay++) begin
      int start;
      logic p;
      gen_t gen;
      gen_t want;
      spoint_t s_new;
      time_t e_new;
      commit_group(g, bursty);
      settle_commits();
      wait_group_eligible(g);
      for (int k = 0; k < 10; k++) begin
        inject(k, cycle);
        repeat (2) @(posedge clk);
      end
      drain("stale commit", 5000);
      repeat (SETTLE + 2) @(posedge clk);
      s_new = lim_s[g] + {time_t'(tau_of(bursty)), 16'h0};
      e_new = time_max(lim_e[g], spoint_ceil(s_new));
      want = gen_active[g] + 8'd1;
      commit_group(g, cut);
      start = cycle;
      do read_status(g, p, gen); while ((p !== 1'b0 || gen !== want) && cycle - start < 300);
      if (p !== 1'b0 || gen !== want) begin
        fail($sformatf("stale commit: commit of group %0d not seen applied", g));
        continue;
      end
      inject(10, cycle + delay);
      wait_held_or_left(10, start, 100);
      start = cycle;
      while (held[10].valid && cycle - start < 2000) @(posedge clk);
      judge_hazard("stale commit", 10, g, e_new, delay);
      if (held[10].valid) fail("stale commit: the parked entry did not come back within 2,000 cycles");
      drain("stale commit", 5000);
    end
    frame_override = 0;
    commit_group(g, '0);
    settle_commits();
    set_map_default();
  endtask

  // Entries parked under one contract and sent after a commit of another
  // are charged under the one active at their send
  task automatic phase_commit_charge();
    group_t g;
    group_cfg_t next;
    int parked;
    int sent_after;
    g = group_t'(7 % NUM_GROUPS);
    for (int q = 0; q < NUM_QUEUES; q++) queue_active[q] = 1'b0;
    for (int k = 0; k < 6; k++) begin
      queue_group[k] = g;
      queue_class[k] = class_t'(1);
    end
    commit_group(g, contract(1'b1, 40, 0, 1'b0));
    settle_commits();
    wait_group_eligible(g);
    frame_override = 84;
    freeze_picks = 1'b1;
    for (int k = 0; k < 6; k++) begin
      inject(k, cycle);
      repeat (8) @(posedge clk);
    end
    repeat (DECIDE + 8) @(posedge clk);
    parked = count_inside(g);
    if (parked < 3) fail($sformatf("commit charge: %0d entries parked before the commit, expected 3 or more", parked));
    next = contract(1'b1, 8, 0, 1'b0);
    commit_group(g, next);
    settle_commits();
    repeat (CONTRACT_SLACK + 1) @(posedge clk);
    freeze_picks = 1'b0;
    drain("commit charge", 5000);
    sent_after = 0;
    for (int q = 0; q < 6; q++) begin
      if (leave_cycle[q] <= applied_edge[g]) continue;
      sent_after++;
      if (leave_charge[q] != charge_of(next, len_t'(84)))
        fail($sformatf("commit charge: group %0d queue %0d parked before the commit and sent after it charged %0d, expected %0d",
                       g, q, leave_charge[q], charge_of(next, len_t'(84))));
    end
    if (sent_after == 0) fail("commit charge: no parked entry was sent after the commit");
    frame_override = 0;
    commit_group(g, '0);
    settle_commits();
    set_map_default();
  endtask

  // Commits of groups whose buckets lie behind now, for longer than a sweep,
  // so that some commit meets the scrubber's visit of its group
  task automatic phase_scrub_commit();
    int first;
    int count;
    int start;
    int checks_before;
    group_cfg_t fast;
    group_cfg_t slow;
    first = NUM_GROUPS / 4;
    count = NUM_GROUPS / 4;
    fast = contract(1'b1, 2, 0, 1'b0);
    slow = contract(1'b1, 3, 0, 1'b0);
    set_map_default();
    for (int q = 0; q < NUM_QUEUES; q++) queue_active[q] = q >= first && q < first + count;
    for (int g = first; g < first + count; g++) commit_group(group_t'(g), fast);
    settle_commits();
    frame_override = 84;
    offer_percent = 100;
    repeat (count) @(posedge clk);
    offer_percent = 0;
    drain("scrub and commit", 5000);

    start = cycle;
    while (cycle - start < SCRUB_BOUND + 256) begin
      for (int g = first; g < first + count; g++) begin
        if (!pending[g] && !queued_for(group_t'(g)))
          commit_group(group_t'(g), gen_active[g][0] ? fast : slow);
      end
      @(posedge clk);
    end
    settle_commits();

    checks_before = scrub_checks;
    offer_percent = 100;
    repeat (count) @(posedge clk);
    offer_percent = 0;
    drain("scrub and commit", 5000);
    if (scrub_checks == checks_before) fail("scrub and commit: no lookup judged the full flag");
    frame_override = 0;
    for (int g = first; g < first + count; g++) commit_group(group_t'(g), '0);
    settle_commits();
    set_map_default();
  endtask

  task automatic phase_reset();
    for (int g = 0; g < NUM_GROUPS; g++) commit_group(group_t'(g), contract(1'b1, 30, 0, 1'b0));
    settle_commits();
    offer_percent = 60;
    bounce_percent = 3;
    repeat (1500) @(posedge clk);
    do_reset(6);
    resets_done++;
    // everything starts empty: groups disabled at generation 0
    offer_percent = 60;
    repeat (800) @(posedge clk);
    bounce_percent = 0;
    drain("after reset", 5000);
  endtask

  // Resets of one to four cycles that begin zero to two cycles after a pick,
  // so the lookup pipeline is cleared while the pick's answer is in flight.
  task automatic phase_short_resets();
    int resets = 0;
    for (int length = 1; length <= 4; length++) begin
      for (int delay = 0; delay <= 2; delay++) begin
        for (int g = 0; g < NUM_GROUPS; g++) commit_group(group_t'(g), contract(1'b1, 30, 0, 1'b0));
        settle_commits();
        offer_percent = 60;
        bounce_percent = 3;
        repeat (300) @(posedge clk);
        @(negedge clk);
        while (grp.check_valid !== 1'b1) @(negedge clk);
        repeat (delay) @(negedge clk);
        do_reset(length);
        resets++;
        resets_done++;
      end
    end
    offer_percent = 60;
    repeat (400) @(posedge clk);
    bounce_percent = 0;
    drain("after short resets", 5000);
    $display("short resets after a pick: %0d", resets);
  endtask

  // Admission reads the charge sums of the merge register's group in every
  // cycle, also in the last cycle of the init sweep, when that group may be
  // the last one, which the sweep clears in the same cycle. The read then
  // returns the words from before the sweep, and nothing may take them as
  // charges. The merge register keeps the group of the last direct offer
  // across the reset, and the RAM words of the last group are set to
  // contents that a power-up can leave: one tick more retired than added in
  // every class.
`ifndef GROUP_MODEL
  event power_up_words;

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_power_up
    always @(power_up_words) begin
      u_group.u_added.g_bank[c].u_own.mem[NUM_GROUPS-1] = '0;
      u_group.u_added.g_bank[c].u_first.mem[NUM_GROUPS-1] = '0;
      u_group.u_added.g_bank[c].u_second.mem[NUM_GROUPS-1] = '0;
      u_group.u_readded.g_bank[c].u_own.mem[NUM_GROUPS-1] = '0;
      u_group.u_readded.g_bank[c].u_first.mem[NUM_GROUPS-1] = '0;
      u_group.u_readded.g_bank[c].u_second.mem[NUM_GROUPS-1] = '0;
      u_group.u_retired.g_bank[c].u_own.mem[NUM_GROUPS-1] = 1;
      u_group.u_retired.g_bank[c].u_first.mem[NUM_GROUPS-1] = 1;
      u_group.u_retired.g_bank[c].u_second.mem[NUM_GROUPS-1] = 1;
    end
  end
`endif

  task automatic phase_sweep_read();
    int q;
    int start;
    bit seen;
    set_map_default();
    q = NUM_GROUPS - 1;
    start = cycle;
    inject(q, cycle);
    while (leave_cycle[q] < start && cycle - start < 100) @(posedge clk);
    drain("sweep read", 2000);
    if (direct.data.group != group_t'(NUM_GROUPS - 1))
      fail($sformatf("sweep read: the last direct offer is of group %0d", direct.data.group));
    // The behavioural limiter has no charge RAMs and no bound checker, so
    // around it this case is a plain reset.
`ifdef GROUP_MODEL
    do_reset(4);
`else
    ->power_up_words;
    fork
      do_reset(4);
      begin
        seen = 1'b0;
        @(posedge rst_n);
        while (!cfg.group_init_done) begin
          @(negedge clk);
          if (!u_group.init_done && u_group.init_group == group_t'(NUM_GROUPS - 1))
            seen = u_group.admit_rd_group == group_t'(NUM_GROUPS - 1);
        end
      end
    join
    if (!seen) fail("sweep read: admission did not read the last group in the last cycle of the sweep");
`endif
    resets_done++;
    repeat (20) @(posedge clk);
  endtask

  task automatic run_phases();
    phase_first_access();
    $display("cycle %0d: disabled groups", cycle);
    phase_disabled();
    $display("cycle %0d: random traffic", cycle);
    phase_random(12_000);
    $display("cycle %0d: paused class", cycle);
    phase_paused_class();
    $display("cycle %0d: pending commits", cycle);
    phase_pending();
    $display("cycle %0d: bounces", cycle);
    phase_bounce();
    $display("cycle %0d: starved class", cycle);
    phase_starved_class();
    $display("cycle %0d: class share at 96 Gb/s of class 0", cycle);
    phase_class_share(96.0);
    $display("cycle %0d: class share at 91.2 Gb/s of class 0", cycle);
    phase_class_share(91.2);
    $display("cycle %0d: stale admission read", cycle);
    phase_stale_admission();
    $display("cycle %0d: stale return read", cycle);
    phase_stale_return();
    $display("cycle %0d: stale read after a commit", cycle);
    phase_stale_commit();
    $display("cycle %0d: charge across a commit", cycle);
    phase_commit_charge();
    $display("cycle %0d: scrub against commits", cycle);
    phase_scrub_commit();
    $display("cycle %0d: overload", cycle);
    phase_overload();
    $display("cycle %0d: reset in traffic", cycle);
    phase_reset();
    if ($test$plusargs("short_resets")) begin
      $display("cycle %0d: short resets after a pick", cycle);
      phase_short_resets();
    end
    $display("cycle %0d: back-to-back updates", cycle);
    phase_back_to_back_updates();
    $display("cycle %0d: stale full flag at admission", cycle);
    phase_stale_admission(1'b1);
    $display("cycle %0d: stale full flag at return", cycle);
    phase_stale_return(1'b1);
    $display("cycle %0d: return after a burst", cycle);
    phase_burst_return();
    $display("cycle %0d: sweep read of the merge register's group", cycle);
    phase_sweep_read();
    $display("cycle %0d: return pass behind the group's own heads", cycle);
    phase_heads_waiting();
    $display("cycle %0d: return take of a group held by admission", cycle);
    phase_held_take();
  endtask

  initial begin
    int seed;
    string only_phase;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    $display("group: seed %0d, %0d groups, %0d classes, %0d queues, live bound %0d cycles", seed,
             NUM_GROUPS, NUM_CLASSES, NUM_QUEUES, LIVE_BOUND);
    repeat (4) @(posedge clk);
    do_reset(4);
    // +phase=class_share, charge_timer, heads_waiting, held_take,
    // disable_drain, lead_raise, late_timer or recharge_timer runs that
    // phase alone
    if ($value$plusargs("phase=%s", only_phase)) begin
      if (only_phase == "class_share") begin
        phase_class_share(96.0);
        phase_class_share(91.2);
      end else if (only_phase == "charge_timer") begin
        phase_charge_timer();
      end else if (only_phase == "heads_waiting") begin
        phase_heads_waiting();
      end else if (only_phase == "held_take") begin
        phase_held_take();
      end else if (only_phase == "disable_drain") begin
        phase_disable_drain();
      end else if (only_phase == "lead_raise") begin
        phase_lead_raise();
      end else if (only_phase == "late_timer") begin
        phase_late_timer();
      end else if (only_phase == "recharge_timer") begin
        phase_recharge_timer();
      end else begin
        fail($sformatf("unknown phase %s", only_phase));
      end
    end else begin
      run_phases();
    end

    $display(
        "SUMMARY cycles %0d admitted %0d to_sched %0d departures %0d bounces %0d paused returns %0d lookups %0d status reads %0d commits applied %0d longest eligible wait %0d",
        cycle, admitted, left_total, departures, bounces, pause_returns, lookups, status_reads,
        commits_applied, live_wait_max);
    foreach (error_kinds[kind]) $display("errors %6d  %s", error_kinds[kind], kind);
    if (errors != 0) begin
      $display("FAIL %s: %0d errors", test_name, errors);
      $fatal(1, "errors");
    end
    $display("PASS %s:", test_name);
    $finish;
  end

endmodule
