// Unit testbench of the run slot ranking, checked against dv/run/run_ref.c.
module cbtm_run_rank_tb;
  import cbtm_pkg::*;
  import cbtm_run_pkg::*;

  import "DPI-C" function void run_rank_set(
    input int slot,
    input int offer,
    input int cls,
    input longint unsigned due
  );
  import "DPI-C" function int run_rank_best();

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [RUN_SLOTS-1:0] offer;
  class_t [RUN_SLOTS-1:0] cls;
  run_offset_t [RUN_SLOTS-1:0] due;
  logic [RUN_SLOTS-1:0] second_offer;
  run_offset_t [RUN_SLOTS-1:0] second_due;
  logic pick;
  logic best_valid;
  run_slot_t best_slot;
  class_t best_class;
  run_offset_t best_due;

  cbtm_run_rank u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .offer     (offer),
      .cls       (cls),
      .due         (due),
      .second_offer(second_offer),
      .second_due  (second_due),
      .pick        (pick),
      .best_valid  (best_valid),
      .best_slot   (best_slot),
      .best_class  (best_class),
      .best_due    (best_due)
  );

  always #5 clk = ~clk;

  longint cycles;
  longint cycle;
  int seed;
  int errors;
  longint picks;
  longint ties;
  longint substitutions;
  int expected;
  int expected_next;
  class_t expected_class;
  run_offset_t expected_due;
  class_t class_next;
  run_offset_t due_next;
  run_offset_t base;

  // A slot's next packet is due at or after its head, and sometimes ties
  // with it or with other offers.
  function automatic run_offset_t draw_second(run_offset_t head);
    case ($urandom_range(0, 3))
      0: return head;
      1: return base + run_offset_t'($urandom_range(0, 3));
      2: return head + run_offset_t'($urandom_range(0, 20_000));
      default: return head - run_offset_t'($urandom_range(0, 20_000));
    endcase
  endfunction

  // Due dates near a moving base, from a small set half of the time so that
  // classes and due dates tie often, and spread over 2^46 ticks otherwise.
  task automatic draw_offers();
    int density;
    density = $urandom_range(0, 16);
    for (int i = 0; i < RUN_SLOTS; i++) begin
      offer[i] = $urandom_range(0, 15) < density;
      cls[i]   = class_t'($urandom_range(0, NUM_CLASSES - 1));
      if ($urandom_range(0, 1) == 0) begin
        cls[i] = class_t'($urandom_range(0, 1));
        due[i] = base + run_offset_t'($urandom_range(0, 3));
      end else begin
        due[i] = base + run_offset_t'(longint'({$urandom(), $urandom()} % (64'd1 << 46)))
            - (run_offset_t'(1) << 45);
      end
    end
    for (int i = 0; i < RUN_SLOTS; i++) begin
      second_offer[i] = offer[i] ? $urandom_range(0, 7) != 0 : $urandom_range(0, 7) == 0;
      second_due[i] = draw_second(due[i]);
    end
    if ($urandom_range(0, 15) == 0) begin
      base = base + run_offset_t'(longint'({$urandom(), $urandom()}));
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 200_000;
    void'($urandom(seed));
    errors = 0;
    picks = 0;
    ties = 0;
    substitutions = 0;
    pick = 1'b0;
    second_offer = '0;
    second_due = '0;
    expected = -1;
    base = '0;
    offer = '0;
    cls = '0;
    due = '0;

    repeat (5) @(posedge clk);
    #1 rst_n = 1'b1;

    for (cycle = 0; cycle < cycles; cycle++) begin
      // The best of the offers of the last cycle
      if (cycle > 0) begin
        if (best_valid !== (expected >= 0)) begin
          errors++;
          if (errors <= 20)
            $display("cycle %0d: best valid %0d, expected %0d", cycle, best_valid, expected >= 0);
        end else if (expected >= 0) begin
          picks++;
          if (best_slot !== run_slot_t'(expected) || best_class !== expected_class
              || best_due !== expected_due) begin
            errors++;
            if (errors <= 20) begin
              $display(
                  "cycle %0d: best slot %0d class %0d due %h, expected slot %0d class %0d due %h",
                  cycle, best_slot, best_class, best_due, expected, expected_class, expected_due);
            end
          end
        end
      end

      // The slot shown now is picked about half of the time, and the model
      // then ranks its next packet in place of its head.
      draw_offers();
      pick = expected >= 0 && $urandom_range(0, 1) == 1;
      for (int i = 0; i < RUN_SLOTS; i++) begin
        if (pick && i == expected) begin
          run_rank_set(i, int'(second_offer[i]), int'(cls[i]), 64'(second_due[i]));
          substitutions++;
        end else begin
          run_rank_set(i, int'(offer[i]), int'(cls[i]), 64'(due[i]));
        end
      end
      expected_next = run_rank_best();
      if (expected_next >= 0) begin
        class_next = cls[expected_next];
        due_next   = (pick && expected_next == expected) ? second_due[expected_next] : due[expected_next];
        for (int i = 0; i < RUN_SLOTS; i++) begin
          if (i != expected_next && offer[i] && cls[i] == class_next && due[i] == due_next) ties++;
        end
      end
      expected = expected_next;
      expected_class = class_next;
      expected_due = due_next;

      @(posedge clk);
      #1;
    end

    $display("run_rank: %0d cycles, %0d picks checked, %0d tied keys, %0d substitutions, %0d errors",
             cycles, picks, ties, substitutions, errors);
    if (errors != 0 || picks < cycles / 2 || ties == 0 || substitutions < cycles / 8) begin
      $fatal(1, "run_rank: FAIL");
    end
    $display("run_rank: PASS");
    $finish;
  end

endmodule
