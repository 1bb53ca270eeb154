// Queue state table rules: one entry per queue, credits and calculator alignment.
module cbtm_qstate_checker
  import cbtm_pkg::*;
#(
    parameter int CALC_LAT = 6,
    parameter int ENTRY_FIFO_DEPTH = 10,
    localparam int FB_CNT_W = $clog2(FEEDBACK_DEPTH + 1),
    localparam int ROUTE_CNT_W = $clog2(ENTRY_FIFO_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic run,

    // Activation and feedback ports
    input logic   act_valid,
    input logic   act_ready,
    input logic   act_take,
    input logic   act_mark,
    input queue_t act_queue,  // queue of the take or mark
    input logic   fb_valid,
    input queue_t fb_queue,
    input gen_t   fb_gen,
    input logic   fb_run,
    input logic   fb_exact,
    input logic   fb_run_end,
    input logic   commit_valid,
    input logic   commit_ready,

    // Flags and feedback FIFO
    input logic   [NUM_QUEUES-1:0] entry_out,
    input logic   [NUM_QUEUES-1:0] arrival_mark,
    input logic   [  FB_CNT_W-1:0] fb_count,
    input logic                    fb_grant,
    input queue_t                  fb_head_queue,
    input logic                    fb_head_last,
    input logic                    fb_head_run,

    // Write-path calculator
    input logic       op_valid,
    input calc_kind_e op_kind,
    input queue_t     op_queue,
    input logic       op_form,
    input logic       op_run,  // the op of a run feedback
    input logic       op_switch,
    input class_t     op_cls,
    input group_t     op_group,
    input gen_t       op_gen,
    input logic       res_valid,
    input calc_kind_e res_kind,
    input queue_t     res_queue,
    input logic       res_entry_valid,
    input queue_t     res_entry_queue,
    input gen_t       res_entry_gen,
    input class_t     res_entry_cls,
    input group_t     res_entry_group,

    // Activation calculator
    input logic       act_op_valid,
    input calc_kind_e act_op_kind,
    input queue_t     act_op_queue,
    input logic       act_res_valid,
    input calc_kind_e act_res_kind,
    input queue_t     act_res_queue,
    input logic       act_res_entry_valid,
    input queue_t     act_res_entry_queue,
    input gen_t       act_res_entry_gen,
    input class_t     act_res_entry_cls,
    input group_t     act_res_entry_group,

    // Output FIFOs, two writes each
    input logic                   wheel_push_first,
    input logic                   wheel_push_second,
    input logic                   group_push_first,
    input logic                   group_push_second,
    input logic [ROUTE_CNT_W-1:0] wheel_count,
    input logic [ROUTE_CNT_W-1:0] group_count
);

  localparam logic [FB_CNT_W-1:0] FB_FULL = FB_CNT_W'(FEEDBACK_DEPTH);
  localparam int ROUTE_SUM_W = ROUTE_CNT_W + 1;
  localparam logic [ROUTE_SUM_W-1:0] ROUTE_FULL = ROUTE_SUM_W'(ENTRY_FIFO_DEPTH);
  localparam int WRITE_GAP = CALC_LAT + 1;  // write path reads one cycle before issue
  localparam int ACT_WRITE_GAP = CALC_LAT + 2;  // activations read two cycles before issue

  typedef enum logic [1:0] {
    LOC_IDLE,
    LOC_FORMING,  // op issued, entry not yet formed
    LOC_OUT,  // entry downstream, waiting for its feedback
    LOC_RETURNED  // feedback received, being processed
  } loc_e;

  // LOCATION SHADOW
  loc_e                  loc        [NUM_QUEUES];
  gen_t                  entry_gen  [NUM_QUEUES];
  class_t                entry_cls  [NUM_QUEUES];
  group_t                entry_group[NUM_QUEUES];
  logic [NUM_QUEUES-1:0] busy;

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_busy
    assign busy[q] = (loc[q] != LOC_IDLE);
  end

  logic act_fire;
  logic delay_run[CALC_LAT];  // a run feedback's op, aligned with the calculator
  logic act_forms;
  logic res_clears;
  logic res_forms;
  logic act_res_forms;

  assign act_fire      = act_valid && act_ready;
  assign act_forms     = act_take;
  assign res_clears    = res_valid && (res_kind inside {CALC_FEEDBACK, CALC_RESUME})
      && !delay_run[CALC_LAT-1] && !res_entry_valid;
  assign res_forms     = res_valid && res_entry_valid;
  assign act_res_forms = act_res_valid && act_res_entry_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        loc[q] <= LOC_IDLE;
      end
    end else begin
      if (act_forms) begin
        loc[act_queue] <= LOC_FORMING;
      end
      if (fb_valid && !fb_run) begin
        loc[fb_queue] <= LOC_RETURNED;
      end
      if (res_forms) begin
        loc[res_entry_queue] <= LOC_OUT;
        entry_gen[res_entry_queue] <= res_entry_gen;
        entry_cls[res_entry_queue] <= res_entry_cls;
        entry_group[res_entry_queue] <= res_entry_group;
      end
      if (act_res_forms) begin
        loc[act_res_entry_queue] <= LOC_OUT;
        entry_gen[act_res_entry_queue] <= act_res_entry_gen;
        entry_cls[act_res_entry_queue] <= act_res_entry_cls;
        entry_group[act_res_entry_queue] <= act_res_entry_group;
      end
      if (res_clears) begin
        loc[res_queue] <= LOC_IDLE;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) entry_out == busy)
  else $error("entry_out differs from the location shadow");

  assert property (@(posedge clk) disable iff (!rst_n) fb_valid |-> loc[fb_queue] == LOC_OUT)
  else $error("feedback for queue %0d without an entry out", fb_queue);

  assert property (@(posedge clk) disable iff (!rst_n) fb_valid |-> fb_gen == entry_gen[fb_queue])
  else $error("feedback generation differs from its entry");

  assert property (@(posedge clk) disable iff (!rst_n) act_take |-> !busy[act_queue])
  else $error("activation of queue %0d formed an entry while one is out", act_queue);

  assert property (@(posedge clk) disable iff (!rst_n)
      act_mark |-> busy[act_queue] && !arrival_mark[act_queue])
  else $error("activation of queue %0d marked without an entry out, or with a mark set", act_queue);

  assert property (@(posedge clk) disable iff (!rst_n) !(act_take && act_mark))
  else $error("activation lane took and marked in one cycle");

  assert property (@(posedge clk) disable iff (!rst_n)
      res_forms |-> loc[res_entry_queue] == LOC_RETURNED)
  else $error("second entry formed for queue %0d", res_entry_queue);

  assert property (@(posedge clk) disable iff (!rst_n)
      act_res_forms |-> loc[act_res_entry_queue] == LOC_FORMING)
  else $error("second entry formed for queue %0d", act_res_entry_queue);

  assert property (@(posedge clk) disable iff (!rst_n)
      res_forms && act_res_forms |-> res_entry_queue != act_res_entry_queue)
  else $error("both lanes formed an entry for queue %0d", res_entry_queue);

  // LANES
  assert property (@(posedge clk) disable iff (!rst_n) act_op_valid |-> act_op_kind == CALC_ACTIVATE)
  else $error("write-path op on the activation lane");

  assert property (@(posedge clk) disable iff (!rst_n) op_valid |-> op_kind != CALC_ACTIVATE)
  else $error("activation op on the write path");

  assert property (@(posedge clk) disable iff (!rst_n) act_res_valid |-> act_res_entry_valid)
  else $error("activation result without an entry");

  assert property (@(posedge clk) disable iff (!rst_n)
      res_clears |-> loc[res_queue] == LOC_RETURNED)
  else $error("queue %0d left idle without its feedback", res_queue);

  assert property (@(posedge clk) disable iff (!rst_n)
      fb_grant && !fb_head_last && !fb_head_run |-> !arrival_mark[fb_head_queue])
  else $error("arrival mark set on queue %0d while its pop reported a next packet", fb_head_queue);

  // RUN FEEDBACKS
  // A run feedback leaves the queue's entry with its slot, so it forms
  // nothing, switches nothing and finds the class, group and generation of
  // that entry in the first copy.
  assert property (@(posedge clk) disable iff (!rst_n)
      fb_valid |-> (fb_exact || (!fb_run && !fb_run_end)) && !(fb_run && fb_run_end))
  else $error("feedback for queue %0d with run flags that do not go together", fb_queue);

  assert property (@(posedge clk) disable iff (!rst_n)
      op_valid && op_run |-> op_kind == CALC_RESUME && !op_form && !op_switch)
  else $error("run feedback of queue %0d forms an entry or switches its contract", op_queue);

  assert property (@(posedge clk) disable iff (!rst_n)
      op_valid && op_run |-> op_cls == entry_cls[op_queue] && op_group == entry_group[op_queue]
          && op_gen == entry_gen[op_queue])
  else $error("run feedback of queue %0d reads a class, group or generation other than its entry's",
              op_queue);

  assert property (@(posedge clk) disable iff (!rst_n)
      res_valid && delay_run[CALC_LAT-1] |-> !res_entry_valid)
  else $error("entry formed for a run feedback of queue %0d", res_queue);

  // Only a feedback or a resume op forms an entry on the write path
  assert property (@(posedge clk) disable iff (!rst_n)
      op_valid && op_form |-> op_kind inside {CALC_FEEDBACK, CALC_RESUME})
  else $error("write-path op of kind %s forms an entry", op_kind.name());

  // CREDITS
  // The feedback FIFO takes no push while full, even beside a grant
  assert property (@(posedge clk) disable iff (!rst_n) fb_valid |-> fb_count != FB_FULL)
  else $error("feedback beyond its credit");

  assert property (@(posedge clk) disable iff (!rst_n)
      ROUTE_SUM_W'(wheel_count) + ROUTE_SUM_W'(wheel_push_first) + ROUTE_SUM_W'(wheel_push_second)
      <= ROUTE_FULL)
  else $error("entry pushed into a full wheel FIFO");

  assert property (@(posedge clk) disable iff (!rst_n)
      ROUTE_SUM_W'(group_count) + ROUTE_SUM_W'(group_push_first) + ROUTE_SUM_W'(group_push_second)
      <= ROUTE_FULL)
  else $error("entry pushed into a full group FIFO");

  // NOTHING BEFORE READY
  assert property (@(posedge clk) disable iff (!rst_n) !run |-> !act_fire)
  else $error("activation accepted before ready");
  assert property (@(posedge clk) disable iff (!rst_n) !run |-> !(commit_valid && commit_ready))
  else $error("commit accepted before ready");
  assert property (@(posedge clk) disable iff (!rst_n) !run |-> !fb_valid)
  else $error("feedback before ready");

  // CALCULATOR ALIGNMENT
  logic       delay_valid[CALC_LAT];
  calc_kind_e delay_kind [CALC_LAT];
  queue_t     delay_queue[CALC_LAT];
  logic       delay_form [CALC_LAT];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < CALC_LAT; i++) begin
        delay_valid[i] <= 1'b0;
      end
    end else begin
      delay_valid[0] <= op_valid;
      for (int i = 1; i < CALC_LAT; i++) begin
        delay_valid[i] <= delay_valid[i-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    delay_kind[0]  <= op_kind;
    delay_queue[0] <= op_queue;
    delay_form[0]  <= op_form;
    delay_run[0]   <= op_valid && op_run;
    for (int i = 1; i < CALC_LAT; i++) begin
      delay_kind[i]  <= delay_kind[i-1];
      delay_queue[i] <= delay_queue[i-1];
      delay_form[i]  <= delay_form[i-1];
      delay_run[i]   <= delay_run[i-1];
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) res_valid == delay_valid[CALC_LAT-1])
  else $error("calculator result out of step with its op");

  assert property (@(posedge clk) disable iff (!rst_n)
      res_valid |-> res_queue == delay_queue[CALC_LAT-1] && res_kind == delay_kind[CALC_LAT-1]
                    && res_entry_valid == delay_form[CALC_LAT-1])
  else $error("calculator result does not match its op");

  logic   act_delay_valid[CALC_LAT];
  queue_t act_delay_queue[CALC_LAT];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < CALC_LAT; i++) begin
        act_delay_valid[i] <= 1'b0;
      end
    end else begin
      act_delay_valid[0] <= act_op_valid;
      for (int i = 1; i < CALC_LAT; i++) begin
        act_delay_valid[i] <= act_delay_valid[i-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    act_delay_queue[0] <= act_op_queue;
    for (int i = 1; i < CALC_LAT; i++) begin
      act_delay_queue[i] <= act_delay_queue[i-1];
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) act_res_valid == act_delay_valid[CALC_LAT-1])
  else $error("activation result out of step with its op");

  assert property (@(posedge clk) disable iff (!rst_n)
      act_res_valid |-> act_res_queue == act_delay_queue[CALC_LAT-1]
                        && act_res_kind == CALC_ACTIVATE)
  else $error("activation result does not match its op");

  // READ AFTER WRITE
  // A write-path op reads its state one cycle before issue and an activation
  // two cycles before, so no write op on the same queue may have issued in
  // the CALC_LAT + 1 cycles before it, or from CALC_LAT + 2 to 2 cycles
  // before an activation. A scrub granted in the cycle of an activation's read
  // issues one cycle before it and is ordered after it.
  // The exceptions are a feedback or resume op after a scrub, and a resume
  // op after a run feedback. The older op writes back first and the newer
  // result replaces it, and neither changes what a resume op reads.
  logic   write_valid [ACT_WRITE_GAP];
  logic   write_scrub [ACT_WRITE_GAP];
  logic   write_run   [ACT_WRITE_GAP];
  queue_t write_queue [ACT_WRITE_GAP];
  logic   raw_hit;
  logic   act_raw_hit;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < ACT_WRITE_GAP; i++) begin
        write_valid[i] <= 1'b0;
      end
    end else begin
      write_valid[0] <= op_valid;
      for (int i = 1; i < ACT_WRITE_GAP; i++) begin
        write_valid[i] <= write_valid[i-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    write_queue[0] <= op_queue;
    write_scrub[0] <= op_kind == CALC_SCRUB;
    write_run[0]   <= op_run;
    for (int i = 1; i < ACT_WRITE_GAP; i++) begin
      write_queue[i] <= write_queue[i-1];
      write_scrub[i] <= write_scrub[i-1];
      write_run[i]   <= write_run[i-1];
    end
  end

  always_comb begin
    raw_hit = 1'b0;
    act_raw_hit = 1'b0;
    for (int i = 0; i < ACT_WRITE_GAP; i++) begin
      raw_hit = raw_hit || (i < WRITE_GAP && write_valid[i] && (write_queue[i] == op_queue)
          && !(write_scrub[i] && op_kind inside {CALC_FEEDBACK, CALC_RESUME})
          && !(write_run[i] && op_kind == CALC_RESUME));
      act_raw_hit = act_raw_hit || (i > 0 && write_valid[i] && (write_queue[i] == act_op_queue));
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) op_valid |-> !raw_hit)
  else $error("op on queue %0d read state before an older write landed", op_queue);

  assert property (@(posedge clk) disable iff (!rst_n) act_op_valid |-> !act_raw_hit)
  else $error("activation of queue %0d read state before an older write landed", act_op_queue);

endmodule
