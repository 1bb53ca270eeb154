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
  logic write;
  logic [$clog2(DEPTH+1)-1:0] write_place;
  run_offset_t write_due;
  run_offset_t write_eligible;
  logic write_close;
  logic pop;
  logic shift;
  run_offset_t shift_amount;
  logic head_valid;
  run_offset_t head_due;
  logic head_ready;
  logic head_close;
  logic second_valid;
  run_offset_t second_due;
  logic second_ready;
  logic [$clog2(DEPTH+1)-1:0] count;

  cbtm_run_keys #(
      .DEPTH(DEPTH)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .lead         (lead),
      .clear        (clear),
      .write         (write),
      .write_place   (write_place),
      .write_due     (write_due),
      .write_eligible(write_eligible),
      .write_close   (write_close),
      .pop           (pop),
      .shift         (shift),
      .shift_amount  (shift_amount),
      .head_valid    (head_valid),
      .head_due      (head_due),
      .head_ready    (head_ready),
      .head_close    (head_close),
      .second_valid  (second_valid),
      .second_due    (second_due),
      .second_ready  (second_ready),
      .count         (count)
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
  int left;
  int seed;
  int errors;
  longint pushes;
  longint replaces;
  longint seconds_seen;
  longint pops;
  longint clears;
  longint shifts;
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
    replaces = 0;
    seconds_seen = 0;
    pops = 0;
    clears = 0;
    shifts = 0;
    ready_seen = 0;
    not_ready_seen = 0;
    lead = LEAD_W'(160_000);
    clear = 1'b0;
    write = 1'b0;
    write_place = '0;
    pop = 1'b0;
    write_due = '0;
    write_eligible = '0;
    write_close = 1'b0;
    shift = 1'b0;
    shift_amount = '0;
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
      if (second_valid !== (keys.size() > 1)) fail_at("second valid");
      if (keys.size() > 1) begin
        longint eligible_now;
        eligible_now = keys[1].eligible - cycle * STEP;
        seconds_seen++;
        if (longint'(second_due) !== keys[1].due - cycle * STEP)
          fail_at($sformatf("second due %0d, model %0d", second_due, keys[1].due - cycle * STEP));
        if (second_ready !== (eligible_now <= longint'(lead)))
          fail_at($sformatf("second ready %b, eligible %0d", second_ready, eligible_now));
      end

      // Stimulus within the depth, with eligible times around the lead. A
      // write appends behind the entries left after the pop or replaces one
      // of them.
      clear = $urandom_range(0, 199) == 0;
      pop = keys.size() > 0 && $urandom_range(0, 2) == 0;
      left = keys.size() - (pop ? 1 : 0);
      write = $urandom_range(0, 1) == 0 && (left < DEPTH || $urandom_range(0, 1) == 0);
      if (left < DEPTH && $urandom_range(0, 2) != 0) write_place = ($bits(write_place))'(left);
      else write_place = ($bits(write_place))'($urandom_range(0, left > 0 ? left - 1 : 0));
      if (left == 0) write_place = '0;
      write_due = run_offset_t'($signed(64'($urandom_range(0, 4_000_000)) - 64'd1_000_000));
      write_eligible = run_offset_t'($signed(64'(longint'(lead)) + 64'($urandom_range(0, 400_000)) - 64'd200_000));
      write_close = $urandom_range(0, 1);
      shift = $urandom_range(0, 15) == 0;
      shift_amount = run_offset_t'($urandom_range(0, 2_000_000));

      // Model update for the next cycle
      if (clear) begin
        keys.delete();
        clears++;
      end else begin
        if (pop) begin
          void'(keys.pop_front());
          pops++;
        end
        if (write) begin
          key_t k;
          k = '{due: longint'(write_due) + cycle * STEP,
                eligible: longint'(write_eligible) + cycle * STEP,
                close: write_close};
          if (int'(write_place) < keys.size()) begin
            keys.delete(int'(write_place));
            keys.insert(int'(write_place), k);
            replaces++;
          end else begin
            keys.push_back(k);
            pushes++;
          end
        end
        // A shift moves the held keys and the one written with it
        if (shift) begin
          foreach (keys[i]) begin
            keys[i].due += longint'(shift_amount);
            keys[i].eligible += longint'(shift_amount);
          end
          shifts++;
        end
      end

      @(posedge clk);
      #1;
    end

    $display("run_keys: %0d cycles, %0d appends, %0d replaces, %0d pops, %0d clears, %0d shifts, %0d ready and %0d not ready heads, %0d second keys, %0d errors",
             cycles, pushes, replaces, pops, clears, shifts, ready_seen, not_ready_seen, seconds_seen, errors);
    if (errors != 0 || pushes < cycles / 8 || replaces < cycles / 20 || seconds_seen < cycles / 4
        || shifts < cycles / 32
        || ready_seen == 0 || not_ready_seen == 0) begin
      $fatal(1, "run_keys: FAIL");
    end
    $display("run_keys: PASS");
    $finish;
  end

endmodule
