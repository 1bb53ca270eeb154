// Unit testbench of a run slot's keys against a queue of pushed keys.
module cbtm_run_keys_tb;
  import cbtm_pkg::*;
  import cbtm_run_pkg::*;

  localparam int DEPTH = 4;
  localparam longint STEP = TICKS_PER_CYCLE;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [LEAD_W-1:0] lead;
  logic clear;
  logic push;
  run_offset_t push_due;
  run_offset_t push_eligible;
  logic push_close;
  logic pop;
  logic head_valid;
  run_offset_t head_due;
  logic head_ready;
  logic head_close;
  logic [$clog2(DEPTH+1)-1:0] count;

  cbtm_run_keys #(
      .DEPTH(DEPTH)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .lead         (lead),
      .clear        (clear),
      .push         (push),
      .push_due     (push_due),
      .push_eligible(push_eligible),
      .push_close   (push_close),
      .pop          (pop),
      .head_valid   (head_valid),
      .head_due     (head_due),
      .head_ready   (head_ready),
      .head_close   (head_close),
      .count        (count)
  );

  always #5 clk = ~clk;

  // MODEL
  // Keys are kept as absolute times on a cycle count, so an offset from now
  // in cycle c is the time less c * STEP.
  typedef struct {
    longint due;
    longint eligible;
    bit close;
  } key_t;

  key_t keys[$];
  longint cycles;
  longint cycle;
  int seed;
  int errors;
  longint pushes;
  longint pops;
  longint clears;
  longint ready_seen;
  longint not_ready_seen;

  task automatic fail_at(string what);
    errors++;
    if (errors <= 20) $display("cycle %0d: %s", cycle, what);
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 100_000;
    void'($urandom(seed));
    errors = 0;
    pushes = 0;
    pops = 0;
    clears = 0;
    ready_seen = 0;
    not_ready_seen = 0;
    lead = LEAD_W'(160_000);
    clear = 1'b0;
    push = 1'b0;
    pop = 1'b0;
    push_due = '0;
    push_eligible = '0;
    push_close = 1'b0;
    repeat (5) @(posedge clk);
    #1 rst_n = 1'b1;

    for (cycle = 0; cycle < cycles; cycle++) begin
      // Outputs against the model
      if (head_valid !== (keys.size() > 0)) fail_at("head valid");
      if (count !== ($bits(count))'(keys.size())) fail_at($sformatf("count %0d, model %0d", count, keys.size()));
      if (keys.size() > 0) begin
        longint due_now;
        longint eligible_now;
        due_now = keys[0].due - cycle * STEP;
        eligible_now = keys[0].eligible - cycle * STEP;
        if (longint'(head_due) !== due_now)
          fail_at($sformatf("head due %0d, model %0d", head_due, due_now));
        if (head_close !== keys[0].close) fail_at("head close");
        if (head_ready !== (eligible_now <= longint'(lead)))
          fail_at($sformatf("head ready %b, eligible %0d", head_ready, eligible_now));
        if (head_ready) ready_seen++;
        else not_ready_seen++;
      end

      // Stimulus within the depth, with eligible times around the lead
      clear = $urandom_range(0, 199) == 0;
      pop = keys.size() > 0 && $urandom_range(0, 2) == 0;
      push = (keys.size() - (pop ? 1 : 0)) < DEPTH && $urandom_range(0, 1) == 0;
      push_due = run_offset_t'($signed(64'($urandom_range(0, 4_000_000)) - 64'd1_000_000));
      push_eligible = run_offset_t'($signed(64'(longint'(lead)) + 64'($urandom_range(0, 400_000)) - 64'd200_000));
      push_close = $urandom_range(0, 1);

      // Model update for the next cycle
      if (clear) begin
        keys.delete();
        clears++;
      end else begin
        if (pop) begin
          void'(keys.pop_front());
          pops++;
        end
        if (push) begin
          keys.push_back('{due: longint'(push_due) + cycle * STEP,
                           eligible: longint'(push_eligible) + cycle * STEP,
                           close: push_close});
          pushes++;
        end
      end

      @(posedge clk);
      #1;
    end

    $display("run_keys: %0d cycles, %0d pushes, %0d pops, %0d clears, %0d ready and %0d not ready heads, %0d errors",
             cycles, pushes, pops, clears, ready_seen, not_ready_seen, errors);
    if (errors != 0 || pushes < cycles / 4 || ready_seen == 0 || not_ready_seen == 0) begin
      $fatal(1, "run_keys: FAIL");
    end
    $display("run_keys: PASS");
    $finish;
  end

endmodule
