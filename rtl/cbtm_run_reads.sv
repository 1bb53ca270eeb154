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
  // short of entries first. The request valid bits and the short marks come
  // from registers, and only the descriptor of a direct read comes from the
  // store's response.
  run_slot_t read_turn;

  always_comb begin
    logic found;
    found       = 1'b0;
    read_urgent = 1'b0;
    read_grant  = '0;
    read_slot   = '0;
    for (int i = 0; i < RUN_SLOTS; i++) begin
      run_slot_t s;
      s = read_turn + run_slot_t'(i);
      if (!found && ring_read_valid[s] && ring_read_short[s]) begin
        found       = 1'b1;
        read_urgent = 1'b1;
        read_slot   = s;
      end
    end
    for (int i = 0; i < RUN_SLOTS; i++) begin
      run_slot_t s;
      s = read_turn + run_slot_t'(i);
      if (!found && ring_read_valid[s]) begin
        found     = 1'b1;
        read_slot = s;
      end
    end
    read_grant[read_slot] = found;
    read_valid  = found;
    read_desc   = ring_read_desc[read_slot];
    read_run    = ring_read_run[read_slot];
    read_behind = ring_read_behind[read_slot];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_turn <= '0;
    end else if (read_valid && read_ready) begin
      read_turn <= read_slot + 1'b1;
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
