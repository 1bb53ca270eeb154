// Camelback-TM egress traffic shaper and scheduler.
module cbtm_top #(
    parameter int AXIL_ADDR_W = 16,
    parameter logic [47:0] NOW_AT_RESET = '0
) (
    input logic clk,
    input logic rst_n,

    // ENQUEUE
    input  logic        s_axis_enq_tvalid,
    output logic        s_axis_enq_tready,
    input  logic [63:0] s_axis_enq_tdata,

    // REJECT
    output logic        m_axis_rej_tvalid,
    input  logic        m_axis_rej_tready,
    output logic [63:0] m_axis_rej_tdata,

    // DISPATCH
    output logic         m_axis_disp_tvalid,
    input  logic         m_axis_disp_tready,
    output logic [127:0] m_axis_disp_tdata,
    output logic [127:0] m_axis_disp_tuser,

    // DEPARTURE REPORT
    output logic        dep_valid,
    output logic [15:0] dep_queue,
    output logic [47:0] dep_time,

    // PAUSE AND STOP
    input logic [7:0] pfc_pause,
    input logic       global_stop,

    // AXI4-LITE
    input  logic                   s_axil_awvalid,
    output logic                   s_axil_awready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic [            2:0] s_axil_awprot,
    input  logic                   s_axil_wvalid,
    output logic                   s_axil_wready,
    input  logic [           31:0] s_axil_wdata,
    input  logic [            3:0] s_axil_wstrb,
    output logic                   s_axil_bvalid,
    input  logic                   s_axil_bready,
    output logic [            1:0] s_axil_bresp,
    input  logic                   s_axil_arvalid,
    output logic                   s_axil_arready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_araddr,
    input  logic [            2:0] s_axil_arprot,
    output logic                   s_axil_rvalid,
    input  logic                   s_axil_rready,
    output logic [           31:0] s_axil_rdata,
    output logic [            1:0] s_axil_rresp,

    output logic irq
);

  // INTERFACES
  cbtm_axis_if #(.DATA_W(64), .USER_W(1)) enq ();
  cbtm_axis_if #(.DATA_W(64), .USER_W(1)) rej ();
  cbtm_axis_if #(.DATA_W(128), .USER_W(128)) disp ();
  cbtm_axil_if #(.ADDR_W(AXIL_ADDR_W)) axil ();
  cbtm_cfg_if cfg ();
  cbtm_time_if tm ();
  cbtm_act_if act ();
  cbtm_pop_if pop ();
  cbtm_calc_if calc ();
  cbtm_calc_if calc_activate ();
  cbtm_feedback_if fb ();
  cbtm_entry_if to_wheel ();
  cbtm_entry_if to_group ();
  cbtm_entry_if released ();
  cbtm_sched_entry_if to_sched ();
  cbtm_sched_entry_if picked ();
  cbtm_return_if returned ();
  cbtm_group_if grp ();
  cbtm_wire_if wire_link ();
  cbtm_count_if cnt ();
  cbtm_seed_if seed ();
  cbtm_run_if run ();

  // FLAT PORTS
  assign enq.tvalid = s_axis_enq_tvalid;
  assign enq.tdata = s_axis_enq_tdata;
  assign enq.tuser = 1'b0;
  assign s_axis_enq_tready = enq.tready;

  assign m_axis_rej_tvalid = rej.tvalid;
  assign m_axis_rej_tdata = rej.tdata;
  assign rej.tready = m_axis_rej_tready;

  assign m_axis_disp_tvalid = disp.tvalid;
  assign m_axis_disp_tdata = disp.tdata;
  assign m_axis_disp_tuser = disp.tuser;
  assign disp.tready = m_axis_disp_tready;

  assign axil.awvalid = s_axil_awvalid;
  assign axil.awaddr = s_axil_awaddr;
  assign axil.awprot = s_axil_awprot;
  assign axil.wvalid = s_axil_wvalid;
  assign axil.wdata = s_axil_wdata;
  assign axil.wstrb = s_axil_wstrb;
  assign axil.bready = s_axil_bready;
  assign axil.arvalid = s_axil_arvalid;
  assign axil.araddr = s_axil_araddr;
  assign axil.arprot = s_axil_arprot;
  assign axil.rready = s_axil_rready;
  assign s_axil_awready = axil.awready;
  assign s_axil_wready = axil.wready;
  assign s_axil_bvalid = axil.bvalid;
  assign s_axil_bresp = axil.bresp;
  assign s_axil_arready = axil.arready;
  assign s_axil_rvalid = axil.rvalid;
  assign s_axil_rdata = axil.rdata;
  assign s_axil_rresp = axil.rresp;

  // INIT SWEEPS
  logic sys_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sys_ready <= 1'b0;
    end else begin
      sys_ready <= cfg.desc_init_done && cfg.qstate_init_done && cfg.group_init_done;
    end
  end

  assign cfg.sys_ready = sys_ready;


  // UNITS
  cbtm_regs u_regs (
      .clk (clk),
      .rst_n(rst_n),
      .axil(axil),
      .cfg (cfg),
      .cnt (cnt),
      .irq (irq)
  );

  cbtm_desc_store u_desc_store (
      .clk  (clk),
      .rst_n(rst_n),
      .enq  (enq),
      .rej  (rej),
      .act  (act),
      .pop  (pop),
      .cfg  (cfg),
      .tm   (tm),
      .cnt  (cnt)
  );

  cbtm_qstate u_qstate (
      .clk     (clk),
      .rst_n   (rst_n),
      .act     (act),
      .fb      (fb),
      .calc    (calc),
      .calc_activate(calc_activate),
      .to_wheel(to_wheel),
      .to_group(to_group),
      .cnt     (cnt),
      .cfg     (cfg),
      .tm      (tm),
      .run     (run),
      .seed    (seed)
  );

  cbtm_calc u_calc (
      .clk  (clk),
      .rst_n(rst_n),
      .calc (calc)
  );

  cbtm_calc u_calc_activate (
      .clk  (clk),
      .rst_n(rst_n),
      .calc (calc_activate)
  );

  cbtm_wheel u_wheel (
      .clk     (clk),
      .rst_n   (rst_n),
      .ins     (to_wheel),
      .released(released),
      .cfg     (cfg),
      .tm      (tm)
  );

  cbtm_group u_group (
      .clk     (clk),
      .rst_n   (rst_n),
      .direct  (to_group),
      .released(released),
      .returned(returned),
      .activation(calc_activate),
      .to_sched(to_sched),
      .grp     (grp),
      .cfg     (cfg),
      .tm      (tm)
  );

  cbtm_sched u_sched (
      .clk   (clk),
      .rst_n (rst_n),
      .ins   (to_sched),
      .picked(picked),
      .tm    (tm)
  );

  cbtm_wire #(
      .NOW_AT_RESET(NOW_AT_RESET)
  ) u_wire (
      .clk        (clk),
      .rst_n      (rst_n),
      .pfc_pause  (pfc_pause),
      .global_stop(global_stop),
      .wire_link  (wire_link),
      .cfg        (cfg),
      .tm         (tm)
  );

  cbtm_dispatch u_dispatch (
      .clk      (clk),
      .rst_n    (rst_n),
      .picked   (picked),
      .returned (returned),
      .pop      (pop),
      .disp     (disp),
      .dep_valid(dep_valid),
      .dep_queue(dep_queue),
      .dep_time (dep_time),
      .fb       (fb),
      .cnt      (cnt),
      .grp      (grp),
      .wire_link(wire_link),
      .cfg      (cfg),
      .tm       (tm),
      .seed     (seed),
      .run      (run)
  );

endmodule
