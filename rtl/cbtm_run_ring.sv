// Descriptor ring of one run slot, with its read-ahead requests.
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
    input  logic        read_ready,
    input  logic        read_rsp_valid,
    input  read_rsp_t   read_rsp,

    // Products of each new record, written back by the caller
    output logic        written_valid,
    output ring_index_t written_index,
    output len_t        written_len,
    input  logic        product_valid,
    input  ring_index_t product_index,
    input  product_t    product_sustain,
    input  product_t    product_peak,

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

  typedef ring_pointer_t pointer_t;

  typedef struct packed {
    logic     valid;
    logic     drop;    // the run finished after the read
    logic     append;  // a new entry, not a reread of the last one
    logic     link;    // the count behind it shows a link
    logic     second;  // and a second link
    pointer_t place;
  } flight_t;

  // ENTRIES
  handle_t                   entry_handle                              [RING_DEPTH];
  len_t                      entry_len                                 [RING_DEPTH];
  desc_t                     entry_link                                [RING_DEPTH];
  len_t                      entry_next                                [RING_DEPTH];
  product_t                  entry_sustain                             [RING_DEPTH];
  product_t                  entry_peak                                [RING_DEPTH];
  logic     [RING_DEPTH-1:0] entry_link_ok;
  logic     [RING_DEPTH-1:0] entry_record;
  logic     [RING_DEPTH-1:0] entry_products;

  // POINTERS
  // departed <= picked <= popped <= written, each modulo twice the depth.
  // Entries from picked to popped were popped and sent back.
  pointer_t                  departed;
  pointer_t                  picked;
  pointer_t                  popped;
  pointer_t                  written;
  pointer_t                  held;  // entries from departed to written
  pointer_t                  unpopped;  // entries read and not popped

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

  logic product_accept;

  // Products of an entry dropped by a finish can arrive after its index was
  // handed out again. The new entry's record comes later than that, so
  // products are taken only for an entry whose record is in, and not in the
  // cycle in which the index is handed out.
  assign product_accept = product_valid && entry_record[product_index]
      && !(read_fire && read_append && product_index == ring_index_t'(written));

  ring_index_t response_index;

  assign response_index = ring_index_t'(flight_1.place);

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
      departed       <= '0;
      picked         <= '0;
      popped         <= '0;
      written        <= '0;
      active         <= 1'b0;
      run_q          <= '0;
      pops_open      <= '0;
      more_seen      <= '0;
      known_valid    <= '0;
      reread         <= 1'b0;
      flight_0       <= '0;
      flight_1       <= '0;
      entry_record   <= '0;
      entry_products <= '0;
    end else begin
      // Reads and responses
      flight_1 <= flight_0;
      flight_0 <= '{
          valid: read_fire,
          drop: finish,
          append: read_append,
          link: read_behind != '0,
          second: read_behind > more_t'(1),
          place: read_append ? written : written - 1'b1
      };
      if (finish) begin
        flight_1.drop <= 1'b1;
      end
      if (read_fire && read_append) begin
        written <= written + 1'b1;
        entry_record[written[RING_INDEX_W-1:0]] <= 1'b0;
        entry_products[written[RING_INDEX_W-1:0]] <= 1'b0;
      end
      known_valid <= known_valid_next;
      if (read_fire && read_again) begin
        reread <= 1'b0;
      end else if (response && response_ahead == '0) begin
        reread <= !read_rsp.link_valid;
      end
      if (response && flight_1.append) begin
        entry_record[response_index] <= 1'b1;
      end
      if (product_accept) begin
        entry_products[product_index] <= 1'b1;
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

  // ENTRY WRITES
  always_ff @(posedge clk) begin
    if (response) begin
      if (flight_1.append) begin
        entry_handle[response_index] <= read_rsp.handle;
        entry_len[response_index]    <= read_rsp.len;
      end
      entry_link[response_index]    <= read_rsp.link;
      entry_next[response_index]    <= read_rsp.next_len;
      entry_link_ok[response_index] <= read_rsp.link_valid;
    end
    if (product_accept) begin
      entry_sustain[product_index] <= product_sustain;
      entry_peak[product_index]    <= product_peak;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written_valid <= 1'b0;
    end else begin
      written_valid <= response && flight_1.append;
    end
  end

  always_ff @(posedge clk) begin
    written_index <= response_index;
    written_len   <= read_rsp.len;
  end

  // HEAD
  ring_index_t pick_index;
  ring_index_t second_index;
  ring_index_t look_index;

  assign pick_index = ring_index_t'(picked);
  assign second_index = pick_index + 1'b1;
  assign look_index = ring_index_t'(look_pointer);
  assign head_valid = picked != written && entry_record[pick_index] && entry_products[pick_index];
  assign second_valid = (written - picked) > pointer_t'(1) && entry_record[second_index]
      && entry_products[second_index];
  assign head_popped = picked != popped;
  assign head_index = pick_index;
  assign head_handle = entry_handle[pick_index];
  assign head_len = entry_len[pick_index];
  assign head_link_valid = entry_link_ok[pick_index];
  assign head_link = entry_link[pick_index];
  assign head_next_len = entry_next[pick_index];
  assign head_sustain = entry_sustain[pick_index];
  assign head_peak = entry_peak[pick_index];

  assign look_valid = (look_pointer - departed) < held && entry_record[look_index]
      && entry_products[look_index];
  assign look_sustain = entry_sustain[look_index];
  assign look_peak = entry_peak[look_index];
  assign picked_pointer = picked;

  assign idle = departed == written && !flight_0.valid && !flight_1.valid;

endmodule
