// Occupancy bitmap and release scan of the fine wheel level.
module cbtm_wheel_scan
  import cbtm_pkg::*;
#(
    localparam int SLOTS = 1 << WHEEL_SLOT_W,
    localparam int WORD_W = 64,
    localparam int WORDS = SLOTS / WORD_W,
    localparam int BIT_W = $clog2(WORD_W),
    localparam int WORD_INDEX_W = WHEEL_SLOT_W - BIT_W,
    localparam int POINT_W = TIME_W - WHEEL_SLOT_SHIFT,
    localparam int WORD_POINT_W = POINT_W - BIT_W,
    localparam int STEP_W = WHEEL_SLOT_W + 1,
    localparam int JUMP_W = WORD_INDEX_W + 1,  // 0 .. WORDS words
    localparam logic [JUMP_W-1:0] FULL_LAP = JUMP_W'(WORDS)
) (
    input logic clk,
    input logic rst_n,

    // CONTROL
    input logic               start,
    input logic [POINT_W-1:0] start_point,
    input logic               running,
    input logic [POINT_W-1:0] horizon_step,  // growth of the release horizon, in slots
    input logic               hold,

    // INSERT COMMIT
    input  logic                    insert_valid,
    input  logic [WHEEL_SLOT_W-1:0] insert_slot,
    output logic                    insert_occupied,

    // RELEASE
    output logic                    release_valid,
    output logic [WHEEL_SLOT_W-1:0] release_slot,

    // SCAN POSITION
    output logic [POINT_W-1:0] point,  // first slot not yet passed, absolute
    output logic [ STEP_W-1:0] step    // advance of the previous cycle
);

  function automatic logic [WORD_W-1:0] lowest_one(logic [WORD_W-1:0] bits);
    logic [WORD_W-1:0] seen;
    seen = bits;
    for (int span = 1; span < WORD_W; span *= 2) begin
      seen = seen | (seen << span);
    end
    return bits & ~(seen << 1);
  endfunction

  function automatic logic [BIT_W-1:0] encode(logic [WORD_W-1:0] one_hot);
    logic [WORD_W-1:0] select;
    logic [ BIT_W-1:0] position;
    for (int k = 0; k < BIT_W; k++) begin
      for (int i = 0; i < WORD_W; i++) begin
        position  = BIT_W'(unsigned'(i));
        select[i] = one_hot[i] && position[k];
      end
      encode[k] = |select;
    end
  endfunction

  // Slots of a word that ended before the horizon, given the budget from its first slot
  function automatic logic [WORD_W-1:0] due_slots(logic [POINT_W-1:0] budget_value);
    for (int i = 0; i < WORD_W; i++) begin
      due_slots[i] = !budget_value[POINT_W-1]
          && ((|budget_value[POINT_W-2:BIT_W]) || budget_value[BIT_W-1:0] > BIT_W'(unsigned'(i)));
    end
  endfunction

  // BUILD CHECKS
  if (WORDS < 2 || WORDS > WORD_W) begin : g_size_error
    $error("the scan takes 128 to %0d slots per level", WORD_W * WORD_W);
  end

  // STATE
  logic [      WORD_W-1:0] bitmap                                                       [WORDS];
  logic [       WORDS-1:0] summary;
  logic [WORD_POINT_W-1:0] word_point;  // current word, absolute
  logic [      WORD_W-1:0] word_bits;  // copy of the current word of the bitmap
  logic [      WORD_W-1:0] due_mask;  // slots of the current word within the budget
  logic [     POINT_W-1:0] budget;  // horizon minus point, modular
  logic                    target_valid;
  logic [      JUMP_W-1:0] target_words;  // next occupied word ahead, within the budget
  logic [WORD_INDEX_W-1:0] target_index;

  logic [WORD_INDEX_W-1:0] word_index;
  logic [WORD_INDEX_W-1:0] insert_word;
  logic [       BIT_W-1:0] insert_bit;
  logic [      WORD_W-1:0] insert_one_hot;
  logic [WORD_INDEX_W-1:0] insert_ahead;
  logic                    insert_here;

  assign word_index = word_point[WORD_INDEX_W-1:0];
  assign point = {word_point, BIT_W'(0)};
  assign insert_word = insert_slot[WHEEL_SLOT_W-1:BIT_W];
  assign insert_bit = insert_slot[BIT_W-1:0];
  assign insert_one_hot = WORD_W'(1'b1) << insert_bit;
  assign insert_ahead = insert_word - word_index;
  assign insert_here = insert_valid && (insert_word == word_index);
  assign insert_occupied = bitmap[insert_word][insert_bit];

  always_comb begin
    for (int w = 0; w < WORDS; w++) begin
      summary[w] = |bitmap[w];
    end
  end

  // RELEASE FROM THE CURRENT WORD
  // The point rests at the start of the current word while its slots are
  // released lowest first. A commit into a slot of this word that was already
  // released starts a new list there, which leaves after the earlier one.
  logic [WORD_W-1:0] due;
  logic [WORD_W-1:0] release_one_hot;

  assign due = word_bits & due_mask;
  assign release_one_hot = lowest_one(due);
  assign release_valid = running && !hold && (|due);
  assign release_slot = {word_index, encode(release_one_hot)};

  // NEXT WORD
  // Searched one cycle ahead from the registered bitmap, with this cycle's
  // commit merged in. Words are taken in ring order after a base word, which
  // comes last and stands for its slots of the next lap. A jump never passes
  // the start of the word that holds the horizon. Two searches run, one from
  // the current word and one from the target, so jumps can follow each other
  // in consecutive cycles.
  function automatic logic [JUMP_W-1:0] words_to_next(
      logic [WORDS-1:0] occupied, logic [WORD_INDEX_W-1:0] base, logic commit_valid,
      logic [WORD_INDEX_W-1:0] commit_word);
    logic [     2*WORDS-1:0] twice;
    logic [      WORD_W-1:0] ahead;
    logic [      WORD_W-1:0] first;
    logic [       BIT_W-1:0] commit_offset;
    logic [      JUMP_W-1:0] distance;
    twice = {occupied, occupied};
    ahead = '0;
    ahead[WORDS-1:0] = twice[{1'b0, base+1'b1}+:WORDS];
    commit_offset = '0;
    commit_offset[WORD_INDEX_W-1:0] = commit_word - base - 1'b1;
    if (commit_valid) begin
      ahead[commit_offset] = 1'b1;
    end
    first = lowest_one(ahead);
    distance = '0;
    distance[BIT_W-1:0] = encode(first);
    return (|ahead) ? distance + 1'b1 : FULL_LAP;
  endfunction

  function automatic logic [JUMP_W-1:0] smaller(logic [JUMP_W-1:0] a, logic [JUMP_W-1:0] b);
    return (a < b) ? a : b;
  endfunction

  logic [JUMP_W-1:0] limit_words;
  logic [JUMP_W-1:0] stay_words;
  logic [  JUMP_W:0] onward_limit;  // limit less target, borrow on top
  logic [JUMP_W-1:0] onward_words;

  always_comb begin
    if (budget[POINT_W-1]) begin
      limit_words = '0;
    end else if (|budget[POINT_W-2:WHEEL_SLOT_W]) begin
      limit_words = FULL_LAP;
    end else begin
      limit_words = JUMP_W'(budget[WHEEL_SLOT_W-1:BIT_W]);
    end
  end

  assign stay_words = smaller(
      words_to_next(summary, word_index, insert_valid, insert_word), limit_words
  );
  // A lowered lead can leave the limit below the target taken a cycle
  // earlier. The borrow of the difference then allows no onward jump, because
  // the wrapped difference would send the scan a whole lap past the horizon.
  assign onward_limit = {1'b0, limit_words} - {1'b0, target_words};
  assign onward_words = onward_limit[JUMP_W] ? '0 : smaller(
      words_to_next(summary, target_index, insert_valid, insert_word), onward_limit[JUMP_W-1:0]
  );

  // JUMP
  // A jump needs an empty current word. A commit of this cycle into a word
  // the target would skip was not seen by the search, and the jump then stops
  // at that word instead, which holds nothing else.
  logic              jump_ready;
  logic              commit_skipped;
  logic              jump_target;
  logic              jump_commit;
  logic [WORD_W-1:0] target_bits;

  assign jump_ready = running && target_valid && (target_words != '0) && (word_bits == '0);
  assign commit_skipped = insert_valid && (insert_ahead != '0)
      && (JUMP_W'(insert_ahead) < target_words);
  assign jump_target = jump_ready && !insert_here && !commit_skipped;
  assign jump_commit = jump_ready && commit_skipped;

  always_comb begin
    target_bits = bitmap[target_index];
    if (insert_valid && insert_word == target_index) begin
      target_bits = target_bits | insert_one_hot;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      target_valid <= 1'b0;
    end else begin
      target_valid <= running && !start && !jump_commit;
    end
  end

  always_ff @(posedge clk) begin
    if (jump_target) begin
      target_words <= onward_words;
      target_index <= target_index + WORD_INDEX_W'(onward_words);
    end else begin
      target_words <= stay_words;
      target_index <= word_index + WORD_INDEX_W'(stay_words);
    end
  end

  // POSITION AND BUDGET
  logic [POINT_W-1:0] budget_stay;
  logic [POINT_W-1:0] budget_target;
  logic [POINT_W-1:0] budget_commit;

  assign budget_stay   = budget + horizon_step;
  assign budget_target = budget + horizon_step - POINT_W'({target_words, BIT_W'(0)});
  assign budget_commit = budget + horizon_step - POINT_W'({insert_ahead, BIT_W'(0)});

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      word_point <= '0;
      word_bits  <= '0;
      due_mask   <= '0;
      budget     <= '0;
      step       <= '0;
    end else if (start) begin
      word_point <= start_point[POINT_W-1:BIT_W];
      word_bits  <= '0;
      due_mask   <= '0;
      budget     <= POINT_W'(start_point[BIT_W-1:0]);
      step       <= '0;
    end else if (jump_target) begin
      word_point <= word_point + WORD_POINT_W'(target_words);
      word_bits  <= target_bits;
      due_mask   <= due_slots(budget_target);
      budget     <= budget_target;
      step       <= {target_words, BIT_W'(0)};
    end else if (jump_commit) begin
      word_point <= word_point + WORD_POINT_W'(insert_ahead);
      word_bits  <= insert_one_hot;
      due_mask   <= due_slots(budget_commit);
      budget     <= budget_commit;
      step       <= {1'b0, insert_ahead, BIT_W'(0)};
    end else if (running) begin
      word_bits <= (word_bits | (insert_here ? insert_one_hot : '0))
          & ~(release_valid ? release_one_hot : '0);
      due_mask <= due_slots(budget_stay);
      budget <= budget_stay;
      step <= '0;
    end
  end

  // BITMAP
  // A slot released in the same cycle as a commit into it ends up empty,
  // because the release carries that commit along.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int w = 0; w < WORDS; w++) begin
        bitmap[w] <= '0;
      end
    end else begin
      for (int w = 0; w < WORDS; w++) begin
        bitmap[w] <= (bitmap[w]
            | ((insert_valid && insert_word == WORD_INDEX_W'(unsigned'(w))) ? insert_one_hot : '0))
            & ~((release_valid && word_index == WORD_INDEX_W'(unsigned'(w))) ? release_one_hot : '0);
      end
    end
  end

endmodule
