// Best offered run slot by class, then due date, then slot number.
module cbtm_run_rank
  import cbtm_pkg::*;
  import cbtm_run_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic        [RUN_SLOTS-1:0] offer,
    input class_t      [RUN_SLOTS-1:0] cls,
    input run_offset_t [RUN_SLOTS-1:0] due,
    input logic        [RUN_SLOTS-1:0] second_offer,  // the slot's next packet after its head
    input run_offset_t [RUN_SLOTS-1:0] second_due,
    input logic                        pick,          // the best slot shown is picked in this cycle

    output logic        best_valid,
    output run_slot_t   best_slot,
    output class_t      best_class,
    output run_offset_t best_due
);

  localparam int LEVELS = RUN_SLOT_W;

  typedef struct packed {
    logic        valid;
    run_slot_t   slot;
    class_t      cls;
    run_offset_t due;
  } key_t;

  typedef struct packed {
    key_t                 key;
    logic [RUN_SLOTS-1:0] mask;  // the winning slot, one-hot
  } result_t;

  // Due dates are compared as signed differences, and on an equal key the
  // first of the two, which holds the lower slots, wins.
  function automatic logic first_wins(logic first_valid, class_t first_class,
                                      run_offset_t first_due, logic other_valid,
                                      class_t other_class, run_offset_t other_due);
    run_offset_t difference;
    difference = other_due - first_due;
    if (!other_valid) begin
      return 1'b1;
    end
    if (!first_valid) begin
      return 1'b0;
    end
    if (first_class != other_class) begin
      return first_class < other_class;
    end
    return !difference[RUN_OFFSET_W-1];
  endfunction

  // HELD SLOT
  // The slot shown in this cycle can be picked in it. Its entry in the tree
  // then has to be its next packet, but the pick is known only late in the
  // cycle. The tree therefore ranks the other slots alone, the held slot's
  // head and its next packet are each compared with every other offer, and
  // both outcomes are registered. The pick chooses between them one cycle
  // later, from a flop.
  result_t              head_q;
  result_t              second_q;
  logic                 pick_q;
  logic [RUN_SLOTS-1:0] held;
  key_t                 held_head;
  key_t                 held_second;

  assign held = pick_q ? second_q.mask : head_q.mask;

  always_comb begin
    held_head   = '0;
    held_second = '0;
    for (int i = 0; i < RUN_SLOTS; i++) begin
      if (held[i]) begin
        held_head = '{valid: offer[i], slot: run_slot_t'(i), cls: cls[i], due: due[i]};
        held_second = '{
            valid: second_offer[i],
            slot: run_slot_t'(i),
            cls: cls[i],
            due: second_due[i]
        };
      end
    end
  end

  // TOURNAMENT TREE OF THE OTHER SLOTS
  key_t node[LEVELS+1][RUN_SLOTS];

  always_comb begin
    for (int i = 0; i < RUN_SLOTS; i++) begin
      node[0][i] = '{valid: offer[i] && !held[i], slot: run_slot_t'(i), cls: cls[i], due: due[i]};
    end
    for (int level = 1; level <= LEVELS; level++) begin
      for (int i = 0; i < RUN_SLOTS; i++) begin
        node[level][i] = '0;
      end
      for (int i = 0; i < (RUN_SLOTS >> level); i++) begin
        node[level][i] = first_wins(
          node[level-1][2*i].valid,
          node[level-1][2*i].cls,
          node[level-1][2*i].due,
          node[level-1][2*i+1].valid,
          node[level-1][2*i+1].cls,
          node[level-1][2*i+1].due
        ) ? node[level-1][2*i] : node[level-1][2*i+1];
      end
    end
  end

  // HELD SLOT AGAINST EACH OTHER OFFER
  logic [RUN_SLOTS-1:0] head_beats;
  logic [RUN_SLOTS-1:0] second_beats;

  always_comb begin
    for (int i = 0; i < RUN_SLOTS; i++) begin
      if (held[i] || !offer[i]) begin
        head_beats[i]   = 1'b1;
        second_beats[i] = 1'b1;
      end else if (held_head.slot < run_slot_t'(i)) begin
        head_beats[i] = first_wins(
            held_head.valid, held_head.cls, held_head.due, 1'b1, cls[i], due[i]
        );
        second_beats[i] = first_wins(
            held_second.valid, held_second.cls, held_second.due, 1'b1, cls[i], due[i]
        );
      end else begin
        head_beats[i] = !first_wins(
            1'b1, cls[i], due[i], held_head.valid, held_head.cls, held_head.due
        );
        second_beats[i] = !first_wins(
            1'b1, cls[i], due[i], held_second.valid, held_second.cls, held_second.due
        );
      end
    end
  end

  result_t others;
  result_t head_next;
  result_t second_next;

  always_comb begin
    others.key  = node[LEVELS][0];
    others.mask = '0;
    others.mask[node[LEVELS][0].slot] = node[LEVELS][0].valid;
    head_next = others;
    second_next = others;
    if (held_head.valid && &head_beats) begin
      head_next = '{key: held_head, mask: held};
    end
    if (held_second.valid && &second_beats) begin
      second_next = '{key: held_second, mask: held};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_q   <= '0;
      second_q <= '0;
      pick_q   <= 1'b0;
    end else begin
      head_q   <= head_next;
      second_q <= second_next;
      pick_q   <= pick;
    end
  end

  assign best_valid = pick_q ? second_q.key.valid : head_q.key.valid;
  assign best_slot  = pick_q ? second_q.key.slot : head_q.key.slot;
  assign best_class = pick_q ? second_q.key.cls : head_q.key.cls;
  assign best_due   = pick_q ? second_q.key.due : head_q.key.due;

endmodule
