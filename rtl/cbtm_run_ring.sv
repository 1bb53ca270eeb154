// Descriptor ring of one run slot, with its read-ahead requests.
module cbtm_run_ring
  import cbtm_pkg::*;
  import cbtm_run_pkg::*;
(
    input logic      clk,
    input logic      rst_n,
    input run_slot_t slot,

    // Run start, from the pop response of the starting pick
    input logic start,
    input desc_t start_link,
    input more_t start_more,
    input logic finish,  // drop entries that were only read

    // Read-ahead
    output logic      read_valid,
    output desc_t     read_desc,
    input  logic      read_ready,
    input  logic      read_rsp_valid,
    input  read_rsp_t read_rsp,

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
    input  logic        pick,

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

  localparam int POINTER_W = RING_INDEX_W + 1;

  typedef logic [POINTER_W-1:0] pointer_t;

  typedef enum logic [1:0] {
    NEXT_NONE,    // no descriptor known behind the last entry
    NEXT_FOLLOW,  // next_desc is the descriptor behind the last entry
    NEXT_REREAD,  // the last entry's link was read before one was behind it
    NEXT_WAIT     // a read is in flight
  } next_e;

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
  next_e       next_state;
  desc_t       next_desc;
  desc_t       last_desc;  // descriptor of the last entry
  more_t       more_seen;  // queue depth after the last response
  logic  [1:0] pops_open;  // fresh picks whose responses have not come back
  logic        read_append;  // the read in flight adds an entry
  logic        read_link_ok;  // a descriptor was behind it when it was issued
  logic        read_drop;  // the run finished while the read was in flight
  logic        behind_known;  // the queue holds more than the ring has read
  logic        active;  // from start to finish

  // The depth of the last response less the picks since, against the
  // entries read and not popped
  assign behind_known = ({1'b0, more_seen} - {4'b0, pops_open}) > (MORE_W + 1)'(unpopped);

  always_comb begin
    read_valid = 1'b0;
    read_desc  = next_desc;
    if (held < pointer_t'(RING_DEPTH) && behind_known) begin
      if (next_state == NEXT_FOLLOW) begin
        read_valid = 1'b1;
      end else if (next_state == NEXT_REREAD && unpopped != '0) begin
        read_valid = 1'b1;
        read_desc  = last_desc;
      end
    end
  end

  logic read_fire;
  logic fresh_pick;
  logic own_response;
  logic response;

  assign read_fire    = read_valid && read_ready;
  assign fresh_pick   = pick && picked == popped;
  assign own_response = read_rsp_valid && read_rsp.slot == slot;
  assign response     = own_response && !read_drop;

  ring_index_t last_index;
  logic        product_accept;

  // Products of an entry dropped by a finish can arrive after its index was
  // handed out again. The new entry's record comes later than that, so
  // products are taken only for an entry whose record is in.
  assign product_accept = product_valid && entry_record[product_index];

  assign last_index = ring_index_t'(written - 1'b1);

  // STATE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      departed       <= '0;
      picked         <= '0;
      popped         <= '0;
      written        <= '0;
      next_state     <= NEXT_NONE;
      active         <= 1'b0;
      pops_open      <= '0;
      more_seen      <= '0;
      read_drop      <= 1'b0;
      entry_record   <= '0;
      entry_products <= '0;
    end else begin
      // Read issue and response
      if (read_fire) begin
        next_state <= NEXT_WAIT;
        read_drop  <= 1'b0;
        if (next_state == NEXT_FOLLOW) begin
          written <= written + 1'b1;
          entry_record[written[RING_INDEX_W-1:0]] <= 1'b0;
          entry_products[written[RING_INDEX_W-1:0]] <= 1'b0;
        end
      end else if (own_response) begin
        if (read_drop) begin
          next_state <= NEXT_NONE;
        end else begin
          next_state <= read_link_ok ? NEXT_FOLLOW : NEXT_REREAD;
        end
      end
      if (response && read_append) begin
        entry_record[last_index] <= 1'b1;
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

      // A pop of the head names the new head, which the ring follows when
      // it holds nothing unpopped
      if (active && more_valid && more_from_pop && !read_fire && next_state != NEXT_WAIT
          && unpopped == '0) begin
        next_state <= (more != '0) ? NEXT_FOLLOW : NEXT_NONE;
      end

      if (depart) begin
        departed <= departed + 1'b1;
      end

      // Start and finish
      if (start) begin
        active     <= 1'b1;
        departed   <= '0;
        picked     <= '0;
        popped     <= '0;
        written    <= '0;
        pops_open  <= '0;
        more_seen  <= start_more;
        next_state <= (start_more != '0) ? NEXT_FOLLOW : NEXT_NONE;
      end else if (finish) begin
        active  <= 1'b0;
        written <= popped;
        if ((next_state == NEXT_WAIT && !own_response) || read_fire) begin
          read_drop  <= 1'b1;
          next_state <= NEXT_WAIT;
        end else begin
          next_state <= NEXT_NONE;
        end
      end
    end
  end

  // Bookkeeping of the read in flight and the list position
  always_ff @(posedge clk) begin
    // A link read while no descriptor was known behind it may be stale, so
    // it is read again once a response shows one.
    if (read_fire && next_state == NEXT_FOLLOW) begin
      read_append  <= 1'b1;
      read_link_ok <= ({1'b0, more_seen} - {4'b0, pops_open}) > (MORE_W + 1)'(unpopped + 1'b1);
      last_desc    <= next_desc;
    end else if (read_fire) begin
      read_append  <= 1'b0;
      read_link_ok <= 1'b1;
    end
    if (response) begin
      next_desc <= read_rsp.link;
    end
    if (start) begin
      next_desc <= start_link;
    end else if (active && more_valid && more_from_pop && !read_fire && next_state != NEXT_WAIT
        && unpopped == '0) begin
      next_desc <= more_link;
    end
  end

  // ENTRY WRITES
  always_ff @(posedge clk) begin
    if (response) begin
      if (read_append) begin
        entry_handle[last_index] <= read_rsp.handle;
        entry_len[last_index]    <= read_rsp.len;
      end
      entry_link[last_index]    <= read_rsp.link;
      entry_next[last_index]    <= read_rsp.next_len;
      entry_link_ok[last_index] <= read_link_ok;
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
      written_valid <= response && read_append;
    end
  end

  always_ff @(posedge clk) begin
    written_index <= last_index;
    written_len   <= read_rsp.len;
  end

  // HEAD
  ring_index_t pick_index;

  assign pick_index = ring_index_t'(picked);
  assign head_valid = picked != written && entry_record[pick_index] && entry_products[pick_index];
  assign head_popped = picked != popped;
  assign head_index = pick_index;
  assign head_handle = entry_handle[pick_index];
  assign head_len = entry_len[pick_index];
  assign head_link_valid = entry_link_ok[pick_index];
  assign head_link = entry_link[pick_index];
  assign head_next_len = entry_next[pick_index];
  assign head_sustain = entry_sustain[pick_index];
  assign head_peak = entry_peak[pick_index];

  assign idle = departed == written && next_state != NEXT_WAIT;

endmodule
