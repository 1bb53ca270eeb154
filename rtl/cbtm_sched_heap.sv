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
  typedef logic [$bits(node_t)-1:0] node_bits_t;
  typedef logic [LEVELS-1:0] index_t;  // node index within its level
  typedef logic [1:0] held_t;  // items held by a node, 0 to 2
  typedef logic [1:0] op_t;

  // First items of the two children as the op one level below leaves them
  typedef struct packed {
    item_t [1:0] base;
    logic [1:0]  base_valid;
    logic        ahead_valid;
    logic        ahead_side;
    item_t       ahead;
  } below_t;

  // Outcome of the child compare of a delete or replace
  typedef struct packed {
    logic  carried;  // a replace keeps its carried item here
    logic  child;    // an item moves up from below
    logic  side;
    item_t moved;
  } choice_t;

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
  function automatic logic key_less(key_t a, key_t b);
    logic signed [TIME_W-1:0] due_diff;
    logic signed [TIME_W-1:0] tie_diff;
    due_diff = time_diff(a.due, b.due);
    tie_diff = time_diff(a.tie, b.tie);
    return (a.due == b.due) ? tie_diff[TIME_W-1] : due_diff[TIME_W-1];
  endfunction

  function automatic held_t held_of(subtree_t count);
    if (count == '0) return HELD_NONE;
    if (count == ONE) return HELD_ONE;
    return HELD_TWO;
  endfunction

  // The op one stage ahead is still writing one of the children in this
  // cycle. Its effect on that child's first item is known without waiting. A
  // delete or replace has taken item 0, so item 1 is next, and an insert or
  // replace brings its carried item as a further candidate.
  function automatic below_t below_of(word_t children, subtree_t [1:0] count, logic ahead_here,
                                      op_t ahead_op, logic ahead_side, item_t ahead_item);
    below_t below;
    below.ahead       = ahead_item;
    below.ahead_side  = ahead_side;
    below.ahead_valid = ahead_here && ahead_op != OP_DELETE;
    for (int side = 0; side < 2; side++) begin
      below.base[side]       = children[side].item[0];
      below.base_valid[side] = count[side] != '0;
      if (ahead_here && ahead_side == side[0]) begin
        case (ahead_op)
          OP_DELETE: begin
            below.base[side] = children[side].item[1];
          end
          OP_REPLACE: begin
            below.base[side]       = children[side].item[1];
            below.base_valid[side] = count[side] > ONE;
          end
          default: begin
            below.base_valid[side] = count[side] > ONE;
          end
        endcase
      end
    end
    return below;
  endfunction

  // Only one compare level is needed, because both items of a node precede
  // its whole subtree. The carried item of a replace is compared with the
  // winner only, which holds because keys are unique.
  function automatic choice_t choice_of(op_t op, key_t carried, below_t below);
    choice_t choice;
    logic    left_less_right;
    logic    left_less_ahead;
    logic    right_less_ahead;
    logic    win_left;
    logic    win_right;

    left_less_right = key_less(below.base[0].key, below.base[1].key);
    left_less_ahead = key_less(below.base[0].key, below.ahead.key);
    right_less_ahead = key_less(below.base[1].key, below.ahead.key);

    win_left = below.base_valid[0] && (!below.base_valid[1] || left_less_right) &&
        (!below.ahead_valid || left_less_ahead);
    win_right = !win_left && below.base_valid[1] && (!below.ahead_valid || right_less_ahead);

    if (win_left) begin
      choice.side  = 1'b0;
      choice.moved = below.base[0];
    end else if (win_right) begin
      choice.side  = 1'b1;
      choice.moved = below.base[1];
    end else begin
      choice.side  = below.ahead_side;
      choice.moved = below.ahead;
    end

    choice.child   = win_left || win_right || below.ahead_valid;
    choice.carried = op == OP_REPLACE && (!choice.child || key_less(carried, choice.moved.key));
    if (choice.carried) begin
      choice.child = 1'b0;
    end
    return choice;
  endfunction

  // STAGE STATE
  // Index 0 is the root stage, which keeps its items in registers and has
  // no storage of its own.
  op_t                         stage_op         [LEVELS]  /* verilator split_var */;
  index_t                      stage_index      [LEVELS];
  item_t                       stage_item       [LEVELS];
  held_t                       stage_held       [LEVELS];

  op_t                         next_op          [LEVELS];
  index_t                      next_index       [LEVELS];
  item_t                       next_item        [LEVELS];
  held_t                       next_held        [LEVELS];

  logic                        write_en         [LEVELS];
  node_t                       write_node       [LEVELS];

  // Both are up to date with every write before this cycle
  word_t                       child_word       [LEVELS];  // children of stage level - 1
  node_t                       own_node         [LEVELS];  // node of stage level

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
  // The children are the two nodes of level 1. A level-1 op in flight is
  // always below the root.
  item_t                    root_carried;
  below_t                   root_below;
  choice_t                  root_choice;
  logic    [ROOT_ITEMS-1:0] root_carried_less;

  assign root_carried = stage_item[0];
  assign root_below = below_of(
      child_word[1],
      root_count,
      stage_op[1] != OP_NONE,
      stage_op[1],
      stage_index[1][0],
      stage_item[1]
  );
  assign root_choice = choice_of(stage_op[0], root_carried.key, root_below);

  for (genvar i = 0; i < ROOT_ITEMS; i++) begin : g_root_compare
    assign root_carried_less[i] = key_less(root_carried.key, root_item[i].key);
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
    side             = root_choice.side;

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
        if (root_choice.child) begin
          root_write_item[ROOT_ITEMS-1] = root_choice.moved;
          root_write_count[side]        = root_count[side] - ONE;
          next_op[0]                    = OP_DELETE;
          next_held[0]                  = held_of(root_count[side]);
        end else begin
          root_write_held = root_held - 3'd1;
        end
      end

      OP_REPLACE: begin
        if (root_choice.carried) begin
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
          root_write_item[ROOT_ITEMS-1] = root_choice.moved;
          next_op[0]                    = OP_REPLACE;
          next_held[0]                  = held_of(root_count[side]);
        end
      end

      default: begin
      end
    endcase

    next_index[0] = index_t'(side);
  end

  assign write_en[0]   = 1'b0;
  assign write_node[0] = '0;
  assign own_node[0]   = '0;

  // LEVELS
  for (genvar level = 1; level < LEVELS; level++) begin : g_level
    localparam bit HAS_CHILDREN = (level < LEVELS - 1);

    node_t   cur;
    item_t   carried;
    logic    has_one;
    logic    has_two;
    below_t  below;
    choice_t choice;

    assign cur     = own_node[level];
    assign carried = stage_item[level];
    assign has_one = stage_held[level] != HELD_NONE;
    assign has_two = stage_held[level] == HELD_TWO;

    // CHILD CANDIDATES
    // The leaves have no children and nothing ahead.
    if (HAS_CHILDREN) begin : g_below
      assign below = below_of(
          child_word[level+1],
          cur.count,
          stage_op[level+1] != OP_NONE && (stage_index[level+1] >> 1) == stage_index[level],
          stage_op[level+1],
          stage_index[level+1][0],
          stage_item[level+1]
      );
    end else begin : g_bottom
      assign below = '0;
    end

    assign choice = choice_of(stage_op[level], carried.key, below);

    // COMPARE
    logic carried_less_first;
    logic carried_less_second;

    assign carried_less_first  = key_less(carried.key, cur.item[0].key);
    assign carried_less_second = key_less(carried.key, cur.item[1].key);

    // STEP
    always_comb begin
      logic side;

      next_op[level]    = OP_NONE;
      next_item[level]  = carried;
      next_held[level]  = HELD_NONE;
      write_en[level]   = 1'b0;
      write_node[level] = cur;
      side              = choice.side;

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
            if (choice.child) begin
              write_node[level].item[1]     = choice.moved;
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
          end else if (choice.carried) begin
            write_node[level].item[0] = carried_less_second ? carried : cur.item[1];
            write_node[level].item[1] = carried_less_second ? cur.item[1] : carried;
          end else begin
            write_node[level].item[0] = cur.item[1];
            write_node[level].item[1] = choice.moved;
            next_op[level]            = OP_REPLACE;
            next_held[level]          = held_of(cur.count[side]);
          end
        end

        default: begin
        end
      endcase

      next_index[level] = index_t'({stage_index[level], side});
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
    end
  end

  // STORAGE
  // Level m is written by stage m and holds the children of stage m - 1,
  // whose node index is their word address. Levels below FLOP_LEVELS are flop
  // arrays, read without a register by both stages. Every deeper level is a
  // RAM per side, read one cycle ahead of stage m - 1, and stage m keeps its
  // own node of that read, so both see the last write through a forwarding
  // register.
  for (genvar level = 1; level < LEVELS; level++) begin : g_store
    localparam int WORDS = 1 << (level - 1);
    localparam int ADDR_W = (WORDS > 1) ? $clog2(WORDS) : 1;

    logic [ADDR_W-1:0] write_addr;
    logic              write_side;
    logic [ADDR_W-1:0] child_addr;
    assign write_addr = ADDR_W'(stage_index[level] >> 1);
    assign write_side = stage_index[level][0];
    assign child_addr = ADDR_W'(stage_index[level-1]);

    if (level < FLOP_LEVELS) begin : g_flops
      node_t mem[WORDS][2];

      always_ff @(posedge clk) begin
        if (write_en[level]) begin
          mem[write_addr][write_side] <= write_node[level];
        end
      end

      assign child_word[level] = {mem[child_addr][1], mem[child_addr][0]};
      assign own_node[level]   = mem[write_addr][write_side];
    end else begin : g_ram
      logic                    read_en;
      logic       [ADDR_W-1:0] read_addr;
      node_bits_t              ram_write;
      node_bits_t              ram_read   [2];
      node_t                   stage_node;
      logic                    last_valid;
      logic       [ADDR_W-1:0] last_addr;
      logic                    last_side;
      node_t                   last_node;

      if (level == 1) begin : g_read_root
        assign read_en   = 1'b1;
        assign read_addr = '0;
      end else begin : g_read
        assign read_en   = next_op[level-2] != OP_NONE;
        assign read_addr = ADDR_W'(next_index[level-2]);
      end

      assign ram_write = node_bits_t'(write_node[level]);

      for (genvar side = 0; side < 2; side++) begin : g_side
        cbtm_ram_1r1w #(
            .DEPTH(WORDS),
            .WIDTH($bits(node_t))
        ) u_ram (
            .clk    (clk),
            .wr_en  (write_en[level] && write_side == side[0]),
            .wr_addr(write_addr),
            .wr_data(ram_write),
            .rd_en  (read_en),
            .rd_addr(read_addr),
            .rd_data(ram_read[side])
        );

        always_comb begin
          child_word[level][side] = node_t'(ram_read[side]);
          if (last_valid && last_addr == child_addr && last_side == side[0]) begin
            child_word[level][side] = last_node;
          end
        end
      end

      // Last write, which the read of the same cycle missed
      always_ff @(posedge clk) begin
        if (!rst_n) begin
          last_valid <= 1'b0;
        end else begin
          last_valid <= write_en[level];
        end
      end

      always_ff @(posedge clk) begin
        last_addr  <= write_addr;
        last_side  <= write_side;
        last_node  <= write_node[level];
        stage_node <= child_word[level][next_index[level-1][0]];
      end

      always_comb begin
        own_node[level] = stage_node;
        if (last_valid && last_addr == write_addr && last_side == write_side) begin
          own_node[level] = last_node;
        end
      end
    end
  end

  assign child_word[0] = '0;

endmodule
