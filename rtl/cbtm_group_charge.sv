// Monotonic charge sums per group and class, one adder and two group-wide readers.
module cbtm_group_charge
  import cbtm_pkg::*;
#(
    parameter int SUM_W = CHARGE_W + QUEUE_W  // a (group, class) never owes more than NUM_QUEUES charges
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                init_valid,
    input  group_t                              init_group,
    input  logic                                add_valid,
    input  group_t                              add_group,
    input  class_t                              add_class,
    input  charge_t                             add_charge,
    input  logic                                first_valid,
    input  group_t                              first_group,
    output logic    [NUM_CLASSES-1:0][SUM_W-1:0] first_sum,
    input  logic                                second_valid,
    input  group_t                              second_group,
    output logic    [NUM_CLASSES-1:0][SUM_W-1:0] second_sum
);

  typedef logic [SUM_W-1:0] sum_t;

  // ADD PIPELINE
  // Stage 1 takes the RAM word, forwards the writes of this and the previous
  // cycle and adds. Stage 2 writes the registered sum, so every forward in
  // this unit and in its readers comes from a flop.
  logic    add_valid_1;
  group_t  add_group_1;
  class_t  add_class_1;
  charge_t add_charge_1;
  logic    add_valid_2;
  group_t  add_group_2;
  class_t  add_class_2;
  sum_t    sum_2;
  sum_t    old_1;
  sum_t    [NUM_CLASSES-1:0] own_rd;

  logic    write_en;
  group_t  write_group;
  logic    [NUM_CLASSES-1:0] write_class;
  sum_t    write_sum;
  logic    last_en;
  group_t  last_group;
  logic    [NUM_CLASSES-1:0] last_class;
  sum_t    last_sum;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      add_valid_1 <= 1'b0;
      add_valid_2 <= 1'b0;
      last_en     <= 1'b0;
    end else begin
      add_valid_1 <= add_valid && !init_valid;
      add_valid_2 <= add_valid_1;
      last_en     <= write_en;
    end
  end

  always_ff @(posedge clk) begin
    add_group_1  <= add_group;
    add_class_1  <= add_class;
    add_charge_1 <= add_charge;
    add_group_2  <= add_group_1;
    add_class_2  <= add_class_1;
    sum_2        <= old_1 + SUM_W'(add_charge_1);
    last_group   <= write_group;
    last_class   <= write_class;
    last_sum     <= write_sum;
  end

  always_comb begin
    old_1 = own_rd[add_class_1];
    if (last_en && last_group == add_group_1 && last_class[add_class_1]) begin
      old_1 = last_sum;
    end
    if (write_en && write_group == add_group_1 && write_class[add_class_1]) begin
      old_1 = write_sum;
    end
  end

  always_comb begin
    write_en    = init_valid || add_valid_2;
    write_group = init_valid ? init_group : add_group_2;
    write_class = init_valid ? '1 : NUM_CLASSES'(1) << add_class_2;
    write_sum   = init_valid ? '0 : sum_2;
  end

  // BANKS
  // Each class has its own bank, so a reader gets all classes of a group in
  // one cycle. Three copies per bank give the adder and both readers a port.
  sum_t [NUM_CLASSES-1:0] first_rd;
  sum_t [NUM_CLASSES-1:0] second_rd;

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_bank
    cbtm_ram_1r1w #(
        .DEPTH(NUM_GROUPS),
        .WIDTH(SUM_W)
    ) u_own (
        .clk    (clk),
        .wr_en  (write_en && write_class[c]),
        .wr_addr(write_group),
        .wr_data(write_sum),
        .rd_en  (add_valid),
        .rd_addr(add_group),
        .rd_data(own_rd[c])
    );

    cbtm_ram_1r1w #(
        .DEPTH(NUM_GROUPS),
        .WIDTH(SUM_W)
    ) u_first (
        .clk    (clk),
        .wr_en  (write_en && write_class[c]),
        .wr_addr(write_group),
        .wr_data(write_sum),
        .rd_en  (first_valid),
        .rd_addr(first_group),
        .rd_data(first_rd[c])
    );

    cbtm_ram_1r1w #(
        .DEPTH(NUM_GROUPS),
        .WIDTH(SUM_W)
    ) u_second (
        .clk    (clk),
        .wr_en  (write_en && write_class[c]),
        .wr_addr(write_group),
        .wr_data(write_sum),
        .rd_en  (second_valid),
        .rd_addr(second_group),
        .rd_data(second_rd[c])
    );
  end

  // READERS
  // A reader sees every add taken up to the cycle before its read. Later
  // adds are forwarded by the projection from the send decisions. Readers
  // forward the add writes alone, from flops, because no reader is served
  // before the init sweep ends.
  group_t first_group_1;
  group_t second_group_1;
  logic   add_last_en;
  group_t add_last_group;
  class_t add_last_class;
  sum_t   add_last_sum;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      add_last_en <= 1'b0;
    end else begin
      add_last_en <= add_valid_2;
    end
  end

  always_ff @(posedge clk) begin
    first_group_1  <= first_group;
    second_group_1 <= second_group;
    add_last_group <= add_group_2;
    add_last_class <= add_class_2;
    add_last_sum   <= sum_2;
  end

  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      first_sum[c]  = first_rd[c];
      second_sum[c] = second_rd[c];
      if (add_last_en && add_last_class == class_t'(c) && add_last_group == first_group_1) begin
        first_sum[c] = add_last_sum;
      end
      if (add_valid_2 && add_class_2 == class_t'(c) && add_group_2 == first_group_1) begin
        first_sum[c] = sum_2;
      end
      if (add_last_en && add_last_class == class_t'(c) && add_last_group == second_group_1) begin
        second_sum[c] = add_last_sum;
      end
      if (add_valid_2 && add_class_2 == class_t'(c) && add_group_2 == second_group_1) begin
        second_sum[c] = sum_2;
      end
    end
  end

endmodule
