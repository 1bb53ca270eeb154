// Group timers: at most one per group, held on a timing wheel of their own.
module cbtm_group_timer
  import cbtm_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  arm_valid,
    input  group_t                arm_group,
    input  time_t                 arm_base,  // time the offset counts from
    input  time_t                 arm_offset,
    output logic                  arm_space,
    output logic [NUM_GROUPS-1:0] armed,
    output logic                  fire_valid,
    output group_t                fire_group,
    input  global_cfg_t           global_cfg,
    input  logic                  sys_ready,
           cbtm_time_if.user      tm
);

  localparam int ARM_W = GROUP_W + 2 * TIME_W;

  // ARMING
  // Timers wait in a skid buffer as a base and an offset and get their time
  // on the way out, which keeps the adder off the arming path. The base is
  // the now of the read that set the offset, not the now of the insert,
  // because the return pipeline arms several cycles after its read. The
  // return side turns a timer that finds no room into a return request.
  logic               arm_push;
  logic               arm_out_valid;
  logic   [ARM_W-1:0] arm_out_data;
  logic               arm_out_ready;

  assign arm_push = arm_valid && !armed[arm_group];

  cbtm_skid #(
      .WIDTH(ARM_W)
  ) u_arm_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (arm_push),
      .in_ready (arm_space),
      .in_data  ({arm_group, arm_base, arm_offset}),
      .out_valid(arm_out_valid),
      .out_ready(arm_out_ready),
      .out_data (arm_out_data)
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

  logic   insert_load;
  logic   insert_valid;
  entry_t insert_data;
  entry_t insert_next;

  // INSERT REGISTER
  // A timer gets its time when it leaves the skid buffer and is held in this
  // register until the wheel takes it, so the offer stays stable while ready
  // is low.
  assign insert_load = arm_out_valid && (!insert_valid || timer_in.ready);
  assign arm_out_ready = insert_load;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      insert_valid <= 1'b0;
    end else if (insert_load) begin
      insert_valid <= 1'b1;
    end else if (timer_in.ready) begin
      insert_valid <= 1'b0;
    end
  end

  always_comb begin
    insert_next = '0;
    insert_next.queue = QUEUE_W'(arm_out_data[ARM_W-1:2*TIME_W]);
    insert_next.group = arm_out_data[ARM_W-1:2*TIME_W];
    insert_next.eligible = arm_out_data[2*TIME_W-1:TIME_W] + arm_out_data[TIME_W-1:0];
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
      if (arm_push) begin
        armed[arm_group] <= 1'b1;
      end
    end
  end

endmodule
