
module cbtm_tb #(
    parameter logic [47:0] NOW_AT_RESET = '0
);

  // BUILD
`ifdef CBTM_REDUCED
  localparam int NQ = 256;
  localparam int NG = 64;
  localparam int NC = 4;
  localparam int ND = 4096;
  localparam string BUILD_NAME = "reduced";
`else
  localparam int NQ = 8192;
  localparam int NG = 512;
  localparam int NC = 8;
  localparam int ND = 65536;
  localparam string BUILD_NAME = "default";
`endif

  localparam longint unsigned TICKS_PER_CYCLE = 5000;
  localparam longint unsigned TIME_MASK = 64'hFFFF_FFFF_FFFF;
  localparam longint unsigned RATE_FASTEST = 64'd64 << 16;
  localparam longint unsigned RATE_SLOWEST = 64'd12800000 << 16;
  localparam int PAUSE_REACTION = 16;
  localparam longint unsigned ARRIVAL_OFFSET = 95000;
  localparam longint unsigned MAX_WIRE_TICKS = 64 * 9236;

  // MODEL
  import "DPI-C" function void cbtm_model_init(
    int num_queues,
    int num_groups,
    int num_classes,
    int num_descriptors,
    longint unsigned now_at_reset
  );
  import "DPI-C" function longint unsigned cbtm_model_now(longint unsigned cycle);
  import "DPI-C" function void cbtm_model_set_global(
    int which,
    longint unsigned value,
    longint unsigned cycle
  );
  import "DPI-C" function int cbtm_model_queue_commit_refused(
    longint unsigned sustain,
    longint unsigned peak,
    int unsigned burst,
    int unsigned control,
    int unsigned limit
  );
  import "DPI-C" function int cbtm_model_group_commit_refused(
    longint unsigned sustain,
    longint unsigned peak,
    int unsigned burst
  );
  import "DPI-C" function void cbtm_model_commit_issued(longint unsigned cycle);
  import "DPI-C" function int cbtm_model_queue_gen(int queue_number);
  import "DPI-C" function longint unsigned cbtm_model_queue_eligible(int queue_number);
  import "DPI-C" function longint unsigned cbtm_model_debt(longint unsigned sustain);
  import "DPI-C" function void cbtm_model_queue_commit(
    int queue_number,
    longint unsigned sustain,
    longint unsigned peak,
    int unsigned burst,
    int unsigned control,
    int unsigned limit,
    longint unsigned cycle
  );
  import "DPI-C" function void cbtm_model_group_commit(
    int group,
    longint unsigned sustain,
    longint unsigned peak,
    int unsigned burst,
    int enable,
    longint unsigned cycle
  );
  import "DPI-C" function void cbtm_model_cycle(
    longint unsigned cycle,
    int pause,
    int stop,
    int stalled
  );
  import "DPI-C" function void cbtm_model_enqueue(
    int unsigned queue_number,
    int unsigned length,
    int unsigned handle,
    longint unsigned cycle
  );
  import "DPI-C" function void cbtm_model_reject(
    longint unsigned tdata,
    longint unsigned cycle
  );
  import "DPI-C" function void cbtm_model_present(
    longint unsigned data_lo,
    longint unsigned data_hi,
    longint unsigned user_lo,
    longint unsigned user_hi,
    longint unsigned cycle
  );
  import "DPI-C" function void cbtm_model_departure(
    int queue_number,
    longint unsigned dep_time,
    longint unsigned cycle
  );
  import "DPI-C" function void cbtm_model_final(longint unsigned cycle);
  import "DPI-C" function longint unsigned cbtm_model_errors();
  import "DPI-C" function longint unsigned cbtm_model_departures();
  import "DPI-C" function longint unsigned cbtm_model_late();
  import "DPI-C" function longint unsigned cbtm_model_rejects(int reason);
  import "DPI-C" function longint unsigned cbtm_model_order_checks();
  import "DPI-C" function void cbtm_model_adm_clear();
  import "DPI-C" function void cbtm_model_adm_add(
    int count,
    int cls,
    longint unsigned sustain,
    longint unsigned peak,
    int unsigned burst,
    int wire_min,
    int wire_max
  );
  import "DPI-C" function int cbtm_model_adm_admitted();
  import "DPI-C" function int cbtm_model_adm_timely(int overhead);
  import "DPI-C" function longint unsigned cbtm_model_counter_expected(
    int queue_number,
    int which
  );
  import "DPI-C" function int cbtm_model_counter_check(
    int queue_number,
    int which,
    longint unsigned value,
    longint unsigned ar_cycle,
    longint unsigned r_cycle
  );
  import "DPI-C" function void cbtm_model_counter_clear(
    int queue_number,
    longint unsigned w_cycle,
    longint unsigned b_cycle
  );
  import "DPI-C" function longint unsigned cbtm_model_bound_errors();
  import "DPI-C" function longint unsigned cbtm_model_counter_checks();
  import "DPI-C" function longint unsigned cbtm_policer_checked();
  import "DPI-C" function longint unsigned cbtm_policer_violations();

  // CLOCK AND PORTS
  logic clk = 1'b0;
  always #1.5625 clk = ~clk;

  logic rst_n;
  logic s_axis_enq_tvalid;
  logic s_axis_enq_tready;
  logic [63:0] s_axis_enq_tdata;
  logic m_axis_rej_tvalid;
  logic m_axis_rej_tready;
  logic [63:0] m_axis_rej_tdata;
  logic m_axis_disp_tvalid;
  logic m_axis_disp_tready;
  logic [127:0] m_axis_disp_tdata;
  logic [127:0] m_axis_disp_tuser;
  logic dep_valid;
  logic [15:0] dep_queue;
  logic [47:0] dep_time;
  logic [7:0] pfc_pause;
  logic global_stop;
  logic s_axil_awvalid;
  logic s_axil_awready;
  logic [15:0] s_axil_awaddr;
  logic [2:0] s_axil_awprot;
  logic s_axil_wvalid;
  logic s_axil_wready;
  logic [31:0] s_axil_wdata;
  logic [3:0] s_axil_wstrb;
  logic s_axil_bvalid;
  logic s_axil_bready;
  logic [1:0] s_axil_bresp;
  logic s_axil_arvalid;
  logic s_axil_arready;
  logic [15:0] s_axil_araddr;
  logic [2:0] s_axil_arprot;
  logic s_axil_rvalid;
  logic s_axil_rready;
  logic [31:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;
  logic irq;

  cbtm_top #(
      .NOW_AT_RESET(NOW_AT_RESET)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_axis_enq_tvalid (s_axis_enq_tvalid),
      .s_axis_enq_tready (s_axis_enq_tready),
      .s_axis_enq_tdata  (s_axis_enq_tdata),
      .m_axis_rej_tvalid (m_axis_rej_tvalid),
      .m_axis_rej_tready (m_axis_rej_tready),
      .m_axis_rej_tdata  (m_axis_rej_tdata),
      .m_axis_disp_tvalid(m_axis_disp_tvalid),
      .m_axis_disp_tready(m_axis_disp_tready),
      .m_axis_disp_tdata (m_axis_disp_tdata),
      .m_axis_disp_tuser (m_axis_disp_tuser),
      .dep_valid         (dep_valid),
      .dep_queue         (dep_queue),
      .dep_time          (dep_time),
      .pfc_pause         (pfc_pause),
      .global_stop       (global_stop),
      .s_axil_awvalid    (s_axil_awvalid),
      .s_axil_awready    (s_axil_awready),
      .s_axil_awaddr     (s_axil_awaddr),
      .s_axil_awprot     (s_axil_awprot),
      .s_axil_wvalid     (s_axil_wvalid),
      .s_axil_wready     (s_axil_wready),
      .s_axil_wdata      (s_axil_wdata),
      .s_axil_wstrb      (s_axil_wstrb),
      .s_axil_bvalid     (s_axil_bvalid),
      .s_axil_bready     (s_axil_bready),
      .s_axil_bresp      (s_axil_bresp),
      .s_axil_arvalid    (s_axil_arvalid),
      .s_axil_arready    (s_axil_arready),
      .s_axil_araddr     (s_axil_araddr),
      .s_axil_arprot     (s_axil_arprot),
      .s_axil_rvalid     (s_axil_rvalid),
      .s_axil_rready     (s_axil_rready),
      .s_axil_rdata      (s_axil_rdata),
      .s_axil_rresp      (s_axil_rresp),
      .irq               (irq)
  );

  // REGISTER MAP
  localparam logic [15:0] REG_ID = 16'h0000;
  localparam logic [15:0] REG_NUM_QUEUES = 16'h0004;
  localparam logic [15:0] REG_NUM_GROUPS = 16'h0008;
  localparam logic [15:0] REG_NUM_CLASSES = 16'h000C;
  localparam logic [15:0] REG_NUM_DESCRIPTORS = 16'h0010;
  localparam logic [15:0] REG_STATUS = 16'h0020;
  localparam logic [15:0] REG_OVERHEAD = 16'h0024;
  localparam logic [15:0] REG_RELEASE_LEAD = 16'h0028;
  localparam logic [15:0] REG_LOOKAHEAD = 16'h002C;
  localparam logic [15:0] REG_PAUSE_MAP = 16'h0030;
  localparam logic [15:0] REG_SHARED_LIMIT = 16'h0034;
  localparam logic [15:0] REG_DESC_IN_USE = 16'h0038;
  localparam logic [15:0] REG_IRQ_STATUS = 16'h0040;
  localparam logic [15:0] REG_IRQ_ENABLE = 16'h0044;
  localparam logic [15:0] REG_QUEUE_SELECT = 16'h0100;
  localparam logic [15:0] REG_QUEUE_SUSTAIN_LO = 16'h0104;
  localparam logic [15:0] REG_QUEUE_SUSTAIN_HI = 16'h0108;
  localparam logic [15:0] REG_QUEUE_PEAK_LO = 16'h010C;
  localparam logic [15:0] REG_QUEUE_PEAK_HI = 16'h0110;
  localparam logic [15:0] REG_QUEUE_BURST = 16'h0114;
  localparam logic [15:0] REG_QUEUE_CONTROL = 16'h0118;
  localparam logic [15:0] REG_QUEUE_LIMIT = 16'h011C;
  localparam logic [15:0] REG_QUEUE_COMMIT = 16'h0120;
  localparam logic [15:0] REG_QUEUE_STATUS = 16'h0124;
  localparam logic [15:0] REG_GROUP_SELECT = 16'h0200;
  localparam logic [15:0] REG_GROUP_SUSTAIN_LO = 16'h0204;
  localparam logic [15:0] REG_GROUP_SUSTAIN_HI = 16'h0208;
  localparam logic [15:0] REG_GROUP_PEAK_LO = 16'h020C;
  localparam logic [15:0] REG_GROUP_PEAK_HI = 16'h0210;
  localparam logic [15:0] REG_GROUP_BURST = 16'h0214;
  localparam logic [15:0] REG_GROUP_CONTROL = 16'h0218;
  localparam logic [15:0] REG_GROUP_COMMIT = 16'h0220;
  localparam logic [15:0] REG_COUNTER_SELECT = 16'h0300;
  localparam logic [15:0] REG_COUNTER_BYTES_LO = 16'h0304;
  localparam logic [15:0] REG_COUNTER_BYTES_HI = 16'h0308;
  localparam logic [15:0] REG_COUNTER_DROPS = 16'h030C;
  localparam logic [15:0] REG_COUNTER_LATE = 16'h0310;
  localparam logic [15:0] REG_COUNTER_CLEAR = 16'h0314;

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  // Global register selectors of the model
  localparam int MODEL_OVERHEAD = 0;
  localparam int MODEL_RELEASE_LEAD = 1;
  localparam int MODEL_LOOKAHEAD = 2;
  localparam int MODEL_SHARED_LIMIT = 3;
  localparam int MODEL_PAUSE_MAP = 4;

  // Write actions on the response
  localparam int ACT_NONE = 0;
  localparam int ACT_GLOBAL = 1;
  localparam int ACT_QUEUE_COMMIT = 2;
  localparam int ACT_GROUP_COMMIT = 3;
  localparam int ACT_COUNTER_SELECT = 4;
  localparam int ACT_COUNTER_CLEAR = 5;

  // Counter selectors of the model
  localparam int COUNT_BYTES = 0;
  localparam int COUNT_DROPS = 1;
  localparam int COUNT_LATE = 2;

  typedef struct {
    logic [15:0] addr;
    logic [31:0] data;
    logic [3:0] strb;
    logic [1:0] expect_resp;
    int action;
    int target;
    int which;
    longint unsigned sustain;
    longint unsigned peak;
    int unsigned burst;
    int unsigned control;
    int unsigned limit;
    longint unsigned issued;
  } write_t;

  typedef struct {
    int queue;
    int len;
    longint unsigned not_before;
  } desc_t;

  typedef struct {
    logic [15:0] addr;
    logic [31:0] data;
  } field_t;

  typedef struct {
    int queue;
    logic [47:0] time_a;
    longint unsigned cycle;
  } departure_t;

  typedef struct {
    int queue;
    longint unsigned cycle;
    longint signed time_a;  // absolute ticks, no wrap
    longint signed eligible;
    longint signed wire_free;
    int wire_bytes;
    int gen;
  } trace_t;

  // KNOBS
  int enq_idle_pct = 0;
  int rej_ready_pct = 100;
  int disp_ready_pct = 100;
  bit disp_hold_mode = 0;
  int disp_hold_cycles = 0;
  int watchdog_cycles = 200000;
  bit reset_takes = 0;  // handshakes at a resetting edge count as taken, and readies are checked
  longint unsigned max_cycles = 64'd50_000_000;

  // STATE
  string test_name;
  int unsigned seed;
  longint unsigned cycle = 0;
  bit started = 0;
  bit block_ready = 0;
  bit in_reset = 1;
  int reset_cycles = 0;
  int tb_errors = 0;
  int measure_failures = 0;

  desc_t enq_list[$];
  int outstanding[NQ];
  int in_list[NQ];
  bit queue_busy[NQ];
  int unsigned handle_next = 32'h1000_0000;
  longint unsigned total_sent = 0;
  longint unsigned total_departed = 0;
  longint unsigned total_rejected = 0;
  int out_of_range_outstanding = 0;
  longint unsigned last_progress = 0;

  // register mirrors
  longint unsigned cfg_sustain[NQ];
  int cfg_class[NQ];
  longint unsigned overhead_tb = 0;
  logic [23:0] pause_map_tb;
  longint unsigned lookahead_tb = 240000;

  // AXI4-Lite master state
  write_t wr_pending[$];
  write_t wr_issued[$];
  bit aw_done = 0;
  bit b_noted = 0;  // the write response in BVALID has been taken into the model
  bit w_done = 0;
  bit rd_busy = 0;
  bit rd_done = 0;
  bit ar_done = 0;
  logic [15:0] rd_addr;
  logic [31:0] rd_data;
  logic [1:0] rd_resp;
  longint unsigned rd_ar_cycle;
  longint unsigned rd_r_cycle;
  int counter_select_tb = 0;
  bit touched[NQ];
  bit refused_seen = 0;

  // stream monitors
  bit enq_hs;
  bit disp_prev_valid = 0;
  bit disp_prev_hs = 0;
  logic [127:0] disp_prev_data;
  logic [127:0] disp_prev_user;
  bit rej_prev_valid = 0;
  bit rej_prev_hs = 0;
  logic [63:0] rej_prev_data;
  int disp_valid_cycles = 0;
  int present_queue = -1;
  int present_class = 0;
  int present_len = 0;
  longint unsigned present_cycle = 0;
  logic [47:0] wire_end;
  bit wire_end_valid = 0;

  // departure reports, matched in order to the handshakes
  departure_t dep_expected[$];
  longint unsigned dep_delay_seen[2] = '{0, 0};
  int dep_delay_first = -1;

  // pause and stop
  longint unsigned pause_rise[8];
  logic [7:0] pause_prev = '0;
  longint unsigned stop_rise = 0;
  bit stop_prev = 0;

  // measurements
  longint unsigned last_present_cycle[NQ];
  longint unsigned last_hs_cycle[NQ];
  longint unsigned enq_cycle_of_queue[NQ];
  bit measure_on = 0;
  longint unsigned measure_start_cycle = 0;
  longint unsigned measure_hs = 0;
  longint unsigned measure_busy_ticks = 0;
  longint unsigned measure_first_a_abs = 0;
  longint unsigned measure_last_end_abs = 0;
  bit measure_any = 0;
  int latency_queue = -1;
  longint unsigned latency_start = 0;
  int latency_max = 0;
  int latency_samples = 0;
  int turn_queue = -1;
  int turn_samples[$];

  // per-command records for the directed cases
  int present_gen[NQ];
  logic [47:0] present_eligible;
  logic [47:0] present_due;
  bit traced[NQ];
  trace_t trace_log[$];

  // Printed trace of one queue (+TRACE_QUEUE, +TRACE_FROM and +TRACE_CYCLES),
  // or of every queue with +TRACE_ALL
  int trace_queue = -1;
  bit trace_all = 0;
  longint unsigned trace_from = 0;
  longint unsigned trace_cycles = 0;

  function automatic bit trace_on(int q);
    return (trace_all || q == trace_queue) && cycle >= trace_from && cycle < trace_from + trace_cycles;
  endfunction
  longint unsigned class_departures[8];
  logic [47:0] last_dep_time[NQ];
  longint unsigned dep_count[NQ];
  longint signed late_max[NQ];
  int group_gen_last[NG];
  int group_gen_changes[NG];
  longint unsigned group_gen_change_cycle[NG];
  bit group_gen_seen[NG];

  // first departure under a new queue generation
  bit switch_watch[NQ];
  int switch_old_gen[NQ];
  bit switch_fixed_valid[NQ];
  logic [47:0] switch_fixed_earliest[NQ];
  longint unsigned switch_gap[NQ];
  bit switch_gap_valid[NQ];
  logic [47:0] switch_gap_earliest[NQ];
  int switch_old_departures[NQ];
  bit switch_done[NQ];
  int switch_new_gen[NQ];
  logic [47:0] switch_dep_time[NQ];

  // stamp one cycle ahead at presentation, held by TREADY
  bit near_stamp_on = 0;
  bit near_stamp_now = 0;
  int near_stamp_reached = 0;
  int near_stamp_presented = 0;

  // entries formed more than 2^23 ticks ahead (wheel level 1)
  bit far_check_on = 0;
  bit far_next_queued[NQ];
  longint unsigned far_entries = 0;
  longint unsigned near_entries = 0;

  // per-queue rate measurement
  bit rate_on[NQ];
  longint unsigned rate_first_abs[NQ];
  longint unsigned rate_last_abs[NQ];
  longint unsigned rate_bytes[NQ];
  longint unsigned rate_count[NQ];
  int rate_last_wire[NQ];

  // COVERAGE
  covergroup cg_reject with function sample (int reason);
    coverpoint reason {bins reason[] = {[1 : 5]};}
  endgroup

  covergroup cg_dispatch with function sample (int cls, int len, int rate_kind);
    cp_class: coverpoint cls {bins cls[] = {[0 : NC - 1]};}
    cp_len: coverpoint len {
      bins shortest = {64};
      bins longest = {9216};
      bins between = {[65 : 9215]};
    }
    cp_rate: coverpoint rate_kind {
      bins lowest = {1};
      bins highest = {2};
    }
  endgroup

  covergroup cg_pause with function sample (int cls);
    coverpoint cls {bins cls[] = {[0 : NC - 1]};}
  endgroup

  covergroup cg_stall with function sample (int stream);
    coverpoint stream {
      bins enqueue = {0};
      bins reject = {1};
      bins dispatch = {2};
    }
  endgroup

  covergroup cg_commit with function sample (int pending);
    coverpoint pending {
      bins idle = {0};
      bins pending = {1};
    }
  endgroup

  cg_reject cov_reject = new;
  cg_dispatch cov_dispatch = new;
  cg_pause cov_pause = new;
  cg_stall cov_stall = new;
  cg_commit cov_commit = new;

  // HELPERS
  function automatic void tb_error(string msg);
    tb_errors++;
    if (tb_errors <= 50) $display("TB ERROR cycle %0d: %s", cycle, msg);
  endfunction

  function automatic longint signed time_diff(logic [47:0] x, logic [47:0] ref_time);
    logic [47:0] d = x - ref_time;
    if (d < 48'h0800_0000_0000) return longint'(d);
    return longint'(d) - (64'sd1 <<< 48);
  endfunction

  function automatic longint unsigned abs_of(logic [47:0] t);
    return longint'(cycle * TICKS_PER_CYCLE) + time_diff(t, 48'(cbtm_model_now(cycle)));
  endfunction

  function automatic longint unsigned interval_for_mbps(real mbps);
    real ticks = 64.0 * 200000.0 / mbps;
    longint unsigned raw = longint'(ticks * 65536.0);
    if (raw < RATE_FASTEST) raw = RATE_FASTEST;
    if (raw > RATE_SLOWEST) raw = RATE_SLOWEST;
    return raw;
  endfunction

  function automatic int rate_kind(int q);
    if (cfg_sustain[q] == RATE_SLOWEST) return 1;
    if (cfg_sustain[q] == RATE_FASTEST) return 2;
    return 0;
  endfunction

  function automatic int wire_of(int len);
    return len + 20 + int'(overhead_tb);
  endfunction

  // ENQUEUE DRIVER AND TRAFFIC LIST
  function automatic void push_desc(int q, int len, longint unsigned not_before = 0);
    desc_t d;
    d.queue = q;
    d.len = len;
    d.not_before = not_before;
    enq_list.push_back(d);
    if (q >= 0 && q < NQ) in_list[q]++;
  endfunction

  function automatic int outstanding_total();
    return int'(total_sent - total_departed - total_rejected);
  endfunction

  always @(negedge clk) begin
    if (!s_axis_enq_tvalid || enq_hs) begin
      s_axis_enq_tvalid <= 1'b0;
      if (enq_list.size() > 0 && enq_list[0].not_before <= cycle &&
          ($urandom_range(99) >= enq_idle_pct) &&
          !(enq_list[0].queue >= 0 && enq_list[0].queue < NQ && queue_busy[enq_list[0].queue])) begin
        desc_t d;
        d = enq_list.pop_front();
        if (d.queue >= 0 && d.queue < NQ) in_list[d.queue]--;
        s_axis_enq_tvalid <= 1'b1;
        s_axis_enq_tdata <= {handle_next, 16'(d.len), 16'(d.queue)};
        handle_next++;
      end
    end
  end

  // DISPATCH AND REJECT SINKS
  always @(negedge clk) begin
    if (disp_hold_mode) m_axis_disp_tready <= m_axis_disp_tvalid && (disp_valid_cycles >= disp_hold_cycles);
    else m_axis_disp_tready <= ($urandom_range(99) < disp_ready_pct);
    m_axis_rej_tready <= ($urandom_range(99) < rej_ready_pct);
  end

  // AXI4-LITE MASTER
  always @(negedge clk) begin
    s_axil_bready <= verify_bready();
    s_axil_rready <= 1'b1;
    if (wr_pending.size() > 0 && wr_issued.size() < 8) begin
      s_axil_awvalid <= !aw_done;
      s_axil_wvalid <= !w_done;
      s_axil_awaddr <= wr_pending[0].addr;
      s_axil_wdata <= wr_pending[0].data;
      s_axil_wstrb <= wr_pending[0].strb;
    end else begin
      s_axil_awvalid <= 1'b0;
      s_axil_wvalid <= 1'b0;
    end
    s_axil_arvalid <= rd_busy && !rd_done && !ar_done;
    s_axil_araddr <= rd_addr;
  end

  function automatic void write_response(write_t w, logic [1:0] resp);
    if (resp !== w.expect_resp)
      tb_error($sformatf("write %04x data %08x strb %x: response %0d, expected %0d", w.addr, w.data, w.strb,
                         resp, w.expect_resp));
    if (resp !== RESP_OKAY) begin
      if (w.action == ACT_QUEUE_COMMIT || w.action == ACT_GROUP_COMMIT) refused_seen = 1;
      return;
    end
    case (w.action)
      ACT_GLOBAL: begin
        cbtm_model_set_global(w.which, {32'd0, w.data}, cycle);
        if (w.which == MODEL_OVERHEAD) overhead_tb = {56'd0, w.data[7:0]};
        if (w.which == MODEL_PAUSE_MAP) pause_map_tb = w.data[23:0];
        if (w.which == MODEL_LOOKAHEAD) lookahead_tb = {32'd0, w.data};
      end
      ACT_QUEUE_COMMIT: begin
        cov_commit.sample(outstanding[w.target] > 0 ? 1 : 0);
        cbtm_model_commit_issued(w.issued);
        cbtm_model_queue_commit(w.target, w.sustain, w.peak, w.burst, w.control, w.limit, cycle);
        cfg_sustain[w.target] = w.sustain;
        cfg_class[w.target] = int'((w.control >> 4) & 7);
        queue_busy[w.target] = 0;
      end
      ACT_GROUP_COMMIT: begin
        cbtm_model_commit_issued(w.issued);
        cbtm_model_group_commit(w.target, w.sustain, w.peak, w.burst, int'(w.control & 1), cycle);
      end
      ACT_COUNTER_SELECT: counter_select_tb = int'(w.data[15:0]);
      ACT_COUNTER_CLEAR: cbtm_model_counter_clear(counter_select_tb, w.issued, cycle);
      default: ;
    endcase
  endfunction

  // MONITORS
  always @(posedge clk) begin
    bit progress;
    bit stalled;
    progress = 0;
    if (!rst_n) begin
      started = 0;
      block_ready = 0;
      reset_cycles++;
      if (reset_cycles > 2) begin
        if (m_axis_disp_tvalid === 1'b1) tb_error("dispatch TVALID during reset");
        if (m_axis_rej_tvalid === 1'b1) tb_error("reject TVALID during reset");
        if (dep_valid === 1'b1) tb_error("dep_valid during reset");
      end
      disp_prev_valid = 0;
      rej_prev_valid = 0;
      disp_valid_cycles = 0;
      present_queue = -1;
      wire_end_valid = 0;
      dep_expected.delete();
      b_noted = 0;
      if (reset_takes) verify_reset_cycle();
      else begin
        enq_hs = 0;
        aw_done = 0;
        w_done = 0;
        ar_done = 0;
        wr_issued.delete();
      end
    end else begin
      reset_cycles = 0;
      cycle = started ? cycle + 1 : 0;
      started = 1;
      in_reset = 0;
      if (!block_ready) begin
        if (s_axis_enq_tready || s_axil_awready || s_axil_wready || s_axil_arready) block_ready = 1;
        else begin
          if (m_axis_disp_tvalid) tb_error("dispatch TVALID during the init sweep");
          if (m_axis_rej_tvalid) tb_error("reject TVALID during the init sweep");
        end
      end

      stalled = m_axis_disp_tvalid && !m_axis_disp_tready;
      cbtm_model_cycle(cycle, int'(pfc_pause), int'(global_stop), int'(stalled));

      // pause and stop edges
      for (int p = 0; p < 8; p++) begin
        if (pfc_pause[p] && !pause_prev[p]) pause_rise[p] = cycle;
        if (pfc_pause[p]) cov_pause.sample(int'(pause_map_tb[3*p+:3]));
      end
      pause_prev = pfc_pause;
      if (global_stop && !stop_prev) stop_rise = cycle;
      stop_prev = global_stop;

      // backpressure coverage
      if (s_axis_enq_tvalid && !s_axis_enq_tready) cov_stall.sample(0);
      if (m_axis_rej_tvalid && !m_axis_rej_tready) cov_stall.sample(1);
      if (stalled) cov_stall.sample(2);

      // departures before enqueues, so a pop meets an empty queue first
      // dispatch stream
      if (disp_prev_valid && !disp_prev_hs) begin
        if (!m_axis_disp_tvalid) tb_error("dispatch TVALID dropped before the handshake");
        else if (m_axis_disp_tdata !== disp_prev_data || m_axis_disp_tuser !== disp_prev_user)
          tb_error("dispatch TDATA or TUSER changed before the handshake");
      end
      if (m_axis_disp_tvalid && !(disp_prev_valid && !disp_prev_hs)) new_presentation();
      if (m_axis_disp_tvalid) disp_valid_cycles++;
      if (m_axis_disp_tvalid && m_axis_disp_tready) begin
        dispatch_handshake();
        progress = 1;
        disp_valid_cycles = 0;
      end
      check_departure_report();
      disp_prev_valid = m_axis_disp_tvalid;
      disp_prev_hs = m_axis_disp_tvalid && m_axis_disp_tready;
      disp_prev_data = m_axis_disp_tdata;
      disp_prev_user = m_axis_disp_tuser;

      // enqueue stream
      enq_hs = s_axis_enq_tvalid && s_axis_enq_tready;
      if (enq_hs) begin
        int q;
        q = int'(s_axis_enq_tdata[15:0]);
        cbtm_model_enqueue({16'd0, s_axis_enq_tdata[15:0]}, {16'd0, s_axis_enq_tdata[31:16]},
                           s_axis_enq_tdata[63:32], cycle);
        total_sent++;
        if (q < NQ) begin
          outstanding[q]++;
          enq_cycle_of_queue[q] = cycle;
          touched[q] = 1;
        end else out_of_range_outstanding++;
        progress = 1;
        if (q == latency_queue) latency_start = cycle;
      end

      // reject stream
      if (rej_prev_valid && !rej_prev_hs) begin
        if (!m_axis_rej_tvalid) tb_error("reject TVALID dropped before the handshake");
        else if (m_axis_rej_tdata !== rej_prev_data) tb_error("reject TDATA changed before the handshake");
      end
      if (m_axis_rej_tvalid && m_axis_rej_tready) begin
        int q;
        q = int'(m_axis_rej_tdata[15:0]);
        cbtm_model_reject(m_axis_rej_tdata, cycle);
        cov_reject.sample(int'(m_axis_rej_tdata[23:16]));
        total_rejected++;
        if (q < NQ) outstanding[q]--;
        else out_of_range_outstanding--;
        progress = 1;
      end
      rej_prev_valid = m_axis_rej_tvalid;
      rej_prev_hs = m_axis_rej_tvalid && m_axis_rej_tready;
      rej_prev_data = m_axis_rej_tdata;

      // AXI4-Lite
      if (s_axil_awvalid && s_axil_awready) aw_done = 1;
      if (s_axil_wvalid && s_axil_wready) w_done = 1;
      // A write is in effect by the first cycle of its response, which comes
      // before the handshake when BREADY is held low.
      if (s_axil_bvalid && !b_noted) begin
        if (wr_issued.size() == 0) tb_error("write response without a write");
        else write_response(wr_issued[0], s_axil_bresp);
        b_noted = 1;
      end
      if (s_axil_bvalid && s_axil_bready) begin
        if (wr_issued.size() != 0) void'(wr_issued.pop_front());
        b_noted = 0;
      end
      if (aw_done && w_done) begin
        wr_pending[0].issued = cycle;
        wr_issued.push_back(wr_pending.pop_front());
        aw_done = 0;
        w_done = 0;
      end
      if (s_axil_arvalid && s_axil_arready) begin
        ar_done = 1;
        rd_ar_cycle = cycle;
      end
      if (s_axil_rvalid && s_axil_rready) begin
        if (!rd_busy || !ar_done) tb_error("read data without a read");
        rd_data = s_axil_rdata;
        rd_resp = s_axil_rresp;
        rd_r_cycle = cycle;
        rd_done = 1;
        ar_done = 0;
      end

      review_cycle();
      verify_cycle();

      // watchdog
      if (progress || outstanding_total() == 0) last_progress = cycle;
      if (cycle - last_progress > longint'(watchdog_cycles)) begin
        $display("TB ERROR cycle %0d: watchdog, no transfer for %0d cycles with %0d descriptors outstanding",
                 cycle, watchdog_cycles, outstanding_total());
        finish_test(1);
      end
      if (cycle > max_cycles) begin
        $display("TB ERROR cycle %0d: cycle limit reached", cycle);
        finish_test(1);
      end
    end
  end

  function automatic void new_presentation();
    int q = int'(m_axis_disp_tdata[63:48]);
    int cls = int'(m_axis_disp_tdata[67:64]);
    int len = int'(m_axis_disp_tdata[47:32]);
    cbtm_model_present(m_axis_disp_tdata[63:0], m_axis_disp_tdata[127:64], m_axis_disp_tuser[63:0],
                       m_axis_disp_tuser[127:64], cycle);
    present_queue = q;
    present_class = cls;
    present_len = len;
    present_cycle = cycle;
    present_eligible = m_axis_disp_tuser[47:0];
    present_due = m_axis_disp_tuser[95:48];
    if (trace_on(q))
      $display("TRACE cycle %0d present queue %0d class %0d E %012x D %012x stamp %012x now %012x", cycle, q, cls,
               m_axis_disp_tuser[47:0], m_axis_disp_tuser[95:48], m_axis_disp_tdata[127:80],
               48'(cbtm_model_now(cycle)));
    near_stamp_now = 0;
    if (near_stamp_on) begin
      longint signed lead = time_diff(m_axis_disp_tdata[127:80], 48'(cbtm_model_now(cycle)));
      if (lead > 0 && lead <= longint'(TICKS_PER_CYCLE)) begin
        near_stamp_now = 1;
        near_stamp_presented++;
      end
    end
    begin
      int g = int'(m_axis_disp_tuser[127:112]);
      int group_gen = int'(m_axis_disp_tuser[111:104]);
      if (g < NG) begin
        if (group_gen_seen[g] && group_gen != group_gen_last[g]) begin
          group_gen_changes[g]++;
          group_gen_change_cycle[g] = cycle;
        end
        group_gen_seen[g] = 1;
        group_gen_last[g] = group_gen;
      end
    end
    if (q < NQ) begin
      cov_dispatch.sample(cls, len, rate_kind(q));
      one_slot_presented(q, m_axis_disp_tuser[47:0]);
      if (q == turn_queue && last_hs_cycle[q] != 0 && outstanding[q] > 0)
        turn_samples.push_back(int'(cycle - last_hs_cycle[q]));
      if (q == latency_queue) begin
        int lat = int'(cycle - latency_start);
        latency_samples++;
        if (lat > latency_max) latency_max = lat;
      end
      last_present_cycle[q] = cycle;
      present_gen[q] = int'(m_axis_disp_tuser[103:96]);
      if (far_check_on && far_next_queued[q]) begin
        longint signed lead = time_diff(m_axis_disp_tuser[47:0], 48'(cbtm_model_now(last_hs_cycle[q] + 64)));
        if (lead > longint'(64'd1 << 23)) far_entries++;
        else begin
          near_entries++;
          if (near_entries <= 5)
            tb_error($sformatf("queue %0d: E %012x is only %0d ticks ahead 64 cycles after the previous handshake",
                               q, m_axis_disp_tuser[47:0], lead));
        end
      end
    end

    // pause and stop reaction
    for (int p = 0; p < 8; p++) begin
      if (pfc_pause[p] && int'(pause_map_tb[3*p+:3]) == cls && cycle >= pause_rise[p] + PAUSE_REACTION)
        tb_error($sformatf("queue %0d of class %0d presented %0d cycles after pause input %0d rose", q, cls,
                           cycle - pause_rise[p], p));
    end
    if (global_stop && cycle >= stop_rise + PAUSE_REACTION)
      tb_error($sformatf("queue %0d presented %0d cycles after global_stop rose", q, cycle - stop_rise));
    park_presented();
    review_presented();
    verify_presented();
    if (q < NQ) run_presented(q);
  endfunction

  function automatic void dispatch_handshake();
    int q = int'(m_axis_disp_tdata[63:48]);
    int len = int'(m_axis_disp_tdata[47:32]);
    logic [47:0] stamp = m_axis_disp_tdata[127:80];
    logic [47:0] now = 48'(cbtm_model_now(cycle));
    logic [47:0] dep_time = time_diff(stamp, now) >= 0 ? stamp : now;
    int w = wire_of(len);
    logic [47:0] wire_before = wire_end;
    bit wire_before_valid = wire_end_valid;
    departure_t d;
    d.queue = q;
    d.time_a = dep_time;
    d.cycle = cycle;
    dep_expected.push_back(d);
    if (wire_end_valid && time_diff(dep_time, wire_end) < 0)
      tb_error($sformatf("frame of queue %0d starts at %012x before the previous frame ends at %012x", q,
                         dep_time, wire_end));
    wire_end = dep_time + 48'(64 * w);
    wire_end_valid = 1;
    if (trace_on(q))
      $display("TRACE cycle %0d handshake queue %0d stamp %012x departs %012x", cycle, q, stamp, dep_time);
    cbtm_model_departure(q, {16'd0, dep_time}, cycle);
    park_departed(w, dep_time);
    review_departed(w, dep_time);
    verify_departed(w, dep_time);
    total_departed++;
    if (near_stamp_now) begin
      if (disp_valid_cycles < 11)
        tb_error($sformatf("queue %0d: stamp one cycle ahead, but TREADY was held for only %0d cycles", q,
                           disp_valid_cycles - 1));
      else near_stamp_reached++;
    end
    near_stamp_now = 0;
    if (q < NQ && switch_watch[q]) begin
      if (present_gen[q] == switch_old_gen[q]) begin
        if (switch_done[q]) tb_error($sformatf("queue %0d departs under generation %0d after generation %0d", q,
                                               switch_old_gen[q], switch_new_gen[q]));
        switch_old_departures[q]++;
        switch_gap_valid[q] = 1;
        switch_gap_earliest[q] = dep_time + 48'(switch_gap[q]);
      end else if (!switch_done[q]) begin
        switch_done[q] = 1;
        switch_new_gen[q] = present_gen[q];
        switch_dep_time[q] = dep_time;
        if (switch_fixed_valid[q] && time_diff(dep_time, switch_fixed_earliest[q]) < 0)
          tb_error($sformatf("queue %0d: first departure under generation %0d at %012x, before the debt clamp allows (%012x)",
                             q, present_gen[q], dep_time, switch_fixed_earliest[q]));
        if (switch_gap_valid[q] && time_diff(dep_time, switch_gap_earliest[q]) < 0)
          tb_error($sformatf("queue %0d: first departure under generation %0d at %012x, before the old peak interval allows (%012x)",
                             q, present_gen[q], dep_time, switch_gap_earliest[q]));
      end
    end
    if (present_class < 8) class_departures[present_class]++;
    if (q < NQ && traced[q]) begin
      trace_t t;
      t.queue = q;
      t.cycle = cycle;
      t.wire_free = wire_before_valid ? longint'(abs_of(wire_before)) : 0;
      t.time_a = longint'(abs_of(dep_time));
      t.eligible = longint'(abs_of(present_eligible));
      t.wire_bytes = w;
      t.gen = present_gen[q];
      trace_log.push_back(t);
    end
    if (q < NQ) begin
      longint signed lateness = time_diff(dep_time, present_eligible);
      if (dep_count[q] == 0 || lateness > late_max[q]) late_max[q] = lateness;
      dep_count[q]++;
      last_dep_time[q] = dep_time;
      far_next_queued[q] = outstanding[q] >= 2;
      outstanding[q]--;
      last_hs_cycle[q] = cycle;
      if (rate_on[q]) begin
        longint unsigned t = abs_of(dep_time);
        if (rate_count[q] == 0) rate_first_abs[q] = t;
        else rate_bytes[q] += longint'(rate_last_wire[q]);
        rate_last_abs[q] = t;
        rate_last_wire[q] = w;
        rate_count[q]++;
      end
    end
    if (measure_on) begin
      longint unsigned t = abs_of(dep_time);
      if (!measure_any) measure_first_a_abs = t;
      measure_any = 1;
      measure_hs++;
      measure_busy_ticks += longint'(64 * w);
      measure_last_end_abs = t + longint'(64 * w);
    end
  endfunction

  // The report of a handshake is accepted in the handshake cycle or in the
  // next one, and the delay seen is counted. Both delays in one run fail.
  function automatic void check_departure_report();
    while (dep_expected.size() > 0 && dep_expected[0].cycle + 1 < cycle) begin
      departure_t d = dep_expected.pop_front();
      tb_error($sformatf("no departure report for the handshake of queue %0d in cycle %0d", d.queue, d.cycle));
    end
    if (dep_valid) begin
      if (dep_expected.size() == 0)
        tb_error($sformatf("dep_valid without a dispatch handshake (queue %0d)", dep_queue));
      else begin
        departure_t d = dep_expected.pop_front();
        int delay = int'(cycle - d.cycle);
        dep_delay_seen[delay]++;
        if (int'(dep_queue) != d.queue || dep_time !== d.time_a)
          tb_error($sformatf("departure report queue %0d at %012x, handshake of cycle %0d was queue %0d at max(p, now) = %012x",
                             dep_queue, dep_time, d.cycle, d.queue, d.time_a));
        if (dep_delay_first < 0) dep_delay_first = delay;
        else if (delay != dep_delay_first)
          tb_error($sformatf("departure report %0d cycles after the handshake, the first one came after %0d",
                             delay, dep_delay_first));
      end
    end
  endfunction

  // TEST SUPPORT
  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_writes();
    while (wr_pending.size() > 0 || wr_issued.size() > 0) @(posedge clk);
  endtask

  function automatic logic [1:0] expect_write(logic [15:0] addr, logic [31:0] data, logic [3:0] strb);
    if (strb != 4'hF) return RESP_SLVERR;
    case (addr)
      REG_ID, REG_NUM_QUEUES, REG_NUM_GROUPS, REG_NUM_CLASSES, REG_NUM_DESCRIPTORS, REG_STATUS,
      REG_DESC_IN_USE, REG_QUEUE_STATUS, REG_OVERHEAD, REG_RELEASE_LEAD, REG_LOOKAHEAD, REG_IRQ_STATUS,
      REG_IRQ_ENABLE, REG_QUEUE_SUSTAIN_LO, REG_QUEUE_SUSTAIN_HI, REG_QUEUE_PEAK_LO, REG_QUEUE_PEAK_HI,
      REG_QUEUE_BURST, REG_QUEUE_CONTROL, REG_QUEUE_LIMIT, REG_GROUP_SUSTAIN_LO, REG_GROUP_SUSTAIN_HI,
      REG_GROUP_PEAK_LO, REG_GROUP_PEAK_HI, REG_GROUP_BURST, REG_GROUP_CONTROL:
      return RESP_OKAY;
      REG_PAUSE_MAP: begin
        for (int p = 0; p < 8; p++) if (int'(data[3*p+:3]) >= NC) return RESP_SLVERR;
        return RESP_OKAY;
      end
      REG_SHARED_LIMIT: return data > ND ? RESP_SLVERR : RESP_OKAY;
      REG_QUEUE_SELECT, REG_COUNTER_SELECT: return data >= NQ ? RESP_SLVERR : RESP_OKAY;
      REG_COUNTER_BYTES_LO, REG_COUNTER_BYTES_HI, REG_COUNTER_DROPS, REG_COUNTER_LATE, REG_COUNTER_CLEAR:
      return RESP_OKAY;
      REG_GROUP_SELECT: return data >= NG ? RESP_SLVERR : RESP_OKAY;
      default: return RESP_SLVERR;
    endcase
  endfunction

  function automatic void push_write(logic [15:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF);
    write_t w;
    w.addr = addr;
    w.data = data;
    w.strb = strb;
    w.expect_resp = expect_write(addr, data, strb);
    w.action = ACT_NONE;
    w.target = 0;
    w.which = 0;
    w.sustain = 0;
    w.peak = 0;
    w.burst = 0;
    w.control = 0;
    w.limit = 0;
    if (strb == 4'hF) begin
      case (addr)
        REG_OVERHEAD: begin
          w.action = ACT_GLOBAL;
          w.which = MODEL_OVERHEAD;
        end
        REG_RELEASE_LEAD: begin
          w.action = ACT_GLOBAL;
          w.which = MODEL_RELEASE_LEAD;
        end
        REG_LOOKAHEAD: begin
          w.action = ACT_GLOBAL;
          w.which = MODEL_LOOKAHEAD;
        end
        REG_SHARED_LIMIT: begin
          w.action = ACT_GLOBAL;
          w.which = MODEL_SHARED_LIMIT;
        end
        REG_PAUSE_MAP: begin
          w.action = ACT_GLOBAL;
          w.which = MODEL_PAUSE_MAP;
        end
        REG_COUNTER_SELECT: w.action = ACT_COUNTER_SELECT;
        REG_COUNTER_CLEAR: w.action = ACT_COUNTER_CLEAR;
        default: ;
      endcase
    end
    wr_pending.push_back(w);
  endfunction

  task automatic reg_write(logic [15:0] addr, logic [31:0] data);
    push_write(addr, data);
    wait_writes();
  endtask

  task automatic reg_read(logic [15:0] addr, output logic [31:0] data, output logic [1:0] resp);
    wait_writes();
    @(posedge clk);
    rd_addr = addr;
    rd_done = 0;
    rd_busy = 1;
    while (!rd_done) @(posedge clk);
    rd_busy = 0;
    data = rd_data;
    resp = rd_resp;
  endtask

  task automatic expect_read(logic [15:0] addr, logic [31:0] expected, string what);
    logic [31:0] data;
    logic [1:0] resp;
    reg_read(addr, data, resp);
    if (resp !== RESP_OKAY || data !== expected)
      tb_error($sformatf("%s: read %04x gave %08x resp %0d, expected %08x", what, addr, data, resp, expected));
  endtask

  // The enqueue driver holds back the queue while its commit is in flight, so
  // every descriptor meets one definite configuration.
  task automatic commit_queue(int q, longint unsigned sustain, longint unsigned peak, int unsigned burst, int cls,
                              int group, bit enable, int unsigned limit);
    write_t w;
    int unsigned control = {7'd0, 9'(group), 9'd0, 3'(cls), 3'd0, enable};
    field_t fields[$] = '{
        '{REG_QUEUE_SELECT, 32'(q)},
        '{REG_QUEUE_SUSTAIN_LO, sustain[31:0]},
        '{REG_QUEUE_SUSTAIN_HI, {24'd0, sustain[39:32]}},
        '{REG_QUEUE_PEAK_LO, peak[31:0]},
        '{REG_QUEUE_PEAK_HI, {24'd0, peak[39:32]}},
        '{REG_QUEUE_BURST, burst},
        '{REG_QUEUE_CONTROL, control},
        '{REG_QUEUE_LIMIT, limit}
    };
    queue_busy[q] = 1;
    while (s_axis_enq_tvalid && int'(s_axis_enq_tdata[15:0]) == q) @(posedge clk);
    foreach (fields[i]) push_write(fields[i].addr, fields[i].data);
    w.addr = REG_QUEUE_COMMIT;
    w.data = 32'd1;
    w.strb = 4'hF;
    w.expect_resp = cbtm_model_queue_commit_refused(sustain, peak, burst, control, limit) != 0 ?
        RESP_SLVERR : RESP_OKAY;
    w.action = ACT_QUEUE_COMMIT;
    w.target = q;
    w.which = 0;
    w.sustain = sustain;
    w.peak = peak;
    w.burst = burst;
    w.control = control;
    w.limit = limit;
    wr_pending.push_back(w);
    if (w.expect_resp != RESP_OKAY) queue_busy[q] = 0;
  endtask

  task automatic commit_group(int g, longint unsigned sustain, longint unsigned peak, int unsigned burst,
                              bit enable);
    write_t w;
    field_t fields[$] = '{
        '{REG_GROUP_SELECT, 32'(g)},
        '{REG_GROUP_SUSTAIN_LO, sustain[31:0]},
        '{REG_GROUP_SUSTAIN_HI, {24'd0, sustain[39:32]}},
        '{REG_GROUP_PEAK_LO, peak[31:0]},
        '{REG_GROUP_PEAK_HI, {24'd0, peak[39:32]}},
        '{REG_GROUP_BURST, burst},
        '{REG_GROUP_CONTROL, {31'd0, enable}}
    };
    foreach (fields[i]) push_write(fields[i].addr, fields[i].data);
    w.addr = REG_GROUP_COMMIT;
    w.data = 32'd1;
    w.strb = 4'hF;
    w.expect_resp = cbtm_model_group_commit_refused(sustain, peak, burst) != 0 ? RESP_SLVERR : RESP_OKAY;
    w.action = ACT_GROUP_COMMIT;
    w.target = g;
    w.which = 0;
    w.sustain = sustain;
    w.peak = peak;
    w.burst = burst;
    w.control = {31'd0, enable};
    w.limit = 0;
    wr_pending.push_back(w);
  endtask

  // Reset the block and the model, then wait for the init sweep to end.
  task automatic apply_reset(int cycles = 8, bit release_reset = 1);
    @(negedge clk);
    rst_n <= 1'b0;
    repeat (cycles) @(negedge clk);
    reset_bench();
    wr_pending.delete();
    if (release_reset) rst_n <= 1'b1;
  endtask

  // Model and bench state as after reset, with the requests the master has
  // queued left alone
  function automatic void reset_bench();
    refused_seen = 0;
    cbtm_model_init(NQ, NG, NC, ND, {16'd0, NOW_AT_RESET});
    for (int q = 0; q < NQ; q++) begin
      outstanding[q] = 0;
      queue_busy[q] = 0;
      cfg_sustain[q] = 0;
      cfg_class[q] = 0;
      last_hs_cycle[q] = 0;
      rate_on[q] = 0;
      dep_count[q] = 0;
      late_max[q] = 0;
      far_next_queued[q] = 0;
      present_gen[q] = 0;
      switch_watch[q] = 0;
      touched[q] = 0;
      traced[q] = 0;
    end
    trace_log.delete();
    counter_select_tb = 0;
    for (int g = 0; g < NG; g++) begin
      group_gen_seen[g] = 0;
      group_gen_changes[g] = 0;
      group_gen_last[g] = 0;
    end
    total_sent = 0;
    total_departed = 0;
    total_rejected = 0;
    out_of_range_outstanding = 0;
    overhead_tb = 0;
    lookahead_tb = 240000;
    for (int p = 0; p < 8; p++) pause_map_tb[3*p+:3] = 3'(p * NC / 8);
  endfunction

  task automatic wait_ready();
    logic [31:0] data;
    logic [1:0] resp;
    reg_read(REG_STATUS, data, resp);
    if (resp !== RESP_OKAY || data[0] !== 1'b1) tb_error($sformatf("STATUS %08x resp %0d after sweep", data, resp));
  endtask

  task automatic check_build();
    field_t fields[$] = '{
        '{REG_ID, 32'h4342_0100},
        '{REG_NUM_QUEUES, 32'(NQ)},
        '{REG_NUM_GROUPS, 32'(NG)},
        '{REG_NUM_CLASSES, 32'(NC)},
        '{REG_NUM_DESCRIPTORS, 32'(ND)}
    };
    foreach (fields[i]) expect_read(fields[i].addr, fields[i].data, "build register");
  endtask

  // Wait stop_at every accepted descriptor departed and every reject arrived.
  task automatic drain(int limit_cycles = 400000);
    longint unsigned start = cycle;
    while ((outstanding_total() > 0 || enq_list.size() > 0 || s_axis_enq_tvalid) &&
           cycle - start < longint'(limit_cycles))
      @(posedge clk);
    if (outstanding_total() > 0 || enq_list.size() > 0)
      tb_error($sformatf("drain: %0d descriptors outstanding after %0d cycles", outstanding_total(),
                         limit_cycles));
    wait_writes();
    wait_cycles(4);
  endtask

  // COUNTERS
  int counter_queues_read = 0;
  int counter_mismatches = 0;

  function automatic string counter_name(int which);
    case (which)
      COUNT_BYTES: return "bytes";
      COUNT_DROPS: return "drops";
      default: return "late";
    endcase
  endfunction

  // The byte counter is read low word first, and the read of the low word
  // decides which events the 64-bit value may hold.
  task automatic read_counter(int which, output longint unsigned value, output longint unsigned ar_cycle,
                              output longint unsigned r_cycle, output bit ok);
    logic [31:0] data, high;
    logic [1:0] resp, resp_high;
    logic [15:0] address = which == COUNT_BYTES ? REG_COUNTER_BYTES_LO :
        which == COUNT_DROPS ? REG_COUNTER_DROPS : REG_COUNTER_LATE;
    reg_read(address, data, resp);
    ar_cycle = rd_ar_cycle;
    r_cycle = rd_r_cycle;
    value = {32'd0, data};
    ok = resp === RESP_OKAY;
    if (which == COUNT_BYTES) begin
      reg_read(REG_COUNTER_BYTES_HI, high, resp_high);
      value = {high, data};
      ok = ok && resp_high === RESP_OKAY;
    end
  endtask

  // With exact set, the queue has been quiet for longer than the 64-cycle
  // window and must read the model's count. Otherwise the model's ordering
  // interval applies.
  task automatic check_counters(int q, bit exact, string what);
    reg_write(REG_COUNTER_SELECT, 32'(q));
    check_selected_counters(q, exact, what);
  endtask

  task automatic check_selected_counters(int q, bit exact, string what);
    for (int which = COUNT_BYTES; which <= COUNT_LATE; which++) begin
      longint unsigned value, ar_cycle, r_cycle;
      bit ok;
      read_counter(which, value, ar_cycle, r_cycle, ok);
      if (!ok) begin
        counter_mismatches++;
        tb_error($sformatf("%s: %s counter of queue %0d answered SLVERR", what, counter_name(which), q));
      end else if (exact) begin
        longint unsigned expected = cbtm_model_counter_expected(q, which);
        // An event close before a clear may be counted on either side of it,
        // and the model's interval decides those.
        if (value != expected && cbtm_model_counter_check(q, which, value, ar_cycle, r_cycle) == 0) begin
          counter_mismatches++;
          tb_error($sformatf("%s: %s counter of queue %0d reads %0d, model expects %0d", what, counter_name(which),
                             q, value, expected));
        end
      end else if (cbtm_model_counter_check(q, which, value, ar_cycle, r_cycle) == 0) begin
        counter_mismatches++;
        tb_error($sformatf("%s: %s counter of queue %0d reads %0d, outside the model's interval for a read in cycles %0d to %0d",
                           what, counter_name(which), q, value, ar_cycle, r_cycle));
      end
    end
  endtask

  // Every queue that saw an enqueue handshake, after a quiet spell. The scan
  // stops after 20 mismatches, which already fail the test.
  task automatic check_all_counters();
    int mismatches_before = counter_mismatches;
    wait_cycles(70);
    for (int q = 0; q < NQ && counter_mismatches - mismatches_before < 20; q++)
      if (touched[q]) begin
        check_counters(q, 1, "end of test");
        counter_queues_read++;
      end
    $display("SUMMARY counters: %0d queues read, %0d mismatches", counter_queues_read, counter_mismatches - mismatches_before);
  endtask

  // Compare the sticky interrupt bits with what the model and the bench saw.
  task automatic check_irq_status();
    logic [31:0] data;
    logic [1:0] resp;
    bit late = cbtm_model_late() > 0;
    bit rejected = total_rejected > 0;
    reg_read(REG_IRQ_STATUS, data, resp);
    if (resp !== RESP_OKAY) tb_error("IRQ_STATUS read failed");
    if (data[0] !== late) tb_error($sformatf("IRQ_STATUS.LATE %0d, model saw %0d late departures", data[0],
                                             cbtm_model_late()));
    if (data[1] !== rejected) tb_error($sformatf("IRQ_STATUS.REJECT %0d, %0d rejects seen", data[1],
                                                 total_rejected));
    if (data[2] !== refused_seen) tb_error($sformatf("IRQ_STATUS.COMMIT_REFUSED %0d, expected %0d", data[2],
                                                     refused_seen));
    reg_write(REG_IRQ_ENABLE, 32'h7);
    wait_cycles(2);
    if (irq !== (|data[2:0])) tb_error($sformatf("irq %0d with IRQ_STATUS %x enabled", irq, data[2:0]));
    reg_write(REG_IRQ_STATUS, 32'h7);
    wait_cycles(2);
    if (irq !== 1'b0) tb_error("irq stays high after IRQ_STATUS was cleared");
    reg_write(REG_IRQ_ENABLE, 32'h0);
  endtask

  function automatic int pick_len(int mode);
    int r = $urandom_range(99);
    case (mode)
      0: return 64;
      1: begin
        if (r < 20) return 64;
        if (r < 30) return 9216;
        return 64 + $urandom_range(9151);
      end
      2: return 64 + $urandom_range(1454);
      3: return 9216;
      default: return mode;
    endcase
  endfunction

  bit feed_stop = 0;

  // Keep queues first .. first + count - 1 at depth descriptors each.
  task automatic feed_backlog(int first, int count, int depth, int len_mode, longint unsigned stop_at);
    while (cycle < stop_at && !feed_stop) begin
      @(negedge clk);
      if (enq_list.size() < 4) begin
        for (int tries = 0; tries < 16; tries++) begin
          int q = first + $urandom_range(count - 1);
          if (!queue_busy[q] && outstanding[q] + in_list[q] < depth) begin
            push_desc(q, pick_len(len_mode));
            break;
          end
        end
      end
    end
  endtask

  function automatic void start_measure();
    measure_on = 1;
    measure_any = 0;
    measure_hs = 0;
    measure_busy_ticks = 0;
    measure_start_cycle = cycle;
  endfunction

  function automatic void report(string name, real value, string unit, string cmp, real target);
    bit ok = cmp == "<=" ? value <= target : value >= target;
    $display("MEASURE %s %0.4f %s target %s %0.4f %s", name, value, unit, cmp, target, ok ? "met" : "MISSED");
    if (!ok) measure_failures++;
  endfunction

  function automatic void stop_measure(string name, bit check_pps, bit check_util);
    real cycles = real'(cycle - measure_start_cycle);
    real span = real'(measure_last_end_abs - measure_first_a_abs);
    real pps = real'(measure_hs) / cycles * 320.0;
    real util = span > 0 ? 100.0 * real'(measure_busy_ticks) / span : 0.0;
    measure_on = 0;
    $display("MEASURE %s_departures %0d over %0d cycles", name, measure_hs, cycle - measure_start_cycle);
    if (check_pps) report({name, "_throughput"}, pps, "Mpps", ">=", 297.6);
    else $display("MEASURE %s_throughput %0.4f Mpps", name, pps);
    if (check_util) report({name, "_link_utilization"}, util, "%", ">=", 99.5);
    else $display("MEASURE %s_link_utilization %0.4f %%", name, util);
  endfunction

  task automatic finish_test(bit forced = 0);
    longint unsigned model_errors = cbtm_model_errors();
    int failures;
    if (!forced) cbtm_model_final(cycle);
    model_errors = cbtm_model_errors();
    failures = tb_errors + int'(model_errors) + measure_failures + (forced ? 1 : 0);
    $display("SUMMARY test %s build %s seed %0d cycles %0d sent %0d departed %0d rejected %0d late %0d", test_name,
             BUILD_NAME, seed, cycle, total_sent, total_departed, total_rejected, cbtm_model_late());
    $display("SUMMARY checks: order %0d, policer %0d departures, %0d violations; errors: bench %0d, model %0d, measurements missed %0d",
             cbtm_model_order_checks(), cbtm_policer_checked(), cbtm_policer_violations(), tb_errors, model_errors,
             measure_failures);
    $display("SUMMARY counter reads checked by the model %0d, entries beyond the 2 L bound %0d",
             cbtm_model_counter_checks(), cbtm_model_bound_errors());
    $display("SUMMARY departure reports: %0d in the handshake cycle, %0d one cycle later", dep_delay_seen[0],
             dep_delay_seen[1]);
    if (dep_expected.size() > 0) begin
      $display("TB ERROR %0d dispatch handshakes have no departure report", dep_expected.size());
      failures++;
    end
    if (cbtm_policer_checked() != total_departed) begin
      $display("TB ERROR the policer checked %0d of %0d departures", cbtm_policer_checked(), total_departed);
      failures++;
    end
    if (failures == 0) $display("PASS %s", test_name);
    else $display("FAIL %s (%0d failures)", test_name, failures);
    $finish;
  endtask

`include "cbtm_tb_park.svh"
`include "cbtm_tb_rate.svh"
`include "cbtm_tb_latency.svh"
`include "cbtm_tb_run.svh"
`include "cbtm_tb_run_plan.svh"
`include "cbtm_tb_review.svh"
`include "cbtm_tb_verify.svh"
`include "cbtm_tb_group.svh"
`include "cbtm_tb_tests.svh"

  // MAIN
  initial begin
    rst_n = 1'b0;
    s_axis_enq_tvalid = 1'b0;
    s_axis_enq_tdata = '0;
    m_axis_rej_tready = 1'b0;
    m_axis_disp_tready = 1'b0;
    pfc_pause = '0;
    global_stop = 1'b0;
    s_axil_awvalid = 1'b0;
    s_axil_awaddr = '0;
    s_axil_awprot = '0;
    s_axil_wvalid = 1'b0;
    s_axil_wdata = '0;
    s_axil_wstrb = '0;
    s_axil_bready = 1'b0;
    s_axil_arvalid = 1'b0;
    s_axil_araddr = '0;
    s_axil_arprot = '0;
    s_axil_rready = 1'b0;
    for (int p = 0; p < 8; p++) pause_rise[p] = 0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "top_smoke";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("TRACE_QUEUE=%d", trace_queue)) trace_queue = -1;
    if (!$value$plusargs("TRACE_FROM=%d", trace_from)) trace_from = 0;
    trace_all = $test$plusargs("TRACE_ALL");
    if (!$value$plusargs("TRACE_CYCLES=%d", trace_cycles)) trace_cycles = 200;
    void'($urandom(seed));
    $display("TEST %s build %s seed %0d NOW_AT_RESET %012x", test_name, BUILD_NAME, seed, NOW_AT_RESET);
    begin
      bit found;
      run_latency_test(test_name, found);
      if (!found) run_same_queue_test(test_name, found);
      if (!found) run_test(test_name);
    end
    finish_test();
  end

endmodule
