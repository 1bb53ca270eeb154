// One class heap of the scheduler, four items at the root and two per node below, pipelined one level per stage.
module cbtm_sched_heap
  import cbtm_pkg::*;
#(
    parameter  int LEVELS      = (NUM_QUEUES > 8) ? $clog2(NUM_QUEUES) - 1 : 2,
    parameter  int FLOP_LEVELS = 5,
    localparam int SUBTREE_W   = LEVELS
) (
    input  logic   clk,
    input  logic   rst_n,
    input  logic   insert,
    input  time_t  insert_due,
    input  time_t  insert_tie,
    input  queue_t insert_queue,
    input  logic   extract,
    output logic   root_valid,
    output queue_t root_queue,
    output time_t  root_due,
    output time_t  root_tie
);

  // TYPES
  typedef struct packed {
    time_t due;
    time_t tie;
  } key_t;

  typedef struct packed {
    key_t   key;
    queue_t queue;
  } item_t;

  typedef logic [SUBTREE_W-1:0] subtree_t;

  // A node holds up to two items, item 0 first, and both precede every item
  // below it. The counts are the item totals of the two child subtrees. A
  // node holds min(total, 2) items, where its parent keeps the total, so heap
  // RAM contents need no initialization.
  typedef struct packed {
    item_t [1:0]    item;
    subtree_t [1:0] count;
  } node_t;

  typedef node_t [1:0] word_t;  // sibling pair
  typedef logic [$bits(word_t)-1:0] word_bits_t;
  typedef logic [LEVELS-1:0] index_t;  // node index within its level
  typedef logic [1:0] held_t;  // items held by a node, 0 to 2
  typedef logic [1:0] op_t;

  // The root holds four items, so that the heap holds 2^(LEVELS + 1) items
  // with no level that exists only for the last two.
  localparam int ROOT_ITEMS = 4;
  typedef logic [2:0] root_held_t;  // 0 to 4

  localparam subtree_t ONE = 1;
  localparam held_t HELD_NONE = 2'd0;
  localparam held_t HELD_ONE = 2'd1;
  localparam held_t HELD_TWO = 2'd2;
  localparam root_held_t ROOT_FULL = root_held_t'(ROOT_ITEMS);

  localparam op_t OP_NONE = 2'd0;
  localparam op_t OP_INSERT = 2'd1;
  localparam op_t OP_DELETE = 2'd2;
  localparam op_t OP_REPLACE = 2'd3;

  // Keys are a due date above a tie stamp.
  function automatic logic key_less(logic [2*TIME_W-1:0] a, logic [2*TIME_W-1:0] b);
    time_t a_due;
    time_t b_due;
    logic signed [TIME_W-1:0] due_diff;
    logic signed [TIME_W-1:0] tie_diff;
    a_due    = a[2*TIME_W-1:TIME_W];
    b_due    = b[2*TIME_W-1:TIME_W];
    due_diff = time_diff(a_due, b_due);
    tie_diff = time_diff(a[TIME_W-1:0], b[TIME_W-1:0]);
    return (a_due == b_due) ? tie_diff[TIME_W-1] : due_diff[TIME_W-1];
  endfunction

  function automatic held_t held_of(subtree_t count);
    if (count == '0) return HELD_NONE;
    if (count == ONE) return HELD_ONE;
    return HELD_TWO;
  endfunction

  // STAGE STATE
  // Index 0 is the root stage, which keeps its items in registers and has
  // no storage of its own.
  op_t                         stage_op         [LEVELS]  /* verilator split_var */;
  index_t                      stage_index      [LEVELS];
  item_t                       stage_item       [LEVELS];
  held_t                       stage_held       [LEVELS];
  word_t                       stage_word       [LEVELS];

  op_t                         next_op          [LEVELS];
  index_t                      next_index       [LEVELS];
  item_t                       next_item        [LEVELS];
  held_t                       next_held        [LEVELS];
  word_t                       next_word        [LEVELS];

  logic                        write_en         [LEVELS];
  word_t                       write_word       [LEVELS];
  node_t                       write_node       [LEVELS];

  logic                        read_en          [LEVELS];
  index_t                      read_addr        [LEVELS];
  word_t                       read_data        [LEVELS];

  logic                        last_valid       [LEVELS];
  index_t                      last_addr        [LEVELS];
  word_t                       last_word        [LEVELS];

  item_t      [ROOT_ITEMS-1:0] root_item;
  root_held_t                  root_held;
  subtree_t   [           1:0] root_count;

  item_t      [ROOT_ITEMS-1:0] root_write_item;
  root_held_t                  root_write_held;
  subtree_t   [           1:0] root_write_count;

  // ENTRY
  always_comb begin
    stage_op[0]    = OP_NONE;
    stage_index[0] = '0;
    stage_item[0]  = '{key: '{due: insert_due, tie: insert_tie}, queue: insert_queue};
    stage_held[0]  = HELD_NONE;
    stage_word[0]  = '0;
    if (insert && extract) begin
      stage_op[0] = OP_REPLACE;
    end else if (insert) begin
      stage_op[0] = OP_INSERT;
    end else if (extract) begin
      stage_op[0] = OP_DELETE;
    end
  end

  assign root_valid = root_held != '0;
  assign root_queue = root_item[0].queue;
  assign root_due   = root_item[0].key.due;
  assign root_tie   = root_item[0].key.tie;

  // ROOT STAGE
  // The children are the two nodes of level 1, read every cycle. A level-1
  // op in flight is still writing one of them, so its effect is taken into
  // account the same way as at the lower levels.
  word_t                  root_child_word;
  item_t                  root_carried;
  item_t [           1:0] root_base;
  logic  [           1:0] root_base_valid;
  logic                   root_ahead_valid;
  logic                   root_ahead_side;
  logic  [ROOT_ITEMS-1:0] root_carried_less;

  assign root_carried     = stage_item[0];
  assign root_ahead_side  = stage_index[1][0];
  assign root_ahead_valid = stage_op[1] != OP_NONE && stage_op[1] != OP_DELETE;

  always_comb begin
    root_child_word = read_data[1];
    if (last_valid[1]) begin
      root_child_word = last_word[1];
    end
  end

  always_comb begin
    for (int side = 0; side < 2; side++) begin
      root_base[side]       = root_child_word[side].item[0];
      root_base_valid[side] = root_count[side] != '0;
      if (stage_op[1] != OP_NONE && root_ahead_side == side[0]) begin
        case (stage_op[1])
          OP_DELETE: begin
            root_base[side] = root_child_word[side].item[1];
          end
          OP_REPLACE: begin
            root_base[side]       = root_child_word[side].item[1];
            root_base_valid[side] = root_count[side] > ONE;
          end
          default: begin
            root_base_valid[side] = root_count[side] > ONE;
          end
        endcase
      end
    end
  end

  for (genvar i = 0; i < ROOT_ITEMS; i++) begin : g_root_compare
    assign root_carried_less[i] = key_less(root_carried.key, root_item[i].key);
  end

  logic root_less_left;
  logic root_less_right;
  logic root_less_ahead;
  logic root_left_less_right;
  logic root_left_less_ahead;
  logic root_right_less_ahead;

  assign root_less_left        = key_less(root_carried.key, root_base[0].key);
  assign root_less_right       = key_less(root_carried.key, root_base[1].key);
  assign root_less_ahead       = key_less(root_carried.key, stage_item[1].key);
  assign root_left_less_right  = key_less(root_base[0].key, root_base[1].key);
  assign root_left_less_ahead  = key_less(root_base[0].key, stage_item[1].key);
  assign root_right_less_ahead = key_less(root_base[1].key, stage_item[1].key);

  logic  root_win_carried;
  logic  root_win_left;
  logic  root_win_right;
  logic  root_win_ahead;
  logic  root_child_win;
  logic  root_take_side;
  item_t root_moved;

  assign root_win_carried = (stage_op[0] == OP_REPLACE) &&
      (!root_base_valid[0] || root_less_left) &&
      (!root_base_valid[1] || root_less_right) &&
      (!root_ahead_valid || root_less_ahead);
  assign root_win_left = !root_win_carried && root_base_valid[0] &&
      (!root_base_valid[1] || root_left_less_right) &&
      (!root_ahead_valid || root_left_less_ahead);
  assign root_win_right = !root_win_carried && !root_win_left && root_base_valid[1] &&
      (!root_ahead_valid || root_right_less_ahead);
  assign root_win_ahead = !root_win_carried && !root_win_left && !root_win_right
      && root_ahead_valid;
  assign root_child_win = root_win_left || root_win_right || root_win_ahead;

  always_comb begin
    if (root_win_left) begin
      root_take_side = 1'b0;
      root_moved     = root_base[0];
    end else if (root_win_right) begin
      root_take_side = 1'b1;
      root_moved     = root_base[1];
    end else begin
      root_take_side = root_ahead_side;
      root_moved     = stage_item[1];
    end
  end

  // Sorted position of the carried item among the held items, counted from
  // item 0 for an insert and from item 1 for a replace
  root_held_t insert_position;
  root_held_t replace_position;

  always_comb begin
    insert_position  = ROOT_FULL;
    replace_position = ROOT_FULL;
    for (int i = ROOT_ITEMS - 1; i >= 0; i--) begin
      if (root_held_t'(i) >= root_held || root_carried_less[i]) begin
        insert_position = root_held_t'(i);
        if (i > 0) begin
          replace_position = root_held_t'(i);
        end
      end
    end
  end

  always_comb begin
    logic side;

    next_op[0]       = OP_NONE;
    next_item[0]     = root_carried;
    next_held[0]     = HELD_NONE;
    root_write_item  = root_item;
    root_write_held  = root_held;
    root_write_count = root_count;
    side             = root_take_side;

    case (stage_op[0])
      OP_INSERT: begin
        // Keep the four first items and push the last one down into the
        // smaller subtree.
        if (insert_position == '0) begin
          root_write_item[0] = root_carried;
        end
        for (int i = 1; i < ROOT_ITEMS; i++) begin
          if (root_held_t'(i) == insert_position) begin
            root_write_item[i] = root_carried;
          end else if (root_held_t'(i) > insert_position) begin
            root_write_item[i] = root_item[i-1];
          end
        end
        if (root_held == ROOT_FULL) begin
          side = root_count[1] < root_count[0];
          if (insert_position == ROOT_FULL) begin
            next_item[0] = root_carried;
          end else begin
            next_item[0] = root_item[ROOT_ITEMS-1];
          end
          root_write_count[side] = root_count[side] + ONE;
          next_op[0]             = OP_INSERT;
          next_held[0]           = held_of(root_count[side]);
        end else begin
          root_write_held = root_held + 3'd1;
        end
      end

      OP_DELETE: begin
        for (int i = 0; i < ROOT_ITEMS - 1; i++) begin
          root_write_item[i] = root_item[i+1];
        end
        if (root_child_win) begin
          root_write_item[ROOT_ITEMS-1] = root_moved;
          root_write_count[side]        = root_count[side] - ONE;
          next_op[0]                    = OP_DELETE;
          next_held[0]                  = held_of(root_count[side]);
        end else begin
          root_write_held = root_held - 3'd1;
        end
      end

      OP_REPLACE: begin
        if (root_win_carried) begin
          for (int i = 0; i < ROOT_ITEMS - 1; i++) begin
            if (root_held_t'(i) + 3'd1 < replace_position) begin
              root_write_item[i] = root_item[i+1];
            end else if (root_held_t'(i) + 3'd1 == replace_position) begin
              root_write_item[i] = root_carried;
            end
          end
          if (replace_position == ROOT_FULL) begin
            root_write_item[ROOT_ITEMS-1] = root_carried;
          end
        end else begin
          for (int i = 0; i < ROOT_ITEMS - 1; i++) begin
            root_write_item[i] = root_item[i+1];
          end
          root_write_item[ROOT_ITEMS-1] = root_moved;
          next_op[0]                    = OP_REPLACE;
          next_held[0]                  = held_of(root_count[side]);
        end
      end

      default: begin
      end
    endcase

    next_index[0] = index_t'(side);
  end

  assign next_word[0]  = root_child_word;
  assign write_en[0]   = 1'b0;
  assign write_node[0] = '0;
  assign write_word[0] = '0;

  // LEVELS
  for (genvar level = 1; level < LEVELS; level++) begin : g_level
    localparam bit HAS_CHILDREN = (level < LEVELS - 1);

    word_t  child_read_data;
    logic   child_last_valid;
    index_t child_last_addr;
    word_t  child_last_word;
    op_t    ahead_op;
    index_t ahead_index;
    item_t  ahead_item;

    // The leaves have no children and nothing ahead.
    if (HAS_CHILDREN) begin : g_below
      assign child_read_data  = read_data[level+1];
      assign child_last_valid = last_valid[level+1];
      assign child_last_addr  = last_addr[level+1];
      assign child_last_word  = last_word[level+1];
      assign ahead_op         = stage_op[level+1];
      assign ahead_index      = stage_index[level+1];
      assign ahead_item       = stage_item[level+1];
    end else begin : g_bottom
      assign child_read_data  = '0;
      assign child_last_valid = 1'b0;
      assign child_last_addr  = '0;
      assign child_last_word  = '0;
      assign ahead_op         = OP_NONE;
      assign ahead_index      = '0;
      assign ahead_item       = '0;
    end

    // OWN NODE
    word_t own_word;
    node_t cur;
    item_t carried;
    logic  has_one;
    logic  has_two;

    // Own word, refreshed with last cycle's write to this level
    always_comb begin
      own_word = stage_word[level];
      if (last_valid[level] && last_addr[level] == (stage_index[level] >> 1)) begin
        own_word = last_word[level];
      end
    end

    assign cur     = own_word[stage_index[level][0]];
    assign carried = stage_item[level];
    assign has_one = stage_held[level] != HELD_NONE;
    assign has_two = stage_held[level] == HELD_TWO;

    // CHILD CANDIDATES
    // The operation one stage ahead is still writing one of the children in
    // this cycle. Its effect on that child's first item is known without
    // waiting: a delete or replace has taken item 0, so item 1 is next, and an
    // insert or replace brings its carried item as a further candidate. Only
    // one compare level is needed, because both items of a node precede its
    // whole subtree.
    word_t       child_word;
    logic        ahead_here;
    item_t [1:0] base;
    logic  [1:0] base_valid;
    logic        ahead_valid;
    logic        ahead_side;

    always_comb begin
      child_word = child_read_data;
      if (child_last_valid && child_last_addr == stage_index[level]) begin
        child_word = child_last_word;
      end
    end

    assign ahead_here  = (ahead_op != OP_NONE) && ((ahead_index >> 1) == stage_index[level]);
    assign ahead_side  = ahead_index[0];
    assign ahead_valid = HAS_CHILDREN && ahead_here && (ahead_op != OP_DELETE);

    // A leaf has no candidates below it.
    always_comb begin
      for (int side = 0; side < 2; side++) begin
        base[side]       = child_word[side].item[0];
        base_valid[side] = HAS_CHILDREN && cur.count[side] != '0;
        if (ahead_here && ahead_side == side[0]) begin
          case (ahead_op)
            OP_DELETE: begin
              base[side] = child_word[side].item[1];
            end
            OP_REPLACE: begin
              base[side]       = child_word[side].item[1];
              base_valid[side] = HAS_CHILDREN && cur.count[side] > ONE;
            end
            default: begin
              base_valid[side] = HAS_CHILDREN && cur.count[side] > ONE;
            end
          endcase
        end
      end
    end

    assign next_word[level] = child_word;

    // COMPARE
    logic carried_less_first;
    logic carried_less_second;
    logic carried_less_left;
    logic carried_less_right;
    logic carried_less_ahead;
    logic left_less_right;
    logic left_less_ahead;
    logic right_less_ahead;

    assign carried_less_first  = key_less(carried.key, cur.item[0].key);
    assign carried_less_second = key_less(carried.key, cur.item[1].key);
    assign carried_less_left   = key_less(carried.key, base[0].key);
    assign carried_less_right  = key_less(carried.key, base[1].key);
    assign carried_less_ahead  = key_less(carried.key, ahead_item.key);
    assign left_less_right     = key_less(base[0].key, base[1].key);
    assign left_less_ahead     = key_less(base[0].key, ahead_item.key);
    assign right_less_ahead    = key_less(base[1].key, ahead_item.key);

    logic  win_carried;
    logic  win_left;
    logic  win_right;
    logic  win_ahead;
    logic  child_win;
    logic  take_side;
    item_t moved;

    assign win_carried = (stage_op[level] == OP_REPLACE) &&
        (!base_valid[0] || carried_less_left) &&
        (!base_valid[1] || carried_less_right) &&
        (!ahead_valid || carried_less_ahead);
    assign win_left = !win_carried && base_valid[0] &&
        (!base_valid[1] || left_less_right) &&
        (!ahead_valid || left_less_ahead);
    assign win_right = !win_carried && !win_left && base_valid[1] &&
        (!ahead_valid || right_less_ahead);
    assign win_ahead = !win_carried && !win_left && !win_right && ahead_valid;
    assign child_win = win_left || win_right || win_ahead;

    always_comb begin
      if (win_left) begin
        take_side = 1'b0;
        moved     = base[0];
      end else if (win_right) begin
        take_side = 1'b1;
        moved     = base[1];
      end else begin
        take_side = ahead_side;
        moved     = ahead_item;
      end
    end

    // STEP
    always_comb begin
      logic side;

      next_op[level]    = OP_NONE;
      next_item[level]  = carried;
      next_held[level]  = HELD_NONE;
      write_en[level]   = 1'b0;
      write_node[level] = cur;
      side              = take_side;

      case (stage_op[level])
        OP_INSERT: begin
          write_en[level] = 1'b1;
          if (!has_one) begin
            write_node[level].item[0] = carried;
            write_node[level].item[1] = carried;
            write_node[level].count   = '0;
          end else if (!has_two) begin
            write_node[level].item[0] = carried_less_first ? carried : cur.item[0];
            write_node[level].item[1] = carried_less_first ? cur.item[0] : carried;
            write_node[level].count   = '0;
          end else begin
            // Keep the two first items and push the last one down into the
            // smaller subtree.
            side = cur.count[1] < cur.count[0];
            if (carried_less_first) begin
              write_node[level].item[0] = carried;
              write_node[level].item[1] = cur.item[0];
              next_item[level]          = cur.item[1];
            end else if (carried_less_second) begin
              write_node[level].item[1] = carried;
              next_item[level]          = cur.item[1];
            end
            write_node[level].count[side] = cur.count[side] + ONE;
            next_op[level]                = OP_INSERT;
            next_held[level]              = held_of(cur.count[side]);
          end
        end

        OP_DELETE: begin
          if (has_two) begin
            write_en[level]           = 1'b1;
            write_node[level].item[0] = cur.item[1];
            if (child_win) begin
              write_node[level].item[1]     = moved;
              write_node[level].count[side] = cur.count[side] - ONE;
              next_op[level]                = OP_DELETE;
              next_held[level]              = held_of(cur.count[side]);
            end
          end
        end

        OP_REPLACE: begin
          write_en[level] = 1'b1;
          if (!has_two) begin
            write_node[level].item[0] = carried;
            write_node[level].item[1] = carried;
            write_node[level].count   = '0;
          end else if (win_carried) begin
            write_node[level].item[0] = carried_less_second ? carried : cur.item[1];
            write_node[level].item[1] = carried_less_second ? cur.item[1] : carried;
          end else begin
            write_node[level].item[0] = cur.item[1];
            write_node[level].item[1] = moved;
            next_op[level]            = OP_REPLACE;
            next_held[level]          = held_of(cur.count[side]);
          end
        end

        default: begin
        end
      endcase

      next_index[level] = index_t'({stage_index[level], side});
    end

    always_comb begin
      write_word[level] = own_word;
      write_word[level][stage_index[level][0]] = write_node[level];
    end

  end

  // ROOT
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      root_held  <= '0;
      root_count <= '0;
    end else begin
      root_held  <= root_write_held;
      root_count <= root_write_count;
    end
  end

  always_ff @(posedge clk) begin
    root_item <= root_write_item;
  end

  // PIPELINE REGISTERS
  for (genvar level = 1; level < LEVELS; level++) begin : g_pipe
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        stage_op[level] <= OP_NONE;
      end else begin
        stage_op[level] <= next_op[level-1];
      end
    end

    always_ff @(posedge clk) begin
      stage_index[level] <= next_index[level-1];
      stage_item[level]  <= next_item[level-1];
      stage_held[level]  <= next_held[level-1];
      stage_word[level]  <= next_word[level-1];
    end
  end

  // STORAGE
  // Level m is written by stage m and read one cycle ahead of stage m - 1,
  // whose node index is the word address of its children. Levels below
  // FLOP_LEVELS are one to eight words deep and stay in flops. Every deeper
  // level is a RAM.
  for (genvar level = 1; level < LEVELS; level++) begin : g_store
    localparam int WORDS = 1 << (level - 1);
    localparam int ADDR_W = (WORDS > 1) ? $clog2(WORDS) : 1;

    if (level == 1) begin : g_read_root
      assign read_en[level]   = 1'b1;
      assign read_addr[level] = '0;
    end else begin : g_read
      assign read_en[level]   = next_op[level-2] != OP_NONE;
      assign read_addr[level] = next_index[level-2];
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        last_valid[level] <= 1'b0;
      end else begin
        last_valid[level] <= write_en[level];
      end
    end

    always_ff @(posedge clk) begin
      last_addr[level] <= stage_index[level] >> 1;
      last_word[level] <= write_word[level];
    end

    logic [ADDR_W-1:0] write_addr;
    logic [ADDR_W-1:0] word_addr;
    assign write_addr = ADDR_W'(stage_index[level] >> 1);
    assign word_addr  = ADDR_W'(read_addr[level]);

    if (level < FLOP_LEVELS) begin : g_flops
      word_t mem[WORDS];

      always_ff @(posedge clk) begin
        if (write_en[level]) begin
          mem[write_addr] <= write_word[level];
        end
      end

      always_ff @(posedge clk) begin
        if (read_en[level]) begin
          read_data[level] <= mem[word_addr];
        end
      end
    end else begin : g_ram
      word_bits_t ram_write;
      word_bits_t ram_read;

      assign ram_write        = word_bits_t'(write_word[level]);
      assign read_data[level] = word_t'(ram_read);

      cbtm_ram_1r1w #(
          .DEPTH(WORDS),
          .WIDTH($bits(word_t))
      ) u_ram (
          .clk    (clk),
          .wr_en  (write_en[level]),
          .wr_addr(write_addr),
          .wr_data(ram_write),
          .rd_en  (read_en[level]),
          .rd_addr(word_addr),
          .rd_data(ram_read)
      );
    end
  end

  assign read_en[0] = 1'b0;
  assign read_addr[0] = '0;
  assign read_data[0] = '0;
  assign last_valid[0] = 1'b0;
  assign last_addr[0] = '0;
  assign last_word[0] = '0;

endmodule
