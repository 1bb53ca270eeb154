// Descriptor ring of one run slot: read-ahead, pointers and the window of the ring RAM.
module cbtm_run_ring
  import cbtm_pkg::*;
  import cbtm_run_pkg::*;
(
    input logic      clk,
    input logic      rst_n,
    input run_slot_t slot,

    // Run start, from the pop response of the starting pick
    input logic  start,
    input desc_t start_link,
    input more_t start_more,
    input logic  finish,      // drop entries that were only read

    // Read-ahead
    output logic        read_valid,
    output desc_t       read_desc,
    output run_number_t read_run,
    output more_t       read_behind,
    output logic        read_short,      // few entries read ahead of the picks
    input  logic        read_ready,
    input  logic        read_rsp_valid,
    input  read_rsp_t   read_rsp,

    // Responses toward the multipliers and the ring RAM
    output logic          written_valid,
    output ring_pointer_t written_pointer,
    output run_number_t   written_run,
    output ring_entry_t   written_entry,    // products left at zero

    // Ring RAM writes of this slot, with products
    input  logic          store_valid,
    input  ring_pointer_t store_pointer,
    input  run_number_t   store_run,
    input  ring_entry_t   store_entry,
    output logic          store_accept,

    // Window refills from the ring RAM
    output logic          refill_request,
    output ring_pointer_t refill_pointer,
    input  logic          refill_grant,
    input  logic          refill_valid,         // a word for this slot
    input  ring_pointer_t refill_word_pointer,
    input  ring_entry_t   refill_word,

    // Next unpicked entry
    output logic        head_valid,
    output logic        head_popped,      // popped by an earlier pick and sent back
    output ring_index_t head_index,
    output handle_t     head_handle,
    output len_t        head_len,
    output logic        head_link_valid,  // a release may name head_link as the new head
    output desc_t       head_link,
    output len_t        head_next_len,
    output product_t    head_sustain,
    output product_t    head_peak,
    output logic        second_valid,     // the entry behind the head is complete
    input  logic        pick,

    // Products of any held entry, for the chain
    input  ring_pointer_t look_pointer,
    output logic          look_valid,
    output product_t      look_sustain,
    output product_t      look_peak,
    output ring_pointer_t picked_pointer,

    // Pop and release responses of this slot's picks
    input logic  more_valid,
    input more_t more,
    input logic  more_from_pop,  // the pick popped the head, and more_link is the new head
    input desc_t more_link,

    // Departures and send-backs
    input logic        depart,
    input logic        rewind,
    input ring_index_t rewind_index,

    output logic idle  // nothing held and no read in flight
);

  localparam int KNOWN = 2;  // descriptors known and not read
  // Below this many unpicked entries a read goes ahead of a head pop. It
  // covers the head, the keys behind it and the reads in flight.
  localparam int SHORT = 8;

  typedef ring_pointer_t pointer_t;

  typedef struct packed {
    logic     valid;
    logic     drop;    // the run finished after the read
    logic     link;    // the count behind it shows a link
    logic     second;  // and a second link
    pointer_t place;
  } flight_t;

  // POINTERS
  // departed <= picked <= popped <= written, each modulo twice the depth.
  // Entries from picked to popped were popped and sent back.
  pointer_t departed;
  pointer_t picked;
  pointer_t popped;
  pointer_t written;
  pointer_t held;  // entries from departed to written
  pointer_t unpopped;  // entries read and not popped

  assign held = written - departed;
  assign unpopped = written - popped;

  // LIST FOLLOWING
  // Two reads can be in flight. Each response names the descriptor behind
  // the one read and the one after that, so the slot reads one per cycle.
  logic active;  // from start to finish
  run_number_t run_q;
  more_t more_seen;  // queue depth after the last response
  logic [1:0] pops_open;  // fresh picks whose responses have not come back
  logic [KNOWN-1:0] known_valid;
  desc_t known_desc[KNOWN];
  logic reread;  // the last entry's link was read before one was behind it
  desc_t last_desc;  // descriptor of the last entry
  flight_t flight_0;  // handshaken in the last cycle
  flight_t flight_1;  // answered in this cycle

  // Descriptors in the queue beyond the entries read and not popped
  logic signed [MORE_W+1:0] beyond;

  assign beyond = $signed(
      {2'b0, more_seen}
  ) - $signed(
      {5'b0, pops_open}
  ) - $signed(
      (MORE_W + 2)'(unpopped)
  );

  function automatic more_t clip(logic signed [MORE_W+1:0] x);
    if (x < 0) return '0;
    if (x > $signed((MORE_W + 2)'(MORE_MAX))) return more_t'(MORE_MAX);
    return more_t'(x);
  endfunction

  // The response of this cycle, and what it adds to the known descriptors
  logic     response;
  pointer_t known_end;  // place of the last descriptor known, read or not
  pointer_t response_ahead;
  logic     adds_link;
  logic     adds_second;
  logic     direct_link;  // read the response's link in this cycle
  logic     direct_second;

  assign response = flight_1.valid && !flight_1.drop && read_rsp_valid && read_rsp.slot == slot
      && read_rsp.run == run_q;
  assign known_end = written + pointer_t'(known_valid[0]) + pointer_t'(known_valid[1]) - 1'b1;
  assign response_ahead = known_end - flight_1.place;
  assign adds_link = response && response_ahead == '0 && read_rsp.link_valid;
  assign adds_second = response && response_ahead <= pointer_t'(1) && read_rsp.second_valid
      && read_rsp.link_valid;

  // A direct read must be decided from registers, so it follows the count
  // behind that went out with the read, not the valid bits that come back.
  assign direct_link = response && !known_valid[0] && response_ahead == '0 && flight_1.link;
  assign direct_second = response && !known_valid[0] && response_ahead == pointer_t'(1)
      && flight_1.second;

  // READ REQUEST
  logic read_append;
  logic read_again;

  assign read_append = active && held < pointer_t'(RING_DEPTH)
      && (known_valid[0] || direct_link || direct_second);
  assign read_again = active && reread && !known_valid[0] && !flight_0.valid && !flight_1.valid
      && unpopped != '0 && beyond > 0;
  assign read_valid = read_append || read_again;
  assign read_run = run_q;
  assign read_short = active && (written - picked) < pointer_t'(SHORT);

  always_comb begin
    if (known_valid[0]) begin
      read_desc = known_desc[0];
    end else if (direct_second) begin
      read_desc = read_rsp.second_link;
    end else if (direct_link) begin
      read_desc = read_rsp.link;
    end else begin
      read_desc = last_desc;
    end
    read_behind = read_append ? clip(beyond - 1) : clip(beyond);
  end

  logic read_fire;
  logic fresh_pick;

  assign read_fire  = read_valid && read_ready;
  assign fresh_pick = pick && picked == popped;

  // KNOWN DESCRIPTORS
  // Descriptors from the response go behind those already known, and the one
  // read in this cycle leaves the front.
  desc_t             added            [KNOWN];
  logic  [      1:0] added_count;
  logic  [KNOWN-1:0] known_valid_next;
  desc_t             known_desc_next  [KNOWN];

  always_comb begin
    added_count = 2'd0;
    added[0] = read_rsp.link;
    added[1] = read_rsp.second_link;
    if (adds_link && adds_second) begin
      added_count = 2'd2;
    end else if (adds_link) begin
      added_count = 2'd1;
    end else if (adds_second) begin
      added_count = 2'd1;
      added[0] = read_rsp.second_link;
    end

    known_valid_next = known_valid;
    known_desc_next  = known_desc;
    for (int i = 0; i < int'(added_count); i++) begin
      if (!known_valid_next[0]) begin
        known_valid_next[0] = 1'b1;
        known_desc_next[0]  = added[i];
      end else begin
        known_valid_next[1] = 1'b1;
        known_desc_next[1]  = added[i];
      end
    end
    if (read_fire && read_append) begin
      known_valid_next[0] = known_valid_next[1];
      known_desc_next[0]  = known_desc_next[1];
      known_valid_next[1] = 1'b0;
    end
  end

  // A pop of the head names the new head, which the ring follows when it
  // holds nothing unpopped and knows nothing more. Only the response of the
  // last fresh pick names the present head.
  logic follow_pop;

  assign follow_pop = active && more_valid && more_from_pop && unpopped == '0
      && known_valid == '0 && !flight_0.valid && !flight_1.valid && pops_open == 2'd1
      && !fresh_pick;

  // STATE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      departed    <= '0;
      picked      <= '0;
      popped      <= '0;
      written     <= '0;
      active      <= 1'b0;
      run_q       <= '0;
      pops_open   <= '0;
      more_seen   <= '0;
      known_valid <= '0;
      reread      <= 1'b0;
      flight_0    <= '0;
      flight_1    <= '0;
    end else begin
      // Reads and responses
      flight_1 <= flight_0;
      flight_0 <= '{
          valid: read_fire,
          drop: finish,
          link: read_behind != '0,
          second: read_behind > more_t'(1),
          place: read_append ? written : written - 1'b1
      };
      if (finish) begin
        flight_1.drop <= 1'b1;
      end
      if (read_fire && read_append) begin
        written <= written + 1'b1;
      end
      known_valid <= known_valid_next;
      if (read_fire && read_again) begin
        reread <= 1'b0;
      end else if (response && response_ahead == '0) begin
        reread <= !read_rsp.link_valid;
      end

      // Picks and their responses
      if (pick) begin
        picked <= picked + 1'b1;
        if (fresh_pick) begin
          popped <= popped + 1'b1;
        end
      end else if (rewind) begin
        picked <= {picked[RING_INDEX_W] ^ (rewind_index > picked[RING_INDEX_W-1:0]), rewind_index};
      end
      case ({
        fresh_pick, more_valid
      })
        2'b10:   pops_open <= pops_open + 1'b1;
        2'b01:   pops_open <= pops_open - 1'b1;
        default: pops_open <= pops_open;
      endcase
      if (more_valid) begin
        more_seen <= more;
      end
      if (follow_pop) begin
        known_valid <= {1'b0, more != '0};
        reread <= 1'b0;
      end

      if (depart) begin
        departed <= departed + 1'b1;
      end

      // Start and finish
      if (start) begin
        active      <= 1'b1;
        run_q       <= run_q + 1'b1;
        departed    <= '0;
        picked      <= '0;
        popped      <= '0;
        written     <= '0;
        pops_open   <= '0;
        more_seen   <= start_more;
        known_valid <= {1'b0, start_more != '0};
        reread      <= 1'b0;
      end else if (finish) begin
        active      <= 1'b0;
        written     <= popped;
        known_valid <= '0;
        reread      <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    known_desc <= known_desc_next;
    if (read_fire && read_append) begin
      last_desc <= read_desc;
    end
    if (start) begin
      known_desc[0] <= start_link;
    end else if (follow_pop) begin
      known_desc[0] <= more_link;
    end
  end

  // RESPONSES TOWARD THE RAM
  // A reread writes its entry again with the link it found.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written_valid <= 1'b0;
    end else begin
      written_valid <= response;
    end
  end

  always_ff @(posedge clk) begin
    written_pointer <= flight_1.place;
    written_run <= run_q;
    written_entry <= '{
        handle: read_rsp.handle,
        len: read_rsp.len,
        link: read_rsp.link,
        next_len: read_rsp.next_len,
        link_valid: read_rsp.link_valid,
        sustain: '0,
        peak: '0
    };
  end

  // WINDOW
  // Entries picked + 0 to picked + RING_WINDOW - 1 in a shift register that
  // moves at every pick. An entry comes by a direct load in the cycle of its
  // RAM write, or by a refill when it was written before it entered the
  // window.
  typedef logic [RING_WINDOW-1:0] window_bits_t;
  typedef logic [$clog2(RING_WINDOW)-1:0] window_place_t;

  window_bits_t window_valid;
  window_bits_t window_requested;
  ring_entry_t  window_entry                                                 [RING_WINDOW];
  pointer_t     stored;  // entries written to the RAM in this run
  logic         last_valid;  // products of the last picked entry
  product_t     last_sustain;
  product_t     last_peak;

  window_bits_t window_valid_next;
  window_bits_t window_valid_moved;  // after the pick or clear of this cycle
  window_bits_t window_requested_next;
  ring_entry_t  window_entry_next                                            [RING_WINDOW];
  pointer_t     rewound;
  pointer_t     picked_next;
  logic         clear;
  pointer_t     store_place;
  pointer_t     refill_place;
  logic         refill_load;
  logic         direct_load;

  assign rewound = {picked[RING_INDEX_W] ^ (rewind_index > picked[RING_INDEX_W-1:0]), rewind_index};
  assign clear = start || (rewind && !pick);
  assign window_valid_moved = clear ? '0 : pick ? window_valid >> 1 : window_valid;

  always_comb begin
    if (start) begin
      picked_next = '0;
    end else if (pick) begin
      picked_next = picked + 1'b1;
    end else if (rewind) begin
      picked_next = rewound;
    end else begin
      picked_next = picked;
    end
  end

  assign store_accept = store_valid && store_run == run_q;
  assign store_place = store_pointer - picked_next;
  assign refill_place = refill_word_pointer - picked_next;
  assign direct_load = store_accept && !start && store_place < pointer_t'(RING_WINDOW);

  // A word read before a rewind still holds its entry, and one of an
  // earlier run lies outside the new run's written entries.
  assign refill_load = refill_valid && !clear
      && refill_place < pointer_t'(RING_WINDOW) && refill_place < written - picked_next
      && !window_valid_moved[refill_place[$bits(
      window_place_t
  )-1:0]];

  // Refill request, from registers: the first entry that is missing and
  // already in the RAM
  window_place_t refill_position;
  pointer_t      in_ram;
  pointer_t      in_ring;

  assign in_ram  = stored - picked;
  assign in_ring = written - picked;

  always_comb begin
    refill_request  = 1'b0;
    refill_position = '0;
    for (int k = RING_WINDOW - 1; k >= 0; k--) begin
      if (!window_valid[k] && !window_requested[k] && pointer_t'(k) < in_ram
          && pointer_t'(k) < in_ring) begin
        refill_request  = 1'b1;
        refill_position = window_place_t'(unsigned'(k));
      end
    end
  end

  assign refill_pointer = picked + pointer_t'(refill_position);

  always_comb begin
    window_valid_next     = window_valid;
    window_requested_next = window_requested;
    window_entry_next     = window_entry;

    window_valid_next     = window_valid_moved;
    if (clear) begin
      window_requested_next = '0;
    end else if (pick) begin
      window_requested_next = window_requested >> 1;
      for (int k = 0; k < RING_WINDOW - 1; k++) begin
        window_entry_next[k] = window_entry[k+1];
      end
    end

    // A pick leaves the head valid, so a granted position is never the one
    // shifted out
    if (refill_grant && !clear) begin
      window_requested_next[refill_position-window_place_t'(pick)] = 1'b1;
    end

    if (refill_valid && !clear && refill_place < pointer_t'(RING_WINDOW)) begin
      window_requested_next[refill_place[$bits(window_place_t)-1:0]] = 1'b0;
    end
    if (refill_load) begin
      window_valid_next[refill_place[$bits(window_place_t)-1:0]] = 1'b1;
      window_entry_next[refill_place[$bits(window_place_t)-1:0]] = refill_word;
    end

    // A direct load wins over a refill word of the same entry
    if (direct_load) begin
      window_valid_next[store_place[$bits(window_place_t)-1:0]] = 1'b1;
      window_entry_next[store_place[$bits(window_place_t)-1:0]] = store_entry;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window_valid     <= '0;
      window_requested <= '0;
      stored           <= '0;
      last_valid       <= 1'b0;
    end else begin
      window_valid     <= window_valid_next;
      window_requested <= window_requested_next;
      if (start) begin
        stored <= '0;
      end else if (store_accept) begin
        stored <= store_pointer + 1'b1;
      end
      if (clear) begin
        last_valid <= 1'b0;
      end else if (pick) begin
        last_valid <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    window_entry <= window_entry_next;
    if (pick) begin
      last_sustain <= window_entry[0].sustain;
      last_peak    <= window_entry[0].peak;
    end
  end

  // HEAD
  assign head_valid = picked != written && window_valid[0];
  assign second_valid = (written - picked) > pointer_t'(1) && window_valid[1];
  assign head_popped = picked != popped;
  assign head_index = ring_index_t'(picked);
  assign head_handle = window_entry[0].handle;
  assign head_len = window_entry[0].len;
  assign head_link_valid = window_entry[0].link_valid;
  assign head_link = window_entry[0].link;
  assign head_next_len = window_entry[0].next_len;
  assign head_sustain = window_entry[0].sustain;
  assign head_peak = window_entry[0].peak;

  // LOOK-UP
  // The window and the last picked entry, for the chain
  pointer_t look_place;
  logic     look_held;

  assign look_place = look_pointer - picked;
  assign look_held  = (look_pointer - departed) < held;

  always_comb begin
    look_valid   = 1'b0;
    look_sustain = last_sustain;
    look_peak    = last_peak;
    if (look_place < pointer_t'(RING_WINDOW)) begin
      look_valid   = look_held && window_valid[look_place[$bits(window_place_t)-1:0]];
      look_sustain = window_entry[look_place[$bits(window_place_t)-1:0]].sustain;
      look_peak    = window_entry[look_place[$bits(window_place_t)-1:0]].peak;
    end else if (look_place == '1) begin
      look_valid = look_held && last_valid;
    end
  end

  assign picked_pointer = picked;

  assign idle = departed == written && !flight_0.valid && !flight_1.valid;

endmodule
