// Formal harness for the three group charge banks alone, with free sends, retires and reads.
module cbtm_group_charge_formal
  import cbtm_pkg::*;
#(
    parameter bit OWED = 1'b1  // compare the differences of the banks, not only each bank
) (
    input logic    clk,
    input logic    rst_n,
    input logic    admit_in,
    input queue_t  admit_queue,
    input group_t  admit_group,
    input class_t  admit_class,
    input charge_t admit_charge,
    input logic    return_in,
    input queue_t  return_queue,
    input group_t  return_group,
    input class_t  return_class,
    input charge_t return_charge,
    input logic    retire_in,
    input queue_t  retire_queue,
    input logic    first_in,
    input group_t  first_group,
    input logic    second_in,
    input group_t  second_group
);

  localparam int SUM_W = CHARGE_W + QUEUE_W;
  localparam int OWED_W = SUM_W + 1;
  localparam int NUM_BANKS = 3;
  localparam int ADMIT = 0;
  localparam int RETURN = 1;
  localparam int RETIRE = 2;
  localparam group_t LAST_GROUP = group_t'(NUM_GROUPS - 1);

  typedef logic [SUM_W-1:0] sum_t;
  typedef logic [OWED_W-1:0] owed_t;

  // START IN RESET
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    assume (rst_n == started);
  end

  // INIT SWEEP
  logic   init_done;
  group_t init_group;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      init_done  <= 1'b0;
      init_group <= '0;
    end else if (!init_done) begin
      init_group <= init_group + 1'b1;
      if (init_group == LAST_GROUP) begin
        init_done <= 1'b1;
      end
    end
  end

  // QUEUE TOKENS
  // Every queue owes at most one charge. A send of either pipeline takes a
  // queue that owes nothing, and a departure or bounce retires the charge of
  // a queue that owes one. Events start after the init sweep, as in the
  // limiter.
  logic    [NUM_QUEUES-1:0] owes;
  group_t                   q_group       [NUM_QUEUES];
  class_t                   q_class       [NUM_QUEUES];
  charge_t                  q_charge      [NUM_QUEUES];

  logic                     admit_add;
  logic                     return_add;
  logic                     retire;
  group_t                   retire_group;
  class_t                   retire_class;
  charge_t                  retire_charge;

  assign admit_add = rst_n && init_done && admit_in && !owes[admit_queue];
  assign return_add = rst_n && init_done && return_in && !owes[return_queue]
      && !(admit_add && admit_queue == return_queue);
  assign retire = rst_n && init_done && retire_in && owes[retire_queue];
  assign retire_group = q_group[retire_queue];
  assign retire_class = q_class[retire_queue];
  assign retire_charge = q_charge[retire_queue];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owes <= '0;
    end else begin
      if (retire) begin
        owes[retire_queue] <= 1'b0;
      end
      if (admit_add) begin
        owes[admit_queue] <= 1'b1;
      end
      if (return_add) begin
        owes[return_queue] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (admit_add) begin
      q_group[admit_queue]  <= admit_group;
      q_class[admit_queue]  <= admit_class;
      q_charge[admit_queue] <= admit_charge;
    end
    if (return_add) begin
      q_group[return_queue]  <= return_group;
      q_class[return_queue]  <= return_class;
      q_charge[return_queue] <= return_charge;
    end
  end

  // BANKS
  // Admission adds, return adds and retires, as in the limiter. Port first
  // is the admission reader and port second the return reader.
  logic    [  NUM_BANKS-1:0] add_valid;
  group_t                    add_group    [NUM_BANKS];
  class_t                    add_class    [NUM_BANKS];
  charge_t                   add_charge   [NUM_BANKS];
  logic                      first_valid;
  logic                      second_valid;
  sum_t    [NUM_CLASSES-1:0] first_sum    [NUM_BANKS];
  sum_t    [NUM_CLASSES-1:0] second_sum   [NUM_BANKS];

  assign add_valid = {retire, return_add, admit_add};
  assign add_group[ADMIT] = admit_group;
  assign add_class[ADMIT] = admit_class;
  assign add_charge[ADMIT] = admit_charge;
  assign add_group[RETURN] = return_group;
  assign add_class[RETURN] = return_class;
  assign add_charge[RETURN] = return_charge;
  assign add_group[RETIRE] = retire_group;
  assign add_class[RETIRE] = retire_class;
  assign add_charge[RETIRE] = retire_charge;
  assign first_valid = rst_n && init_done && first_in;
  assign second_valid = rst_n && init_done && second_in;

  cbtm_group_charge #(
      .SUM_W(SUM_W)
  ) u_admit (
      .clk         (clk),
      .rst_n       (rst_n),
      .init_valid  (!init_done),
      .init_group  (init_group),
      .add_valid   (add_valid[ADMIT]),
      .add_group   (add_group[ADMIT]),
      .add_class   (add_class[ADMIT]),
      .add_charge  (add_charge[ADMIT]),
      .first_valid (first_valid),
      .first_group (first_group),
      .first_sum   (first_sum[ADMIT]),
      .second_valid(second_valid),
      .second_group(second_group),
      .second_sum  (second_sum[ADMIT])
  );

  cbtm_group_charge #(
      .SUM_W(SUM_W)
  ) u_return (
      .clk         (clk),
      .rst_n       (rst_n),
      .init_valid  (!init_done),
      .init_group  (init_group),
      .add_valid   (add_valid[RETURN]),
      .add_group   (add_group[RETURN]),
      .add_class   (add_class[RETURN]),
      .add_charge  (add_charge[RETURN]),
      .first_valid (first_valid),
      .first_group (first_group),
      .first_sum   (first_sum[RETURN]),
      .second_valid(second_valid),
      .second_group(second_group),
      .second_sum  (second_sum[RETURN])
  );

  cbtm_group_charge #(
      .SUM_W(SUM_W)
  ) u_retire (
      .clk         (clk),
      .rst_n       (rst_n),
      .init_valid  (!init_done),
      .init_group  (init_group),
      .add_valid   (add_valid[RETIRE]),
      .add_group   (add_group[RETIRE]),
      .add_class   (add_class[RETIRE]),
      .add_charge  (add_charge[RETIRE]),
      .first_valid (first_valid),
      .first_group (first_group),
      .first_sum   (first_sum[RETIRE]),
      .second_valid(second_valid),
      .second_group(second_group),
      .second_sum  (second_sum[RETIRE])
  );

  // SHADOW SUMS
  // total: every add of a bank taken so far, modulo 2^SUM_W as in the bank.
  // owed: the charges that the queue tokens owe, in a wider sum.
  sum_t  total[ NUM_BANKS][ NUM_GROUPS] [NUM_CLASSES];
  owed_t owed [NUM_GROUPS][NUM_CLASSES];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        for (int g = 0; g < NUM_GROUPS; g++) begin
          for (int c = 0; c < NUM_CLASSES; c++) begin
            total[b][g][c] <= '0;
          end
        end
      end
    end else begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (add_valid[b]) begin
          total[b][add_group[b]][add_class[b]] <= total[b][add_group[b]][add_class[b]]
              + SUM_W'(add_charge[b]);
        end
      end
    end
  end

  // The shadows one and two cycles earlier, which the bank writes reach
  sum_t total_1[NUM_BANKS][NUM_GROUPS][NUM_CLASSES];
  sum_t total_2[NUM_BANKS][NUM_GROUPS][NUM_CLASSES];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        for (int g = 0; g < NUM_GROUPS; g++) begin
          for (int c = 0; c < NUM_CLASSES; c++) begin
            total_1[b][g][c] <= '0;
            total_2[b][g][c] <= '0;
          end
        end
      end
    end else begin
      total_1 <= total;
      total_2 <= total_1;
    end
  end

  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        owed[g][c] = '0;
        for (int q = 0; q < NUM_QUEUES; q++) begin
          if (owes[q] && q_group[q] == group_t'(g) && q_class[q] == class_t'(c)) begin
            owed[g][c] = owed[g][c] + OWED_W'(q_charge[q]);
          end
        end
      end
    end
  end

  // READERS
  // A reader shows in cycle r + 1 the sums of the group it read in cycle r,
  // with every add taken up to cycle r - 1, so the expected values are the
  // shadows as they stand in cycle r.
  logic first_valid_1;
  logic second_valid_1;
  sum_t first_total_1[NUM_BANKS][NUM_CLASSES];
  sum_t second_total_1[NUM_BANKS][NUM_CLASSES];
  owed_t first_owed_1[NUM_CLASSES];
  owed_t second_owed_1[NUM_CLASSES];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_valid_1  <= 1'b0;
      second_valid_1 <= 1'b0;
    end else begin
      first_valid_1  <= first_valid;
      second_valid_1 <= second_valid;
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        first_total_1[b][c]  <= total[b][first_group][c];
        second_total_1[b][c] <= total[b][second_group][c];
      end
      first_owed_1[c]  <= owed[first_group][c];
      second_owed_1[c] <= owed[second_group][c];
    end
  end

  // The difference of the sums is taken modulo 2^SUM_W, as the projection
  // does, and compared with the owed charges one bit wider, so a wrap or a
  // negative difference fails.
  function automatic owed_t difference(sum_t added_admit, sum_t added_return, sum_t retired);
    return OWED_W'(sum_t'(added_admit + added_return - retired));
  endfunction

  owed_t first_group_owed;
  owed_t second_group_owed;
  owed_t first_group_shown;
  owed_t second_group_shown;

  always_comb begin
    first_group_owed   = '0;
    second_group_owed  = '0;
    first_group_shown  = '0;
    second_group_shown = '0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      first_group_owed = first_group_owed + first_owed_1[c];
      second_group_owed = second_group_owed + second_owed_1[c];
      first_group_shown = OWED_W'(SUM_W'(first_group_shown + first_sum[ADMIT][c]
          + first_sum[RETURN][c] - first_sum[RETIRE][c]));
      second_group_shown = OWED_W'(SUM_W'(second_group_shown + second_sum[ADMIT][c]
          + second_sum[RETURN][c] - second_sum[RETIRE][c]));
    end
  end

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_reader
    for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
      always_comb begin
        if (rst_n && first_valid_1) begin
          ap_first_bank : assert (first_sum[b][c] == first_total_1[b][c]);
        end
        if (rst_n && second_valid_1) begin
          ap_second_bank : assert (second_sum[b][c] == second_total_1[b][c]);
        end
      end
    end

    always_comb begin
      if (OWED && rst_n && first_valid_1) begin
        ap_first_owed :
        assert (difference(
            first_sum[ADMIT][c], first_sum[RETURN][c], first_sum[RETIRE][c]
        ) == first_owed_1[c]);
      end
      if (OWED && rst_n && second_valid_1) begin
        ap_second_owed :
        assert (difference(
            second_sum[ADMIT][c], second_sum[RETURN][c], second_sum[RETIRE][c]
        ) == second_owed_1[c]);
      end
    end
  end

  always_comb begin
    if (OWED && rst_n && first_valid_1) begin
      ap_first_group : assert (first_group_shown == first_group_owed);
    end
    if (OWED && rst_n && second_valid_1) begin
      ap_second_group : assert (second_group_shown == second_group_owed);
    end
  end

  // INDUCTION INVARIANTS
  // The three copies of a bank hold the shadow as it stood two cycles
  // earlier, the pipeline holds the adds of the last two cycles and the sum
  // of the older one, and the forward registers hold the words last
  // written. Together with the shadow balance they make the properties
  // above inductive.
  logic    [NUM_BANKS-1:0] pipe_valid_1;
  logic    [NUM_BANKS-1:0] pipe_valid_2;
  group_t                  pipe_group_1 [NUM_BANKS];
  group_t                  pipe_group_2 [NUM_BANKS];
  class_t                  pipe_class_1 [NUM_BANKS];
  class_t                  pipe_class_2 [NUM_BANKS];
  charge_t                 pipe_charge_1[NUM_BANKS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pipe_valid_1 <= '0;
      pipe_valid_2 <= '0;
    end else begin
      pipe_valid_1 <= add_valid;
      pipe_valid_2 <= pipe_valid_1;
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      pipe_group_1[b]  <= add_group[b];
      pipe_class_1[b]  <= add_class[b];
      pipe_charge_1[b] <= add_charge[b];
      pipe_group_2[b]  <= pipe_group_1[b];
      pipe_class_2[b]  <= pipe_class_1[b];
    end
  end

  // Settled: the init sweep has written every group.
  logic settled;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      settled <= 1'b0;
    end else begin
      settled <= init_done;
    end
  end

  always_comb begin
    if (rst_n) begin
      ai_settled : assert (settled || (owes == '0 && pipe_valid_1 == '0 && pipe_valid_2 == '0));
      ai_init : assert (!settled || init_done);
    end
  end

  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_balance_group
    for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_balance_class
      always_comb begin
        if (OWED && rst_n) begin
          ai_balance :
          assert (OWED_W'(sum_t'(total[ADMIT][g][c] + total[RETURN][g][c]
              - total[RETIRE][g][c])) == owed[g][c]);
        end
      end
    end
  end

  sum_t mem_own   [NUM_BANKS][NUM_GROUPS][NUM_CLASSES];
  sum_t mem_first [NUM_BANKS][NUM_GROUPS][NUM_CLASSES];
  sum_t mem_second[NUM_BANKS][NUM_GROUPS][NUM_CLASSES];

  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_mem_group
    for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_mem_class
      assign mem_own[ADMIT][g][c] = u_admit.g_bank[c].u_own.mem[g];
      assign mem_first[ADMIT][g][c] = u_admit.g_bank[c].u_first.mem[g];
      assign mem_second[ADMIT][g][c] = u_admit.g_bank[c].u_second.mem[g];
      assign mem_own[RETURN][g][c] = u_return.g_bank[c].u_own.mem[g];
      assign mem_first[RETURN][g][c] = u_return.g_bank[c].u_first.mem[g];
      assign mem_second[RETURN][g][c] = u_return.g_bank[c].u_second.mem[g];
      assign mem_own[RETIRE][g][c] = u_retire.g_bank[c].u_own.mem[g];
      assign mem_first[RETIRE][g][c] = u_retire.g_bank[c].u_first.mem[g];
      assign mem_second[RETIRE][g][c] = u_retire.g_bank[c].u_second.mem[g];
    end
  end

  logic    [  NUM_BANKS-1:0] bank_valid_1;
  logic    [  NUM_BANKS-1:0] bank_valid_2;
  logic    [  NUM_BANKS-1:0] bank_last_en;
  logic    [  NUM_BANKS-1:0] bank_add_last_en;
  group_t                    bank_group_1       [NUM_BANKS];
  class_t                    bank_class_1       [NUM_BANKS];
  charge_t                   bank_charge_1      [NUM_BANKS];
  group_t                    bank_group_2       [NUM_BANKS];
  class_t                    bank_class_2       [NUM_BANKS];
  sum_t                      bank_sum_2         [NUM_BANKS];
  group_t                    bank_last_group    [NUM_BANKS];
  logic    [NUM_CLASSES-1:0] bank_last_class    [NUM_BANKS];
  sum_t                      bank_last_sum      [NUM_BANKS];
  group_t                    bank_add_last_group[NUM_BANKS];
  class_t                    bank_add_last_class[NUM_BANKS];
  sum_t                      bank_add_last_sum  [NUM_BANKS];

  `define CBTM_BANK_TAP(B, U) \
    assign bank_valid_1[B] = U.add_valid_1; \
    assign bank_valid_2[B] = U.add_valid_2; \
    assign bank_last_en[B] = U.last_en; \
    assign bank_add_last_en[B] = U.add_last_en; \
    assign bank_group_1[B] = U.add_group_1; \
    assign bank_class_1[B] = U.add_class_1; \
    assign bank_charge_1[B] = U.add_charge_1; \
    assign bank_group_2[B] = U.add_group_2; \
    assign bank_class_2[B] = U.add_class_2; \
    assign bank_sum_2[B] = U.sum_2; \
    assign bank_last_group[B] = U.last_group; \
    assign bank_last_class[B] = U.last_class; \
    assign bank_last_sum[B] = U.last_sum; \
    assign bank_add_last_group[B] = U.add_last_group; \
    assign bank_add_last_class[B] = U.add_last_class; \
    assign bank_add_last_sum[B] = U.add_last_sum;

  `CBTM_BANK_TAP(ADMIT, u_admit)
  `CBTM_BANK_TAP(RETURN, u_return)
  `CBTM_BANK_TAP(RETIRE, u_retire)
  `undef CBTM_BANK_TAP

  // Before the sweep has ended the shadows are zero and the pipelines
  // empty, and every group the sweep has passed holds zero.
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_pipe
    always_comb begin
      if (rst_n) begin
        ai_valid_1 : assert (bank_valid_1[b] == pipe_valid_1[b]);
        ai_valid_2 : assert (bank_valid_2[b] == pipe_valid_2[b]);
      end
      if (rst_n && settled) begin
        ai_add_last : assert (bank_add_last_en[b] == bank_last_en[b]);
      end
      if (rst_n && !settled) begin
        ai_add_last_idle : assert (!bank_add_last_en[b]);
      end
      if (rst_n && settled && pipe_valid_1[b]) begin
        ai_pipe_1 :
        assert (bank_group_1[b] == pipe_group_1[b]
            && bank_class_1[b] == pipe_class_1[b] && bank_charge_1[b] == pipe_charge_1[b]);
      end
      if (rst_n && settled && pipe_valid_2[b]) begin
        ai_pipe_2 :
        assert (bank_group_2[b] == pipe_group_2[b] && bank_class_2[b] == pipe_class_2[b]);
        ai_sum_2 : assert (bank_sum_2[b] == total_1[b][pipe_group_2[b]][pipe_class_2[b]]);
      end
      if (rst_n && settled && bank_last_en[b]) begin
        ai_last_class :
        assert (bank_last_class[b] == NUM_CLASSES'(1) << bank_add_last_class[b]
            && bank_last_group[b] == bank_add_last_group[b]);
        ai_last_sum :
        assert (bank_last_sum[b] == bank_add_last_sum[b]
            && bank_add_last_sum[b]
            == mem_own[b][bank_add_last_group[b]][bank_add_last_class[b]]);
      end
    end

    for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_group
      for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class
        always_comb begin
          if (rst_n && !settled) begin
            ai_total_idle :
            assert (total[b][g][c] == '0 && total_1[b][g][c] == '0 && total_2[b][g][c] == '0);
          end
          if (rst_n && !settled && (init_done || group_t'(g) < init_group)) begin
            ai_swept :
            assert (mem_own[b][g][c] == '0 && mem_first[b][g][c] == '0
                && mem_second[b][g][c] == '0);
          end
          if (rst_n && settled) begin
            ai_copies :
            assert (mem_first[b][g][c] == mem_own[b][g][c]
                && mem_second[b][g][c] == mem_own[b][g][c]);
            ai_mem : assert (mem_own[b][g][c] == total_2[b][g][c]);
            if (pipe_valid_1[b] && pipe_group_1[b] == group_t'(g) && pipe_class_1[b] == class_t'(c))
            begin
              ai_total_1 : assert (total[b][g][c] == total_1[b][g][c] + SUM_W'(pipe_charge_1[b]));
            end else begin
              ai_total_1_kept : assert (total[b][g][c] == total_1[b][g][c]);
            end
            if (!(pipe_valid_2[b] && pipe_group_2[b] == group_t'(g)
                  && pipe_class_2[b] == class_t'(c))) begin
              ai_total_2_kept : assert (total_1[b][g][c] == total_2[b][g][c]);
            end
          end
        end
      end
    end
  end

endmodule
