// AXI4-Lite register block with shadow contract configuration and commit.
module cbtm_regs
  import cbtm_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
           cbtm_axil_if.slave axil,
           cbtm_cfg_if.regs   cfg,
           cbtm_count_if.counters cnt,
    output logic              irq
);

  localparam int ADDR_W = 16;
  localparam int SELECT_W = 16;
  localparam int LIMIT_FIELD_W = 17;

  localparam logic [31:0] ID_VALUE = 32'h4342_0100;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  localparam int IRQ_LATE = 0;
  localparam int IRQ_REJECT = 1;
  localparam int IRQ_REFUSED = 2;
  localparam int IRQ_W = 3;

  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic [7:0][2:0] pause_map_t;

  typedef enum logic [4:0] {
    REG_ID,
    REG_NUM_QUEUES,
    REG_NUM_GROUPS,
    REG_NUM_CLASSES,
    REG_NUM_DESCRIPTORS,
    REG_STATUS,
    REG_OVERHEAD,
    REG_RELEASE_LEAD,
    REG_LOOKAHEAD,
    REG_PAUSE_MAP,
    REG_SHARED_LIMIT,
    REG_DESC_IN_USE,
    REG_IRQ_STATUS,
    REG_IRQ_ENABLE,
    REG_QUEUE_SELECT,
    REG_QUEUE_FIELD,
    REG_QUEUE_COMMIT,
    REG_QUEUE_STATUS,
    REG_GROUP_SELECT,
    REG_GROUP_FIELD,
    REG_GROUP_COMMIT,
    REG_GROUP_STATUS,
    REG_COUNTER_SELECT,
    REG_COUNTER_READ,
    REG_COUNTER_HIGH,
    REG_COUNTER_CLEAR,
    REG_UNMAPPED
  } reg_e;

  typedef enum logic [2:0] {
    ENG_IDLE,
    ENG_SHADOW,
    ENG_CONTRACT,
    ENG_HANDOFF,
    ENG_SETTLE,
    ENG_STATUS,
    ENG_COUNTER
  } engine_e;

  // The write response of a queue commit waits until the commit op has left
  // the queue state write path. An enqueue in the response cycle reaches the
  // activation lane two cycles later, past the last cycle in which the op
  // holds activations of its queue, so it is not delayed.
  localparam int COMMIT_SETTLE = CALC_LATENCY - 1;
  localparam int SETTLE_W = $clog2(COMMIT_SETTLE + 1);
  localparam logic [SETTLE_W-1:0] SETTLE_LAST = SETTLE_W'(COMMIT_SETTLE - 1);

  // ADDRESS DECODE
  // An address that is not word aligned names no register
  function automatic reg_e decode_reg(addr_t addr);
    case (addr)
      16'h0000: return REG_ID;
      16'h0004: return REG_NUM_QUEUES;
      16'h0008: return REG_NUM_GROUPS;
      16'h000C: return REG_NUM_CLASSES;
      16'h0010: return REG_NUM_DESCRIPTORS;
      16'h0020: return REG_STATUS;
      16'h0024: return REG_OVERHEAD;
      16'h0028: return REG_RELEASE_LEAD;
      16'h002C: return REG_LOOKAHEAD;
      16'h0030: return REG_PAUSE_MAP;
      16'h0034: return REG_SHARED_LIMIT;
      16'h0038: return REG_DESC_IN_USE;
      16'h0040: return REG_IRQ_STATUS;
      16'h0044: return REG_IRQ_ENABLE;
      16'h0100: return REG_QUEUE_SELECT;
      16'h0104, 16'h0108, 16'h010C, 16'h0110, 16'h0114, 16'h0118, 16'h011C: return REG_QUEUE_FIELD;
      16'h0120: return REG_QUEUE_COMMIT;
      16'h0124: return REG_QUEUE_STATUS;
      16'h0200: return REG_GROUP_SELECT;
      16'h0204, 16'h0208, 16'h020C, 16'h0210, 16'h0214, 16'h0218: return REG_GROUP_FIELD;
      16'h0220: return REG_GROUP_COMMIT;
      16'h0224: return REG_GROUP_STATUS;
      16'h0300: return REG_COUNTER_SELECT;
      16'h0304, 16'h030C, 16'h0310: return REG_COUNTER_READ;
      16'h0308: return REG_COUNTER_HIGH;
      16'h0314: return REG_COUNTER_CLEAR;
      default: return REG_UNMAPPED;
    endcase
  endfunction

  // PAUSE MAP
  function automatic pause_map_t pause_map_reset();
    pause_map_t result;
    for (int p = 0; p < 8; p++) begin
      result[p] = 3'(unsigned'(p * NUM_CLASSES / 8));
    end
    return result;
  endfunction

  function automatic logic pause_map_bad(logic [31:0] data);
    logic bad;
    bad = 1'b0;
    for (int p = 0; p < 8; p++) begin
      bad |= int'(data[3*p+:3]) >= NUM_CLASSES;
    end
    return bad;
  endfunction

  // AXI CHANNEL HOLDING
  logic         sweep_done;
  logic         counter_sweep_done;
  logic         accept;
  logic         aw_held;
  addr_t        aw_addr;
  logic         w_held;
  logic  [31:0] w_data;
  logic  [ 3:0] w_strb;
  logic         ar_held;
  addr_t        ar_addr;
  logic         bvalid;
  logic  [ 1:0] bresp;
  logic         rvalid;
  logic  [31:0] rdata;
  logic  [ 1:0] rresp;

  // rst_n is taken straight from the port because sys_ready and the sweep
  // flags still read 1 in the first cycle of a reset.
  assign accept = rst_n && cfg.sys_ready && sweep_done && counter_sweep_done;
  assign axil.awready = accept && !aw_held;
  assign axil.wready = accept && !w_held;
  assign axil.arready = accept && !ar_held;
  assign axil.bvalid = bvalid;
  assign axil.bresp = bresp;
  assign axil.rvalid = rvalid;
  assign axil.rdata = rdata;
  assign axil.rresp = rresp;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_held <= 1'b0;
      w_held  <= 1'b0;
      ar_held <= 1'b0;
    end else begin
      if (axil.awvalid && axil.awready) begin
        aw_held <= 1'b1;
      end else if (bvalid && axil.bready) begin
        aw_held <= 1'b0;
      end
      if (axil.wvalid && axil.wready) begin
        w_held <= 1'b1;
      end else if (bvalid && axil.bready) begin
        w_held <= 1'b0;
      end
      if (axil.arvalid && axil.arready) begin
        ar_held <= 1'b1;
      end else if (rvalid && axil.rready) begin
        ar_held <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (axil.awvalid && axil.awready) begin
      aw_addr <= axil.awaddr;
    end
    if (axil.wvalid && axil.wready) begin
      w_data <= axil.wdata;
      w_strb <= axil.wstrb;
    end
    if (axil.arvalid && axil.arready) begin
      ar_addr <= axil.araddr;
    end
  end

  // REQUEST SELECT
  // Reads and writes take turns when both wait.
  logic  write_waiting;
  logic  read_waiting;
  logic  prefer_read;
  logic  serve_write;
  logic  serve_read;
  addr_t request_addr;
  reg_e  request_reg;

  assign write_waiting = aw_held && w_held && !bvalid;
  assign read_waiting = ar_held && !rvalid;
  assign serve_write = write_waiting && !(read_waiting && prefer_read);
  assign serve_read = read_waiting && !serve_write;
  assign request_addr = serve_write ? aw_addr : ar_addr;
  assign request_reg = decode_reg(request_addr);

  engine_e state;
  logic    start_write;
  logic    start_read;
  logic    strobe_bad;

  assign start_write = (state == ENG_IDLE) && serve_write;
  assign start_read  = (state == ENG_IDLE) && serve_read;
  assign strobe_bad  = w_strb != 4'hF;

  // REGISTERS
  logic       [OVERHEAD_W-1:0] overhead;
  logic       [    LEAD_W-1:0] release_lead;
  logic       [    LEAD_W-1:0] lookahead;
  pause_map_t                  pause_map;
  count_t                      shared_limit;
  logic       [     IRQ_W-1:0] irq_status;
  logic       [     IRQ_W-1:0] irq_enable;
  queue_t                      queue_select;
  group_t                      group_select;
  queue_t                      counter_select;
  logic       [          31:0] bytes_high;

  assign cfg.global_cfg = '{
          overhead: overhead,
          release_lead: release_lead,
          lookahead: lookahead,
          pause_map: pause_map,
          shared_limit: shared_limit
      };

  // Range checks refuse the whole write
  logic value_bad;
  logic register_write;

  assign value_bad = ((request_reg == REG_PAUSE_MAP) && pause_map_bad(
      w_data
  )) || ((request_reg == REG_SHARED_LIMIT) && (int'(w_data[LIMIT_FIELD_W-1:0]) > NUM_DESCRIPTORS))
      || ((request_reg == REG_QUEUE_SELECT) && (int'(w_data[SELECT_W-1:0]) >= NUM_QUEUES)) ||
      ((request_reg == REG_GROUP_SELECT) && (int'(w_data[SELECT_W-1:0]) >= NUM_GROUPS)) ||
      ((request_reg == REG_COUNTER_SELECT) && (int'(w_data[SELECT_W-1:0]) >= NUM_QUEUES));
  assign register_write = start_write && !strobe_bad && !value_bad;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      overhead     <= '0;
      release_lead <= RELEASE_LEAD_RESET;
      lookahead    <= LOOKAHEAD_RESET;
      pause_map    <= pause_map_reset();
      shared_limit <= count_t'(NUM_DESCRIPTORS);
      irq_enable   <= '0;
      queue_select <= '0;
      group_select <= '0;
      counter_select <= '0;
    end else if (register_write) begin
      if (request_reg == REG_OVERHEAD) begin
        overhead <= w_data[OVERHEAD_W-1:0];
      end
      if (request_reg == REG_RELEASE_LEAD) begin
        release_lead <= w_data;
      end
      if (request_reg == REG_LOOKAHEAD) begin
        lookahead <= w_data;
      end
      if (request_reg == REG_PAUSE_MAP) begin
        pause_map <= pause_map_t'(w_data[23:0]);
      end
      if (request_reg == REG_SHARED_LIMIT) begin
        shared_limit <= count_t'(w_data[LIMIT_FIELD_W-1:0]);
      end
      if (request_reg == REG_IRQ_ENABLE) begin
        irq_enable <= w_data[IRQ_W-1:0];
      end
      if (request_reg == REG_QUEUE_SELECT) begin
        queue_select <= queue_t'(w_data[SELECT_W-1:0]);
      end
      if (request_reg == REG_GROUP_SELECT) begin
        group_select <= group_t'(w_data[SELECT_W-1:0]);
      end
      if (request_reg == REG_COUNTER_SELECT) begin
        counter_select <= queue_t'(w_data[SELECT_W-1:0]);
      end
    end
  end

  logic [31:0] register_value;

  always_comb begin
    case (request_reg)
      REG_ID: register_value = ID_VALUE;
      REG_NUM_QUEUES: register_value = unsigned'(NUM_QUEUES);
      REG_NUM_GROUPS: register_value = unsigned'(NUM_GROUPS);
      REG_NUM_CLASSES: register_value = unsigned'(NUM_CLASSES);
      REG_NUM_DESCRIPTORS: register_value = unsigned'(NUM_DESCRIPTORS);
      REG_STATUS: register_value = 32'(cfg.sys_ready);
      REG_OVERHEAD: register_value = 32'(overhead);
      REG_RELEASE_LEAD: register_value = release_lead;
      REG_LOOKAHEAD: register_value = lookahead;
      REG_PAUSE_MAP: register_value = 32'(pause_map);
      REG_SHARED_LIMIT: register_value = 32'(shared_limit);
      REG_DESC_IN_USE: register_value = 32'(cfg.desc_in_use);
      REG_IRQ_STATUS: register_value = 32'(irq_status);
      REG_IRQ_ENABLE: register_value = 32'(irq_enable);
      REG_QUEUE_SELECT: register_value = 32'(queue_select);
      REG_GROUP_SELECT: register_value = 32'(group_select);
      REG_COUNTER_SELECT: register_value = 32'(counter_select);
      REG_COUNTER_HIGH: register_value = bytes_high;
      REG_QUEUE_FIELD,
      REG_QUEUE_COMMIT,
      REG_QUEUE_STATUS,
      REG_GROUP_FIELD,
      REG_GROUP_COMMIT,
      REG_GROUP_STATUS,
      REG_COUNTER_READ,
      REG_COUNTER_CLEAR,
      REG_UNMAPPED:
      register_value = '0;
      default: register_value = '0;
    endcase
  end

  // ENGINE
  logic                     op_write;
  reg_e                     op_reg;
  logic              [ 2:0] op_offset;
  logic              [31:0] op_data;
  logic                     contract_start;
  logic                     contract_done;
  logic                     contract_refused;
  logic                     commit_refused;
  logic                     status_req;
  logic                     group_status_req;
  logic                     desc_commit_valid;
  logic                     queue_commit_valid;
  logic                     group_commit_valid;
  queue_cfg_t               commit_queue_cfg;
  group_cfg_t               commit_group_cfg;
  contract_derived_t        commit_derived;

  logic                     shadow_op;
  logic      [SETTLE_W-1:0] settle_count;

  assign shadow_op = request_reg inside {REG_QUEUE_FIELD, REG_QUEUE_COMMIT, REG_GROUP_FIELD,
                                         REG_GROUP_COMMIT};

  // SHADOW CONFIGURATION
  logic              queue_read;
  logic              group_read;
  queue_cfg_t        queue_entry;
  group_cfg_t        group_entry;
  logic       [31:0] queue_field;
  logic       [31:0] group_field;

  assign queue_read = (start_write && !strobe_bad &&
                       (request_reg inside {REG_QUEUE_FIELD, REG_QUEUE_COMMIT})) ||
      (start_read && (request_reg == REG_QUEUE_FIELD));
  assign group_read = (start_write && !strobe_bad &&
                       (request_reg inside {REG_GROUP_FIELD, REG_GROUP_COMMIT})) ||
      (start_read && (request_reg == REG_GROUP_FIELD));

  cbtm_regs_shadow u_shadow (
      .clk         (clk),
      .rst_n       (rst_n),
      .queue_select(queue_select),
      .group_select(group_select),
      .queue_read  (queue_read),
      .group_read  (group_read),
      .queue_write (state == ENG_SHADOW && op_write && op_reg == REG_QUEUE_FIELD),
      .group_write (state == ENG_SHADOW && op_write && op_reg == REG_GROUP_FIELD),
      .field_offset(op_offset),
      .field_data  (op_data),
      .sweep_done  (sweep_done),
      .queue_entry (queue_entry),
      .group_entry (group_entry),
      .queue_field (queue_field),
      .group_field (group_field)
  );

  assign contract_start = (state == ENG_SHADOW) &&
      (op_reg inside {REG_QUEUE_COMMIT, REG_GROUP_COMMIT});

  cbtm_regs_contract u_contract (
      .clk(clk),
      .rst_n(rst_n),
      .start(contract_start),
      .check_queue_fields(op_reg == REG_QUEUE_COMMIT),
      .sustain(op_reg == REG_QUEUE_COMMIT ? queue_entry.sustain : group_entry.sustain),
      .peak(op_reg == REG_QUEUE_COMMIT ? queue_entry.peak : group_entry.peak),
      .burst(op_reg == REG_QUEUE_COMMIT ? queue_entry.burst : group_entry.burst),
      .cls(queue_entry.cls),
      .group(queue_entry.group),
      .limit(queue_entry.limit),
      .done(contract_done),
      .refused(contract_refused),
      .derived(commit_derived)
  );

  // COUNTERS
  logic        counter_start;
  logic        counter_done;
  logic [31:0] counter_data;

  assign counter_start = (start_write && !strobe_bad && (request_reg == REG_COUNTER_CLEAR)) ||
      (start_read && (request_reg == REG_COUNTER_READ));

  cbtm_regs_counters u_counters (
      .clk          (clk),
      .rst_n        (rst_n),
      .cnt          (cnt),
      .sweep_done   (counter_sweep_done),
      .access_start (counter_start),
      .access_offset(request_addr[4:2]),
      .access_queue (counter_select),
      .access_done  (counter_done),
      .access_data  (counter_data),
      .bytes_high   (bytes_high)
  );

  // Next valid of each commit hand-off once this cycle's handshakes are taken
  logic desc_commit_next;
  logic queue_commit_next;
  logic group_commit_next;

  assign desc_commit_next = desc_commit_valid && !cfg.desc_commit_ready;
  assign queue_commit_next = queue_commit_valid && !cfg.queue_commit_ready;
  assign group_commit_next = group_commit_valid && !cfg.group_commit_ready;

  assign commit_refused = (state == ENG_CONTRACT) && contract_done && contract_refused;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state              <= ENG_IDLE;
      prefer_read        <= 1'b0;
      bvalid             <= 1'b0;
      bresp              <= RESP_OKAY;
      rvalid             <= 1'b0;
      rresp              <= RESP_OKAY;
      rdata              <= '0;
      status_req         <= 1'b0;
      group_status_req   <= 1'b0;
      desc_commit_valid  <= 1'b0;
      queue_commit_valid <= 1'b0;
      group_commit_valid <= 1'b0;
    end else begin
      status_req <= 1'b0;
      group_status_req <= 1'b0;

      if (bvalid && axil.bready) begin
        bvalid <= 1'b0;
      end
      if (rvalid && axil.rready) begin
        rvalid <= 1'b0;
      end

      case (state)
        ENG_IDLE: begin
          if (start_write) begin
            prefer_read <= 1'b1;
            if (strobe_bad || request_reg == REG_UNMAPPED) begin
              bvalid <= 1'b1;
              bresp  <= RESP_SLVERR;
            end else if (shadow_op) begin
              state <= ENG_SHADOW;
            end else if (request_reg == REG_COUNTER_CLEAR) begin
              state <= ENG_COUNTER;
            end else begin
              bvalid <= 1'b1;
              bresp  <= value_bad ? RESP_SLVERR : RESP_OKAY;
            end
          end else if (start_read) begin
            prefer_read <= 1'b0;
            if (request_reg inside {REG_QUEUE_FIELD, REG_GROUP_FIELD}) begin
              state <= ENG_SHADOW;
            end else if (request_reg == REG_QUEUE_STATUS) begin
              state      <= ENG_STATUS;
              status_req <= 1'b1;
            end else if (request_reg == REG_GROUP_STATUS) begin
              state            <= ENG_STATUS;
              group_status_req <= 1'b1;
            end else if (request_reg == REG_COUNTER_READ) begin
              state <= ENG_COUNTER;
            end else begin
              rvalid <= 1'b1;
              rresp  <= request_reg == REG_UNMAPPED ? RESP_SLVERR : RESP_OKAY;
              rdata  <= register_value;
            end
          end
        end

        ENG_SHADOW: begin
          if (op_reg inside {REG_QUEUE_COMMIT, REG_GROUP_COMMIT}) begin
            state <= ENG_CONTRACT;
          end else begin
            state <= ENG_IDLE;
            if (op_write) begin
              bvalid <= 1'b1;
              bresp  <= RESP_OKAY;
            end else begin
              rvalid <= 1'b1;
              rresp  <= RESP_OKAY;
              rdata  <= op_reg == REG_QUEUE_FIELD ? queue_field : group_field;
            end
          end
        end

        ENG_CONTRACT: begin
          if (contract_done) begin
            if (contract_refused) begin
              state  <= ENG_IDLE;
              bvalid <= 1'b1;
              bresp  <= RESP_SLVERR;
            end else begin
              state <= ENG_HANDOFF;
              if (op_reg == REG_QUEUE_COMMIT) begin
                desc_commit_valid  <= 1'b1;
                queue_commit_valid <= 1'b1;
              end else begin
                group_commit_valid <= 1'b1;
              end
            end
          end
        end

        ENG_HANDOFF: begin
          desc_commit_valid  <= desc_commit_next;
          queue_commit_valid <= queue_commit_next;
          group_commit_valid <= group_commit_next;
          if (!desc_commit_next && !queue_commit_next && !group_commit_next) begin
            if (op_reg == REG_QUEUE_COMMIT) begin
              state <= ENG_SETTLE;
            end else begin
              state  <= ENG_IDLE;
              bvalid <= 1'b1;
              bresp  <= RESP_OKAY;
            end
          end
        end

        ENG_SETTLE: begin
          if (settle_count == SETTLE_LAST) begin
            state  <= ENG_IDLE;
            bvalid <= 1'b1;
            bresp  <= RESP_OKAY;
          end
        end

        ENG_STATUS: begin
          if (op_reg == REG_GROUP_STATUS) begin
            if (cfg.group_status_valid) begin
              state  <= ENG_IDLE;
              rvalid <= 1'b1;
              rresp  <= RESP_OKAY;
              rdata  <= {16'd0, cfg.group_status_gen, 7'd0, cfg.group_status_pending};
            end
          end else if (cfg.queue_status_valid) begin
            state  <= ENG_IDLE;
            rvalid <= 1'b1;
            rresp  <= RESP_OKAY;
            rdata  <= {16'd0, cfg.queue_status_gen, 7'd0, cfg.queue_status_pending};
          end
        end

        ENG_COUNTER: begin
          if (counter_done) begin
            state <= ENG_IDLE;
            if (op_write) begin
              bvalid <= 1'b1;
              bresp  <= RESP_OKAY;
            end else begin
              rvalid <= 1'b1;
              rresp  <= RESP_OKAY;
              rdata  <= counter_data;
            end
          end
        end

        default: state <= ENG_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (start_write || start_read) begin
      op_write <= start_write;
      op_reg <= request_reg;
      op_offset <= request_addr[4:2];
      op_data <= w_data;
    end
    if (contract_start) begin
      commit_queue_cfg <= queue_entry;
      commit_group_cfg <= group_entry;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      settle_count <= '0;
    end else if (state == ENG_SETTLE) begin
      settle_count <= settle_count + 1'b1;
    end else begin
      settle_count <= '0;
    end
  end

  // COMMIT HAND-OFF
  assign cfg.desc_commit_valid = desc_commit_valid;
  assign cfg.desc_commit = '{
          queue: queue_select,
          enable: commit_queue_cfg.enable,
          limit: commit_queue_cfg.limit
      };
  assign cfg.queue_commit_valid = queue_commit_valid;
  assign cfg.queue_commit = '{
          queue: queue_select,
          cfg: commit_queue_cfg,
          derived: commit_derived
      };
  assign cfg.group_commit_valid = group_commit_valid;
  assign cfg.group_commit = '{
          group: group_select,
          cfg: commit_group_cfg,
          derived: commit_derived
      };

  // STATUS READS
  assign cfg.queue_status_req = status_req;
  assign cfg.queue_status_queue = queue_select;
  assign cfg.group_status_req = group_status_req;
  assign cfg.group_status_group = group_select;

  // INTERRUPT
  logic [IRQ_W-1:0] irq_set;
  logic [IRQ_W-1:0] irq_clear;

  assign irq_set[IRQ_LATE] = cfg.late_event;
  assign irq_set[IRQ_REJECT] = cfg.reject_event;
  assign irq_set[IRQ_REFUSED] = commit_refused;
  assign irq_clear = (start_write && !strobe_bad && request_reg == REG_IRQ_STATUS) ?
      w_data[IRQ_W-1:0] : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_status <= '0;
      irq        <= 1'b0;
    end else begin
      irq_status <= (irq_status & ~irq_clear) | irq_set;
      irq        <= |(irq_status & irq_enable);
    end
  end

endmodule
