// Eligible-set scheduler: earliest due date per class, strict priority across classes.
module cbtm_sched
  import cbtm_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
          cbtm_sched_entry_if.sink   ins,
          cbtm_sched_entry_if.source picked,
          cbtm_time_if.user          tm
);

  // Keys are a due date above a tie stamp.
  function automatic logic key_less(time_t a_due, time_t a_tie, time_t b_due, time_t b_tie);
    logic signed [TIME_W-1:0] due_diff;
    logic signed [TIME_W-1:0] tie_diff;
    due_diff = time_diff(a_due, b_due);
    tie_diff = time_diff(a_tie, b_tie);
    return (a_due == b_due) ? tie_diff[TIME_W-1] : due_diff[TIME_W-1];
  endfunction

  // OUTPUT SLOT STATE
  logic                     slot_valid;
  class_t                   slot_class;
  time_t                    slot_due;
  time_t                    slot_tie;
  queue_t                   slot_queue;
  logic                     slot_beaten;  // own class root was ahead last cycle

  // CLASS HEAPS
  logic   [NUM_CLASSES-1:0] heap_insert;
  logic   [NUM_CLASSES-1:0] heap_extract;
  logic   [NUM_CLASSES-1:0] root_valid;
  queue_t                   root_queue                                          [NUM_CLASSES];
  time_t                    root_due                                            [NUM_CLASSES];
  time_t                    root_tie                                            [NUM_CLASSES];
  logic   [NUM_CLASSES-1:0] arriving;
  logic   [NUM_CLASSES-1:0] returning;

  logic                     accept;
  logic                     insert_ready;

  assign ins.ready = insert_ready;
  assign accept    = ins.valid && insert_ready;

  // The reduced build keeps only heap level 1 in flops, because it is the
  // build that is laid out and a flop level of two or more words costs more
  // cells than its RAMs. The default build keeps levels 1 to 4 in flops to
  // avoid RAMs of one to eight words.
  localparam int HEAP_FLOP_LEVELS = (NUM_QUEUES > 256) ? 5 : 2;

  // The tie stamp comes with the entry from the group limiter, which gives
  // each admitted entry its admission time. A returned entry keeps its stamp.
  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class
    time_t  insert_due;
    time_t  insert_tie;
    queue_t insert_queue;

    assign arriving[c]    = accept && (ins.data.entry.cls == class_t'(c));
    assign heap_insert[c] = arriving[c] || returning[c];

    // An arrival owns the insert port, so the mux select never waits for
    // the return decision.
    assign insert_due     = arriving[c] ? ins.data.entry.due : slot_due;
    assign insert_tie     = arriving[c] ? ins.data.tie : slot_tie;
    assign insert_queue   = arriving[c] ? ins.data.entry.queue : slot_queue;

    cbtm_sched_heap #(
        .FLOP_LEVELS(HEAP_FLOP_LEVELS)
    ) u_heap (
        .clk         (clk),
        .rst_n       (rst_n),
        .insert      (heap_insert[c]),
        .insert_due  (insert_due),
        .insert_tie  (insert_tie),
        .insert_queue(insert_queue),
        .extract     (heap_extract[c]),
        .root_valid  (root_valid[c]),
        .root_queue  (root_queue[c]),
        .root_due    (root_due[c]),
        .root_tie    (root_tie[c])
    );
  end

  // CLASS SELECT
  logic   [NUM_CLASSES-1:0] eligible;
  logic                     any_eligible;
  class_t                   chosen;
  logic                     higher_eligible;
  logic                     slot_free;
  logic                     make_way;
  logic                     give_back;
  logic                     load;

  assign eligible = root_valid & ~tm.class_paused;

  always_comb begin
    any_eligible    = 1'b0;
    chosen          = '0;
    higher_eligible = 1'b0;
    for (int c = NUM_CLASSES - 1; c >= 0; c--) begin
      if (eligible[c]) begin
        any_eligible = 1'b1;
        chosen       = class_t'(c);
        if (class_t'(c) < slot_class) begin
          higher_eligible = 1'b1;
        end
      end
    end
  end

  // RETURN
  // A held entry goes back to its heap when its class is paused or a better
  // candidate is waiting, and the best root takes its place in the same
  // cycle. An arrival into the same class owns that heap's insert port, so
  // the return then waits a cycle, and ins.ready is dropped for that one
  // cycle so that the return cannot be put off again.
  assign slot_free = !slot_valid || picked.ready;
  assign make_way = slot_valid && !picked.ready
      && (tm.class_paused[slot_class] || higher_eligible || slot_beaten);
  assign give_back = make_way && !arriving[slot_class];
  assign load = any_eligible && (slot_free || give_back);

  always_comb begin
    returning = '0;
    returning[slot_class] = give_back;
  end

  always_comb begin
    heap_extract = '0;
    heap_extract[chosen] = load;
  end

  // OUTPUT SLOT
  // The same-class compare is registered to keep it off the heap insert
  // path. It stays true while the entry is held, because the class root can
  // only improve until the slot is reloaded.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      insert_ready <= 1'b0;
      slot_valid   <= 1'b0;
      slot_class   <= '0;
      slot_beaten  <= 1'b0;
    end else begin
      insert_ready <= !(make_way && arriving[slot_class]);
      if (load) begin
        slot_class <= chosen;
      end
      slot_valid <= load || (slot_valid && !slot_free && !give_back);
      slot_beaten <= slot_valid && !slot_free && !give_back && root_valid[slot_class] && key_less(
          root_due[slot_class], root_tie[slot_class], slot_due, slot_tie
      );
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      slot_due   <= root_due[chosen];
      slot_tie   <= root_tie[chosen];
      slot_queue <= root_queue[chosen];
    end
  end

  assign picked.valid = slot_valid;

  // PAYLOAD
  // Entries are kept by queue number, which is unique in the scheduler. The
  // read data register doubles as the output slot, since it only changes on
  // a load. A returned entry keeps its payload word, because its queue cannot
  // be inserted again until it is taken.
  cbtm_ram_1r1w #(
      .DEPTH(NUM_QUEUES),
      .WIDTH($bits(sched_entry_t))
  ) u_payload (
      .clk    (clk),
      .wr_en  (accept),
      .wr_addr(ins.data.entry.queue),
      .wr_data(ins.data),
      .rd_en  (load),
      .rd_addr(root_queue[chosen]),
      .rd_data(picked.data)
  );

endmodule
