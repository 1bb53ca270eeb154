// Group timers: at most one per group, held on a timing wheel of their own.
module cbtm_group_timer
  import cbtm_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  admit_valid,
    input  group_t                admit_group,
    input  time_t                 admit_offset,  // from now
    output logic                  admit_space,
    input  logic                  return_valid,
    input  group_t                return_group,
    input  time_t                 return_offset,
    output logic                  return_space,
    output logic [NUM_GROUPS-1:0] armed,
    output logic                  fire_valid,
    output group_t                fire_group,
    input  global_cfg_t           global_cfg,
    input  logic                  sys_ready,
           cbtm_time_if.user      tm
);

  localparam int ARM_W = GROUP_W + TIME_W;
  localparam int ARM_DEPTH = 4;

  // ARMING
  // Timers wait in the FIFOs as offsets and get their time on the way out,
  // which keeps the adder off the arming path and can only make them later.
  // Both sides may arm the same group in one cycle, and the admission side
  // then gives way. Each side has a small FIFO in front of the wheel, and a
  // side without room turns its timer into a return request instead.
  logic   admit_push;
  logic   return_push;
  logic   admit_fifo_valid;
  logic   return_fifo_valid;
  logic   [ARM_W-1:0] admit_fifo_data;
  logic   [ARM_W-1:0] return_fifo_data;
  logic   admit_fifo_ready;
  logic   return_fifo_ready;
  logic   [$clog2(ARM_DEPTH+1)-1:0] admit_count;
  logic   [$clog2(ARM_DEPTH+1)-1:0] return_count;

  assign return_push = return_valid && !armed[return_group];
  assign admit_push = admit_valid && !armed[admit_group]
      && !(return_push && return_group == admit_group);

  cbtm_fifo #(
      .WIDTH(ARM_W),
      .DEPTH(ARM_DEPTH)
  ) u_admit_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (admit_push),
      .in_ready (admit_space),
      .in_data  ({admit_group, admit_offset}),
      .out_valid(admit_fifo_valid),
      .out_ready(admit_fifo_ready),
      .out_data (admit_fifo_data),
      .count    (admit_count)
  );

  cbtm_fifo #(
      .WIDTH(ARM_W),
      .DEPTH(ARM_DEPTH)
  ) u_return_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (return_push),
      .in_ready (return_space),
      .in_data  ({return_group, return_offset}),
      .out_valid(return_fifo_valid),
      .out_ready(return_fifo_ready),
      .out_data (return_fifo_data),
      .count    (return_count)
  );

  // WHEEL INSERT
  cbtm_entry_if timer_in ();
  cbtm_entry_if timer_out ();
  cbtm_cfg_if timer_cfg ();

  // The wheel reads only the global settings, so the rest of its
  // configuration interface is tied off.
  assign timer_cfg.global_cfg = global_cfg;
  assign timer_cfg.sys_ready = sys_ready;
  assign timer_cfg.desc_commit_valid = 1'b0;
  assign timer_cfg.desc_commit_ready = 1'b0;
  assign timer_cfg.desc_commit = '0;
  assign timer_cfg.queue_commit_valid = 1'b0;
  assign timer_cfg.queue_commit_ready = 1'b0;
  assign timer_cfg.queue_commit = '0;
  assign timer_cfg.group_commit_valid = 1'b0;
  assign timer_cfg.group_commit_ready = 1'b0;
  assign timer_cfg.group_commit = '0;
  assign timer_cfg.queue_status_req = 1'b0;
  assign timer_cfg.queue_status_queue = '0;
  assign timer_cfg.queue_status_valid = 1'b0;
  assign timer_cfg.queue_status_pending = 1'b0;
  assign timer_cfg.queue_status_gen = '0;
  assign timer_cfg.group_status_req = 1'b0;
  assign timer_cfg.group_status_group = '0;
  assign timer_cfg.group_status_valid = 1'b0;
  assign timer_cfg.group_status_pending = 1'b0;
  assign timer_cfg.group_status_gen = '0;
  assign timer_cfg.desc_init_done = 1'b0;
  assign timer_cfg.qstate_init_done = 1'b0;
  assign timer_cfg.group_init_done = 1'b0;
  assign timer_cfg.desc_in_use = '0;
  assign timer_cfg.reject_event = 1'b0;
  assign timer_cfg.late_event = 1'b0;

  logic   turn;
  logic   take_return;
  logic   insert_load;
  logic   insert_valid;
  entry_t insert_data;
  entry_t insert_next;

  // The fuller FIFO goes first, and equal ones take turns.
  assign take_return = return_fifo_valid && (!admit_fifo_valid || return_count > admit_count
      || (return_count == admit_count && turn));

  // INSERT REGISTER
  // A timer gets its time when it leaves its FIFO and is held in this
  // register until the wheel takes it, so the offer stays stable while ready
  // is low.
  assign insert_load = (admit_fifo_valid || return_fifo_valid) && (!insert_valid || timer_in.ready);
  assign admit_fifo_ready = insert_load && !take_return;
  assign return_fifo_ready = insert_load && take_return;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      insert_valid <= 1'b0;
      turn         <= 1'b0;
    end else begin
      if (insert_load) begin
        insert_valid <= 1'b1;
      end else if (timer_in.ready) begin
        insert_valid <= 1'b0;
      end
      if (insert_load && admit_fifo_valid && return_fifo_valid) begin
        turn <= !turn;
      end
    end
  end

  always_comb begin
    insert_next = '0;
    insert_next.queue = QUEUE_W'(take_return ? return_fifo_data[ARM_W-1:TIME_W]
        : admit_fifo_data[ARM_W-1:TIME_W]);
    insert_next.group = take_return ? return_fifo_data[ARM_W-1:TIME_W]
        : admit_fifo_data[ARM_W-1:TIME_W];
    insert_next.eligible = tm.now + (take_return ? return_fifo_data[TIME_W-1:0]
        : admit_fifo_data[TIME_W-1:0]);
    insert_next.due = insert_next.eligible;
  end

  always_ff @(posedge clk) begin
    if (insert_load) begin
      insert_data <= insert_next;
    end
  end

  assign timer_in.valid = insert_valid;
  assign timer_in.data  = insert_data;

  cbtm_wheel #(
      .NUM_NODES(NUM_GROUPS)
  ) u_wheel (
      .clk     (clk),
      .rst_n   (rst_n),
      .ins     (timer_in),
      .released(timer_out),
      .cfg     (timer_cfg),
      .tm      (tm)
  );

  // RELEASE
  assign timer_out.ready = 1'b1;
  assign fire_valid = timer_out.valid;
  assign fire_group = group_t'(timer_out.data.queue);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      armed <= '0;
    end else begin
      if (fire_valid) begin
        armed[fire_group] <= 1'b0;
      end
      if (admit_push) begin
        armed[admit_group] <= 1'b1;
      end
      if (return_push) begin
        armed[return_group] <= 1'b1;
      end
    end
  end

endmodule
