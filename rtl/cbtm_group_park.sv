// Parked lists per group and class: appends and pushes from admission, head removal for returns.
module cbtm_group_park
  import cbtm_pkg::*;
#(
    localparam int LIST_W = GROUP_W + CLASS_W
) (
    input  logic                                      clk,
    input  logic                                      rst_n,

    // Admission: read in stage 3, operation in stage 5
    input  logic                                      admit_read_valid,
    input  logic         [LIST_W-1:0]                 admit_read_list,
    input  logic                                      admit_op_valid,
    input  logic                                      admit_op_push,  // to the head, otherwise to the tail
    input  queue_t                                    admit_op_queue,
    input  sched_entry_t                              admit_op_item,

    // Return: read in stage 1, removal in stage 5. A walk step reads the
    // successor of the stage 4 head in stage 3.
    input  logic                                      return_read_valid,
    input  logic         [LIST_W-1:0]                 return_read_list,
    input  logic                                      return_step,
    input  logic                                      return_adopt,  // the step takes the stage 3 tail
    output logic                                      return_more,
    output logic                                      return_next,  // the stage 4 head has a successor now
    output charge_t                                   return_charge,  // of the stage 4 head
    output len_t                                      return_wire_len,  // of the stage 4 head
    input  logic                                      return_remove,
    output sched_entry_t                              return_item,

    output logic         [NUM_GROUPS-1:0][NUM_CLASSES-1:0] nonempty
);

  localparam int NUM_LISTS = NUM_GROUPS * NUM_CLASSES;

  typedef logic [LIST_W-1:0] list_t;

  localparam int ITEM_W = $bits(sched_entry_t);

  // LIST FLAGS
  // The head of a list lives in one of two RAMs, one written by admission
  // and one by the return side, because both write heads in the same cycle.
  logic [NUM_LISTS-1:0] filled;
  logic [NUM_LISTS-1:0] head_returned;

  // One row per group in a generate loop, because a procedural loop over
  // every list passes the unroll limit of the synthesis front end.
  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_row
    assign nonempty[g] = filled[g*NUM_CLASSES+:NUM_CLASSES];
  end

  // WRITE PORTS
  logic   admit_head_we;
  list_t  admit_head_list;
  queue_t admit_head_queue;
  logic   tail_we;
  list_t  tail_list;
  queue_t tail_queue;
  logic   link_we;
  queue_t link_addr;
  queue_t link_queue;
  logic   payload_we;
  logic   return_head_we;
  list_t  return_head_list;
  queue_t return_head_queue;
  logic   set_filled;
  logic   clear_filled;

  // READ DATA
  queue_t admit_side_admit_head;
  queue_t admit_side_return_head;
  queue_t admit_side_tail;
  queue_t return_side_admit_head;
  queue_t return_side_return_head;
  queue_t return_side_tail;
  queue_t link_rd;
  sched_entry_t payload_rd;

  // RETURN STAGES
  logic   return_valid_2;
  logic   return_valid_3;
  logic   return_valid_4;
  logic   return_valid_5;
  list_t  return_list_2;
  list_t  return_list_3;
  list_t  return_list_4;
  list_t  return_list_5;
  logic   return_sel_2;
  queue_t return_head_3;
  queue_t return_head_4;
  queue_t return_head_5;
  queue_t return_tail_2;
  queue_t return_tail_3;
  queue_t return_tail_4;
  queue_t return_tail_5;
  queue_t link_4;
  queue_t link_5;
  sched_entry_t item_5;
  list_t  source_list_3;  // a walk step takes the place of stage 3
  queue_t source_head_3;
  queue_t source_tail_3;
  logic   read_3;
  queue_t walk_tail_4;

  // ADMISSION STAGES
  logic   admit_valid_4;
  logic   admit_valid_5;
  list_t  admit_list_4;
  list_t  admit_list_5;
  logic   admit_sel_4;
  queue_t admit_head_5;
  queue_t admit_tail_5;
  queue_t admit_head_4;
  queue_t admit_tail_4;

  // Writes of the previous cycle, for reads that missed them
  logic   last_tail_we;
  list_t  last_tail_list;
  queue_t last_tail_queue;
  logic   last_admit_head_we;
  list_t  last_admit_head_list;
  queue_t last_admit_head_queue;
  logic   last_link_we;
  queue_t last_link_addr;
  queue_t last_link_queue;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_tail_we       <= 1'b0;
      last_admit_head_we <= 1'b0;
      last_link_we       <= 1'b0;
    end else begin
      last_tail_we       <= tail_we;
      last_admit_head_we <= admit_head_we;
      last_link_we       <= link_we;
    end
  end

  always_ff @(posedge clk) begin
    last_tail_list        <= tail_list;
    last_tail_queue       <= tail_queue;
    last_admit_head_list  <= admit_head_list;
    last_admit_head_queue <= admit_head_queue;
    last_link_addr        <= link_addr;
    last_link_queue       <= link_queue;
  end

  // ADMISSION READ
  // Stage 4 takes the RAM words and the writes of stages 5 of this and the
  // previous cycle, so stage 5 sees every earlier operation.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      admit_valid_4 <= 1'b0;
      admit_valid_5 <= 1'b0;
    end else begin
      admit_valid_4 <= admit_read_valid;
      admit_valid_5 <= admit_valid_4;
    end
  end

  always_ff @(posedge clk) begin
    admit_list_4 <= admit_read_list;
    admit_sel_4  <= head_returned[admit_read_list];
    admit_list_5 <= admit_list_4;
    admit_head_5 <= admit_head_4;
    admit_tail_5 <= admit_tail_4;
  end

  always_comb begin
    admit_head_4 = admit_sel_4 ? admit_side_return_head : admit_side_admit_head;
    admit_tail_4 = admit_side_tail;
    if (last_admit_head_we && last_admit_head_list == admit_list_4) begin
      admit_head_4 = last_admit_head_queue;
    end
    if (admit_head_we && admit_head_list == admit_list_4) begin
      admit_head_4 = admit_head_queue;
    end
    if (last_tail_we && last_tail_list == admit_list_4) begin
      admit_tail_4 = last_tail_queue;
    end
    if (tail_we && tail_list == admit_list_4) begin
      admit_tail_4 = tail_queue;
    end
  end

  // ADMISSION OPERATION
  // An append links the old tail to the new queue, a push links the new
  // queue to the old head. An empty list takes the queue as head and tail.
  logic admit_filled;
  logic admit_go;

  assign admit_go = admit_op_valid && admit_valid_5;
  assign admit_filled = filled[admit_list_5];

  always_comb begin
    admit_head_we    = 1'b0;
    admit_head_list  = admit_list_5;
    admit_head_queue = admit_op_queue;
    tail_we          = 1'b0;
    tail_list        = admit_list_5;
    tail_queue       = admit_op_queue;
    link_we          = 1'b0;
    link_addr        = admit_tail_5;
    link_queue       = admit_op_queue;
    payload_we       = admit_go;
    set_filled       = 1'b0;
    if (admit_go) begin
      if (!admit_filled) begin
        admit_head_we = 1'b1;
        tail_we       = 1'b1;
        set_filled    = 1'b1;
      end else if (admit_op_push) begin
        admit_head_we = 1'b1;
        link_we       = 1'b1;
        link_addr     = admit_op_queue;
        link_queue    = admit_head_5;
      end else begin
        tail_we = 1'b1;
        link_we = 1'b1;
      end
    end
  end

  // RETURN READ
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      return_valid_2 <= 1'b0;
      return_valid_3 <= 1'b0;
      return_valid_4 <= 1'b0;
      return_valid_5 <= 1'b0;
    end else begin
      return_valid_2 <= return_read_valid;
      return_valid_3 <= return_valid_2;
      return_valid_4 <= read_3;
      return_valid_5 <= return_valid_4;
    end
  end

  // The head of a pass needs no forwarding: the list was not empty when the
  // group was taken, and nothing but its own walk removes or pushes while the
  // group is in the pipeline.
  assign source_list_3 = return_step ? return_list_4 : return_list_3;
  assign source_head_3 = return_step ? link_4 : return_head_3;
  assign source_tail_3 = return_step ? return_tail_4 : return_tail_3;
  assign read_3 = return_step || return_valid_3;

  always_ff @(posedge clk) begin
    return_list_2 <= return_read_list;
    return_sel_2  <= head_returned[return_read_list];
    return_list_3 <= return_list_2;
    return_list_4 <= source_list_3;
    return_list_5 <= return_list_4;
    return_head_3 <= return_sel_2 ? return_side_return_head : return_side_admit_head;
    return_head_4 <= source_head_3;
    return_head_5 <= return_head_4;
    return_tail_3 <= return_tail_2;
    return_tail_4 <= (tail_we && tail_list == source_list_3) ? tail_queue : source_tail_3;
    return_tail_5 <= (tail_we && tail_list == return_list_4) ? tail_queue : return_tail_4;
  end

  always_comb begin
    return_tail_2 = return_side_tail;
    if (last_tail_we && last_tail_list == return_list_2) begin
      return_tail_2 = last_tail_queue;
    end
    if (tail_we && tail_list == return_list_2) begin
      return_tail_2 = tail_queue;
    end
  end

  // Link and payload of the head are read in stage 3. An append behind the
  // head writes its link while the read is on its way. The stage 4 tail holds
  // every append up to the previous cycle, so a successor it shows has its
  // link and payload written by the time a step reads them.
  always_comb begin
    link_4 = link_rd;
    if (last_link_we && last_link_addr == return_head_4) begin
      link_4 = last_link_queue;
    end
    if (link_we && link_addr == return_head_4) begin
      link_4 = link_queue;
    end
  end

  // A walk stops at the tail its last read of the group state saw in stage
  // 4, so it never sends an entry that reached the limiter after that read.
  always_ff @(posedge clk) begin
    if (!return_step || return_adopt) begin
      walk_tail_4 <= (tail_we && tail_list == return_list_3) ? tail_queue : return_tail_3;
    end
  end

  assign return_more = return_valid_4 && return_head_4 != walk_tail_4;

  // A drain sends with no charge, so its walk may follow appends past that
  // tail. The stage 4 tail holds every append up to the previous cycle.
  assign return_next = return_valid_4 && return_head_4 != return_tail_4;
  assign return_charge = payload_rd.charge;
  assign return_wire_len = payload_rd.entry.wire_len;

  always_ff @(posedge clk) begin
    link_5 <= link_4;
    item_5 <= payload_rd;
  end

  assign return_item = item_5;

  // REMOVAL
  // When the head is the tail and admission appends to the same list in
  // this cycle, the appended queue becomes the head and the list stays full.
  logic return_go;
  logic append_meets;

  assign return_go = return_remove && return_valid_5;
  assign append_meets = admit_go && !admit_op_push && admit_list_5 == return_list_5;

  always_comb begin
    return_head_we    = 1'b0;
    return_head_list  = return_list_5;
    return_head_queue = link_5;
    clear_filled      = 1'b0;
    if (return_go) begin
      if (return_head_5 != return_tail_5) begin
        return_head_we = 1'b1;
      end else if (append_meets) begin
        return_head_we    = 1'b1;
        return_head_queue = admit_op_queue;
      end else begin
        clear_filled = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      filled        <= '0;
      head_returned <= '0;
    end else begin
      if (clear_filled) begin
        filled[return_list_5] <= 1'b0;
      end
      if (set_filled) begin
        filled[admit_list_5] <= 1'b1;
      end
      if (return_head_we) begin
        head_returned[return_head_list] <= 1'b1;
      end
      if (admit_head_we) begin
        head_returned[admit_head_list] <= 1'b0;
      end
    end
  end

  // RAMS
  cbtm_ram_1r1w #(
      .DEPTH(NUM_LISTS),
      .WIDTH(QUEUE_W)
  ) u_admit_head_a (
      .clk    (clk),
      .wr_en  (admit_head_we),
      .wr_addr(admit_head_list),
      .wr_data(admit_head_queue),
      .rd_en  (admit_read_valid),
      .rd_addr(admit_read_list),
      .rd_data(admit_side_admit_head)
  );

  cbtm_ram_1r1w #(
      .DEPTH(NUM_LISTS),
      .WIDTH(QUEUE_W)
  ) u_admit_head_r (
      .clk    (clk),
      .wr_en  (admit_head_we),
      .wr_addr(admit_head_list),
      .wr_data(admit_head_queue),
      .rd_en  (return_read_valid),
      .rd_addr(return_read_list),
      .rd_data(return_side_admit_head)
  );

  cbtm_ram_1r1w #(
      .DEPTH(NUM_LISTS),
      .WIDTH(QUEUE_W)
  ) u_return_head_a (
      .clk    (clk),
      .wr_en  (return_head_we),
      .wr_addr(return_head_list),
      .wr_data(return_head_queue),
      .rd_en  (admit_read_valid),
      .rd_addr(admit_read_list),
      .rd_data(admit_side_return_head)
  );

  cbtm_ram_1r1w #(
      .DEPTH(NUM_LISTS),
      .WIDTH(QUEUE_W)
  ) u_return_head_r (
      .clk    (clk),
      .wr_en  (return_head_we),
      .wr_addr(return_head_list),
      .wr_data(return_head_queue),
      .rd_en  (return_read_valid),
      .rd_addr(return_read_list),
      .rd_data(return_side_return_head)
  );

  cbtm_ram_1r1w #(
      .DEPTH(NUM_LISTS),
      .WIDTH(QUEUE_W)
  ) u_tail_a (
      .clk    (clk),
      .wr_en  (tail_we),
      .wr_addr(tail_list),
      .wr_data(tail_queue),
      .rd_en  (admit_read_valid),
      .rd_addr(admit_read_list),
      .rd_data(admit_side_tail)
  );

  cbtm_ram_1r1w #(
      .DEPTH(NUM_LISTS),
      .WIDTH(QUEUE_W)
  ) u_tail_r (
      .clk    (clk),
      .wr_en  (tail_we),
      .wr_addr(tail_list),
      .wr_data(tail_queue),
      .rd_en  (return_read_valid),
      .rd_addr(return_read_list),
      .rd_data(return_side_tail)
  );

  cbtm_ram_1r1w #(
      .DEPTH(NUM_QUEUES),
      .WIDTH(QUEUE_W)
  ) u_link (
      .clk    (clk),
      .wr_en  (link_we),
      .wr_addr(link_addr),
      .wr_data(link_queue),
      .rd_en  (read_3),
      .rd_addr(source_head_3),
      .rd_data(link_rd)
  );

  cbtm_ram_1r1w #(
      .DEPTH(NUM_QUEUES),
      .WIDTH(ITEM_W)
  ) u_payload (
      .clk    (clk),
      .wr_en  (payload_we),
      .wr_addr(admit_op_queue),
      .wr_data(admit_op_item),
      .rd_en  (read_3),
      .rd_addr(source_head_3),
      .rd_data(payload_rd)
  );

endmodule
