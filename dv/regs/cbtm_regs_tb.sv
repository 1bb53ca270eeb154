// Unit testbench top of the register block.
module cbtm_regs_tb;
  import cbtm_pkg::*;
  import cbtm_regs_test_pkg::*;

  localparam longint WATCHDOG_CYCLES = 400_000;

  // CLOCK AND WATCHDOG
  cbtm_regs_tb_if tb ();

  initial begin
    tb.clk   = 1'b0;
    tb.rst_n = 1'b0;
    tb.cycle = 0;
    tb.preload_valid = 1'b0;
  end

  always #1 tb.clk = ~tb.clk;

  always @(posedge tb.clk) begin
    tb.cycle <= tb.cycle + 1;
    if (tb.cycle > WATCHDOG_CYCLES) begin
      $display("FAIL regs: watchdog after %0d cycles", tb.cycle);
      $fatal(1);
    end
  end

  // DEVICE UNDER TEST
  cbtm_axil_if #(.ADDR_W(16)) axil ();
  cbtm_cfg_if cfg ();
  cbtm_count_if cnt ();

  cbtm_regs u_dut (
      .clk  (tb.clk),
      .rst_n(tb.rst_n),
      .axil (axil),
      .cfg  (cfg),
      .cnt  (cnt),
      .irq  (tb.irq)
  );

  // COUNTER PRELOAD
  // Sets a counter word behind the pipeline, so that wrap and the high word
  // can be reached without 2^32 events. Both count RAMs take the word, live
  // under the queue's clear epoch.
  always @(posedge tb.clk) begin
    if (tb.preload_valid) begin
      case (tb.preload_kind)
        0: begin
          u_dut.u_counters.u_bytes.u_ram.mem[tb.preload_queue] = {
            u_dut.u_counters.u_bytes.u_epoch_ram.mem[tb.preload_queue], tb.preload_value
          };
          u_dut.u_counters.u_bytes.u_copy_ram.mem[tb.preload_queue] = {
            u_dut.u_counters.u_bytes.u_epoch_ram.mem[tb.preload_queue], tb.preload_value
          };
        end
        1: begin
          u_dut.u_counters.u_drops.u_ram.mem[tb.preload_queue] = {
            u_dut.u_counters.u_drops.u_epoch_ram.mem[tb.preload_queue], tb.preload_value[31:0]
          };
          u_dut.u_counters.u_drops.u_copy_ram.mem[tb.preload_queue] = {
            u_dut.u_counters.u_drops.u_epoch_ram.mem[tb.preload_queue], tb.preload_value[31:0]
          };
        end
        default: begin
          u_dut.u_counters.u_late.u_ram.mem[tb.preload_queue] = {
            u_dut.u_counters.u_late.u_epoch_ram.mem[tb.preload_queue], tb.preload_value[31:0]
          };
          u_dut.u_counters.u_late.u_copy_ram.mem[tb.preload_queue] = {
            u_dut.u_counters.u_late.u_epoch_ram.mem[tb.preload_queue], tb.preload_value[31:0]
          };
        end
      endcase
    end
  end

  // TEST
  initial begin
    cbtm_regs_test test;
    test = new(axil, cfg, cnt, tb);
    test.run();
  end

endmodule
