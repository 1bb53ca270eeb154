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

  // Due dates are compared as signed differences, and on an equal key the
  // first of the two, which holds the lower slots, wins.
  function automatic logic first_wins(logic first_valid, class_t first_class,
                                      run_offset_t first_due, logic second_valid,
                                      class_t second_class, run_offset_t second_due);
    run_offset_t difference;
    difference = second_due - first_due;
    if (!second_valid) begin
      return 1'b1;
    end
    if (!first_valid) begin
      return 1'b0;
    end
    if (first_class != second_class) begin
      return first_class < second_class;
    end
    return !difference[RUN_OFFSET_W-1];
  endfunction

  // TOURNAMENT TREE
  key_t node[LEVELS+1][RUN_SLOTS];

  always_comb begin
    for (int i = 0; i < RUN_SLOTS; i++) begin
      node[0][i] = '{valid: offer[i], slot: run_slot_t'(i), cls: cls[i], due: due[i]};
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

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      best_valid <= 1'b0;
    end else begin
      best_valid <= node[LEVELS][0].valid;
    end
  end

  always_ff @(posedge clk) begin
    best_slot  <= node[LEVELS][0].slot;
    best_class <= node[LEVELS][0].cls;
    best_due   <= node[LEVELS][0].due;
  end

endmodule
