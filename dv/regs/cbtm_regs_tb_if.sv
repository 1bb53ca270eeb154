// Clock, reset and side signals shared by the register block testbench.
interface cbtm_regs_tb_if;
  logic        clk;
  logic        rst_n;
  logic        irq;
  longint      cycle;

  // Counter word written straight into a counter RAM
  logic        preload_valid;
  int          preload_kind;
  int          preload_queue;
  logic [63:0] preload_value;
endinterface
