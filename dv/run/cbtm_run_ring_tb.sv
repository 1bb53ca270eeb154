// Unit testbench of the run slot ring against a model of one queue's list.
module cbtm_run_ring_tb;
  import cbtm_pkg::*;
  import cbtm_run_pkg::*;

  localparam run_slot_t SLOT = 5;
  localparam int IN_FLIGHT_MAX = 9;
  localparam longint unsigned SUSTAIN = 64'd12_345_678;
  localparam longint unsigned PEAK = 64'd4_567_890;
  localparam int IDLE_LIMIT = 40;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic start;
  desc_t start_link;
  more_t start_more;
  logic finish;
  logic read_valid;
  desc_t read_desc;
  run_number_t read_run;
  more_t read_behind;
  logic read_ready;
  logic read_rsp_valid;
  read_rsp_t read_rsp;
  logic written_valid;
  ring_pointer_t written_pointer;
  run_number_t written_run;
  ring_entry_t written_entry;
  logic store_valid;
  ring_pointer_t store_pointer;
  run_number_t store_run;
  ring_entry_t store_entry;
  logic store_accept;
  logic refill_request;
  ring_pointer_t refill_pointer;
  logic refill_grant;
  logic refill_valid;
  ring_pointer_t refill_word_pointer;
  ring_entry_t refill_word;
  logic head_valid;
  logic head_popped;
  ring_index_t head_index;
  handle_t head_handle;
  len_t head_len;
  logic head_link_valid;
  desc_t head_link;
  len_t head_next_len;
  product_t head_sustain;
  product_t head_peak;
  logic second_valid;
  logic pick;
  ring_pointer_t look_pointer;
  logic look_valid;
  product_t look_sustain;
  product_t look_peak;
  ring_pointer_t picked_pointer;
  logic more_valid;
  more_t more;
  logic more_from_pop;
  desc_t more_link;
  logic depart;
  logic rewind;
  ring_index_t rewind_index;
  logic idle;

  cbtm_run_ring u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .slot               (SLOT),
      .start              (start),
      .start_link         (start_link),
      .start_more         (start_more),
      .finish             (finish),
      .read_valid         (read_valid),
      .read_desc          (read_desc),
      .read_run           (read_run),
      .read_behind        (read_behind),
      .read_ready         (read_ready),
      .read_rsp_valid     (read_rsp_valid),
      .read_rsp           (read_rsp),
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
      .head_valid         (head_valid),
      .head_popped        (head_popped),
      .head_index         (head_index),
      .head_handle        (head_handle),
      .head_len           (head_len),
      .head_link_valid    (head_link_valid),
      .head_link          (head_link),
      .head_next_len      (head_next_len),
      .head_sustain       (head_sustain),
      .head_peak          (head_peak),
      .second_valid       (second_valid),
      .pick               (pick),
      .look_pointer       (look_pointer),
      .look_valid         (look_valid),
      .look_sustain       (look_sustain),
      .look_peak          (look_peak),
      .picked_pointer     (picked_pointer),
      .more_valid         (more_valid),
      .more               (more),
      .more_from_pop      (more_from_pop),
      .more_link          (more_link),
      .depart             (depart),
      .rewind             (rewind),
      .rewind_index       (rewind_index),
      .idle               (idle)
  );

  always #5 clk = ~clk;

  // RING RAM
  // One slot's part of the shared ring RAM. Grants stand for the slots'
  // refill arbiter, which serves a slot picked in the last cycle first and
  // others when no other slot asks.
  logic last_pick;

  cbtm_ram_1r1w #(
      .DEPTH(RING_DEPTH),
      .WIDTH($bits(ring_entry_t))
  ) u_ram (
      .clk    (clk),
      .wr_en  (store_valid && store_accept),
      .wr_addr(ring_index_t'(store_pointer)),
      .wr_data(store_entry),
      .rd_en  (refill_grant),
      .rd_addr(ring_index_t'(refill_pointer)),
      .rd_data(refill_word)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      refill_valid <= 1'b0;
      last_pick    <= 1'b0;
    end else begin
      refill_valid <= refill_grant;
      last_pick    <= pick;
    end
    refill_word_pointer <= refill_pointer;
  end

  // QUEUE MODEL
  // Descriptor numbers are handed out in turn and never reused while in the
  // queue. A link is valid only once the next descriptor is enqueued, and a
  // second link once the one after it is.
  desc_t queue_list[$];
  handle_t desc_handle[desc_t];
  len_t desc_len[desc_t];
  desc_t desc_link[desc_t];  // written when the next descriptor is enqueued, kept after a pop
  desc_t desc_second[desc_t];
  bit link_written_now;  // an enqueue of this cycle wrote these
  desc_t link_written_desc;
  bit second_written_now;
  desc_t second_written_desc;
  desc_t next_number;
  handle_t next_handle;

  typedef struct {
    desc_t desc;
    ring_index_t index;
  } picked_t;

  picked_t in_flight[$];
  picked_t sent_back[$];

  // Store pipelines
  typedef struct {
    bit valid;
    desc_t desc;
    bit from_pop;
    more_t more;
    desc_t link;
    more_t behind;
    run_number_t run;
    bit link_valid;
    bit second_valid;
    desc_t second;
  } pending_t;

  pending_t read_stage[2];
  pending_t pop_stage[2];
  pending_t pop_new;
  bit product_stage_valid[2];
  ring_pointer_t product_stage_pointer[2];
  run_number_t product_stage_run[2];
  ring_entry_t product_stage_entry[2];

  // Descriptors of the run in queue order, so entry p of the ring holds
  // run_order[p] while the run lasts
  desc_t run_order[$];
  int abs_picked;
  int line_phase;
  int pick_streak;
  int pick_streak_max;
  longint look_checks;
  longint stale_writes;
  longint refills_taken;
  longint refill_drops;

  int errors;
  longint cycle;
  longint cycles;
  int seed;
  longint picks_fresh;
  longint picks_back;
  longint releases;
  longint head_pops;
  longint rewinds;
  longint runs;
  longint reads;
  bit run_active;
  int idle_wait;
  int enqueue_percent;
  int pick_percent;
  longint ring_full_cycles;
  int read_streak;
  int read_streak_max;
  longint direct_reads;

  task automatic fail_at(string what);
    errors++;
    if (errors <= 20) $display("cycle %0d: %s", cycle, what);
  endtask

  function automatic int position(desc_t d);
    foreach (queue_list[i]) begin
      if (queue_list[i] == d) return i;
    end
    return -1;
  endfunction

  task automatic enqueue();
    desc_t d;
    d = next_number;
    next_number++;
    desc_link.delete(d);
    desc_second.delete(d);
    if (queue_list.size() > 0) begin
      desc_link[queue_list[$]] = d;
      link_written_now = 1'b1;
      link_written_desc = queue_list[$];
    end
    if (queue_list.size() > 1) begin
      desc_second[queue_list[$-1]] = d;
      second_written_now = 1'b1;
      second_written_desc = queue_list[$-1];
    end
    if (run_active) run_order.push_back(d);
    desc_handle[d] = next_handle;
    desc_len[d] = len_t'($urandom_range(LEN_MIN + WIRE_EXTRA, LEN_MAX + WIRE_EXTRA));
    next_handle++;
    queue_list.push_back(d);
  endtask

  function automatic more_t depth();
    return (queue_list.size() > MORE_MAX) ? more_t'(MORE_MAX) : more_t'(queue_list.size());
  endfunction

  // MAIN
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 200_000;
    void'($urandom(seed));
    errors = 0;
    picks_fresh = 0;
    picks_back = 0;
    releases = 0;
    head_pops = 0;
    rewinds = 0;
    runs = 0;
    reads = 0;
    run_active = 1'b0;
    idle_wait = 0;
    enqueue_percent = 50;
    pick_percent = 75;
    ring_full_cycles = 0;
    read_streak = 0;
    read_streak_max = 0;
    direct_reads = 0;
    look_pointer = '0;
    next_number = '0;
    next_handle = 32'h1000_0000;
    start = 1'b0;
    start_link = '0;
    start_more = '0;
    finish = 1'b0;
    read_ready = 1'b0;
    read_rsp_valid = 1'b0;
    read_rsp = '0;
    store_valid = 1'b0;
    store_pointer = '0;
    store_run = '0;
    store_entry = '0;
    refill_grant = 1'b0;
    abs_picked = 0;
    line_phase = 0;
    pick_streak = 0;
    pick_streak_max = 0;
    look_checks = 0;
    stale_writes = 0;
    refills_taken = 0;
    refill_drops = 0;
    pick = 1'b0;
    more_valid = 1'b0;
    more = '0;
    more_from_pop = 1'b0;
    more_link = '0;
    depart = 1'b0;
    rewind = 1'b0;
    rewind_index = '0;
    for (int i = 0; i < 2; i++) begin
      read_stage[i] = '{default: 0};
      pop_stage[i] = '{default: 0};
      product_stage_valid[i] = 1'b0;
    end

    repeat (5) @(posedge clk);
    #1 rst_n = 1'b1;

    for (cycle = 0; cycle < cycles; cycle++) begin
      // Outputs of the store and the multiplier for this cycle
      read_rsp_valid = read_stage[1].valid;
      if (read_stage[1].valid) begin
        read_rsp.slot = SLOT;
        read_rsp.run = read_stage[1].run;
        read_rsp.handle = desc_handle[read_stage[1].desc];
        read_rsp.len = desc_len[read_stage[1].desc];
        read_rsp.link = read_stage[1].link;
        read_rsp.next_len = desc_len.exists(read_stage[1].link) ? desc_len[read_stage[1].link] : '0;
        read_rsp.link_valid = read_stage[1].link_valid;
        read_rsp.second_link = read_stage[1].second;
        read_rsp.second_valid = read_stage[1].second_valid;
      end else begin
        read_rsp = '0;
      end
      more_valid = pop_stage[1].valid;
      more = pop_stage[1].more;
      more_from_pop = pop_stage[1].from_pop;
      more_link = pop_stage[1].link;
      store_valid = product_stage_valid[1];
      store_pointer = product_stage_pointer[1];
      store_run = product_stage_run[1];
      store_entry = product_stage_entry[1];
      store_entry.sustain = product_t'(64'(product_stage_entry[1].len) * SUSTAIN);
      store_entry.peak = product_t'(64'(product_stage_entry[1].len) * PEAK);

      #1;
      if (store_valid && !store_accept) stale_writes++;
      if (refill_valid) begin
        if (u_dut.refill_load) refills_taken++;
        else refill_drops++;
      end

      // Enqueues, with phases of a fast and a slow producer
      // One phase in four runs at the line rate: an enqueue, a taken read,
      // a pick and a departure whenever the ring allows
      if (cycle % 5000 == 0) begin
        line_phase = $urandom_range(0, 3) == 0;
        enqueue_percent = line_phase ? 100 : $urandom_range(5, 90);
        pick_percent = line_phase ? 100 : $urandom_range(0, 2) == 0 ? 5 : 75;
      end
      if (u_dut.held == (RING_INDEX_W + 1)'(RING_DEPTH)) ring_full_cycles++;
      link_written_now   = 1'b0;
      second_written_now = 1'b0;
      if ($urandom_range(0, 99) < enqueue_percent && queue_list.size() < 200) enqueue();

      // Read requests: the store takes most, and every target must be a
      // descriptor still in the queue
      read_ready   = line_phase || $urandom_range(0, 3) != 0;
      refill_grant = refill_request && (last_pick || line_phase || $urandom_range(0, 3) != 0);
      if (read_valid && read_ready) begin
        reads++;
        read_streak++;
        if (read_streak > read_streak_max) read_streak_max = read_streak;
        if (u_dut.direct_link || u_dut.direct_second) direct_reads++;
        if (position(read_desc) < 0) begin
          fail_at($sformatf("read of descriptor %0d, not in the queue", read_desc));
        end else if (int'(read_behind) > queue_list.size() - position(read_desc) - 1) begin
          fail_at($sformatf(
                  "read of descriptor %0d claims %0d behind, %0d are",
                  read_desc,
                  read_behind,
                  queue_list.size() - position(
                      read_desc
                  ) - 1
                  ));
        end
      end else begin
        read_streak = 0;
      end

      // Products of an entry near the head, against the model
      look_pointer = ring_pointer_t'(abs_picked + $urandom_range(0, 7) - 1);
      #1;
      if (look_valid) begin
        int at;
        at = abs_picked + int'(ring_pointer_t'(look_pointer - ring_pointer_t'(abs_picked) + 1)) - 1;
        look_checks++;
        if (at < 0 || at >= run_order.size()) begin
          fail_at($sformatf("look-up of entry %0d, outside the run", at));
        end else if (look_sustain != product_t'(64'(desc_len[run_order[at]]) * SUSTAIN)
            || look_peak != product_t'(64'(desc_len[run_order[at]]) * PEAK)) begin
          fail_at($sformatf("look-up products of entry %0d", at));
        end
      end

      // Picks, departures and send-backs
      pop_new = '{default: 0};
      pick = 1'b0;
      depart = 1'b0;
      rewind = 1'b0;
      finish = 1'b0;
      start = 1'b0;
      if (head_valid && in_flight.size() < IN_FLIGHT_MAX && $urandom_range(
              0, 99
          ) < pick_percent) begin
        picked_t p;
        desc_t   expected;
        pick = 1'b1;
        if (sent_back.size() > 0) begin
          expected = sent_back[0].desc;
          if (!head_popped) fail_at("a sent-back entry is offered as unpopped");
          if (head_index != sent_back[0].index) fail_at("sent-back entry at another index");
          void'(sent_back.pop_front());
          picks_back++;
        end else begin
          if (queue_list.size() == 0) begin
            fail_at("fresh pick with the queue empty");
            expected = '0;
          end else begin
            expected = queue_list[0];
          end
          if (head_popped) fail_at("a fresh entry is offered as popped");
          picks_fresh++;
        end
        if (head_handle != desc_handle[expected] || head_len != desc_len[expected]) begin
          fail_at($sformatf("head handle %h, expected %h", head_handle, desc_handle[expected]));
        end
        if (head_sustain != product_t'(64'(desc_len[expected]) * SUSTAIN)
            || head_peak != product_t'(64'(desc_len[expected]) * PEAK)) begin
          fail_at($sformatf(
                  "head products %h, expected %h, index %0d",
                  head_sustain,
                  product_t'(64'(desc_len[expected]) * SUSTAIN),
                  head_index
                  ));
        end
        if (!head_popped && queue_list.size() > 0) begin
          void'(queue_list.pop_front());
          pop_new = '{
              valid: 1'b1,
              desc: expected,
              from_pop: !head_link_valid,
              more: depth(),
              link: (queue_list.size() > 0) ? queue_list[0] : desc_t'($urandom()),
              behind: '0,
              run: '0,
              link_valid: 0,
              second_valid: 0,
              second: '0
          };
          if (head_link_valid) begin
            releases++;
            if (queue_list.size() == 0 || head_link != queue_list[0]) begin
              fail_at("release names a link that is not the next descriptor");
            end else if (head_next_len != desc_len[queue_list[0]]) begin
              fail_at("next length of a release");
            end
          end else begin
            head_pops++;
          end
        end
        p.desc  = expected;
        p.index = head_index;
        in_flight.push_back(p);
        if (abs_picked >= run_order.size() || run_order[abs_picked] != expected) begin
          fail_at($sformatf(
                  "pick of entry %0d is not the run's descriptor %0d", abs_picked, expected));
        end
        abs_picked++;
      end else if (in_flight.size() > 0 && $urandom_range(0, 99) < 3) begin
        rewind = 1'b1;
        rewind_index = in_flight[0].index;
        abs_picked -= in_flight.size();
        sent_back = {in_flight, sent_back};
        in_flight.delete();
        rewinds++;
      end
      if (pick) begin
        pick_streak++;
        if (pick_streak > pick_streak_max) pick_streak_max = pick_streak;
      end else begin
        pick_streak = 0;
      end
      if (!rewind && in_flight.size() > (pick ? 1 : 0) && (line_phase || $urandom_range(
              0, 1
          ) == 0)) begin
        depart = 1'b1;
        void'(in_flight.pop_front());
      end

      // Runs end at an empty queue or now and then, and start from a pick of
      // the queue head outside the ring
      if (run_active && !pick && !rewind && (pop_stage[1].valid && pop_stage[1].more == 0
          || $urandom_range(
              0, 999
          ) == 0)) begin
        finish = 1'b1;
        run_active = 1'b0;
      end
      if (!run_active && !finish && in_flight.size() == 0 && sent_back.size() == 0
          && !read_stage[0].valid && !read_stage[1].valid && !pop_stage[0].valid && !pop_stage[1].valid) begin
        if (idle !== 1'b1) begin
          idle_wait++;
          if (idle_wait > IDLE_LIMIT) begin
            if (errors < 3)
              $display(
                  "  known=%0b w=%0d p=%0d pk=%0d dep=%0d",
                  u_dut.known_valid,
                  u_dut.written,
                  u_dut.popped,
                  u_dut.picked,
                  u_dut.departed
              );
            fail_at("ring not idle with nothing held");
            idle_wait = 0;
          end
        end else if (queue_list.size() >= 2 && $urandom_range(0, 3) == 0 && !pick) begin
          void'(queue_list.pop_front());
          start = 1'b1;
          start_link = queue_list[0];
          run_order = queue_list;
          abs_picked = 0;
          start_more = depth();
          run_active = 1'b1;
          idle_wait = 0;
          runs++;
        end
      end else if (idle === 1'b1 && (in_flight.size() > 0 || sent_back.size() > 0)) begin
        fail_at("ring idle while it holds picked packets");
      end

      // Store and multiplier pipelines
      // The link RAM is read in the cycle after the handshake, and a link
      // not yet written reads as an old word
      // A link written by an enqueue of the access cycle is forwarded and
      // marked valid, and a second link forwarded marks both.
      if (read_stage[0].valid) begin
        desc_t d;
        bit link_hit;
        bit second_hit;
        d = read_stage[0].desc;
        link_hit = link_written_now && link_written_desc == d;
        second_hit = second_written_now && second_written_desc == d;
        read_stage[0].link_valid = read_stage[0].behind != 0 || link_hit || second_hit;
        read_stage[0].second_valid = read_stage[0].behind > 1 || second_hit;
        read_stage[0].link = (read_stage[0].link_valid && desc_link.exists(d)) ? desc_link[d] :
            desc_t'($urandom());
        read_stage[0].second = (read_stage[0].second_valid && desc_second.exists(d)) ?
            desc_second[d] : desc_t'($urandom());
        if (read_stage[0].link_valid && !desc_link.exists(d)) fail_at("valid link never written");
        if (read_stage[0].second_valid && !desc_second.exists(d))
          fail_at("valid second link never written");
      end
      read_stage[1] = read_stage[0];
      read_stage[0] = '{
          valid: read_valid && read_ready,
          desc: read_desc,
          from_pop: 0,
          more: '0,
          link: '0,
          behind: read_behind,
          run: read_run,
          link_valid: 0,
          second_valid: 0,
          second: '0
      };
      pop_stage[1] = pop_stage[0];
      pop_stage[0] = pop_new;
      product_stage_valid[1] = product_stage_valid[0];
      product_stage_pointer[1] = product_stage_pointer[0];
      product_stage_run[1] = product_stage_run[0];
      product_stage_entry[1] = product_stage_entry[0];
      product_stage_valid[0] = written_valid;
      product_stage_pointer[0] = written_pointer;
      product_stage_run[0] = written_run;
      product_stage_entry[0] = written_entry;

      @(posedge clk);
      #1;
    end

    $display(
        "run_ring: %0d cycles, %0d runs, %0d reads (%0d direct, longest streak %0d), %0d fresh picks (%0d releases, %0d pops), %0d picks of sent-back packets, %0d rewinds, %0d cycles full, %0d errors",
        cycles, runs, reads, direct_reads, read_streak_max, picks_fresh, releases, head_pops,
        picks_back, rewinds, ring_full_cycles, errors);
    $display(
        "run_ring: longest pick streak %0d, %0d look-ups checked, %0d refills loaded, %0d dropped, %0d writes of an earlier run",
        pick_streak_max, look_checks, refills_taken, refill_drops, stale_writes);
    // A backlogged queue must be read at one descriptor per cycle, and the
    // window must give a head in every cycle at the line rate
    if (errors != 0 || picks_fresh < cycles / 20 || releases == 0 || head_pops == 0 || picks_back == 0
        || ring_full_cycles == 0 || direct_reads == 0 || read_streak_max < 8 || pick_streak_max < 32
        || look_checks == 0 || refills_taken == 0 || refill_drops == 0 || stale_writes == 0) begin
      $fatal(1, "run_ring: FAIL");
    end
    $display("run_ring: PASS");
    $finish;
  end

endmodule
