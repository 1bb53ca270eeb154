// Read arbiter, shared product multipliers and ring RAM of the run slots.
module cbtm_run_reads
  import cbtm_pkg::*;
  import cbtm_run_pkg::*;
#(
    parameter int SLOTS = RUN_SLOTS
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic [OVERHEAD_W-1:0] overhead,

    // Read requests of the rings
    input  logic        [RUN_SLOTS-1:0] ring_read_valid,
    input  desc_t                       ring_read_desc  [RUN_SLOTS],
    input  run_number_t                 ring_read_run   [RUN_SLOTS],
    input  more_t                       ring_read_behind[RUN_SLOTS],
    input  logic        [RUN_SLOTS-1:0] ring_read_short,
    output logic        [RUN_SLOTS-1:0] read_grant,

    output logic        read_valid,
    output run_slot_t   read_slot,
    output desc_t       read_desc,
    output run_number_t read_run,
    output more_t       read_behind,
    output logic        read_urgent,
    input  logic        read_ready,

    // Responses of the rings, their products and the RAM writes
    input  logic          [RUN_SLOTS-1:0] ring_written,
    input  ring_pointer_t                 ring_written_pointer[RUN_SLOTS],
    input  run_number_t                   ring_written_run    [RUN_SLOTS],
    input  ring_entry_t                   ring_written_entry  [RUN_SLOTS],
    input  interval_t                     slot_sustain        [RUN_SLOTS],
    input  interval_t                     slot_peak           [RUN_SLOTS],
    output logic                          store_valid,
    output run_slot_t                     store_slot,
    output ring_pointer_t                 store_pointer,
    output run_number_t                   store_run,
    output ring_entry_t                   store_entry,
    input  logic          [RUN_SLOTS-1:0] store_accept,

    // Window refills
    input logic [RUN_SLOTS-1:0] ring_refill_request,
    input ring_pointer_t ring_refill_pointer[RUN_SLOTS],
    input logic [RUN_SLOTS-1:0] refill_first,  // picked in the last cycle
    output logic [RUN_SLOTS-1:0] refill_grant,
    output logic refill_valid,
    output run_slot_t refill_slot,
    output ring_pointer_t refill_word_pointer,
    output ring_entry_t refill_word
);

  // SHARED MULTIPLIERS
  // Read responses come one per cycle at most, so one ring at a time has a
  // new record. The record waits beside the multipliers and is written to
  // the ring RAM with its products.
  logic          mult_valid;
  run_slot_t     mult_slot;
  ring_pointer_t mult_pointer;
  run_number_t   mult_run;
  ring_entry_t   mult_entry;
  len_t          mult_wire;
  interval_t     mult_sustain;
  interval_t     mult_peak;
  logic          mult_valid_1;
  run_slot_t     mult_slot_1;
  ring_pointer_t mult_pointer_1;
  run_number_t   mult_run_1;
  ring_entry_t   mult_entry_1;
  ring_entry_t   store_record;
  product_t      product_sustain;
  product_t      product_peak;

  always_comb begin
    mult_valid   = 1'b0;
    mult_slot    = '0;
    mult_pointer = '0;
    mult_run     = '0;
    mult_entry   = '0;
    mult_sustain = '0;
    mult_peak    = '0;
    for (int s = 0; s < SLOTS; s++) begin
      if (ring_written[s]) begin
        mult_valid   = 1'b1;
        mult_slot    = run_slot_t'(s);
        mult_pointer = ring_written_pointer[s];
        mult_run     = ring_written_run[s];
        mult_entry   = ring_written_entry[s];
        mult_sustain = slot_sustain[s];
        mult_peak    = slot_peak[s];
      end
    end
    mult_wire = mult_entry.len + len_t'(WIRE_EXTRA) + len_t'(overhead);
  end

  cbtm_calc_mult u_mult_sustain (
      .clk     (clk),
      .len     (mult_wire),
      .interval(mult_sustain),
      .product (product_sustain)
  );

  cbtm_calc_mult u_mult_peak (
      .clk     (clk),
      .len     (mult_wire),
      .interval(mult_peak),
      .product (product_peak)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mult_valid_1 <= 1'b0;
      store_valid  <= 1'b0;
    end else begin
      mult_valid_1 <= mult_valid;
      store_valid  <= mult_valid_1;
    end
  end

  always_ff @(posedge clk) begin
    mult_slot_1    <= mult_slot;
    mult_pointer_1 <= mult_pointer;
    mult_run_1     <= mult_run;
    mult_entry_1   <= mult_entry;
    store_slot     <= mult_slot_1;
    store_pointer  <= mult_pointer_1;
    store_run      <= mult_run_1;
    store_record   <= mult_entry_1;
  end

  always_comb begin
    store_entry         = store_record;
    store_entry.sustain = product_sustain;
    store_entry.peak    = product_peak;
  end

  // READ ARBITER
  // Fixed priority from a rotating start, one read per cycle, with the slots
  // short of entries first. Only the descriptor of a direct read comes from
  // the store's response. The start is kept as a mask, and the choice is
  // made by prefix ORs rather than a scan from the start, because the
  // request goes out to the store in the cycle it is chosen.
  typedef logic [RUN_SLOTS-1:0] slot_mask_t;

  function automatic slot_mask_t first_set(slot_mask_t x);
    slot_mask_t below;
    below = '0;
    for (int s = 1; s < RUN_SLOTS; s++) begin
      below[s] = below[s-1] | x[s-1];
    end
    return x & ~below;
  endfunction

  slot_mask_t turn_mask;  // slots at or after the rotating start
  slot_mask_t urgent_request;
  slot_mask_t read_request;
  slot_mask_t turn_request;
  slot_mask_t read_chosen;
  slot_mask_t read_after;  // slots above the one chosen

  always_comb begin
    urgent_request = ring_read_valid & ring_read_short;
    read_urgent = |urgent_request;
    read_request = read_urgent ? urgent_request : ring_read_valid;
    turn_request = read_request & turn_mask;
    read_chosen = (|turn_request) ? first_set(turn_request) : first_set(read_request);
    read_valid = |read_request;
    read_after = '0;
    for (int s = 1; s < RUN_SLOTS; s++) begin
      read_after[s] = read_after[s-1] | read_chosen[s-1];
    end
    read_grant = read_chosen;
    read_slot = '0;
    read_desc = '0;
    read_run = '0;
    read_behind = '0;
    for (int s = 0; s < RUN_SLOTS; s++) begin
      read_slot   = read_slot | (read_chosen[s] ? run_slot_t'(s) : '0);
      read_desc   = read_desc | (read_chosen[s] ? ring_read_desc[s] : '0);
      read_run    = read_run | (read_chosen[s] ? ring_read_run[s] : '0);
      read_behind = read_behind | (read_chosen[s] ? ring_read_behind[s] : '0);
    end
  end

  // The next start is the slot after the one read, so the mask keeps the
  // slots above it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      turn_mask <= '1;
    end else if (read_valid && read_ready) begin
      turn_mask <= read_after;
    end
  end

  // RING RAM AND REFILLS
  // The slot picked in the last cycle is served first, because its window
  // must take the entry that the pick opened. Other requests follow a
  // rotating start.
  localparam int RAM_DEPTH = RUN_SLOTS * RING_DEPTH;

  run_slot_t refill_turn;
  logic      refill_found;
  run_slot_t refill_pick;
  always_comb begin
    logic first_found;
    first_found  = 1'b0;
    refill_found = 1'b0;
    refill_pick  = '0;
    for (int s = 0; s < RUN_SLOTS; s++) begin
      if (!first_found && ring_refill_request[s] && refill_first[s]) begin
        first_found  = 1'b1;
        refill_found = 1'b1;
        refill_pick  = run_slot_t'(s);
      end
    end
    for (int i = 0; i < RUN_SLOTS; i++) begin
      run_slot_t s;
      s = refill_turn + run_slot_t'(i);
      if (!refill_found && ring_refill_request[s]) begin
        refill_found = 1'b1;
        refill_pick  = s;
      end
    end
    refill_grant = '0;
    refill_grant[refill_pick] = refill_found;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      refill_turn  <= '0;
      refill_valid <= 1'b0;
    end else begin
      if (refill_found) begin
        refill_turn <= refill_pick + 1'b1;
      end
      refill_valid <= refill_found;
    end
  end

  always_ff @(posedge clk) begin
    refill_slot         <= refill_pick;
    refill_word_pointer <= ring_refill_pointer[refill_pick];
  end

  if (SLOTS > 0) begin : g_ram
    cbtm_ram_1r1w #(
        .DEPTH(RAM_DEPTH),
        .WIDTH($bits(ring_entry_t))
    ) u_ram (
        .clk    (clk),
        .wr_en  (store_valid && store_accept[store_slot]),
        .wr_addr({store_slot, ring_index_t'(store_pointer)}),
        .wr_data(store_entry),
        .rd_en  (refill_found),
        .rd_addr({refill_pick, ring_index_t'(ring_refill_pointer[refill_pick])}),
        .rd_data(refill_word)
    );
  end else begin : g_no_ram
    assign refill_word = '0;
  end

endmodule
