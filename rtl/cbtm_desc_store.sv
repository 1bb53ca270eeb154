// Descriptor store: per-queue linked lists over shared descriptors, with admission checks.
module cbtm_desc_store
  import cbtm_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
          cbtm_axis_if.sink   enq,
          cbtm_axis_if.source rej,
          cbtm_act_if.source  act,
          cbtm_pop_if.server  pop,
          cbtm_cfg_if.desc    cfg,
          cbtm_time_if.user   tm,
          cbtm_count_if.desc  cnt
);

  localparam int OUT_DEPTH = 4;
  localparam int OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int FIELD_W = 16;
  localparam count_t ALL_DESCRIPTORS = COUNT_W'(NUM_DESCRIPTORS);
  localparam queue_t LAST_QUEUE = QUEUE_W'(NUM_QUEUES - 1);
  localparam logic [OUT_COUNT_W-1:0] OUT_LAST_SLOT = OUT_COUNT_W'(OUT_DEPTH - 1);
  localparam logic [FIELD_W-1:0] QUEUE_END = FIELD_W'(NUM_QUEUES);
  localparam logic [FIELD_W-1:0] LEN_LOW = FIELD_W'(LEN_MIN);
  localparam logic [FIELD_W-1:0] LEN_HIGH = FIELD_W'(LEN_MAX);
  localparam time_t ARRIVAL_LEAD = TIME_W'(ARRIVAL_OFFSET);
  localparam count_t MORE_CAP = COUNT_W'(MORE_MAX);
  localparam more_t MORE_FULL = MORE_W'(MORE_MAX);

  // Enqueue side, read and written by enqueues and commits
  typedef struct packed {
    logic   enable;
    count_t limit;
    count_t count;          // descriptors ever linked, modulo 2^COUNT_W
    desc_t  tail;
    desc_t  previous_tail;  // the tail before the last enqueue
    desc_t  first;          // linked into the empty queue, read by the pop that finds no head
  } enq_state_t;

  // Copy of the enqueue side for the pop pipeline
  typedef struct packed {
    count_t count;
    desc_t  first;
  } enq_mirror_t;

  // Dequeue side; its count alone is copied for the enqueue pipeline
  typedef struct packed {
    desc_t head;
    logic head_valid;  // cleared by the pop that empties the queue
    count_t count;  // descriptors ever popped, modulo 2^COUNT_W
  } deq_state_t;

  typedef struct packed {
    handle_t handle;
    len_t    len;
  } desc_data_t;

  typedef struct packed {
    desc_t next;
    len_t  next_len;
  } desc_link_t;

  // INIT SWEEP
  logic   sweeping;
  queue_t sweep_queue;
  logic   init_done;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweeping    <= 1'b1;
      sweep_queue <= '0;
      init_done   <= 1'b0;
    end else if (sweeping) begin
      sweep_queue <= sweep_queue + 1'b1;
      if (sweep_queue == LAST_QUEUE) begin
        sweeping  <= 1'b0;
        init_done <= 1'b1;
      end
    end
  end

  // ENQUEUE STAGE 0
  logic                     enq_fire;
  logic                     commit_fire;
  logic                     out_room;
  logic   [    FIELD_W-1:0] enq_field_queue;
  logic   [    FIELD_W-1:0] enq_field_len;
  queue_t                   enq_read_queue;
  count_t                   shared_cap;
  logic                     rej_in_ready;
  logic   [OUT_COUNT_W-1:0] rej_count;
  logic                     act_in_ready;
  logic   [OUT_COUNT_W-1:0] act_count;
  logic                     drop_in_ready;
  logic   [OUT_COUNT_W-1:0] drop_count;

  // Room for the result of stage 1 and for the enqueue accepted now
  assign out_room = rej_in_ready && (rej_count != OUT_LAST_SLOT)
                 && act_in_ready && (act_count != OUT_LAST_SLOT)
                 && drop_in_ready && (drop_count != OUT_LAST_SLOT);

  // A commit takes the enqueue slot, so it is ordered against enqueues by the
  // same forwarding.
  assign cfg.desc_commit_ready = init_done;
  assign commit_fire = cfg.desc_commit_valid && init_done;
  // sys_ready is cleared only at the reset edge, so rst_n gates the port too
  assign enq.tready = rst_n && cfg.sys_ready && !commit_fire && out_room;
  assign enq_fire = enq.tvalid && enq.tready;

  assign enq_field_queue = enq.tdata[ENQ_QUEUE_LSB+:FIELD_W];
  assign enq_field_len = enq.tdata[ENQ_LENGTH_LSB+:FIELD_W];
  assign enq_read_queue = commit_fire ? cfg.desc_commit.queue : enq_field_queue[QUEUE_W-1:0];

  // Past NUM_DESCRIPTORS the shared limit becomes the free-descriptor check
  assign shared_cap = (cfg.global_cfg.shared_limit < ALL_DESCRIPTORS) ?
      cfg.global_cfg.shared_limit : ALL_DESCRIPTORS;

  logic                  e1_enq_valid;
  logic                  e1_commit_valid;
  logic    [FIELD_W-1:0] e1_field_queue;
  queue_t                e1_queue;
  logic                  e1_range_ok;
  logic                  e1_len_ok;
  len_t                  e1_len;
  handle_t               e1_handle;
  time_t                 e1_arrival;
  count_t                e1_shared_cap;
  logic                  e1_commit_enable;
  count_t                e1_commit_limit;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      e1_enq_valid    <= 1'b0;
      e1_commit_valid <= 1'b0;
    end else begin
      e1_enq_valid    <= enq_fire;
      e1_commit_valid <= commit_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (enq_fire || commit_fire) begin
      e1_field_queue <= enq_field_queue;
      e1_queue <= enq_read_queue;
      e1_range_ok <= (enq_field_queue < QUEUE_END);
      e1_len_ok <= (enq_field_len >= LEN_LOW) && (enq_field_len <= LEN_HIGH);
      e1_len <= enq_field_len[LEN_W-1:0];
      e1_handle <= enq.tdata[ENQ_HANDLE_LSB+:HANDLE_W];
      e1_arrival <= tm.now + ARRIVAL_LEAD;
      e1_shared_cap <= shared_cap;
      e1_commit_enable <= cfg.desc_commit.enable;
      e1_commit_limit <= cfg.desc_commit.limit;
    end
  end

  // POP STAGE 0
  logic pop_fire;
  logic read_fire;

  logic read_first;

  // A read uses the data and link RAMs in the cycle after its handshake, as
  // a head pop does, so it yields to a head pop. A release reads neither.
  // An urgent read that waited takes the RAMs in the next cycle. The store
  // announces that cycle on head_stall, from a flop, and the client offers
  // no head pop in it, so a head pop is never refused once offered.
  assign pop.req_ready = cfg.sys_ready;
  assign pop_fire = pop.req_valid && pop.req_ready;
  assign pop.read_ready = cfg.sys_ready
      && (read_first || !(pop.req_valid && (pop.req_kind == POP_HEAD)));
  assign read_fire = pop.read_valid && pop.read_ready;
  assign pop.head_stall = read_first;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_first <= 1'b0;
    end else begin
      read_first <= pop.read_valid && pop.read_urgent && !pop.read_ready && cfg.sys_ready;
    end
  end

  logic   p1_valid;
  logic   p1_release;
  queue_t p1_queue;
  desc_t  p1_link;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      p1_valid   <= 1'b0;
      p1_release <= 1'b0;
    end else begin
      p1_valid   <= pop_fire;
      p1_release <= pop_fire && (pop.req_kind == POP_RELEASE);
    end
  end

  always_ff @(posedge clk) begin
    if (pop_fire) begin
      p1_queue <= pop.req_queue;
      p1_link  <= pop.req_link;
    end
  end

  // READ STAGE 0
  logic        r1_valid;
  run_slot_t   r1_slot;
  run_number_t r1_run;
  desc_t       r1_desc;
  more_t       r1_behind;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r1_valid <= 1'b0;
    end else begin
      r1_valid <= read_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (read_fire) begin
      r1_slot   <= pop.read_slot;
      r1_run    <= pop.read_run;
      r1_desc   <= pop.read_desc;
      r1_behind <= pop.read_behind;
    end
  end

  // QUEUE STATE RAMS
  enq_state_t  enq_state_rd;
  enq_mirror_t enq_mirror_rd;
  deq_state_t  deq_state_rd;
  count_t      deq_mirror_rd;

  logic        enq_state_we;
  enq_state_t  enq_state_wr;
  logic        enq_mirror_we;
  enq_mirror_t enq_mirror_wr;
  logic        deq_state_we;
  deq_state_t  deq_state_wr;
  logic        deq_mirror_we;
  count_t      deq_mirror_wr;

  logic        p2_valid;
  queue_t      p2_queue;

  cbtm_ram_1r1w #(
      .DEPTH(NUM_QUEUES),
      .WIDTH($bits(enq_state_t))
  ) u_enq_state_ram (
      .clk    (clk),
      .wr_en  (sweeping || enq_state_we),
      .wr_addr(sweeping ? sweep_queue : e1_queue),
      .wr_data(sweeping ? '0 : enq_state_wr),
      .rd_en  (enq_fire || commit_fire),
      .rd_addr(enq_read_queue),
      .rd_data(enq_state_rd)
  );

  cbtm_ram_1r1w #(
      .DEPTH(NUM_QUEUES),
      .WIDTH($bits(enq_mirror_t))
  ) u_enq_mirror_ram (
      .clk    (clk),
      .wr_en  (sweeping || enq_mirror_we),
      .wr_addr(sweeping ? sweep_queue : e1_queue),
      .wr_data(sweeping ? '0 : enq_mirror_wr),
      .rd_en  (pop_fire),
      .rd_addr(pop.req_queue),
      .rd_data(enq_mirror_rd)
  );

  cbtm_ram_1r1w #(
      .DEPTH(NUM_QUEUES),
      .WIDTH($bits(deq_state_t))
  ) u_deq_state_ram (
      .clk    (clk),
      .wr_en  (sweeping || deq_state_we),
      .wr_addr(sweeping ? sweep_queue : p2_queue),
      .wr_data(sweeping ? '0 : deq_state_wr),
      .rd_en  (pop_fire),
      .rd_addr(pop.req_queue),
      .rd_data(deq_state_rd)
  );

  cbtm_ram_1r1w #(
      .DEPTH(NUM_QUEUES),
      .WIDTH(COUNT_W)
  ) u_deq_mirror_ram (
      .clk    (clk),
      .wr_en  (sweeping || deq_mirror_we),
      .wr_addr(sweeping ? sweep_queue : p1_queue),
      .wr_data(sweeping ? '0 : deq_mirror_wr),
      .rd_en  (enq_fire),
      .rd_addr(enq_field_queue[QUEUE_W-1:0]),
      .rd_data(deq_mirror_rd)
  );

  // RETIRE COUNTS
  // A popped descriptor stays in use until its departure, which the
  // dispatch unit reports one cycle after the handshake. Each queue counts
  // its departures in one RAM for the increment and a copy for the enqueue
  // checks, both written in the cycle after the report.
  logic   retire_valid;
  queue_t retire_queue;
  count_t retire_rd;
  count_t retire_mirror_rd;
  logic   retire_last_valid;
  queue_t retire_last_queue;
  count_t retire_last_count;
  count_t retire_base;
  count_t retire_count_next;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      retire_valid <= 1'b0;
    end else begin
      retire_valid <= cnt.dep_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (cnt.dep_valid) begin
      retire_queue <= cnt.dep_queue;
    end
  end

  // The RAM missed only the write of the cycle in which it was read
  assign retire_base = (retire_last_valid && (retire_last_queue == retire_queue)) ?
      retire_last_count : retire_rd;
  assign retire_count_next = retire_base + 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      retire_last_valid <= 1'b0;
    end else begin
      retire_last_valid <= retire_valid;
    end
  end

  always_ff @(posedge clk) begin
    retire_last_queue <= retire_queue;
    retire_last_count <= retire_count_next;
  end

  cbtm_ram_1r1w #(
      .DEPTH(NUM_QUEUES),
      .WIDTH(COUNT_W)
  ) u_retire_ram (
      .clk    (clk),
      .wr_en  (sweeping || retire_valid),
      .wr_addr(sweeping ? sweep_queue : retire_queue),
      .wr_data(sweeping ? '0 : retire_count_next),
      .rd_en  (cnt.dep_valid),
      .rd_addr(cnt.dep_queue),
      .rd_data(retire_rd)
  );

  cbtm_ram_1r1w #(
      .DEPTH(NUM_QUEUES),
      .WIDTH(COUNT_W)
  ) u_retire_mirror_ram (
      .clk    (clk),
      .wr_en  (sweeping || retire_valid),
      .wr_addr(sweeping ? sweep_queue : retire_queue),
      .wr_data(sweeping ? '0 : retire_count_next),
      .rd_en  (enq_fire),
      .rd_addr(enq_field_queue[QUEUE_W-1:0]),
      .rd_data(retire_mirror_rd)
  );

  // FORWARDING REGISTERS
  // Each RAM is written one or two cycles after it is read, so the write of
  // the previous cycle is kept here for a read that missed it. The dequeue
  // count copy needs none, since stage 2 of the pop still holds that write.
  logic       enq_state_fwd_valid;
  queue_t     enq_state_fwd_queue;
  enq_state_t enq_state_fwd;
  logic       deq_state_fwd_valid;
  queue_t     deq_state_fwd_queue;
  deq_state_t deq_state_fwd;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enq_state_fwd_valid <= 1'b0;
      deq_state_fwd_valid <= 1'b0;
    end else begin
      enq_state_fwd_valid <= enq_state_we;
      deq_state_fwd_valid <= deq_state_we;
    end
  end

  always_ff @(posedge clk) begin
    enq_state_fwd_queue <= e1_queue;
    enq_state_fwd       <= enq_state_wr;
    deq_state_fwd_queue <= p2_queue;
    deq_state_fwd       <= deq_state_wr;
  end

  // DESCRIPTOR RAMS
  logic       data_we;
  desc_t      data_wr_addr;
  desc_data_t data_wr;
  desc_data_t data_rd;
  logic       link_we;
  desc_t      link_wr_addr;
  desc_link_t link_wr;
  desc_link_t link_rd;
  logic       second_we;
  desc_t      second_wr_addr;
  desc_t      second_wr;
  desc_t      second_rd;
  desc_t      p1_desc;
  logic       p1_head;
  logic       record_rd_en;
  desc_t      record_rd_addr;

  assign p1_head = p1_valid && !p1_release;
  assign record_rd_en = p1_head || r1_valid;
  assign record_rd_addr = p1_head ? p1_desc : r1_desc;

  cbtm_ram_1r1w #(
      .DEPTH(NUM_DESCRIPTORS),
      .WIDTH($bits(desc_data_t))
  ) u_data_ram (
      .clk    (clk),
      .wr_en  (data_we),
      .wr_addr(data_wr_addr),
      .wr_data(data_wr),
      .rd_en  (record_rd_en),
      .rd_addr(record_rd_addr),
      .rd_data(data_rd)
  );

  cbtm_ram_1r1w #(
      .DEPTH(NUM_DESCRIPTORS),
      .WIDTH($bits(desc_link_t))
  ) u_link_ram (
      .clk    (clk),
      .wr_en  (link_we),
      .wr_addr(link_wr_addr),
      .wr_data(link_wr),
      .rd_en  (record_rd_en),
      .rd_addr(record_rd_addr),
      .rd_data(link_rd)
  );

  // Only reads use the second link, so a head pop leaves this RAM idle
  cbtm_ram_1r1w #(
      .DEPTH(NUM_DESCRIPTORS),
      .WIDTH(DESC_W)
  ) u_second_link_ram (
      .clk    (clk),
      .wr_en  (second_we),
      .wr_addr(second_wr_addr),
      .wr_data(second_wr),
      .rd_en  (r1_valid),
      .rd_addr(r1_desc),
      .rd_data(second_rd)
  );

  // POP STAGE 1
  // The pop of the previous cycle writes its new head only now, straight from
  // the link RAM or the release link, so a pop of the same queue takes that
  // write.
  logic        p2_last;
  count_t      p2_count;
  logic        p2_release;
  desc_t       p2_link;
  more_t       p2_more;
  deq_state_t  p1_deq;
  enq_mirror_t p1_enq;
  count_t      p1_count_next;
  logic        p1_last;
  count_t      p1_depth;
  more_t       p1_more;

  always_comb begin
    if (p2_valid && (p2_queue == p1_queue)) begin
      p1_deq = deq_state_wr;
    end else if (deq_state_fwd_valid && (deq_state_fwd_queue == p1_queue)) begin
      p1_deq = deq_state_fwd;
    end else begin
      p1_deq = deq_state_rd;
    end
  end

  // The mirror always equals the enqueue side's count and first
  assign p1_enq = (enq_state_fwd_valid && (enq_state_fwd_queue == p1_queue)) ?
      '{count: enq_state_fwd.count, first: enq_state_fwd.first}
      : enq_mirror_rd;
  assign p1_desc = p1_deq.head_valid ? p1_deq.head : p1_enq.first;
  assign p1_count_next = p1_deq.count + 1'b1;
  assign p1_last = (p1_enq.count == p1_count_next);
  assign p1_depth = p1_enq.count - p1_count_next;
  assign p1_more = (p1_depth > MORE_CAP) ? MORE_FULL : MORE_W'(p1_depth);

  assign deq_mirror_we = p1_valid;
  assign deq_mirror_wr = p1_count_next;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      p2_valid   <= 1'b0;
      p2_release <= 1'b0;
    end else begin
      p2_valid   <= p1_valid;
      p2_release <= p1_release;
    end
  end

  always_ff @(posedge clk) begin
    if (p1_valid) begin
      p2_queue <= p1_queue;
      p2_last  <= p1_last;
      p2_count <= p1_count_next;
      p2_link  <= p1_link;
      p2_more  <= p1_more;
    end
  end

  // POP STAGE 2
  desc_t new_head;

  assign new_head = p2_release ? p2_link : link_rd.next;

  assign deq_state_we = p2_valid;
  assign deq_state_wr = '{head: new_head, head_valid: !p2_last, count: p2_count};

  // A release reads no RAM, so its record fields are driven to zero
  assign pop.rsp_valid = p2_valid;
  assign pop.rsp = '{
          queue: p2_queue,
          handle: p2_release ? '0 : data_rd.handle,
          len: p2_release ? '0 : data_rd.len,
          last: p2_last,
          next_len: (p2_last || p2_release) ? '0 : link_rd.next_len
      };
  assign pop.rsp_released = p2_release;
  assign pop.rsp_link = new_head;
  assign pop.rsp_more = p2_more;

  // READ STAGE 1
  // The link RAMs return the old word when an enqueue links behind the read
  // descriptor in the cycle of the RAM read, so those writes are kept. A
  // write of either link there also shows that the link exists.
  logic        r2_valid;
  run_slot_t   r2_slot;
  run_number_t r2_run;
  logic        r2_link_hit;
  desc_link_t  r2_link;
  logic        r2_second_hit;
  desc_t       r2_second;
  logic        r2_link_known;
  logic        r2_second_known;
  desc_link_t  read_link;
  desc_t       read_second;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r2_valid <= 1'b0;
    end else begin
      r2_valid <= r1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (r1_valid) begin
      r2_slot         <= r1_slot;
      r2_run          <= r1_run;
      r2_link_hit     <= link_we && (link_wr_addr == r1_desc);
      r2_link         <= link_wr;
      r2_second_hit   <= second_we && (second_wr_addr == r1_desc);
      r2_second       <= second_wr;
      r2_link_known   <= (r1_behind != '0);
      r2_second_known <= (r1_behind > more_t'(1));
    end
  end

  // READ STAGE 2
  assign read_link = r2_link_hit ? r2_link : link_rd;
  assign read_second = r2_second_hit ? r2_second : second_rd;

  assign pop.read_rsp_valid = r2_valid;
  assign pop.read_rsp = '{
          slot: r2_slot,
          run: r2_run,
          handle: data_rd.handle,
          len: data_rd.len,
          link: read_link.next,
          next_len: read_link.next_len,
          link_valid: r2_link_known || r2_link_hit || r2_second_hit,
          second_link: read_second,
          second_valid: r2_second_known || r2_second_hit
      };

  // ENQUEUE STAGE 1
  // A pop in stage 1 was handshaken in the same cycle as this enqueue and is
  // ordered first. Its count is taken ahead of the RAM copy, and its own step
  // enters as a borrow to keep the increment off this path. A pop in stage 2
  // wrote the copy while this enqueue read it.
  enq_state_t     e1_state;
  logic           e1_pop_now;
  count_t         e1_deq_count;
  count_t         e1_depth;
  logic           e1_retire_now;
  count_t         e1_retire_count;
  count_t         e1_held;
  logic           e1_empty;
  count_t         in_use;
  reject_reason_e e1_reason;
  logic           e1_accept;
  logic           e1_reject;
  desc_t          e1_desc;
  enq_state_t     e1_state_next;

  assign e1_state = (enq_state_fwd_valid && (enq_state_fwd_queue == e1_queue)) ?
      enq_state_fwd : enq_state_rd;

  assign e1_pop_now = p1_valid && (p1_queue == e1_queue);

  always_comb begin
    if (e1_pop_now) begin
      e1_deq_count = p1_deq.count;
    end else if (p2_valid && (p2_queue == e1_queue)) begin
      e1_deq_count = p2_count;
    end else begin
      e1_deq_count = deq_mirror_rd;
    end
  end

  assign e1_depth = e1_state.count - e1_deq_count - COUNT_W'(e1_pop_now);
  assign e1_empty = (e1_depth == '0);

  // Descriptors held against the depth limit: linked, or popped and not yet
  // departed. A departure reported in the cycle after this enqueue's
  // handshake is taken, with its step entered as a borrow, so the enqueue
  // sees every departure handshaken before its own handshake.
  assign e1_retire_now = retire_valid && (retire_queue == e1_queue);

  always_comb begin
    if (e1_retire_now) begin
      e1_retire_count = retire_base;
    end else if (retire_last_valid && (retire_last_queue == e1_queue)) begin
      e1_retire_count = retire_last_count;
    end else begin
      e1_retire_count = retire_mirror_rd;
    end
  end

  assign e1_held = e1_state.count - e1_retire_count - COUNT_W'(e1_retire_now);

  always_comb begin
    if (!e1_range_ok) begin
      e1_reason = REJ_QUEUE_RANGE;
    end else if (!e1_state.enable) begin
      e1_reason = REJ_QUEUE_DISABLED;
    end else if (!e1_len_ok) begin
      e1_reason = REJ_LENGTH;
    end else if (e1_held >= e1_state.limit) begin
      e1_reason = REJ_QUEUE_LIMIT;
    end else if (in_use >= e1_shared_cap) begin
      e1_reason = REJ_SHARED_LIMIT;
    end else begin
      e1_reason = REJ_NONE;
    end
  end

  assign e1_accept = e1_enq_valid && (e1_reason == REJ_NONE);
  assign e1_reject = e1_enq_valid && (e1_reason != REJ_NONE);

  always_comb begin
    e1_state_next = e1_state;
    if (e1_commit_valid) begin
      e1_state_next.enable = e1_commit_enable;
      e1_state_next.limit  = e1_commit_limit;
    end else begin
      e1_state_next.count         = e1_state.count + 1'b1;
      e1_state_next.tail          = e1_desc;
      e1_state_next.previous_tail = e1_state.tail;
      if (e1_empty) begin
        e1_state_next.first = e1_desc;
      end
    end
  end

  assign enq_state_we = e1_accept || e1_commit_valid;
  assign enq_state_wr = e1_state_next;
  assign enq_mirror_we = e1_accept;
  assign enq_mirror_wr = '{count: e1_state_next.count, first: e1_state_next.first};

  assign data_we = e1_accept;
  assign data_wr_addr = e1_desc;
  assign data_wr = '{handle: e1_handle, len: e1_len};
  assign link_we = e1_accept && !e1_empty;
  assign link_wr_addr = e1_state.tail;
  assign link_wr = '{next: e1_desc, next_len: e1_len};

  // The tail before last is still linked only while the queue holds two
  // descriptors after this cycle's pop. Below that it may be free again.
  assign second_we = e1_accept && (e1_depth > count_t'(1));
  assign second_wr_addr = e1_state.previous_tail;
  assign second_wr = e1_desc;

  // FREE LIST
  cbtm_desc_free u_free (
      .clk        (clk),
      .rst_n      (rst_n),
      .free_valid (p1_valid),
      .free_desc  (p1_desc),
      .alloc_valid(e1_accept),
      .alloc_desc (e1_desc)
  );

  // A descriptor leaves the count at the report of its departure, so an
  // enqueue handshaken in the cycle of that report already sees it gone.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_use <= '0;
    end else begin
      in_use <= in_use + COUNT_W'(e1_accept) - COUNT_W'(cnt.dep_valid);
    end
  end

  // ACTIVATION AND REJECT OUTPUTS
  act_t        act_in;
  logic [63:0] rej_in;

  assign act_in = '{queue: e1_queue, len: e1_len, arrival: e1_arrival};

  always_comb begin
    rej_in = '0;
    rej_in[REJ_QUEUE_LSB+:FIELD_W] = e1_field_queue;
    rej_in[REJ_REASON_LSB+:8] = e1_reason;
    rej_in[REJ_HANDLE_LSB+:HANDLE_W] = e1_handle;
  end

  cbtm_fifo #(
      .WIDTH($bits(act_t)),
      .DEPTH(OUT_DEPTH)
  ) u_act_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (e1_accept && e1_empty),
      .in_ready (act_in_ready),
      .in_data  (act_in),
      .out_valid(act.valid),
      .out_ready(act.ready),
      .out_data (act.data),
      .count    (act_count)
  );

  cbtm_fifo #(
      .WIDTH(64),
      .DEPTH(OUT_DEPTH)
  ) u_rej_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (e1_reject),
      .in_ready (rej_in_ready),
      .in_data  (rej_in),
      .out_valid(rej.tvalid),
      .out_ready(rej.tready),
      .out_data (rej.tdata),
      .count    (rej_count)
  );

  assign rej.tuser = '0;

  // DROP EVENTS
  // Drops have a FIFO of their own, so a stalled reject stream does not
  // delay the drop counters.
  cbtm_fifo #(
      .WIDTH(QUEUE_W),
      .DEPTH(OUT_DEPTH)
  ) u_drop_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (e1_reject && e1_range_ok),
      .in_ready (drop_in_ready),
      .in_data  (e1_queue),
      .out_valid(cnt.drop_valid),
      .out_ready(cnt.drop_ready),
      .out_data (cnt.drop_queue),
      .count    (drop_count)
  );

  // STATUS
  logic reject_event;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reject_event <= 1'b0;
    end else begin
      reject_event <= e1_reject;
    end
  end

  assign cfg.desc_init_done = init_done;
  assign cfg.desc_in_use = in_use;
  assign cfg.reject_event = reject_event;

endmodule
