// AXI4-Lite slave rules and commit hand-off order of the register block.
module cbtm_regs_checker
  import cbtm_pkg::*;
#(
    parameter int ADDR_W = 16
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       sys_ready,
    input logic                       awvalid,
    input logic                       awready,
    input logic          [ADDR_W-1:0] awaddr,
    input logic                       wvalid,
    input logic                       wready,
    input logic          [      31:0] wdata,
    input logic          [       3:0] wstrb,
    input logic                       bvalid,
    input logic                       bready,
    input logic          [       1:0] bresp,
    input logic                       arvalid,
    input logic                       arready,
    input logic          [ADDR_W-1:0] araddr,
    input logic                       rvalid,
    input logic                       rready,
    input logic          [      31:0] rdata,
    input logic          [       1:0] rresp,
    input logic                       desc_commit_valid,
    input logic                       desc_commit_ready,
    input desc_commit_t               desc_commit,
    input logic                       queue_commit_valid,
    input logic                       queue_commit_ready,
    input queue_commit_t              queue_commit,
    input logic                       group_commit_valid,
    input logic                       group_commit_ready,
    input group_commit_t              group_commit,
    input logic                       queue_status_req,
    input logic                       queue_status_valid,
    input logic                       group_status_req,
    input logic                       group_status_valid,
    input logic                       late_event,
    input logic                       reject_event,
    input logic          [       2:0] irq_status,
    input logic          [       2:0] irq_enable,
    input logic                       irq,
    input logic                       counter_sweeping,
    input logic                       dep_valid,
    input logic                       late_valid,
    input logic                       drop_ready,
    input logic                       counter_start,
    input logic          [       2:0] counter_waiting,
    input logic                       counter_read_open,
    input logic          [       2:0] counter_results,
    input logic                       counter_done,
    input logic          [       2:0] bank_in_flight
);

  // CHANNEL RULES
  cbtm_handshake_checker #(
      .WIDTH(ADDR_W)
  ) u_aw_checker (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(awvalid),
      .ready(awready),
      .data (awaddr)
  );

  cbtm_handshake_checker #(
      .WIDTH(36)
  ) u_w_checker (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(wvalid),
      .ready(wready),
      .data ({wstrb, wdata})
  );

  cbtm_handshake_checker #(
      .WIDTH(2)
  ) u_b_checker (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(bvalid),
      .ready(bready),
      .data (bresp)
  );

  cbtm_handshake_checker #(
      .WIDTH(ADDR_W)
  ) u_ar_checker (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(arvalid),
      .ready(arready),
      .data (araddr)
  );

  cbtm_handshake_checker #(
      .WIDTH(34)
  ) u_r_checker (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(rvalid),
      .ready(rready),
      .data ({rresp, rdata})
  );

  cbtm_handshake_checker #(
      .WIDTH($bits(desc_commit_t))
  ) u_desc_commit_checker (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(desc_commit_valid),
      .ready(desc_commit_ready),
      .data (desc_commit)
  );

  cbtm_handshake_checker #(
      .WIDTH($bits(queue_commit_t))
  ) u_queue_commit_checker (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(queue_commit_valid),
      .ready(queue_commit_ready),
      .data (queue_commit)
  );

  cbtm_handshake_checker #(
      .WIDTH($bits(group_commit_t))
  ) u_group_commit_checker (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(group_commit_valid),
      .ready(group_commit_ready),
      .data (group_commit)
  );

  // READY ONLY AFTER INIT
  assert property (@(posedge clk) disable iff (!rst_n) !sys_ready |-> !awready && !wready && !arready)
  else $error("AXI4-Lite transfer accepted before the system is ready");

  // ONE RESPONSE PER REQUEST
  logic aw_open;
  logic w_open;
  logic ar_open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_open <= 1'b0;
      w_open  <= 1'b0;
      ar_open <= 1'b0;
    end else begin
      if (awvalid && awready) begin
        aw_open <= 1'b1;
      end else if (bvalid && bready) begin
        aw_open <= 1'b0;
      end
      if (wvalid && wready) begin
        w_open <= 1'b1;
      end else if (bvalid && bready) begin
        w_open <= 1'b0;
      end
      if (arvalid && arready) begin
        ar_open <= 1'b1;
      end else if (rvalid && rready) begin
        ar_open <= 1'b0;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) aw_open |-> !awready)
  else $error("second write address accepted before the write response");
  assert property (@(posedge clk) disable iff (!rst_n) w_open |-> !wready)
  else $error("second write data accepted before the write response");
  assert property (@(posedge clk) disable iff (!rst_n) ar_open |-> !arready)
  else $error("second read address accepted before the read response");
  assert property (@(posedge clk) disable iff (!rst_n) bvalid |-> aw_open && w_open)
  else $error("write response without a write address and data");
  assert property (@(posedge clk) disable iff (!rst_n) rvalid |-> ar_open)
  else $error("read response without a read address");
  assert property (@(posedge clk) disable iff (!rst_n) bvalid |-> bresp inside {2'b00, 2'b10})
  else $error("write response is neither OKAY nor SLVERR");
  assert property (@(posedge clk) disable iff (!rst_n) rvalid |-> rresp inside {2'b00, 2'b10})
  else $error("read response is neither OKAY nor SLVERR");
  assert property (@(posedge clk) disable iff (!rst_n) rvalid && rresp == 2'b10 |-> rdata == '0)
  else $error("read error returns data");

  // COMMIT HAND-OFF
  logic commit_waiting;

  assign commit_waiting = desc_commit_valid || queue_commit_valid || group_commit_valid;

  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      queue_commit_valid
  ) |-> $rose(
      desc_commit_valid
  ))
  else $error("queue commit handed out without its descriptor store half");
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      desc_commit_valid
  ) |-> $rose(
      queue_commit_valid
  ))
  else $error("descriptor store commit handed out without its queue state half");
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      desc_commit_valid
  ) || $rose(
      queue_commit_valid
  ) || $rose(
      group_commit_valid
  ) |-> !$past(
      commit_waiting
  ))
  else $error("commit handed out while a previous one is still waiting");
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      queue_commit_valid
  ) |-> !group_commit_valid)
  else $error("queue and group commits handed out together");
  assert property (@(posedge clk) disable iff (!rst_n) bvalid |-> !commit_waiting)
  else $error("write response before every commit half was accepted");

  // QUEUE COMMIT SETTLE
  localparam int SETTLE_SPAN = CALC_LATENCY;
  localparam int SETTLE_W = $clog2(SETTLE_SPAN + 1);
  localparam logic [SETTLE_W-1:0] SETTLE_FULL = SETTLE_W'(SETTLE_SPAN);
  localparam logic [SETTLE_W-1:0] SETTLE_LEAST = SETTLE_W'(SETTLE_SPAN - 1);

  logic [SETTLE_W-1:0] since_queue_commit;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_queue_commit <= SETTLE_FULL;
    end else if (queue_commit_valid && queue_commit_ready) begin
      since_queue_commit <= '0;
    end else if (since_queue_commit != SETTLE_FULL) begin
      since_queue_commit <= since_queue_commit + 1'b1;
    end
  end

  // An activation of the queue is held while the commit op is in flight
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      bvalid
  ) |-> since_queue_commit >= SETTLE_LEAST)
  else $error("queue commit answered while its op can still hold an enqueue");

  // QUEUE STATUS
  logic status_open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      status_open <= 1'b0;
    end else begin
      status_open <= (status_open || queue_status_req) && !queue_status_valid;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) queue_status_req |=> !queue_status_req)
  else $error("queue status request longer than one cycle");
  assert property (@(posedge clk) disable iff (!rst_n) queue_status_req |-> !status_open)
  else $error("queue status requested again before the answer");

  // GROUP STATUS
  logic group_status_open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      group_status_open <= 1'b0;
    end else begin
      group_status_open <= (group_status_open || group_status_req) && !group_status_valid;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) group_status_req |=> !group_status_req)
  else $error("group status request longer than one cycle");
  assert property (@(posedge clk) disable iff (!rst_n) group_status_req |-> !group_status_open)
  else $error("group status requested again before the answer");
  assert property (@(posedge clk) disable iff (!rst_n) !(group_status_req && queue_status_req))
  else $error("queue and group status requested together");

  // INTERRUPT
  // An event in the cycle of its own clear must leave the sticky bit set
  assert property (@(posedge clk) disable iff (!rst_n) late_event |=> irq_status[0])
  else $error("late departure event lost");
  assert property (@(posedge clk) disable iff (!rst_n) reject_event |=> irq_status[1])
  else $error("reject event lost");
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> irq == $past(
      |(irq_status & irq_enable)
  ))
  else $error("irq does not follow the enabled status bits");

  // COUNTERS
  // Departure and late events cannot be held, so none may come before the
  // counter RAMs are cleared.
  assert property (@(posedge clk) disable iff (!rst_n) counter_sweeping |-> !dep_valid && !late_valid)
  else $error("counter event during the counter init sweep");
  assert property (@(posedge clk) disable iff (!rst_n) counter_sweeping |-> !drop_ready)
  else $error("drop taken during the counter init sweep");
  assert property (@(posedge clk) disable iff (!rst_n) counter_sweeping |-> bank_in_flight == '0)
  else $error("counter pipeline busy during the init sweep");
  assert property (@(posedge clk) disable iff (!rst_n)
      counter_start |-> (counter_waiting == '0) && !counter_read_open)
  else $error("counter access started while another one is open");
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(counter_results))
  else $error("two counter banks answered at once");
  assert property (@(posedge clk) disable iff (!rst_n) (counter_results != '0) |-> counter_read_open)
  else $error("counter result without a read");
  // A write response may still wait for BREADY when a counter read starts
  assert property (@(posedge clk) disable iff (!rst_n) rvalid |-> !counter_read_open)
  else $error("read response while a counter read is open");
  assert property (@(posedge clk) disable iff (!rst_n) counter_done |=> !counter_done)
  else $error("counter access done twice");

  // Access bound, from the start of an access to its done
  localparam int COUNTER_ACCESS_CYCLES = 5;

  logic access_open;
  int   access_age;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      access_open <= 1'b0;
      access_age  <= 0;
    end else if (counter_start) begin
      access_open <= 1'b1;
      access_age  <= 1;
    end else if (counter_done) begin
      access_open <= 1'b0;
    end else if (access_open) begin
      access_age <= access_age + 1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) counter_done |-> access_open)
  else $error("counter access done without an access");
  assert property (@(posedge clk) disable iff (!rst_n)
      access_open && !counter_done |-> access_age < COUNTER_ACCESS_CYCLES)
  else $error("counter access open for more than %0d cycles", COUNTER_ACCESS_CYCLES);

endmodule
