// Register block test: AXI4-Lite master, register model and unit responders.
package cbtm_regs_test_pkg;
  import cbtm_pkg::*;

  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;

  // Register offsets
  localparam logic [15:0] A_ID = 16'h0000;
  localparam logic [15:0] A_NUM_QUEUES = 16'h0004;
  localparam logic [15:0] A_NUM_GROUPS = 16'h0008;
  localparam logic [15:0] A_NUM_CLASSES = 16'h000C;
  localparam logic [15:0] A_NUM_DESCRIPTORS = 16'h0010;
  localparam logic [15:0] A_STATUS = 16'h0020;
  localparam logic [15:0] A_OVERHEAD = 16'h0024;
  localparam logic [15:0] A_RELEASE_LEAD = 16'h0028;
  localparam logic [15:0] A_LOOKAHEAD = 16'h002C;
  localparam logic [15:0] A_PAUSE_MAP = 16'h0030;
  localparam logic [15:0] A_SHARED_LIMIT = 16'h0034;
  localparam logic [15:0] A_DESC_IN_USE = 16'h0038;
  localparam logic [15:0] A_IRQ_STATUS = 16'h0040;
  localparam logic [15:0] A_IRQ_ENABLE = 16'h0044;
  localparam logic [15:0] A_QUEUE_SELECT = 16'h0100;
  localparam logic [15:0] A_QUEUE_SUSTAIN_LO = 16'h0104;
  localparam logic [15:0] A_QUEUE_SUSTAIN_HI = 16'h0108;
  localparam logic [15:0] A_QUEUE_PEAK_LO = 16'h010C;
  localparam logic [15:0] A_QUEUE_PEAK_HI = 16'h0110;
  localparam logic [15:0] A_QUEUE_BURST = 16'h0114;
  localparam logic [15:0] A_QUEUE_CONTROL = 16'h0118;
  localparam logic [15:0] A_QUEUE_LIMIT = 16'h011C;
  localparam logic [15:0] A_QUEUE_COMMIT = 16'h0120;
  localparam logic [15:0] A_QUEUE_STATUS = 16'h0124;
  localparam logic [15:0] A_GROUP_SELECT = 16'h0200;
  localparam logic [15:0] A_GROUP_SUSTAIN_LO = 16'h0204;
  localparam logic [15:0] A_GROUP_SUSTAIN_HI = 16'h0208;
  localparam logic [15:0] A_GROUP_PEAK_LO = 16'h020C;
  localparam logic [15:0] A_GROUP_PEAK_HI = 16'h0210;
  localparam logic [15:0] A_GROUP_BURST = 16'h0214;
  localparam logic [15:0] A_GROUP_CONTROL = 16'h0218;
  localparam logic [15:0] A_GROUP_COMMIT = 16'h0220;
  localparam logic [15:0] A_GROUP_STATUS = 16'h0224;
  localparam logic [15:0] A_COUNTER_SELECT = 16'h0300;
  localparam logic [15:0] A_COUNTER_BYTES_LO = 16'h0304;
  localparam logic [15:0] A_COUNTER_BYTES_HI = 16'h0308;
  localparam logic [15:0] A_COUNTER_DROPS = 16'h030C;
  localparam logic [15:0] A_COUNTER_LATE = 16'h0310;
  localparam logic [15:0] A_COUNTER_CLEAR = 16'h0314;

  // Counter kinds of the testbench's own count
  localparam int KIND_BYTES = 0;
  localparam int KIND_DROPS = 1;
  localparam int KIND_LATE = 2;

  // Wire bytes of a frame: 64 to 9,216 bytes plus 20 plus up to 255 of overhead
  localparam int WIRE_MIN = 84;
  localparam int WIRE_MAX = 9491;

  typedef struct {
    longint cycle;
    logic [63:0] total;
  } count_point_t;

  typedef struct {
    bit dep;
    int dep_queue;
    int dep_wire;
    bit late;
    int late_queue;
    bit drop;
    int drop_queue;
  } event_step_t;

  // Contract limits, typed in from the register map
  localparam longint unsigned ONE = 64'd65536;  // 1.0 in 24.16
  localparam longint unsigned MIN_INTERVAL = 64 * ONE;
  localparam longint unsigned MAX_INTERVAL = 64'd12_800_000 * ONE;
  localparam longint unsigned MAX_BURST = 64'd16_777_216;
  localparam longint unsigned DEBT_BYTES = 64'd64 * 64'd9_236;

  class cbtm_regs_test;
    virtual cbtm_axil_if axil;
    virtual cbtm_cfg_if cfg;
    virtual cbtm_count_if cnt;
    virtual cbtm_regs_tb_if tb;
    int errors = 0;

    function new(virtual cbtm_axil_if axil, virtual cbtm_cfg_if cfg, virtual cbtm_count_if cnt,
                 virtual cbtm_regs_tb_if tb);
      this.cnt = cnt;
      this.axil = axil;
      this.cfg = cfg;
      this.tb = tb;
      mq_sustain = new[NUM_QUEUES];
      mq_peak = new[NUM_QUEUES];
      mq_burst = new[NUM_QUEUES];
      mq_enable = new[NUM_QUEUES];
      mq_class = new[NUM_QUEUES];
      mq_group = new[NUM_QUEUES];
      mq_limit = new[NUM_QUEUES];
      mg_sustain = new[NUM_GROUPS];
      mg_peak = new[NUM_GROUPS];
      mg_burst = new[NUM_GROUPS];
      mg_enable = new[NUM_GROUPS];
    endfunction

    // ERRORS
    function void fail(string message);
      errors++;
      $display("ERROR at cycle %0d: %s", tb.cycle, message);
      if (errors > 20) begin
        $display("FAIL regs: too many errors");
        $fatal(1);
      end
    endfunction

    // RESPONDERS
    int desc_ready_percent = 100;
    int queue_ready_percent = 100;
    int group_ready_percent = 100;
    desc_commit_t desc_log[$];
    queue_commit_t queue_log[$];
    group_commit_t group_log[$];

    int status_delay = -1;
    logic status_pending_answer;
    logic [7:0] status_gen_answer;
    queue_t status_queue_asked;
    int status_requests = 0;

    int group_status_delay = -1;
    logic group_status_pending_answer;
    logic [7:0] group_status_gen_answer;
    group_t group_status_asked;
    int group_status_requests = 0;

    task responders();
      forever begin
        @(negedge tb.clk);
        cfg.desc_commit_ready  = tb.rst_n && ($urandom_range(0, 99) < desc_ready_percent);
        cfg.queue_commit_ready = tb.rst_n && ($urandom_range(0, 99) < queue_ready_percent);
        cfg.group_commit_ready = tb.rst_n && ($urandom_range(0, 99) < group_ready_percent);
        if (cfg.desc_commit_valid && cfg.desc_commit_ready) begin
          desc_log.push_back(cfg.desc_commit);
        end
        if (cfg.queue_commit_valid && cfg.queue_commit_ready) begin
          queue_log.push_back(cfg.queue_commit);
        end
        if (cfg.group_commit_valid && cfg.group_commit_ready) begin
          group_log.push_back(cfg.group_commit);
        end

        // Queue status answers after 0 to 3 cycles
        cfg.queue_status_valid = 1'b0;
        if (!tb.rst_n) begin
          status_delay = -1;
        end else begin
          if (cfg.queue_status_req) begin
            if (status_delay >= 0) begin
              fail("queue status requested while one is open");
            end
            status_requests++;
            status_queue_asked = cfg.queue_status_queue;
            status_pending_answer = 1'($urandom);
            status_gen_answer = 8'($urandom);
            status_delay = $urandom_range(0, 3);
          end
          if (status_delay == 0) begin
            cfg.queue_status_valid = 1'b1;
            cfg.queue_status_pending = status_pending_answer;
            cfg.queue_status_gen = status_gen_answer;
            status_delay = -1;
          end else if (status_delay > 0) begin
            status_delay--;
            cfg.queue_status_pending = 1'($urandom);
            cfg.queue_status_gen = 8'($urandom);
          end
        end

        // Group status answers after 0 to 5 cycles, with its own values
        cfg.group_status_valid = 1'b0;
        if (!tb.rst_n) begin
          group_status_delay = -1;
        end else begin
          if (cfg.group_status_req) begin
            if (group_status_delay >= 0) begin
              fail("group status requested while one is open");
            end
            group_status_requests++;
            group_status_asked = cfg.group_status_group;
            group_status_pending_answer = 1'($urandom);
            group_status_gen_answer = 8'($urandom);
            group_status_delay = $urandom_range(0, 5);
          end
          if (group_status_delay == 0) begin
            cfg.group_status_valid = 1'b1;
            cfg.group_status_pending = group_status_pending_answer;
            cfg.group_status_gen = group_status_gen_answer;
            group_status_delay = -1;
          end else if (group_status_delay > 0) begin
            group_status_delay--;
            cfg.group_status_pending = 1'($urandom);
            cfg.group_status_gen = 8'($urandom);
          end
        end
      end
    endtask

    // READY MONITOR
    longint reset_release_cycle;
    longint first_accept_cycle;
    int ready_after_reset;

    task ready_monitor();
      forever begin
        @(negedge tb.clk);
        if (tb.rst_n && (axil.awready || axil.wready || axil.arready)) begin
          if (!cfg.sys_ready) begin
            fail("AXI4-Lite ready while sys_ready is low");
          end
          if (tb.cycle - reset_release_cycle < longint'(NUM_QUEUES)) begin
            fail($sformatf(
                 "AXI4-Lite ready %0d cycles after reset, before the shadow sweep",
                 tb.cycle - reset_release_cycle
                 ));
          end
          if (first_accept_cycle < 0) begin
            first_accept_cycle = tb.cycle;
          end
        end
        if (!tb.rst_n && (axil.bvalid || axil.rvalid)) begin
          fail("response valid during reset");
        end
      end
    endtask

    // Sampled at the rising edge, so that a reset driven at the falling edge
    // has settled into the readies
    int reset_cycles_checked = 0;

    task reset_ready_monitor();
      forever begin
        @(posedge tb.clk);
        if (!tb.rst_n) begin
          reset_cycles_checked++;
          if (axil.awready || axil.wready || axil.arready) begin
            fail("AXI4-Lite ready while rst_n is low");
          end
        end
      end
    endtask

    // MASTER CHANNELS
    // Every task starts and ends at a falling edge. Ready is sampled there,
    // so valid and ready seen together mean a transfer at the next rising edge.
    int master_delay_max = 0;
    int response_stall_percent = 0;

    longint aw_cycle;
    longint w_cycle;
    longint b_cycle;
    longint ar_cycle;
    longint r_cycle;
    longint b_valid_cycle;  // first cycle of the response
    longint r_valid_cycle;

    task drive_aw(logic [15:0] addr);
      axil.awvalid = 1'b1;
      axil.awaddr  = addr;
      axil.awprot  = 3'($urandom);
      while (!axil.awready) @(negedge tb.clk);
      aw_cycle = tb.cycle;
      @(negedge tb.clk);
      axil.awvalid = 1'b0;
      axil.awaddr  = 16'($urandom);
    endtask

    task drive_w(logic [31:0] data, logic [3:0] strb);
      axil.wvalid = 1'b1;
      axil.wdata  = data;
      axil.wstrb  = strb;
      while (!axil.wready) @(negedge tb.clk);
      w_cycle = tb.cycle;
      @(negedge tb.clk);
      axil.wvalid = 1'b0;
      axil.wdata  = $urandom;
      axil.wstrb  = 4'($urandom);
    endtask

    task drive_ar(logic [15:0] addr);
      axil.arvalid = 1'b1;
      axil.araddr  = addr;
      axil.arprot  = 3'($urandom);
      while (!axil.arready) @(negedge tb.clk);
      ar_cycle = tb.cycle;
      @(negedge tb.clk);
      axil.arvalid = 1'b0;
      axil.araddr  = 16'($urandom);
    endtask

    task take_b(output logic [1:0] resp);
      b_valid_cycle = -1;
      forever begin
        if (axil.bvalid && b_valid_cycle < 0) begin
          b_valid_cycle = tb.cycle;
        end
        axil.bready = $urandom_range(0, 99) >= response_stall_percent;
        if (axil.bvalid && axil.bready) begin
          b_cycle = tb.cycle;
          resp = axil.bresp;
          break;
        end
        @(negedge tb.clk);
      end
      @(negedge tb.clk);
      axil.bready = 1'b0;
    endtask

    task take_r(output logic [1:0] resp, output logic [31:0] data);
      r_valid_cycle = -1;
      forever begin
        if (axil.rvalid && r_valid_cycle < 0) begin
          r_valid_cycle = tb.cycle;
        end
        axil.rready = $urandom_range(0, 99) >= response_stall_percent;
        if (axil.rvalid && axil.rready) begin
          r_cycle = tb.cycle;
          resp = axil.rresp;
          data = axil.rdata;
          break;
        end
        @(negedge tb.clk);
      end
      @(negedge tb.clk);
      axil.rready = 1'b0;
    endtask

    task axil_write(logic [15:0] addr, logic [31:0] data, logic [3:0] strb,
                    output logic [1:0] resp);
      int aw_delay = $urandom_range(0, master_delay_max);
      int w_delay = $urandom_range(0, master_delay_max);
      fork
        begin
          repeat (aw_delay) @(negedge tb.clk);
          drive_aw(addr);
        end
        begin
          repeat (w_delay) @(negedge tb.clk);
          drive_w(data, strb);
        end
        take_b(resp);
      join
    endtask

    task axil_read(logic [15:0] addr, output logic [1:0] resp, output logic [31:0] data);
      int ar_delay = $urandom_range(0, master_delay_max);
      fork
        begin
          repeat (ar_delay) @(negedge tb.clk);
          drive_ar(addr);
        end
        take_r(resp, data);
      join
    endtask

    // REGISTER MODEL
    logic [7:0] m_overhead;
    logic [31:0] m_release_lead;
    logic [31:0] m_lookahead;
    logic [23:0] m_pause_map;
    logic [16:0] m_shared_limit;
    logic [2:0] m_irq_status;
    logic [2:0] m_irq_enable;
    logic [15:0] m_queue_select;
    logic [15:0] m_group_select;
    logic [15:0] m_counter_select;
    logic [31:0] m_bytes_high;
    logic [16:0] m_desc_in_use;

    logic [39:0] mq_sustain[];
    logic [39:0] mq_peak[];
    logic [24:0] mq_burst[];
    logic mq_enable[];
    logic [2:0] mq_class[];
    logic [8:0] mq_group[];
    logic [16:0] mq_limit[];
    logic [39:0] mg_sustain[];
    logic [39:0] mg_peak[];
    logic [24:0] mg_burst[];
    logic mg_enable[];

    function logic [23:0] pause_map_default();
      logic [23:0] map = '0;
      for (int p = 0; p < 8; p++) begin
        map[3*p+:3] = 3'(p * NUM_CLASSES / 8);
      end
      return map;
    endfunction

    function void model_reset();
      m_counter_select = 0;
      m_bytes_high = 0;
      low_read_valid = 1'b0;
      history.delete();
      clear_after.delete();
      clear_before.delete();
      event_plan.delete();
      drop_backlog.delete();
      m_overhead = 0;
      m_release_lead = 32 * 5000;
      m_lookahead = 48 * 5000;
      m_pause_map = pause_map_default();
      m_shared_limit = 17'(NUM_DESCRIPTORS);
      m_irq_status = 0;
      m_irq_enable = 0;
      m_queue_select = 0;
      m_group_select = 0;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        mq_sustain[q] = 0;
        mq_peak[q] = 0;
        mq_burst[q] = 0;
        mq_enable[q] = 0;
        mq_class[q] = 0;
        mq_group[q] = 0;
        mq_limit[q] = 0;
      end
      for (int g = 0; g < NUM_GROUPS; g++) begin
        mg_sustain[g] = 0;
        mg_peak[g] = 0;
        mg_burst[g] = 0;
        mg_enable[g] = 0;
      end
    endfunction

    // Expected read response, except the two status registers, which the responders answer
    function void model_read(logic [15:0] addr, output logic [1:0] resp, output logic [31:0] data);
      int q = int'(m_queue_select);
      int g = int'(m_group_select);
      resp = OKAY;
      case (addr)
        A_ID: data = 32'h4342_0100;
        A_NUM_QUEUES: data = NUM_QUEUES;
        A_NUM_GROUPS: data = NUM_GROUPS;
        A_NUM_CLASSES: data = NUM_CLASSES;
        A_NUM_DESCRIPTORS: data = NUM_DESCRIPTORS;
        A_STATUS: data = 32'(cfg.sys_ready);
        A_OVERHEAD: data = 32'(m_overhead);
        A_RELEASE_LEAD: data = m_release_lead;
        A_LOOKAHEAD: data = m_lookahead;
        A_PAUSE_MAP: data = 32'(m_pause_map);
        A_SHARED_LIMIT: data = 32'(m_shared_limit);
        A_DESC_IN_USE: data = 32'(m_desc_in_use);
        A_IRQ_STATUS: data = 32'(m_irq_status);
        A_IRQ_ENABLE: data = 32'(m_irq_enable);
        A_QUEUE_SELECT: data = 32'(m_queue_select);
        A_QUEUE_SUSTAIN_LO: data = mq_sustain[q][31:0];
        A_QUEUE_SUSTAIN_HI: data = 32'(mq_sustain[q][39:32]);
        A_QUEUE_PEAK_LO: data = mq_peak[q][31:0];
        A_QUEUE_PEAK_HI: data = 32'(mq_peak[q][39:32]);
        A_QUEUE_BURST: data = 32'(mq_burst[q]);
        A_QUEUE_CONTROL:
        data = (32'(mq_group[q]) << 16) | (32'(mq_class[q]) << 4) | 32'(mq_enable[q]);
        A_QUEUE_LIMIT: data = 32'(mq_limit[q]);
        A_QUEUE_COMMIT: data = 0;
        A_QUEUE_STATUS: data = 0;
        A_GROUP_SELECT: data = 32'(m_group_select);
        A_GROUP_SUSTAIN_LO: data = mg_sustain[g][31:0];
        A_GROUP_SUSTAIN_HI: data = 32'(mg_sustain[g][39:32]);
        A_GROUP_PEAK_LO: data = mg_peak[g][31:0];
        A_GROUP_PEAK_HI: data = 32'(mg_peak[g][39:32]);
        A_GROUP_BURST: data = 32'(mg_burst[g]);
        A_GROUP_CONTROL: data = 32'(mg_enable[g]);
        A_GROUP_COMMIT: data = 0;
        A_GROUP_STATUS: data = 0;
        A_COUNTER_SELECT: data = 32'(m_counter_select);
        A_COUNTER_BYTES_HI: data = m_bytes_high;
        A_COUNTER_BYTES_LO, A_COUNTER_DROPS, A_COUNTER_LATE: data = 0;  // checked by window
        A_COUNTER_CLEAR: data = 0;
        default: begin
          resp = SLVERR;
          data = 0;
        end
      endcase
    endfunction

    function bit interval_ok(logic [39:0] value);
      return longint'(value) >= MIN_INTERVAL && longint'(value) <= MAX_INTERVAL;
    endfunction

    function bit contract_ok(logic [39:0] sustain, logic [39:0] peak, logic [24:0] burst);
      return peak <= sustain && interval_ok(sustain) && interval_ok(peak) &&
          longint'(burst) <= MAX_BURST;
    endfunction

    function bit queue_commit_ok(int q);
      return contract_ok(mq_sustain[q], mq_peak[q], mq_burst[q]) && int'(mq_class[q]) <
          NUM_CLASSES && int'(mq_group[q]) < NUM_GROUPS && int'(mq_limit[q]) <= NUM_DESCRIPTORS;
    endfunction

    // tau = floor(B * I_s / 2^16), debt = ceil(64 * 9,236 * I_s / 2^16)
    function logic [127:0] expected_tau(logic [39:0] sustain, logic [24:0] burst);
      logic [127:0] product = 128'(burst) * 128'(sustain);
      return product >> 16;
    endfunction

    function logic [127:0] expected_debt(logic [39:0] sustain);
      logic [127:0] product = 128'(DEBT_BYTES) * 128'(sustain);
      return (product + 128'(ONE - 1)) >> 16;
    endfunction

    // Expected write response, applied to the model
    function logic [1:0] model_write(logic [15:0] addr, logic [31:0] data, logic [3:0] strb);
      int q = int'(m_queue_select);
      int g = int'(m_group_select);
      logic [1:0] resp;
      logic [31:0] unused_data;
      if (strb != 4'hF) begin
        return SLVERR;
      end
      model_read(addr, resp, unused_data);
      if (resp != OKAY) begin
        return SLVERR;
      end
      case (addr)
        A_OVERHEAD: m_overhead = data[7:0];
        A_RELEASE_LEAD: m_release_lead = data;
        A_LOOKAHEAD: m_lookahead = data;
        A_PAUSE_MAP: begin
          for (int p = 0; p < 8; p++) begin
            if (int'(data[3*p+:3]) >= NUM_CLASSES) begin
              return SLVERR;
            end
          end
          m_pause_map = data[23:0];
        end
        A_SHARED_LIMIT: begin
          if (int'(data[16:0]) > NUM_DESCRIPTORS) begin
            return SLVERR;
          end
          m_shared_limit = data[16:0];
        end
        A_IRQ_STATUS: m_irq_status &= ~data[2:0];
        A_IRQ_ENABLE: m_irq_enable = data[2:0];
        A_QUEUE_SELECT: begin
          if (int'(data[15:0]) >= NUM_QUEUES) begin
            return SLVERR;
          end
          m_queue_select = data[15:0];
        end
        A_QUEUE_SUSTAIN_LO: mq_sustain[q][31:0] = data;
        A_QUEUE_SUSTAIN_HI: mq_sustain[q][39:32] = data[7:0];
        A_QUEUE_PEAK_LO: mq_peak[q][31:0] = data;
        A_QUEUE_PEAK_HI: mq_peak[q][39:32] = data[7:0];
        A_QUEUE_BURST: mq_burst[q] = data[24:0];
        A_QUEUE_CONTROL: begin
          mq_enable[q] = data[0];
          mq_class[q]  = data[6:4];
          mq_group[q]  = data[24:16];
        end
        // A limit too wide for the descriptor count saturates in the shadow
        A_QUEUE_LIMIT: begin
          mq_limit[q] = data[16:0];
          if (int'(data[16:0]) >= (1 << COUNT_W)) begin
            mq_limit[q] = 17'((1 << COUNT_W) - 1);
          end
        end
        A_QUEUE_COMMIT: begin
          if (!queue_commit_ok(q)) begin
            m_irq_status[2] = 1'b1;
            return SLVERR;
          end
        end
        A_GROUP_SELECT: begin
          if (int'(data[15:0]) >= NUM_GROUPS) begin
            return SLVERR;
          end
          m_group_select = data[15:0];
        end
        A_GROUP_SUSTAIN_LO: mg_sustain[g][31:0] = data;
        A_GROUP_SUSTAIN_HI: mg_sustain[g][39:32] = data[7:0];
        A_GROUP_PEAK_LO: mg_peak[g][31:0] = data;
        A_GROUP_PEAK_HI: mg_peak[g][39:32] = data[7:0];
        A_GROUP_BURST: mg_burst[g] = data[24:0];
        A_GROUP_CONTROL: mg_enable[g] = data[0];
        A_COUNTER_SELECT: begin
          if (int'(data[15:0]) >= NUM_QUEUES) begin
            return SLVERR;
          end
          m_counter_select = data[15:0];
        end
        A_GROUP_COMMIT: begin
          if (!contract_ok(mg_sustain[g], mg_peak[g], mg_burst[g])) begin
            m_irq_status[2] = 1'b1;
            return SLVERR;
          end
        end
        default: ;  // read-only
      endcase
      return OKAY;
    endfunction

    // CHECKED ACCESS
    int commits_checked = 0;
    int group_commits_checked = 0;
    int refusals_checked = 0;

    function void check_queue_commit(int q);
      desc_commit_t desc;
      queue_commit_t commit;
      logic [127:0] tau;
      logic [127:0] debt;
      if (desc_log.size() != 1 || queue_log.size() != 1) begin
        fail($sformatf(
             "queue commit: %0d descriptor store and %0d queue state hand-offs",
             desc_log.size(),
             queue_log.size()
             ));
        return;
      end
      desc = desc_log.pop_front();
      commit = queue_log.pop_front();
      tau = expected_tau(mq_sustain[q], mq_burst[q]);
      debt = expected_debt(mq_sustain[q]);
      if (int'(desc.queue) != q || desc.enable !== mq_enable[q] || int'(desc.limit) != int'(mq_limit[q]))
    begin
        fail($sformatf("descriptor store commit %p for queue %0d", desc, q));
      end
      if (int'(commit.queue) != q || commit.cfg.sustain !== mq_sustain[q] ||
        commit.cfg.peak !== mq_peak[q] || commit.cfg.burst !== mq_burst[q] ||
        commit.cfg.enable !== mq_enable[q] || commit.cfg.cls !== mq_class[q] ||
        commit.cfg.group !== mq_group[q] || int'(commit.cfg.limit) != int'(mq_limit[q])) begin
        fail($sformatf("queue commit configuration %p for queue %0d", commit.cfg, q));
      end
      if (128'(commit.derived.tau) != tau || 128'(commit.derived.debt_limit) != debt) begin
        fail($sformatf(
             "queue %0d: tau %0d debt %0d, expected %0d and %0d",
             q,
             commit.derived.tau,
             commit.derived.debt_limit,
             tau,
             debt
             ));
      end
      commits_checked++;
    endfunction

    function void check_group_commit(int g);
      group_commit_t commit;
      logic [127:0] tau;
      logic [127:0] debt;
      if (group_log.size() != 1) begin
        fail($sformatf("group commit: %0d hand-offs", group_log.size()));
        return;
      end
      commit = group_log.pop_front();
      tau = expected_tau(mg_sustain[g], mg_burst[g]);
      debt = expected_debt(mg_sustain[g]);
      if (int'(commit.group) != g || commit.cfg.sustain !== mg_sustain[g] ||
        commit.cfg.peak !== mg_peak[g] || commit.cfg.burst !== mg_burst[g] ||
        commit.cfg.enable !== mg_enable[g]) begin
        fail($sformatf("group commit configuration %p for group %0d", commit.cfg, g));
      end
      if (128'(commit.derived.tau) != tau || 128'(commit.derived.debt_limit) != debt) begin
        fail($sformatf(
             "group %0d: tau %0d debt %0d, expected %0d and %0d",
             g,
             commit.derived.tau,
             commit.derived.debt_limit,
             tau,
             debt
             ));
      end
      group_commits_checked++;
    endfunction

    task write_check(logic [15:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF);
      logic [1:0] resp;
      logic [1:0] want;
      int q = int'(m_queue_select);
      int g = int'(m_group_select);
      want = model_write(addr, data, strb);
      axil_write(addr, data, strb, resp);
      if (resp !== want) begin
        fail($sformatf(
             "write 0x%04h = 0x%08h strobe %h: response %b, expected %b",
             addr,
             data,
             strb,
             resp,
             want
             ));
      end
      if (strb == 4'hF && addr == A_QUEUE_COMMIT) begin
        if (want == OKAY) begin
          check_queue_commit(q);
        end else begin
          refusals_checked++;
        end
      end
      if (strb == 4'hF && addr == A_GROUP_COMMIT) begin
        if (want == OKAY) begin
          check_group_commit(g);
        end else begin
          refusals_checked++;
        end
      end
      if (strb == 4'hF && addr == A_COUNTER_CLEAR) begin
        record_clear(int'(m_counter_select));
        check_access_latency(addr, b_valid_cycle - max_cycle(aw_cycle, w_cycle));
      end
      if (desc_log.size() != 0 || queue_log.size() != 0 || group_log.size() != 0) begin
        fail($sformatf("write 0x%04h = 0x%08h handed out a commit", addr, data));
        desc_log.delete();
        queue_log.delete();
        group_log.delete();
      end
    endtask

    task read_check(logic [15:0] addr);
      if (addr inside {A_COUNTER_BYTES_LO, A_COUNTER_BYTES_HI, A_COUNTER_DROPS, A_COUNTER_LATE}) begin
        counter_read_check(addr);
      end else begin
        plain_read_check(addr);
      end
    endtask

    task plain_read_check(logic [15:0] addr);
      logic [1:0] resp;
      logic [31:0] data;
      logic [1:0] want_resp;
      logic [31:0] want_data;
      int requests_before = status_requests;
      int group_requests_before = group_status_requests;
      axil_read(addr, resp, data);
      if (addr == A_QUEUE_STATUS) begin
        want_resp = OKAY;
        want_data = {16'd0, status_gen_answer, 7'd0, status_pending_answer};
        if (status_requests != requests_before + 1 || int'(status_queue_asked) != int'(m_queue_select))
      begin
          fail($sformatf(
               "QUEUE_STATUS asked %0d times, for queue %0d",
               status_requests - requests_before,
               status_queue_asked
               ));
        end
      end else if (addr == A_GROUP_STATUS) begin
        want_resp = OKAY;
        want_data = {16'd0, group_status_gen_answer, 7'd0, group_status_pending_answer};
        if (group_status_requests != group_requests_before + 1
            || int'(group_status_asked) != int'(m_group_select)) begin
          fail($sformatf(
               "GROUP_STATUS asked %0d times, for group %0d",
               group_status_requests - group_requests_before,
               group_status_asked
               ));
        end
      end else begin
        model_read(addr, want_resp, want_data);
      end
      if (addr != A_QUEUE_STATUS && status_requests != requests_before) begin
        fail($sformatf("read 0x%04h asked for a queue status", addr));
      end
      if (addr != A_GROUP_STATUS && group_status_requests != group_requests_before) begin
        fail($sformatf("read 0x%04h asked for a group status", addr));
      end
      if (resp !== want_resp || data !== want_data) begin
        fail($sformatf(
             "read 0x%04h: %b 0x%08h, expected %b 0x%08h", addr, resp, data, want_resp, want_data));
      end
    endtask

    // Reads every mapped register of the global block and both windows
    task read_all();
      logic [15:0] addrs[] = '{
          A_ID,
          A_NUM_QUEUES,
          A_NUM_GROUPS,
          A_NUM_CLASSES,
          A_NUM_DESCRIPTORS,
          A_STATUS,
          A_OVERHEAD,
          A_RELEASE_LEAD,
          A_LOOKAHEAD,
          A_PAUSE_MAP,
          A_SHARED_LIMIT,
          A_DESC_IN_USE,
          A_IRQ_STATUS,
          A_IRQ_ENABLE,
          A_QUEUE_SELECT,
          A_QUEUE_SUSTAIN_LO,
          A_QUEUE_SUSTAIN_HI,
          A_QUEUE_PEAK_LO,
          A_QUEUE_PEAK_HI,
          A_QUEUE_BURST,
          A_QUEUE_CONTROL,
          A_QUEUE_LIMIT,
          A_QUEUE_COMMIT,
          A_QUEUE_STATUS,
          A_GROUP_SELECT,
          A_GROUP_SUSTAIN_LO,
          A_GROUP_SUSTAIN_HI,
          A_GROUP_PEAK_LO,
          A_GROUP_PEAK_HI,
          A_GROUP_BURST,
          A_GROUP_CONTROL,
          A_GROUP_COMMIT,
          A_GROUP_STATUS,
          A_COUNTER_SELECT,
          A_COUNTER_BYTES_LO,
          A_COUNTER_BYTES_HI,
          A_COUNTER_DROPS,
          A_COUNTER_LATE,
          A_COUNTER_CLEAR
      };
      foreach (addrs[i]) read_check(addrs[i]);
    endtask

    task set_queue(int q, longint unsigned sustain, longint unsigned peak, longint unsigned burst,
                   int enable, int cls, int group, int limit);
      write_check(A_QUEUE_SELECT, q);
      write_check(A_QUEUE_SUSTAIN_LO, sustain[31:0]);
      write_check(A_QUEUE_SUSTAIN_HI, 32'(sustain[39:32]));
      write_check(A_QUEUE_PEAK_LO, peak[31:0]);
      write_check(A_QUEUE_PEAK_HI, 32'(peak[39:32]));
      write_check(A_QUEUE_BURST, burst[31:0]);
      write_check(A_QUEUE_CONTROL, (group << 16) | (cls << 4) | enable);
      write_check(A_QUEUE_LIMIT, limit);
    endtask

    task set_group(int g, longint unsigned sustain, longint unsigned peak, longint unsigned burst,
                   int enable);
      write_check(A_GROUP_SELECT, g);
      write_check(A_GROUP_SUSTAIN_LO, sustain[31:0]);
      write_check(A_GROUP_SUSTAIN_HI, 32'(sustain[39:32]));
      write_check(A_GROUP_PEAK_LO, peak[31:0]);
      write_check(A_GROUP_PEAK_HI, 32'(peak[39:32]));
      write_check(A_GROUP_BURST, burst[31:0]);
      write_check(A_GROUP_CONTROL, enable);
    endtask

    // Hand-worked contract values
    task commit_known(longint unsigned sustain, longint unsigned burst, longint unsigned tau,
                      longint unsigned debt);
      queue_commit_t commit;
      int q = $urandom_range(0, NUM_QUEUES - 1);
      set_queue(q, sustain, sustain, burst, 1, 0, 0, 16);
      write_check(A_QUEUE_SELECT, q);
      void'(model_write(A_QUEUE_COMMIT, 0, 4'hF));
      begin
        logic [1:0] resp;
        axil_write(A_QUEUE_COMMIT, 0, 4'hF, resp);
        if (resp !== OKAY || queue_log.size() != 1 || desc_log.size() != 1) begin
          fail($sformatf("hand-worked commit I_s=0x%0h B=%0d refused", sustain, burst));
          desc_log.delete();
          queue_log.delete();
          return;
        end
      end
      desc_log.delete();
      commit = queue_log.pop_front();
      if (64'(commit.derived.tau) != tau || 64'(commit.derived.debt_limit) != debt) begin
        fail($sformatf(
             "I_s=0x%0h B=%0d: tau %0d debt %0d, worked out %0d and %0d",
             sustain,
             burst,
             commit.derived.tau,
             commit.derived.debt_limit,
             tau,
             debt
             ));
      end
      commits_checked++;
    endtask

    // RESET
    // sys_ready comes from a flop, so it changes just after a rising edge
    task raise_ready(int delay);
      repeat (delay) @(negedge tb.clk);
      @(posedge tb.clk);
      cfg.sys_ready <= 1'b1;
    endtask

    task apply_reset(int ready_delay);
      ready_after_reset = ready_delay;
      tb.rst_n = 1'b0;
      cfg.sys_ready = 1'b0;
      repeat (4) @(negedge tb.clk);
      desc_log.delete();
      queue_log.delete();
      group_log.delete();
      model_reset();
      tb.rst_n = 1'b1;
      reset_release_cycle = tb.cycle;
      first_accept_cycle = -1;
      fork
        raise_ready(ready_delay);
      join_none
    endtask

    // RANDOM TRAFFIC
    function logic [39:0] random_interval();
      case ($urandom_range(
          0, 9
      ))
        0: return 40'(MIN_INTERVAL);
        1: return 40'(MAX_INTERVAL);
        2: return 40'({$urandom, $urandom});
        default:
        return 40'(MIN_INTERVAL + ({$urandom, $urandom} % (MAX_INTERVAL - MIN_INTERVAL + 1)));
      endcase
    endfunction

    task random_commit_setup();
      logic [39:0] sustain = random_interval();
      logic [39:0] peak = random_interval();
      longint unsigned burst;
      int cls;
      int group;
      int limit;
      if (peak > sustain && $urandom_range(0, 3) != 0) begin
        {sustain, peak} = {peak, sustain};
      end
      burst = $urandom_range(0, 9) == 0 ? MAX_BURST + $urandom_range(0, 1) :
          longint'($urandom_range(0, 1 << 24));
      cls = $urandom_range(0, 9) == 0 ? $urandom_range(0, 7) : $urandom_range(0, NUM_CLASSES - 1);
      group = $urandom_range(0, 9) == 0 ? $urandom_range(0, 511) :
          $urandom_range(0, NUM_GROUPS - 1);
      limit = $urandom_range(0, 9) == 0 ? $urandom_range(0, (1 << 17) - 1) :
          $urandom_range(0, NUM_DESCRIPTORS);
      if ($urandom_range(0, 1) == 0) begin
        set_queue($urandom_range(0, NUM_QUEUES - 1), sustain, peak, burst, $urandom_range(0, 1),
                  cls, group, limit);
        write_check(A_QUEUE_COMMIT, $urandom);
      end else begin
        set_group($urandom_range(0, NUM_GROUPS - 1), sustain, peak, burst, $urandom_range(0, 1));
        write_check(A_GROUP_COMMIT, $urandom);
      end
    endtask

    function logic [15:0] random_address();
      logic [15:0] mapped[] = '{
          A_ID,
          A_STATUS,
          A_OVERHEAD,
          A_RELEASE_LEAD,
          A_LOOKAHEAD,
          A_PAUSE_MAP,
          A_SHARED_LIMIT,
          A_DESC_IN_USE,
          A_IRQ_ENABLE,
          A_QUEUE_SELECT,
          A_QUEUE_SUSTAIN_LO,
          A_QUEUE_SUSTAIN_HI,
          A_QUEUE_PEAK_LO,
          A_QUEUE_PEAK_HI,
          A_QUEUE_BURST,
          A_QUEUE_CONTROL,
          A_QUEUE_LIMIT,
          A_QUEUE_STATUS,
          A_GROUP_SELECT,
          A_GROUP_SUSTAIN_LO,
          A_GROUP_SUSTAIN_HI,
          A_GROUP_PEAK_LO,
          A_GROUP_PEAK_HI,
          A_GROUP_BURST,
          A_GROUP_CONTROL,
          A_GROUP_STATUS,
          A_COUNTER_SELECT,
          A_COUNTER_BYTES_LO,
          A_COUNTER_BYTES_HI,
          A_COUNTER_DROPS,
          A_COUNTER_LATE,
          A_COUNTER_CLEAR
      };
      if ($urandom_range(0, 19) == 0) begin
        return 16'($urandom);
      end
      return mapped[$urandom_range(0, mapped.size()-1)];
    endfunction

    function logic [31:0] random_data(logic [15:0] addr);
      if (addr == A_QUEUE_SELECT && $urandom_range(0, 3) != 0) begin
        return $urandom_range(0, NUM_QUEUES - 1);
      end
      if (addr == A_GROUP_SELECT && $urandom_range(0, 3) != 0) begin
        return $urandom_range(0, NUM_GROUPS - 1);
      end
      if (addr == A_COUNTER_SELECT && $urandom_range(0, 3) != 0) begin
        return random_event_queue();
      end
      if (addr == A_SHARED_LIMIT && $urandom_range(0, 3) != 0) begin
        return $urandom_range(0, NUM_DESCRIPTORS);
      end
      if (addr == A_PAUSE_MAP && $urandom_range(0, 3) != 0) begin
        logic [31:0] map = $urandom;
        for (int p = 0; p < 8; p++) begin
          map[3*p+:3] = 3'($urandom_range(0, NUM_CLASSES - 1));
        end
        return map;
      end
      return $urandom;
    endfunction

    // A write and a read run at the same time on registers that do not interact
    task concurrent_pair();
      logic [15:0] write_addr;
      logic [15:0] read_addr;
      logic [31:0] write_data;
      logic [1:0] write_resp;
      logic [1:0] want_write;
      logic [1:0] read_resp;
      logic [31:0] read_data;
      logic [1:0] want_read;
      logic [31:0] want_data;
      logic [15:0] writable[] = '{
          A_OVERHEAD,
          A_RELEASE_LEAD,
          A_LOOKAHEAD,
          A_IRQ_ENABLE,
          A_GROUP_SUSTAIN_LO,
          A_GROUP_BURST
      };
      logic [15:0] readable[] = '{
          A_ID,
          A_PAUSE_MAP,
          A_SHARED_LIMIT,
          A_QUEUE_BURST,
          A_QUEUE_CONTROL
      };
      write_addr = writable[$urandom_range(0, writable.size()-1)];
      read_addr  = readable[$urandom_range(0, readable.size()-1)];
      write_data = $urandom;
      model_read(read_addr, want_read, want_data);
      want_write = model_write(write_addr, write_data, 4'hF);
      fork
        axil_write(write_addr, write_data, 4'hF, write_resp);
        axil_read(read_addr, read_resp, read_data);
      join
      if (write_resp !== want_write || read_resp !== want_read || read_data !== want_data) begin
        fail($sformatf(
             "pair write 0x%04h read 0x%04h: %b %b 0x%08h, expected %b %b 0x%08h",
             write_addr,
             read_addr,
             write_resp,
             read_resp,
             read_data,
             want_write,
             want_read,
             want_data
             ));
      end
    endtask

    // TESTS
    function int max_of(int a, int b);
      return a > b ? a : b;
    endfunction

    task test_first_access();
      logic [ 1:0] write_resp;
      logic [ 1:0] read_resp;
      logic [31:0] read_data;
      // Offered in the first cycle after reset and held until the sweep ends
      void'(model_write(A_OVERHEAD, 32'h5A, 4'hF));
      fork
        axil_write(A_OVERHEAD, 32'h5A, 4'hF, write_resp);
        axil_read(A_ID, read_resp, read_data);
      join
      if (write_resp !== OKAY || read_resp !== OKAY || read_data !== 32'h4342_0100) begin
        fail("first access after reset");
      end
      if (first_accept_cycle < 0 || first_accept_cycle - reset_release_cycle > longint'(max_of(
              NUM_QUEUES, ready_after_reset
          ) + 4)) begin
        fail(
            $sformatf(
            "first access accepted %0d cycles after reset", first_accept_cycle - reset_release_cycle
            ));
      end
    endtask

    task test_reset_values();
      read_all();
      for (int i = 0; i < 6; i++) begin
        write_check(A_QUEUE_SELECT, i == 0 ? 0 : i == 1 ? NUM_QUEUES - 1 : $urandom_range(
                    0, NUM_QUEUES - 1));
        write_check(A_GROUP_SELECT, i == 0 ? 0 : i == 1 ? NUM_GROUPS - 1 : $urandom_range(
                    0, NUM_GROUPS - 1));
        read_all();
      end
    endtask

    task test_global_registers();
      logic [15:0] rw[] = '{A_OVERHEAD, A_RELEASE_LEAD, A_LOOKAHEAD, A_IRQ_ENABLE};
      logic [15:0] ro[] = '{
          A_ID,
          A_NUM_QUEUES,
          A_NUM_GROUPS,
          A_NUM_CLASSES,
          A_NUM_DESCRIPTORS,
          A_STATUS,
          A_DESC_IN_USE,
          A_QUEUE_STATUS,
          A_GROUP_STATUS
      };
      foreach (rw[i]) begin
        write_check(rw[i], 32'hFFFF_FFFF);
        read_check(rw[i]);
        write_check(rw[i], 32'h0000_0000);
        read_check(rw[i]);
        write_check(rw[i], $urandom);
        read_check(rw[i]);
      end
      foreach (ro[i]) begin
        write_check(ro[i], $urandom);
        read_all();
      end
      m_desc_in_use   = 17'($urandom_range(0, NUM_DESCRIPTORS));
      cfg.desc_in_use = count_t'(m_desc_in_use);
      read_check(A_DESC_IN_USE);

      // Pause map
      write_check(A_PAUSE_MAP, 32'hFF00_0000);
      read_check(A_PAUSE_MAP);
      for (int p = 0; p < 8; p++) begin
        for (int c = 0; c < 8; c++) begin
          logic [31:0] map = {8'hA5, pause_map_default()};
          map[3*p+:3] = 3'(c);
          write_check(A_PAUSE_MAP, map);
          read_check(A_PAUSE_MAP);
        end
      end

      // Shared limit
      write_check(A_SHARED_LIMIT, NUM_DESCRIPTORS);
      write_check(A_SHARED_LIMIT, NUM_DESCRIPTORS + 1);
      write_check(A_SHARED_LIMIT, 32'h0001_FFFF);
      write_check(A_SHARED_LIMIT, 32'hFFFE_0005);
      write_check(A_SHARED_LIMIT, 0);
      read_check(A_SHARED_LIMIT);
      write_check(A_SHARED_LIMIT, NUM_DESCRIPTORS / 2);
      read_check(A_SHARED_LIMIT);

      // Selects
      write_check(A_QUEUE_SELECT, NUM_QUEUES - 1);
      write_check(A_QUEUE_SELECT, NUM_QUEUES);
      write_check(A_QUEUE_SELECT, 32'h0000_FFFF);
      read_check(A_QUEUE_SELECT);
      write_check(A_QUEUE_SELECT, 32'hABCD_0003);
      read_check(A_QUEUE_SELECT);
      write_check(A_GROUP_SELECT, NUM_GROUPS - 1);
      write_check(A_GROUP_SELECT, NUM_GROUPS);
      write_check(A_GROUP_SELECT, 32'h0000_FFFF);
      read_check(A_GROUP_SELECT);
      write_check(A_GROUP_SELECT, 32'hFFFF_0002);
      read_check(A_GROUP_SELECT);
      read_all();
    endtask

    task test_errors();
      logic [15:0] unmapped[] = '{
          16'h0014,
          16'h0018,
          16'h001C,
          16'h003C,
          16'h0048,
          16'h00FC,
          16'h0128,
          16'h01FC,
          16'h021C,
          16'h0228,
          16'h02FC,
          16'h0318,
          16'h031C,
          16'h0302,
          16'h1000,
          16'h8104,
          16'hFFFC,
          16'h0001,
          16'h0026,
          16'h0103,
          16'h0222
      };
      logic [15:0] targets[] = '{
          A_OVERHEAD,
          A_PAUSE_MAP,
          A_IRQ_STATUS,
          A_QUEUE_SELECT,
          A_QUEUE_SUSTAIN_LO,
          A_QUEUE_CONTROL,
          A_QUEUE_COMMIT,
          A_GROUP_BURST,
          A_GROUP_COMMIT,
          A_COUNTER_SELECT,
          A_COUNTER_CLEAR,
          A_ID
      };
      logic [3:0] strobes[] = '{4'h0, 4'h1, 4'h3, 4'h7, 4'h8, 4'hC, 4'hE};

      set_queue(1, MIN_INTERVAL, MIN_INTERVAL, 100, 1, 0, 0, 10);
      set_group(1, MIN_INTERVAL, MIN_INTERVAL, 100, 1);
      foreach (unmapped[i]) begin
        write_check(unmapped[i], 32'hFFFF_FFFF);
        read_check(unmapped[i]);
      end
      foreach (targets[i]) begin
        foreach (strobes[j]) begin
          write_check(targets[i], 32'hFFFF_FFFF, strobes[j]);
        end
      end
      read_all();
    endtask

    task test_shadow();
      int queues[4] = '{0, NUM_QUEUES - 1, 5, 6};
      int groups[3] = '{0, NUM_GROUPS - 1, 3};
      logic [31:0] limits[5] = '{
          0,
          NUM_DESCRIPTORS,
          NUM_DESCRIPTORS + 1,
          (1 << 17) - 1,
          32'hFFFF_FFFF
      };
      // Distinct patterns in neighbouring entries
      foreach (queues[i]) begin
        set_queue(queues[i], {$urandom, $urandom}, {$urandom, $urandom}, $urandom, $urandom,
                  $urandom, $urandom, $urandom);
      end
      foreach (groups[i]) begin
        set_group(groups[i], {$urandom, $urandom}, {$urandom, $urandom}, $urandom, $urandom);
      end
      foreach (queues[i]) begin
        write_check(A_QUEUE_SELECT, queues[i]);
        foreach (groups[j]) begin
          write_check(A_GROUP_SELECT, groups[j]);
          read_all();
        end
      end

      // Limit field boundaries
      write_check(A_QUEUE_SELECT, 7);
      foreach (limits[i]) begin
        write_check(A_QUEUE_LIMIT, limits[i]);
        read_check(A_QUEUE_LIMIT);
      end
    endtask

    task test_commits();
      int q;
      // Accepted, with both hand-offs stalled in turn
      for (int i = 0; i < 12; i++) begin
        desc_ready_percent = i % 3 == 0 ? 100 : 20;
        queue_ready_percent = i % 3 == 1 ? 100 : 15;
        group_ready_percent = i % 2 == 0 ? 100 : 10;
        q = $urandom_range(0, NUM_QUEUES - 1);
        set_queue(q, MIN_INTERVAL + i, MIN_INTERVAL, 9216 + i, i % 2, i % NUM_CLASSES,
                  i % NUM_GROUPS, i * 100 % (NUM_DESCRIPTORS + 1));
        write_check(A_QUEUE_COMMIT, 0);
        set_group(i, MAX_INTERVAL - i, MIN_INTERVAL + i, MAX_BURST - i, 1);
        write_check(A_GROUP_COMMIT, 0);
      end
      desc_ready_percent  = 100;
      queue_ready_percent = 100;
      group_ready_percent = 100;

      // Hand-worked values
      // 1 Mb/s, 16 MiB: tau = 2^24 * 12,800,000 and debt = 591,104 * 12,800,000
      commit_known(MAX_INTERVAL, MAX_BURST, 64'd214_748_364_800_000, 64'd7_566_131_200_000);
      // 200 Gb/s, one jumbo frame
      commit_known(MIN_INTERVAL, 9216, 64'd589_824, 64'd37_830_656);
      // 64 + 2^-16 ticks per byte: the debt rounds up from 37,830,665.02
      commit_known(MIN_INTERVAL + 1, 65536, 64'd4_194_305, 64'd37_830_666);
      // The burst product 4,194,240.99998 rounds down
      commit_known(MIN_INTERVAL + 1, 65535, 64'd4_194_240, 64'd37_830_666);
      // 100.5 ticks per byte, three bytes of burst
      commit_known(100 * ONE + ONE / 2, 3, 64'd301, 64'd59_405_952);
      commit_known(MAX_INTERVAL, 0, 64'd0, 64'd7_566_131_200_000);

      // Each refusal reason on its own
      q = 9;
      set_queue(q, 1000 * ONE, 1000 * ONE + 1, 1000, 1, 0, 0, 10);
      write_check(A_QUEUE_COMMIT, 0);  // I_p > I_s
      set_queue(q, MIN_INTERVAL - 1, MIN_INTERVAL - 1, 1000, 1, 0, 0, 10);
      write_check(A_QUEUE_COMMIT, 0);  // both below the minimum
      set_queue(q, MIN_INTERVAL, MIN_INTERVAL - 1, 1000, 1, 0, 0, 10);
      write_check(A_QUEUE_COMMIT, 0);  // I_p below the minimum
      set_queue(q, MAX_INTERVAL + 1, MAX_INTERVAL, 1000, 1, 0, 0, 10);
      write_check(A_QUEUE_COMMIT, 0);  // I_s above the maximum
      set_queue(q, 40'hFF_FFFF_FFFF, 40'hFF_FFFF_FFFF, 1000, 1, 0, 0, 10);
      write_check(A_QUEUE_COMMIT, 0);  // both far above
      set_queue(q, MAX_INTERVAL, MAX_INTERVAL, MAX_BURST + 1, 1, 0, 0, 10);
      write_check(A_QUEUE_COMMIT, 0);  // burst above 2^24
      set_queue(q, MAX_INTERVAL, MAX_INTERVAL, 25'h1FF_FFFF, 1, 0, 0, 10);
      write_check(A_QUEUE_COMMIT, 0);
      set_queue(q, MAX_INTERVAL, MAX_INTERVAL, 1000, 1, 0, 0, NUM_DESCRIPTORS + 1);
      write_check(A_QUEUE_COMMIT, 0);  // limit above the descriptor count
      set_queue(q, MAX_INTERVAL, MAX_INTERVAL, 1000, 1, 0, 0, NUM_DESCRIPTORS);
      write_check(A_QUEUE_COMMIT, 0);  // limit at the descriptor count is accepted
      if (NUM_CLASSES < 8) begin
        set_queue(q, MAX_INTERVAL, MAX_INTERVAL, 1000, 1, NUM_CLASSES, 0, 10);
        write_check(A_QUEUE_COMMIT, 0);
        set_queue(q, MAX_INTERVAL, MAX_INTERVAL, 1000, 1, 7, 0, 10);
        write_check(A_QUEUE_COMMIT, 0);
      end else begin
        $display("NOTE class refusal not reachable with %0d classes, covered by the reduced build",
                 NUM_CLASSES);
      end
      if (NUM_GROUPS < 512) begin
        set_queue(q, MAX_INTERVAL, MAX_INTERVAL, 1000, 1, 0, NUM_GROUPS, 10);
        write_check(A_QUEUE_COMMIT, 0);
        set_queue(q, MAX_INTERVAL, MAX_INTERVAL, 1000, 1, 0, 511, 10);
        write_check(A_QUEUE_COMMIT, 0);
      end else begin
        $display("NOTE group refusal not reachable with %0d groups, covered by the reduced build",
                 NUM_GROUPS);
      end
      set_queue(q, MIN_INTERVAL, MIN_INTERVAL, MAX_BURST, 1, NUM_CLASSES - 1, NUM_GROUPS - 1,
                NUM_DESCRIPTORS);
      write_check(A_QUEUE_COMMIT, 0);  // every field at its limit
      read_check(A_IRQ_STATUS);

      // Group refusals
      set_group(4, 1000 * ONE, 1000 * ONE + 1, 1000, 1);
      write_check(A_GROUP_COMMIT, 0);
      set_group(4, MIN_INTERVAL - 1, MIN_INTERVAL - 1, 1000, 1);
      write_check(A_GROUP_COMMIT, 0);
      set_group(4, MAX_INTERVAL + 1, MIN_INTERVAL, 1000, 1);
      write_check(A_GROUP_COMMIT, 0);
      set_group(4, MAX_INTERVAL, MAX_INTERVAL, MAX_BURST + 1, 1);
      write_check(A_GROUP_COMMIT, 0);
      set_group(4, MAX_INTERVAL, MAX_INTERVAL, MAX_BURST, 1);
      write_check(A_GROUP_COMMIT, 0);
      read_check(A_IRQ_STATUS);
      write_check(A_IRQ_STATUS, 32'hFFFF_FFFF);
      read_check(A_IRQ_STATUS);

      // Queue status
      for (int i = 0; i < 8; i++) begin
        write_check(A_QUEUE_SELECT, $urandom_range(0, NUM_QUEUES - 1));
        read_check(A_QUEUE_STATUS);
      end

      // Group status, also right after a group commit and against a write
      for (int i = 0; i < 8; i++) begin
        write_check(A_GROUP_SELECT, $urandom_range(0, NUM_GROUPS - 1));
        read_check(A_GROUP_STATUS);
        if (i % 2 == 0) begin
          write_check(A_GROUP_COMMIT, 0);
          read_check(A_GROUP_STATUS);
        end
        write_check(A_GROUP_STATUS, $urandom);
        read_check(A_GROUP_STATUS);
      end
    endtask

    task pulse_event(int bit_index);
      if (bit_index == 0) begin
        cfg.late_event = 1'b1;
      end else begin
        cfg.reject_event = 1'b1;
      end
      @(negedge tb.clk);
      cfg.late_event = 1'b0;
      cfg.reject_event = 1'b0;
      m_irq_status[bit_index] = 1'b1;
      repeat (2) @(negedge tb.clk);
    endtask

    task check_irq();
      repeat (3) @(negedge tb.clk);
      if (tb.irq !== |(m_irq_status & m_irq_enable)) begin
        fail($sformatf("irq %b with status %b and enable %b", tb.irq, m_irq_status, m_irq_enable));
      end
    endtask

    task test_irq();
      logic [1:0] resp;
      write_check(A_IRQ_STATUS, 7);
      write_check(A_IRQ_ENABLE, 0);
      check_irq();
      pulse_event(0);
      read_check(A_IRQ_STATUS);
      check_irq();
      pulse_event(1);
      read_check(A_IRQ_STATUS);
      write_check(A_IRQ_ENABLE, 1);
      check_irq();
      write_check(A_IRQ_STATUS, 1);  // W1C late, reject stays
      read_check(A_IRQ_STATUS);
      check_irq();
      write_check(A_IRQ_ENABLE, 2);
      check_irq();
      write_check(A_IRQ_STATUS, 32'hFFFF_FFF8);  // only unused bits
      read_check(A_IRQ_STATUS);
      check_irq();
      write_check(A_IRQ_STATUS, 2);
      check_irq();

      // Refused commit raises bit 2
      write_check(A_IRQ_ENABLE, 4);
      set_group(2, 0, 0, 0, 0);
      write_check(A_GROUP_COMMIT, 0);
      read_check(A_IRQ_STATUS);
      check_irq();
      write_check(A_IRQ_STATUS, 4);
      check_irq();

      // An event held through its own clear keeps the bit set
      write_check(A_IRQ_ENABLE, 3);
      cfg.late_event  = 1'b1;
      m_irq_status[0] = 1'b1;
      @(negedge tb.clk);
      axil_write(A_IRQ_STATUS, 1, 4'hF, resp);
      cfg.late_event = 1'b0;
      read_check(A_IRQ_STATUS);
      check_irq();
      write_check(A_IRQ_STATUS, 7);
      check_irq();
    endtask

    task test_random(int operations);
      master_delay_max = 3;
      response_stall_percent = 30;
      desc_ready_percent = 50;
      queue_ready_percent = 50;
      group_ready_percent = 50;
      for (int i = 0; i < operations; i++) begin
        logic [15:0] addr = random_address();
        case ($urandom_range(
            0, 9
        ))
          0, 1, 2:
          write_check(addr, random_data(addr), $urandom_range(0, 9) == 0 ? 4'($urandom) : 4'hF);
          3, 4, 5: read_check(addr);
          6, 7: concurrent_pair();
          default: random_commit_setup();
        endcase
      end
      read_all();
      master_delay_max = 0;
      response_stall_percent = 0;
      desc_ready_percent = 100;
      queue_ready_percent = 100;
      group_ready_percent = 100;
    endtask

    // A reset in the middle of a commit hand-off, with sys_ready late this time
    task test_reset_in_traffic();
      set_queue(11, MIN_INTERVAL, MIN_INTERVAL, 1, 1, 0, 0, 1);
      write_check(A_OVERHEAD, 33);
      desc_ready_percent = 0;
      axil.awvalid = 1'b1;
      axil.awaddr = A_QUEUE_COMMIT;
      axil.wvalid = 1'b1;
      axil.wdata = 0;
      axil.wstrb = 4'hF;
      while (!(axil.awready && axil.wready)) @(negedge tb.clk);
      @(negedge tb.clk);
      axil.awvalid = 1'b0;
      axil.wvalid  = 1'b0;
      repeat (60) @(negedge tb.clk);
      if (!cfg.desc_commit_valid) begin
        fail("commit hand-off not waiting before the reset");
      end
      desc_ready_percent = 100;
      apply_reset(NUM_QUEUES + 40);
      if (desc_log.size() != 0) begin
        fail("descriptor store commit completed across reset");
      end
      desc_log.delete();
      queue_log.delete();
      test_first_access();
      if (first_accept_cycle - reset_release_cycle < NUM_QUEUES + 40) begin
        fail("access accepted before sys_ready");
      end
      test_reset_values();
    endtask



    // RESET AGAINST OFFERS
    // A read, a write and their response readies are up in the first cycle of
    // a reset, while sys_ready, a flop in the top level, still reads 1. The
    // master holds each request until it sees it taken, and every request
    // must be answered after the sweep.
    localparam int RESET_ANSWER_LIMIT = NUM_QUEUES + 2000;

    task test_reset_offers();
      logic aw_pending = 1'b1;
      logic w_pending = 1'b1;
      logic ar_pending = 1'b1;
      logic b_seen = 1'b0;
      logic r_seen = 1'b0;
      logic [1:0] b_resp;
      logic [1:0] r_resp;
      logic [31:0] r_data;
      logic aw_take;
      logic w_take;
      logic ar_take;
      int waited = 0;
      string taken;

      // Driven just after a rising edge, so the block sees them in the next cycle
      @(posedge tb.clk);
      axil.awvalid <= 1'b1;
      axil.awaddr <= A_OVERHEAD;
      axil.wvalid <= 1'b1;
      axil.wdata <= 5;
      axil.wstrb <= 4'hF;
      axil.arvalid <= 1'b1;
      axil.araddr <= A_STATUS;
      axil.bready <= 1'b1;
      axil.rready <= 1'b1;
      tb.rst_n <= 1'b0;
      ready_after_reset = 20;
      @(negedge tb.clk);
      if (!cfg.sys_ready) begin
        fail("reset offers: sys_ready low before the reset");
      end
      fork
        begin
          @(posedge tb.clk);
          cfg.sys_ready <= 1'b0;
          repeat (4) @(negedge tb.clk);
          desc_log.delete();
          queue_log.delete();
          group_log.delete();
          model_reset();
          tb.rst_n = 1'b1;
          reset_release_cycle = tb.cycle;
          first_accept_cycle = -1;
          raise_ready(ready_after_reset);
        end
      join_none

      while (!(b_seen && r_seen) && waited < RESET_ANSWER_LIMIT) begin
        aw_take = axil.awvalid && axil.awready;
        w_take = axil.wvalid && axil.wready;
        ar_take = axil.arvalid && axil.arready;
        if (axil.bvalid && axil.bready) begin
          b_seen = 1'b1;
          b_resp = axil.bresp;
        end
        if (axil.rvalid && axil.rready) begin
          r_seen = 1'b1;
          r_resp = axil.rresp;
          r_data = axil.rdata;
        end
        @(negedge tb.clk);
        waited++;
        if (aw_take) begin
          aw_pending = 1'b0;
          axil.awvalid = 1'b0;
        end
        if (w_take) begin
          w_pending = 1'b0;
          axil.wvalid = 1'b0;
        end
        if (ar_take) begin
          ar_pending = 1'b0;
          axil.arvalid = 1'b0;
        end
        if (b_seen) axil.bready = 1'b0;
        if (r_seen) axil.rready = 1'b0;
      end
      axil.awvalid = 1'b0;
      axil.wvalid = 1'b0;
      axil.arvalid = 1'b0;
      axil.bready = 1'b0;
      axil.rready = 1'b0;

      if (!b_seen) begin
        taken = (aw_pending || w_pending) ? "not taken" : "taken";
        fail($sformatf("write offered in the first reset cycle not answered after %0d cycles (%s)",
                       waited, taken));
      end else if (b_resp !== OKAY) begin
        fail($sformatf("write offered in the first reset cycle answered %b", b_resp));
      end
      if (!r_seen) begin
        taken = ar_pending ? "not taken" : "taken";
        fail($sformatf("read offered in the first reset cycle not answered after %0d cycles (%s)",
                       waited, taken));
      end else if (r_resp !== OKAY || r_data !== 32'd1) begin
        fail($sformatf("STATUS offered in the first reset cycle read %b 0x%08h", r_resp, r_data));
      end
      if (b_seen) begin
        void'(model_write(A_OVERHEAD, 5, 4'hF));
      end
      repeat (ready_after_reset + 2) @(negedge tb.clk);
      read_check(A_OVERHEAD);
    endtask

    // COUNTER READ BEHIND A COMMIT
    // A counter read whose address is taken while a queue commit runs starts
    // in the cycle the commit's BVALID rises, and BREADY comes later. The
    // 16-cycle bound runs from that first response cycle.
    task commit_then_counter(logic [15:0] read_addr, int bready_delay);
      logic [1:0] resp;
      logic [1:0] want;
      longint commit_handshake = -1;
      longint commit_valid_cycle = -1;
      int q = int'(m_queue_select);
      want = model_write(A_QUEUE_COMMIT, 0, 4'hF);
      latency_checking = 1'b0;
      fork
        begin
          axil.awvalid = 1'b1;
          axil.awaddr = A_QUEUE_COMMIT;
          axil.wvalid = 1'b1;
          axil.wdata = 0;
          axil.wstrb = 4'hF;
          axil.bready = 1'b0;
          while (!(axil.awready && axil.wready)) @(negedge tb.clk);
          commit_handshake = tb.cycle;
          @(negedge tb.clk);
          axil.awvalid = 1'b0;
          axil.wvalid = 1'b0;
          while (!axil.bvalid) @(negedge tb.clk);
          commit_valid_cycle = tb.cycle;
          repeat (bready_delay) @(negedge tb.clk);
          axil.bready = 1'b1;
          resp = axil.bresp;
          @(negedge tb.clk);
          axil.bready = 1'b0;
        end
        begin
          while (commit_handshake < 0) @(negedge tb.clk);
          @(negedge tb.clk);
          counter_read_check(read_addr);
        end
      join
      latency_checking = 1'b1;
      if (resp !== want) begin
        fail($sformatf("commit beside a counter read answered %b, expected %b", resp, want));
      end
      if (want == OKAY) begin
        check_queue_commit(q);
      end
      if (ar_cycle > commit_valid_cycle) begin
        fail("counter read address taken after the commit response, so it did not wait");
      end
      check_access_latency(read_addr, r_valid_cycle - max_cycle(ar_cycle, commit_valid_cycle));
      overlap_reads++;
    endtask

    int overlap_reads = 0;

    task test_commit_counter_overlap();
      int q = $urandom_range(0, NUM_QUEUES - 1);
      set_queue(q, MIN_INTERVAL, MIN_INTERVAL, 1, 1, 0, 0, 4);
      write_check(A_COUNTER_SELECT, $urandom_range(0, 3));
      write_check(A_QUEUE_SELECT, q);
      for (int i = 0; i < 8; i++) begin
        commit_then_counter(i % 2 == 0 ? A_COUNTER_LATE : A_COUNTER_BYTES_LO, 1 + i % 3);
      end
      $display("regs: %0d counter reads queued behind a commit with late BREADY", overlap_reads);
    endtask

    // COUNTER EVENTS
    // Events are driven at the falling edge and taken at the next rising
    // edge. Each is stamped with the cycle number before that edge, as are the
    // AXI4-Lite handshakes, so both can be compared.
    // 100 means every cycle but one in 14, the limit that the wire time sets
    // on departures and so on late events
    int dep_percent = 0;
    bit every_cycle = 1'b0;  // a departure and a late event in every cycle
    int late_percent = 0;
    int drop_percent = 0;
    int hot_queues[$];
    int hot_percent = 90;
    event_step_t event_plan[$];
    int drop_backlog[$];
    bit drop_offered = 1'b0;
    bit drop_taken = 1'b0;
    longint events_driven[3];
    longint drop_stalls = 0;

    count_point_t history[int][$];  // by kind * 2^16 + queue, running totals
    longint clear_after[int];  // clear windows by the same key
    longint clear_before[int];

    function int count_key(int kind, int q);
      return kind * 65536 + q;
    endfunction

    function logic [63:0] total_at(int kind, int q, longint cycle);
      int key = count_key(kind, q);
      if (!history.exists(key)) begin
        return '0;
      end
      for (int i = history[key].size() - 1; i >= 0; i--) begin
        if (history[key][i].cycle <= cycle) begin
          return history[key][i].total;
        end
      end
      return '0;
    endfunction

    function void count_event(int kind, int q, int amount);
      int key = count_key(kind, q);
      logic [63:0] total = total_at(kind, q, tb.cycle);
      history[key].push_back('{cycle: tb.cycle, total: total + 64'(amount)});
      events_driven[kind]++;
    endfunction

    function void record_clear(int q);
      for (int kind = 0; kind < 3; kind++) begin
        clear_after[count_key(kind, q)] = max_cycle(aw_cycle, w_cycle);
        clear_before[count_key(kind, q)] = b_cycle;
      end
    endfunction

    function longint max_cycle(longint a, longint b);
      return a > b ? a : b;
    endfunction

    function int random_event_queue();
      if (hot_queues.size() != 0 && $urandom_range(0, 99) < hot_percent) begin
        return hot_queues[$urandom_range(0, hot_queues.size() - 1)];
      end
      return $urandom_range(0, NUM_QUEUES - 1);
    endfunction

    function int random_wire();
      case ($urandom_range(0, 4))
        0: return WIRE_MIN;
        1: return WIRE_MAX;
        default: return $urandom_range(WIRE_MIN, WIRE_MAX);
      endcase
    endfunction

    // Departure and late events start once the block has taken its first
    // access after reset, which is after its init sweep.
    function bit events_allowed();
      return tb.rst_n && cfg.sys_ready && first_accept_cycle >= 0;
    endfunction

    task event_driver();
      forever begin
        @(negedge tb.clk);
        cnt.dep_valid  = 1'b0;
        cnt.late_valid = 1'b0;
        cnt.dep_queue  = queue_t'($urandom);
        cnt.dep_wire   = len_t'($urandom);
        cnt.late_queue = queue_t'($urandom);
        if (!tb.rst_n) begin
          drop_offered   = 1'b0;
          drop_taken     = 1'b0;
          cnt.drop_valid = 1'b0;
          drop_backlog.delete();
          event_plan.delete();
          continue;
        end

        // The drop offered at the last edge was taken if ready was high then
        if (drop_taken) begin
          void'(drop_backlog.pop_front());
        end

        if (events_allowed()) begin
          if (event_plan.size() != 0) begin
            event_step_t step = event_plan.pop_front();
            if (step.dep) begin
              cnt.dep_valid = 1'b1;
              cnt.dep_queue = queue_t'(step.dep_queue);
              cnt.dep_wire  = len_t'(step.dep_wire);
            end
            if (step.late) begin
              cnt.late_valid = 1'b1;
              cnt.late_queue = queue_t'(step.late_queue);
            end
            if (step.drop) begin
              drop_backlog.push_back(step.drop_queue);
            end
          end else begin
            if (every_cycle || (dep_percent >= 100 ? (tb.cycle % 14 != 0) :
                ($urandom_range(0, 99) < dep_percent))) begin
              cnt.dep_valid = 1'b1;
              cnt.dep_queue = queue_t'(random_event_queue());
              cnt.dep_wire  = len_t'(random_wire());
            end
            if (every_cycle || (late_percent >= 100 ? (tb.cycle % 14 != 7) :
                ($urandom_range(0, 99) < late_percent))) begin
              cnt.late_valid = 1'b1;
              cnt.late_queue = queue_t'(random_event_queue());
            end
          end
        end
        if (event_plan.size() == 0 && drop_backlog.size() < 2 &&
            $urandom_range(0, 99) < drop_percent) begin
          drop_backlog.push_back(random_event_queue());
        end
        if (cnt.dep_valid) begin
          count_event(KIND_BYTES, int'(cnt.dep_queue), int'(cnt.dep_wire));
        end
        if (cnt.late_valid) begin
          count_event(KIND_LATE, int'(cnt.late_queue), 1);
        end

        // A drop is offered until taken, and may be offered during the sweep
        drop_offered   = drop_backlog.size() != 0;
        cnt.drop_valid = drop_offered;
        cnt.drop_queue = drop_offered ? queue_t'(drop_backlog[0]) : queue_t'($urandom);
        drop_taken = drop_offered && cnt.drop_ready;
        if (drop_taken) begin
          count_event(KIND_DROPS, drop_backlog[0], 1);
        end else if (drop_offered) begin
          drop_stalls++;
        end
      end
    endtask

    task events_off();
      dep_percent  = 0;
      late_percent = 0;
      drop_percent = 0;
      while (event_plan.size() != 0 || drop_backlog.size() != 0) @(negedge tb.clk);
      repeat (6) @(negedge tb.clk);
    endtask

    task plan_step(int dep_queue = -1, int dep_wire = WIRE_MIN, int late_queue = -1,
                   int drop_queue = -1);
      event_plan.push_back('{dep: dep_queue >= 0, dep_queue: dep_queue, dep_wire: dep_wire,
                             late: late_queue >= 0, late_queue: late_queue,
                             drop: drop_queue >= 0, drop_queue: drop_queue});
    endtask

    // Sets a counter word directly, with no event of that queue in flight
    task preload(int kind, int q, logic [63:0] value);
      int key = count_key(kind, q);
      tb.preload_valid = 1'b1;
      tb.preload_kind  = kind;
      tb.preload_queue = q;
      tb.preload_value = value;
      @(negedge tb.clk);
      tb.preload_valid = 1'b0;
      history[key].delete();
      history[key].push_back('{cycle: tb.cycle - 1, total: value});
      clear_after.delete(key);
      clear_before.delete(key);
    endtask

    // COUNTER READS
    // The count read must include every event stamped at or before the
    // address handshake and none stamped after the data handshake. After a
    // clear, the cut lies between the later write handshake and the response.
    int window_checks = 0;
    int exact_checks = 0;
    int high_carries = 0;
    logic low_read_valid;
    logic [63:0] low_read_lower;
    logic [63:0] low_read_upper;
    logic [31:0] low_read_value;

    function void count_window(int kind, int q, longint first, longint last,
                               output logic [63:0] lower, output logic [63:0] upper);
      int key = count_key(kind, q);
      logic [63:0] cut_lower = '0;
      logic [63:0] cut_upper = '0;
      if (clear_after.exists(key)) begin
        cut_lower = total_at(kind, q, clear_after[key]);
        cut_upper = total_at(kind, q, clear_before[key]);
      end
      lower = total_at(kind, q, first) - cut_upper;
      upper = total_at(kind, q, last) - cut_lower;
    endfunction

    function bit in_window(logic [63:0] value, logic [63:0] lower, logic [63:0] upper, int width);
      logic [63:0] mask = width == 64 ? '1 : (64'd1 << width) - 1;
      return ((value - lower) & mask) <= ((upper - lower) & mask);
    endfunction

    task counter_read_check(logic [15:0] addr);
      logic [1:0] resp;
      logic [31:0] data;
      logic [63:0] lower;
      logic [63:0] upper;
      int q = int'(m_counter_select);
      int kind;
      axil_read(addr, resp, data);
      if (addr != A_COUNTER_BYTES_HI) begin
        check_access_latency(addr, r_valid_cycle - ar_cycle);
      end
      if (resp !== OKAY) begin
        fail($sformatf("counter read 0x%04h answered %b", addr, resp));
        return;
      end
      if (addr == A_COUNTER_BYTES_HI) begin
        if (data !== m_bytes_high) begin
          fail($sformatf("COUNTER_BYTES_HI 0x%08h, expected 0x%08h", data, m_bytes_high));
        end
        if (low_read_valid && !in_window({data, low_read_value}, low_read_lower, low_read_upper, 64))
        begin
          fail($sformatf(
               "bytes of queue %0d read as 0x%08h_%08h, outside 0x%016h to 0x%016h",
               q, data, low_read_value, low_read_lower, low_read_upper));
        end
        window_checks++;
        return;
      end
      kind = addr == A_COUNTER_BYTES_LO ? KIND_BYTES : addr == A_COUNTER_DROPS ? KIND_DROPS :
          KIND_LATE;
      count_window(kind, q, ar_cycle, r_cycle, lower, upper);
      if (!in_window(64'(data), lower, upper, 32)) begin
        fail($sformatf(
             "counter 0x%04h of queue %0d read %0d, outside %0d to %0d (low 32 bits)",
             addr, q, data, lower[31:0], upper[31:0]));
      end
      window_checks++;
      if (lower == upper) begin
        exact_checks++;
      end
      if (kind == KIND_BYTES) begin
        // The high word cannot be predicted from a range, so the one that goes
        // with the low word read is worked out from the window.
        low_read_valid = 1'b1;
        low_read_lower = lower;
        low_read_upper = upper;
        low_read_value = data;
        m_bytes_high = 32'((lower + ((64'(data) - lower) & 64'hFFFF_FFFF)) >> 32);
      end
    endtask

    // ACCESS LATENCY
    // Counted from the address handshake (the later handshake of a write) to
    // the first response cycle. Accesses in this bench never wait behind
    // another transaction, except in concurrent_pair, which skips the check.
    localparam longint COUNTER_ACCESS_BOUND = 16;
    bit latency_checking = 1'b1;
    longint worst_access_latency = 0;
    int latency_checks = 0;

    function void check_access_latency(logic [15:0] addr, longint latency);
      if (!latency_checking) begin
        return;
      end
      latency_checks++;
      if (latency > worst_access_latency) begin
        worst_access_latency = latency;
      end
      if (latency > COUNTER_ACCESS_BOUND) begin
        fail($sformatf("counter access 0x%04h answered after %0d cycles, bound %0d", addr,
                       latency, COUNTER_ACCESS_BOUND));
      end
    endfunction

    // Reads all three counters of one queue
    task read_counters(int q);
      write_check(A_COUNTER_SELECT, q);
      read_check(A_COUNTER_BYTES_LO);
      read_check(A_COUNTER_BYTES_HI);
      read_check(A_COUNTER_DROPS);
      read_check(A_COUNTER_LATE);
    endtask

    // COUNTER TESTS
    task test_counter_registers();
      int queues[] = '{0, 1, NUM_QUEUES - 1, NUM_QUEUES / 2};
      write_check(A_COUNTER_SELECT, NUM_QUEUES - 1);
      read_check(A_COUNTER_SELECT);
      write_check(A_COUNTER_SELECT, NUM_QUEUES);
      write_check(A_COUNTER_SELECT, 32'h0000_FFFF);
      write_check(A_COUNTER_SELECT, 32'h8000_0000 | NUM_QUEUES);
      read_check(A_COUNTER_SELECT);
      write_check(A_COUNTER_SELECT, 32'hABCD_0003);
      read_check(A_COUNTER_SELECT);
      read_check(A_COUNTER_CLEAR);
      foreach (queues[i]) begin
        read_counters(queues[i]);
      end
      foreach (queues[i]) begin
        write_check(A_COUNTER_SELECT, queues[i]);
        write_check(A_COUNTER_BYTES_LO, $urandom);
        write_check(A_COUNTER_BYTES_HI, $urandom);
        write_check(A_COUNTER_DROPS, $urandom);
        write_check(A_COUNTER_LATE, $urandom);
        write_check(A_COUNTER_CLEAR, $urandom);
        read_counters(queues[i]);
      end
    endtask

    // One counter of each kind on each queue, with nothing running during reads
    task test_counter_exact();
      int q = 3;
      int other = NUM_QUEUES - 2;
      for (int i = 0; i < 40; i++) begin
        int wire_bytes = random_wire();
        plan_step(i % 3 == 0 ? other : q, wire_bytes, i % 4 == 0 ? q : -1, i % 5 == 0 ? q : -1);
        repeat ($urandom_range(0, 3)) plan_step();
      end
      events_off();
      read_counters(q);
      read_counters(other);

      // Back-to-back hits on one queue, and hits two and three cycles apart
      repeat (12) plan_step(q, WIRE_MAX, q, q);
      repeat (6) begin
        plan_step(q, WIRE_MIN, q, q);
        plan_step(other, WIRE_MAX, other, other);
      end
      repeat (6) begin
        plan_step(q, 100, q, q);
        plan_step(other, 200, other, other);
        plan_step(5, 300, 5, 5);
      end
      events_off();
      read_counters(q);
      read_counters(other);
      read_counters(5);

      // One departure, one late event and one drop in the same cycle, on one
      // queue and on three queues
      plan_step(7, 1000, 7, 7);
      plan_step(7, 1000, 8, 9);
      plan_step(9, 1000, 7, 8);
      events_off();
      read_counters(7);
      read_counters(8);
      read_counters(9);
    endtask

    // Counters wrap modulo 2^64 and 2^32
    task test_counter_wrap();
      int q = 11;
      events_off();
      preload(KIND_BYTES, q, 64'hFFFF_FFFF_FFFF_C000);
      preload(KIND_DROPS, q, 64'(32'hFFFF_FFFE));
      preload(KIND_LATE, q, 64'(32'hFFFF_FFFF));
      read_counters(q);
      repeat (4) plan_step(q, WIRE_MAX, q, q);
      events_off();
      read_counters(q);
      preload(KIND_BYTES, q, 64'h0000_0001_FFFF_FFF0);
      plan_step(q, WIRE_MIN);
      events_off();
      read_counters(q);
    endtask

    // The high word goes with the low word read, while the count crosses 2^32
    task test_counter_high_word();
      int q = 12;
      int carries_before = high_carries;
      hot_queues = '{q};
      hot_percent = 100;
      for (int i = 0; i < 40; i++) begin
        events_off();
        preload(KIND_BYTES, q, 64'h0000_0004_0000_0000 - 64'($urandom_range(20_000, 120_000)));
        write_check(A_COUNTER_SELECT, q);
        dep_percent = 100;
        repeat ($urandom_range(0, 4)) @(negedge tb.clk);
        read_check(A_COUNTER_BYTES_LO);
        repeat ($urandom_range(0, 10)) @(negedge tb.clk);
        read_check(A_COUNTER_BYTES_HI);
        if (32'(total_at(KIND_BYTES, q, r_cycle) >> 32) != m_bytes_high) begin
          high_carries++;
        end
      end
      events_off();
      read_counters(q);
      if (high_carries == carries_before) begin
        fail("the byte count never crossed into the high word between the two reads");
      end
    endtask

    task test_counter_clear();
      int q = 13;
      int neighbour = 14;
      events_off();
      repeat (8) plan_step(q, WIRE_MAX, q, q);
      repeat (8) plan_step(neighbour, WIRE_MAX, neighbour, neighbour);
      events_off();
      write_check(A_COUNTER_SELECT, q);
      write_check(A_COUNTER_CLEAR, 0);
      read_counters(q);
      read_counters(neighbour);
      repeat (3) plan_step(q, 500, q, q);
      events_off();
      read_counters(q);

      // Clears and reads while the queue is hit every cycle
      hot_queues = '{q, neighbour};
      hot_percent = 100;
      dep_percent = 100;
      late_percent = 100;
      drop_percent = 100;
      for (int i = 0; i < 30; i++) begin
        write_check(A_COUNTER_SELECT, $urandom_range(0, 1) ? q : neighbour);
        write_check(A_COUNTER_CLEAR, 0);
        read_check(A_COUNTER_BYTES_LO);
        read_check(A_COUNTER_DROPS);
        read_check(A_COUNTER_LATE);
      end
      events_off();
      read_counters(q);
      read_counters(neighbour);
    endtask

    // An AXI4-Lite read offered in every cycle while events come in every cycle
    task test_counter_busy();
      logic [15:0] reads[] = '{
          A_COUNTER_BYTES_LO, A_COUNTER_BYTES_HI, A_COUNTER_DROPS, A_COUNTER_LATE
      };
      hot_queues = '{0, 1, 2, NUM_QUEUES - 1};
      hot_percent = 95;
      dep_percent = 100;
      late_percent = 100;
      drop_percent = 100;
      for (int i = 0; i < 200; i++) begin
        if (i % 8 == 0) begin
          write_check(A_COUNTER_SELECT, hot_queues[$urandom_range(0, hot_queues.size() - 1)]);
        end
        read_check(reads[$urandom_range(0, reads.size() - 1)]);
      end
      events_off();
      foreach (hot_queues[i]) read_counters(hot_queues[i]);
    endtask

    // A departure, a late event and a drop in every cycle, with reads and
    // clears of the busiest queues back to back and no response stall
    task test_counter_saturated();
      logic [15:0] accesses[] = '{
          A_COUNTER_BYTES_LO, A_COUNTER_BYTES_HI, A_COUNTER_DROPS, A_COUNTER_LATE,
          A_COUNTER_CLEAR
      };
      longint worst_before = worst_access_latency;
      int checks_before = latency_checks;
      longint start_cycle;
      longint events_before[3];
      worst_access_latency = 0;
      foreach (events_before[k]) events_before[k] = events_driven[k];
      hot_queues = '{4, 5, 6, NUM_QUEUES - 3};
      hot_percent = 90;
      every_cycle = 1'b1;
      drop_percent = 100;
      repeat (4) @(negedge tb.clk);
      start_cycle = tb.cycle;
      for (int i = 0; i < 600; i++) begin
        logic [15:0] addr;
        if (i % 6 == 0) begin
          write_check(A_COUNTER_SELECT, hot_queues[$urandom_range(0, hot_queues.size() - 1)]);
        end
        addr = accesses[$urandom_range(0, accesses.size() - 1)];
        if (addr == A_COUNTER_CLEAR) begin
          write_check(addr, $urandom);
        end else begin
          read_check(addr);
        end
      end
      $display("regs: saturated counters, %0d cycles, events %0d bytes, %0d drops, %0d late, worst access %0d cycles (bound %0d)",
               tb.cycle - start_cycle, events_driven[KIND_BYTES] - events_before[KIND_BYTES],
               events_driven[KIND_DROPS] - events_before[KIND_DROPS],
               events_driven[KIND_LATE] - events_before[KIND_LATE], worst_access_latency,
               COUNTER_ACCESS_BOUND);
      foreach (events_before[k]) begin
        if (events_driven[k] - events_before[k] < tb.cycle - start_cycle - 4) begin
          fail($sformatf("saturated counters: only %0d events of kind %0d in %0d cycles",
                         events_driven[k] - events_before[k], k, tb.cycle - start_cycle));
        end
      end
      if (latency_checks - checks_before < 400) begin
        fail($sformatf("saturated counters: %0d access latencies checked",
                       latency_checks - checks_before));
      end
      every_cycle = 1'b0;
      events_off();
      foreach (hot_queues[i]) read_counters(hot_queues[i]);
      if (worst_before > worst_access_latency) begin
        worst_access_latency = worst_before;
      end
    endtask

    // Reset while events and an access are in flight, with a counter read
    // offered in the first cycle after reset
    task test_counter_reset();
      logic [1:0] resp;
      logic [31:0] data;
      hot_queues = '{20, 21};
      hot_percent = 100;
      dep_percent = 100;
      late_percent = 100;
      drop_percent = 100;
      write_check(A_COUNTER_SELECT, 20);
      repeat (50) @(negedge tb.clk);
      fork
        begin
          fork
            begin
              logic [1:0] lost_resp;
              logic [31:0] lost_data;
              axil_read(A_COUNTER_LATE, lost_resp, lost_data);
            end
            repeat (2) @(negedge tb.clk);
          join_any
          disable fork;
        end
      join
      dep_percent  = 0;
      late_percent = 0;
      apply_reset(20);
      axil.arvalid = 1'b0;
      axil.rready  = 1'b0;
      drop_percent = 100;
      // The model is back at zero, so a drop taken before the sweep ends is an error
      read_check(A_COUNTER_DROPS);
      read_check(A_COUNTER_BYTES_LO);
      read_check(A_COUNTER_BYTES_HI);
      drop_percent = 0;
      events_off();
      read_counters(20);
      read_counters(21);
      read_counters(0);
    endtask

    task test_counters();
      test_counter_registers();
      test_counter_exact();
      test_counter_wrap();
      test_counter_high_word();
      test_counter_clear();
      test_counter_busy();
      test_counter_saturated();
      test_counter_reset();
      hot_queues = '{0, 1, 2, 3, NUM_QUEUES - 1};
      hot_percent = 80;
      $display("regs: counter events %0d bytes, %0d drops, %0d late, %0d drop stall cycles",
               events_driven[KIND_BYTES], events_driven[KIND_DROPS], events_driven[KIND_LATE],
               drop_stalls);
    endtask

    // MAIN
    task run();
      fork
        responders();
        ready_monitor();
        reset_ready_monitor();
        event_driver();
      join_none
      axil.awvalid = 1'b0;
      axil.awaddr = '0;
      axil.awprot = '0;
      axil.wvalid = 1'b0;
      axil.wdata = '0;
      axil.wstrb = '0;
      axil.bready = 1'b0;
      axil.arvalid = 1'b0;
      axil.araddr = '0;
      axil.arprot = '0;
      axil.rready = 1'b0;
      cfg.sys_ready = 1'b0;
      cfg.desc_commit_ready = 1'b0;
      cfg.queue_commit_ready = 1'b0;
      cfg.group_commit_ready = 1'b0;
      cfg.queue_status_valid = 1'b0;
      cfg.queue_status_pending = 1'b0;
      cfg.queue_status_gen = '0;
      cfg.group_status_valid = 1'b0;
      cfg.group_status_pending = 1'b0;
      cfg.group_status_gen = '0;
      cfg.desc_in_use = '0;
      cfg.reject_event = 1'b0;
      cfg.late_event = 1'b0;
      cfg.desc_init_done = 1'b0;
      cfg.qstate_init_done = 1'b0;
      cfg.group_init_done = 1'b0;
      m_desc_in_use = '0;

      $display("regs: %0d queues, %0d groups, %0d classes, %0d descriptors", NUM_QUEUES,
               NUM_GROUPS, NUM_CLASSES, NUM_DESCRIPTORS);
      @(negedge tb.clk);
      // sys_ready rises long before the shadow sweep ends
      apply_reset(20);
      test_first_access();
      test_reset_values();
      test_global_registers();
      test_errors();
      test_shadow();
      test_commits();
      test_irq();
      test_counters();
      dep_percent  = 30;
      late_percent = 10;
      drop_percent = 30;
      test_random(1500);
      events_off();
      test_reset_in_traffic();
      test_reset_offers();
      dep_percent  = 30;
      late_percent = 10;
      test_commit_counter_overlap();
      events_off();
      test_random(300);
      events_off();
      hot_queues.delete();
      for (int q = 0; q < 4; q++) read_counters(q);

      $display("regs: %0d reset cycles checked for readies", reset_cycles_checked);
      if (window_checks < 500 || exact_checks < 100) begin
        fail($sformatf("too few counter reads checked: %0d, %0d exact", window_checks,
                       exact_checks));
      end
      $display("regs: %0d counter reads checked, %0d exact, %0d high-word carries", window_checks,
               exact_checks, high_carries);
      $display("regs: %0d counter access latencies checked, worst %0d cycles (bound %0d)",
               latency_checks, worst_access_latency, COUNTER_ACCESS_BOUND);
      if (commits_checked < 20 || group_commits_checked < 10 || refusals_checked < 15) begin
        fail($sformatf(
             "too few commits checked: %0d queue, %0d group, %0d refused",
             commits_checked,
             group_commits_checked,
             refusals_checked
             ));
      end
      $display("regs: %0d queue commits, %0d group commits, %0d refusals checked, %0d cycles",
               commits_checked, group_commits_checked, refusals_checked, tb.cycle);
      $display("regs: %0d queue status reads, %0d group status reads", status_requests,
               group_status_requests);
      if (group_status_requests < 24) begin
        fail($sformatf("only %0d group status reads", group_status_requests));
      end
      if (errors != 0) begin
        $display("FAIL regs: %0d errors", errors);
        $fatal(1);
      end else begin
        $display("PASS regs");
        $finish;
      end
    endtask
  endclass

endpackage
