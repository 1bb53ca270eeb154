module cbtm_group_model
  import cbtm_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
          cbtm_entry_if.sink         direct,
          cbtm_entry_if.sink         released,
          cbtm_return_if.sink        returned,
          cbtm_calc_if.monitor       activation,
          cbtm_sched_entry_if.source to_sched,
          cbtm_group_if.group        grp,
          cbtm_cfg_if.group          cfg,
          cbtm_time_if.user          tm
);

  localparam int OUT_DEPTH = 4;

  // Deliberate test faults, chosen with +model_fault=N (0 for none)
  int FAULT = 0;

  initial begin
    if (!$value$plusargs("model_fault=%d", FAULT)) FAULT = 0;
  end
  localparam int STATUS_DELAY = 2;

  typedef struct {
    group_t g;
    len_t   w;
    logic   pending;
    int     due;
  } lookup_t;

  typedef struct {
    group_t g;
    int     due;
  } status_t;

  // STATE
  int                    cycle;
  int                    sweep;
  bit                    init_done;
  group_cfg_t            active          [NUM_GROUPS];
  contract_derived_t     active_derived  [NUM_GROUPS];
  group_commit_t         waiting         [NUM_GROUPS];
  bit                    pending         [NUM_GROUPS];
  gen_t                  gen             [NUM_GROUPS];
  spoint_t               s_point         [NUM_GROUPS];
  time_t                 eligible        [NUM_GROUPS];
  bit                    full            [NUM_GROUPS];
  time_t                 eligible_before [NUM_GROUPS];  // for the stale read faults
  bit                    full_before     [NUM_GROUPS];
  int                    update_cycle    [NUM_GROUPS];
  int                    prior_update    [NUM_GROUPS];  // cycle of the write before the last one
  int                    scrub_cycle     [NUM_GROUPS];
  int                    apply_cycle     [NUM_GROUPS];
  longint unsigned       charges         [NUM_GROUPS]            [NUM_CLASSES];
  sched_entry_t          lists           [NUM_GROUPS*NUM_CLASSES][$];
  bit                    timer_armed     [NUM_GROUPS];
  time_t                 timer_at        [NUM_GROUPS];
  bit                    request         [NUM_GROUPS];
  int                    outstanding     [NUM_GROUPS];
  int                    rotate;
  sched_entry_t          out_fifo        [$];
  lookup_t               lookups         [$];
  status_t               statuses        [$];
  logic [NUM_CLASSES-1:0] paused_last;
  bit                    take_released_first;
  typedef struct {
    group_t  g;
    class_t  c;
    charge_t charge;
    int      at;
  } sent_t;
  sent_t                 recent_sends    [$];  // for fault 15

  function automatic longint ahead(time_t x, time_t reference);
    time_t d;
    d = x - reference;
    return longint'($signed(d));
  endfunction

  function automatic time_t time_max(time_t x, time_t y);
    return ahead(x, y) >= 0 ? x : y;
  endfunction

  function automatic charge_t charge_of(group_t g, len_t w);
    logic [63:0] p;
    if (!active[g].enable) return '0;
    p = 64'(w) * 64'(active[g].sustain);
    return charge_t'((p + 64'hFFFF) >> FRAC_W);
  endfunction

  // Faults 10 and 11 read E_g as it was before a write of this or the last
  // cycle, with the charges already retired by that write. Faults 16 and 17
  // do so for the full flag alone, and fault 18 only for the second of two
  // writes in consecutive cycles.
  function automatic time_t projected(group_t g, class_t cls, time_t now, bit stale = 1'b0,
                                      bit stale_full = 1'b0, bit stale_second = 1'b0);
    longint unsigned q;
    bit f;
    time_t e;
    q = 0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if ((c <= int'(cls) || FAULT == 9) && (!tm.class_paused[c] || FAULT == 4)) q += charges[g][c];
    end
    if (FAULT == 15) begin
      foreach (recent_sends[i]) begin
        if (recent_sends[i].g == g && cycle - recent_sends[i].at <= 4 &&
            int'(recent_sends[i].c) <= int'(cls) && !tm.class_paused[recent_sends[i].c])
          q -= recent_sends[i].charge;
      end
    end
    f = full[g];
    e = eligible[g];
    if (stale && (cycle - update_cycle[g] <= 1 || FAULT == 14 && cycle - apply_cycle[g] <= 8) ||
        stale_second && cycle - update_cycle[g] <= 1 && update_cycle[g] - prior_update[g] == 1) begin
      f = full_before[g];
      e = eligible_before[g];
    end
    if (stale_full && cycle - update_cycle[g] <= 1) f = full_before[g];
    return time_max(f ? now : e, now) + time_t'(q);
  endfunction

  function automatic bit can_send(group_t g, class_t cls, time_t now, bit stale = 1'b0,
                                  bit stale_full = 1'b0, bit stale_second = 1'b0);
    if (FAULT == 1) return 1'b1;
    return ahead(projected(g, cls, now, stale, stale_full, stale_second), now) <=
        longint'(cfg.global_cfg.release_lead);
  endfunction

  function automatic bit list_empty(group_t g);
    for (int c = 0; c < NUM_CLASSES; c++) if (lists[g*NUM_CLASSES+c].size() != 0) return 1'b0;
    return 1'b1;
  endfunction

  task automatic send(sched_entry_t item, bit add_charge);
    if (add_charge) begin
      if (!(FAULT == 12 && item.charge != 0)) item.charge = charge_of(item.entry.group, item.entry.wire_len);
      charges[item.entry.group][item.entry.cls] += item.charge;
      recent_sends.push_back('{g: item.entry.group, c: item.entry.cls, charge: item.charge, at: cycle});
      while (recent_sends.size() > 64) void'(recent_sends.pop_front());
    end
    out_fifo.push_back(item);
  endtask

  task automatic arm(group_t g, time_t at);
    if (!timer_armed[g] || ahead(at, timer_at[g]) < 0) timer_at[g] = at;
    timer_armed[g] = 1'b1;
  endtask

  task automatic admit(entry_t e, time_t now);
    sched_entry_t item;
    group_t g;
    int list;
    g = e.group;
    list = g * NUM_CLASSES + e.cls;
    item = '{entry: e, tie: now, charge: '0, desc: '0};
    if (pending[g] || active[g].enable &&
        (lists[list].size() != 0 || !can_send(g, e.cls, now, FAULT == 10 || FAULT == 14, FAULT == 16, FAULT == 18))) begin
      if (FAULT == 12) item.charge = charge_of(g, e.wire_len);
      lists[list].push_back(item);
      if (!pending[g]) arm(g, projected(g, e.cls, now) - time_t'(cfg.global_cfg.release_lead));
    end else begin
      send(item, 1'b1);
    end
  endtask

  task automatic apply(group_t g, time_t now);
    group_cfg_t next;
    contract_derived_t derived;
    next = waiting[g].cfg;
    derived = waiting[g].derived;
    if (FAULT == 13 && cycle - scrub_cycle[g] <= 16) full[g] = 1'b0;
    eligible_before[g] = eligible[g];
    full_before[g] = full[g];
    apply_cycle[g] = cycle;
    if (!full[g]) begin
      spoint_t converted;
      spoint_t limit;
      converted = s_point[g] + {time_t'(active_derived[g].tau), 16'h0} -
          {time_t'(derived.tau), 16'h0};
      limit = {now + time_t'(derived.debt_limit), 16'h0};
      if ($signed(converted - limit) > 0) converted = limit;
      s_point[g] = converted;
      eligible[g] = time_max(eligible[g], time_t'((converted + 64'hFFFF) >> FRAC_W));
    end
    active[g] = next;
    active_derived[g] = derived;
    gen[g] = gen[g] + 1'b1;
    pending[g] = 1'b0;
    request[g] = 1'b1;
  endtask

  // Serve one requesting group per cycle and send at most one head
  task automatic serve(time_t now);
    for (int i = 0; i < NUM_GROUPS; i++) begin
      group_t g;
      int chosen;
      g = group_t'((rotate + i) % NUM_GROUPS);
      if (!request[g]) continue;
      if (pending[g]) begin
        request[g] = 1'b0;
        continue;
      end
      chosen = -1;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (lists[g*NUM_CLASSES+c].size() != 0 &&
            (!tm.class_paused[c] || !active[g].enable || FAULT == 5)) begin
          chosen = c;
          break;
        end
      end
      if (chosen < 0) begin
        request[g] = 1'b0;
        continue;
      end
      if (!active[g].enable) begin
        send(lists[g*NUM_CLASSES+chosen].pop_front(), 1'b1);
      end else if (can_send(g, class_t'(chosen), now, FAULT == 11, FAULT == 17)) begin
        if (FAULT == 2 && lists[g*NUM_CLASSES+chosen].size() > 1)
          send(lists[g*NUM_CLASSES+chosen].pop_back(), 1'b1);
        else send(lists[g*NUM_CLASSES+chosen].pop_front(), 1'b1);
      end else begin
        if (FAULT != 3) arm(g, projected(g, class_t'(chosen), now) - time_t'(cfg.global_cfg.release_lead));
        request[g] = 1'b0;
        continue;
      end
      rotate = (g + 1) % NUM_GROUPS;
      break;
    end
  endtask

  always @(posedge clk) begin
    time_t now;
    now = tm.now;
    if (!rst_n) begin
      cycle = 0;
      sweep = 0;
      init_done = 1'b0;
      rotate = 0;
      out_fifo.delete();
      recent_sends.delete();
      lookups.delete();
      statuses.delete();
      paused_last = '0;
      take_released_first = 1'b0;
      for (int g = 0; g < NUM_GROUPS; g++) begin
        active[g] = '0;
        active_derived[g] = '0;
        pending[g] = 1'b0;
        gen[g] = '0;
        s_point[g] = '0;
        eligible[g] = '0;
        full[g] = 1'b1;
        eligible_before[g] = '0;
        full_before[g] = 1'b1;
        update_cycle[g] = -1_000_000;
        prior_update[g] = -1_000_000;
        scrub_cycle[g] = -1_000_000;
        apply_cycle[g] = -1_000_000;
        timer_armed[g] = 1'b0;
        request[g] = 1'b0;
        outstanding[g] = 0;
        for (int c = 0; c < NUM_CLASSES; c++) begin
          charges[g][c] = 0;
          lists[g*NUM_CLASSES+c].delete();
        end
      end
      to_sched.valid <= 1'b0;
      direct.ready <= 1'b0;
      released.ready <= 1'b0;
      returned.ready <= 1'b0;
      grp.rsp_valid <= 1'b0;
      cfg.group_status_valid <= 1'b0;
      cfg.group_commit_ready <= 1'b0;
      cfg.group_init_done <= 1'b0;
    end else begin
      cycle++;
      if (!init_done) begin
        sweep++;
        init_done = sweep >= NUM_GROUPS + 2;
      end

      // OUTPUT HANDSHAKE
      if (to_sched.valid && to_sched.ready) void'(out_fifo.pop_front());

      // DEPARTURE UPDATES
      if (grp.upd_valid) begin
        group_t g;
        g = grp.upd_group;
        charges[g][grp.upd_class] -= grp.upd_charge;
        eligible_before[g] = eligible[g];
        full_before[g] = full[g];
        prior_update[g] = update_cycle[g];
        update_cycle[g] = cycle;
        s_point[g] = grp.upd_s_point;
        eligible[g] = grp.upd_eligible;
        full[g] = 1'b0;
        if (!grp.upd_pending) outstanding[g]--;
        if (!list_empty(g) && (!timer_armed[g] || FAULT != 19)) request[g] = 1'b1;
      end

      // RETURNS
      if (returned.valid && returned.ready) begin
        return_t r;
        group_t g;
        r = returned.data;
        g = r.item.entry.group;
        if (!r.pending) outstanding[g]--;
        if (r.bounce) begin
          charges[g][r.item.entry.cls] -= r.item.charge;
          if (FAULT == 6) lists[g*NUM_CLASSES+r.item.entry.cls].push_back(r.item);
          else lists[g*NUM_CLASSES+r.item.entry.cls].push_front(r.item);
          arm(g, r.group_eligible - time_t'(cfg.global_cfg.release_lead));
          request[g] = 1'b1;
        end else begin
          out_fifo.push_back(r.item);
        end
      end

      // NEW ENTRIES
      if (take_released_first) begin
        if (released.valid && released.ready) admit(released.data, now);
        if (direct.valid && direct.ready) admit(direct.data, now);
      end else begin
        if (direct.valid && direct.ready) admit(direct.data, now);
        if (released.valid && released.ready) admit(released.data, now);
      end
      take_released_first = !take_released_first;

      // LOOKUPS
      grp.rsp_valid <= 1'b0;
      if (lookups.size() != 0 && lookups[0].due == cycle) begin
        lookup_t l;
        logic [63:0] peak;
        l = lookups.pop_front();
        peak = 64'(l.w) * 64'(active[l.g].peak);
        grp.rsp_valid <= 1'b1;
        grp.rsp_enable <= active[l.g].enable;
        grp.rsp_gen <= gen[l.g];
        grp.rsp_tau <= time_t'(active_derived[l.g].tau);
        grp.rsp_sustain <= product_t'(64'(l.w) * 64'(active[l.g].sustain));
        grp.rsp_peak_ceil <= time_t'((peak + 64'hFFFF) >> FRAC_W);
        grp.rsp_s_point <= s_point[l.g];
        grp.rsp_eligible <= eligible[l.g];
        grp.rsp_full <= full[l.g];
        grp.rsp_pending <= l.pending;
      end
      if (grp.check_valid) begin
        lookups.push_back('{g: grp.check_group, w: grp.check_wire, pending: pending[grp.check_group],
                            due: cycle + 2});
        if (!pending[grp.check_group]) outstanding[grp.check_group]++;
      end

      // COMMITS AND STATUS
      if (cfg.group_commit_valid && cfg.group_commit_ready) begin
        waiting[cfg.group_commit.group] = cfg.group_commit;
        pending[cfg.group_commit.group] = 1'b1;
      end
      for (int g = 0; g < NUM_GROUPS; g++) begin
        if (pending[g] && (outstanding[g] == 0 || FAULT == 8) && FAULT != 7) apply(group_t'(g), now);
      end
      cfg.group_status_valid <= 1'b0;
      if (statuses.size() != 0 && statuses[0].due == cycle) begin
        status_t s;
        s = statuses.pop_front();
        cfg.group_status_valid <= 1'b1;
        cfg.group_status_pending <= pending[s.g];
        cfg.group_status_gen <= gen[s.g];
      end
      if (cfg.group_status_req) statuses.push_back('{g: cfg.group_status_group, due: cycle + STATUS_DELAY});

      // SCRUB
      if (cycle % 1024 == 0) begin
        group_t g;
        time_t bucket;
        g = group_t'((cycle / 1024) % NUM_GROUPS);
        bucket = time_t'((s_point[g] + 64'hFFFF) >> FRAC_W) + time_t'(active_derived[g].tau);
        if (!full[g] && ahead(bucket, now) < 0) begin
          full[g] = 1'b1;
          scrub_cycle[g] = cycle;
        end
      end

      // TIMERS AND WAKE ON RESUME
      for (int g = 0; g < NUM_GROUPS; g++) begin
        if (timer_armed[g] && ahead(timer_at[g], now) <= 0) begin
          timer_armed[g] = 1'b0;
          request[g] = 1'b1;
        end
        for (int c = 0; c < NUM_CLASSES; c++) begin
          if (paused_last[c] && !tm.class_paused[c] && lists[g*NUM_CLASSES+c].size() != 0)
            request[g] = 1'b1;
        end
      end
      paused_last = tm.class_paused;

      if (out_fifo.size() < OUT_DEPTH) serve(now);

      // OUTPUTS
      to_sched.valid <= out_fifo.size() != 0;
      if (out_fifo.size() != 0) to_sched.data <= out_fifo[0];
      direct.ready <= init_done && out_fifo.size() < OUT_DEPTH - 1;
      released.ready <= init_done && out_fifo.size() < OUT_DEPTH - 1;
      returned.ready <= init_done;
      cfg.group_commit_ready <= init_done;
      cfg.group_init_done <= init_done;
    end
  end


endmodule
