`timescale 1ns / 1ps

module smie_tb_top #(
    parameter bit SMIE_HAS_SEARCH = 1'b1,
    parameter bit SMIE_HAS_SCRUB  = 1'b1
);
  import smie_pkg::*;
  import smie_tb_pkg::*;

  logic clk;
  initial clk = 1'b0;
  always #5 clk = ~clk;

  smie_tb_ctl_if ctl (.clk(clk));
  smie_tb_up_if up[NUM_PORTS] (.clk(clk));
  smie_tb_dn_if dn (.clk(clk));
  smie_tb_apb_if apb (.clk(clk));

  initial ctl.cycle = 0;
  initial ctl.force_accept = 1'b0;

  // power-on reset with a falling edge, because the flops reset on that edge and not on the level
  initial begin
    ctl.rst_n = 1'b1;
    #1 ctl.rst_n = 1'b0;
  end
  always @(posedge clk) ctl.cycle <= ctl.cycle + 1;

  // upstream port bundles
  logic [NUM_PORTS-1:0][  ID_W-1:0] s_axi_awid;
  logic [NUM_PORTS-1:0][ADDR_W-1:0] s_axi_awaddr;
  logic [NUM_PORTS-1:0][ LEN_W-1:0] s_axi_awlen;
  logic [NUM_PORTS-1:0][       2:0] s_axi_awsize;
  logic [NUM_PORTS-1:0][       1:0] s_axi_awburst;
  logic [NUM_PORTS-1:0][SLOT_W-1:0] s_axi_awuser;
  logic [NUM_PORTS-1:0]             s_axi_awvalid;
  logic [NUM_PORTS-1:0]             s_axi_awready;
  logic [NUM_PORTS-1:0][DATA_W-1:0] s_axi_wdata;
  logic [NUM_PORTS-1:0][STRB_W-1:0] s_axi_wstrb;
  logic [NUM_PORTS-1:0]             s_axi_wlast;
  logic [NUM_PORTS-1:0]             s_axi_wvalid;
  logic [NUM_PORTS-1:0]             s_axi_wready;
  logic [NUM_PORTS-1:0][  ID_W-1:0] s_axi_bid;
  logic [NUM_PORTS-1:0][RESP_W-1:0] s_axi_bresp;
  logic [NUM_PORTS-1:0]             s_axi_bvalid;
  logic [NUM_PORTS-1:0]             s_axi_bready;
  logic [NUM_PORTS-1:0][  ID_W-1:0] s_axi_arid;
  logic [NUM_PORTS-1:0][ADDR_W-1:0] s_axi_araddr;
  logic [NUM_PORTS-1:0][ LEN_W-1:0] s_axi_arlen;
  logic [NUM_PORTS-1:0][       2:0] s_axi_arsize;
  logic [NUM_PORTS-1:0][       1:0] s_axi_arburst;
  logic [NUM_PORTS-1:0][SLOT_W-1:0] s_axi_aruser;
  logic [NUM_PORTS-1:0]             s_axi_arvalid;
  logic [NUM_PORTS-1:0]             s_axi_arready;
  logic [NUM_PORTS-1:0][  ID_W-1:0] s_axi_rid;
  logic [NUM_PORTS-1:0][DATA_W-1:0] s_axi_rdata;
  logic [NUM_PORTS-1:0][RESP_W-1:0] s_axi_rresp;
  logic [NUM_PORTS-1:0]             s_axi_rlast;
  logic [NUM_PORTS-1:0]             s_axi_ruser;
  logic [NUM_PORTS-1:0]             s_axi_rvalid;
  logic [NUM_PORTS-1:0]             s_axi_rready;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    assign s_axi_awid[p]    = up[p].awid;
    assign s_axi_awaddr[p]  = up[p].awaddr;
    assign s_axi_awlen[p]   = up[p].awlen;
    assign s_axi_awsize[p]  = up[p].awsize;
    assign s_axi_awburst[p] = up[p].awburst;
    assign s_axi_awuser[p]  = up[p].awuser;
    assign s_axi_awvalid[p] = up[p].awvalid;
    assign up[p].awready    = s_axi_awready[p];
    assign s_axi_wdata[p]   = up[p].wdata;
    assign s_axi_wstrb[p]   = up[p].wstrb;
    assign s_axi_wlast[p]   = up[p].wlast;
    assign s_axi_wvalid[p]  = up[p].wvalid;
    assign up[p].wready     = s_axi_wready[p];
    assign up[p].bid        = s_axi_bid[p];
    assign up[p].bresp      = s_axi_bresp[p];
    assign up[p].bvalid     = s_axi_bvalid[p];
    assign s_axi_bready[p]  = up[p].bready;
    assign s_axi_arid[p]    = up[p].arid;
    assign s_axi_araddr[p]  = up[p].araddr;
    assign s_axi_arlen[p]   = up[p].arlen;
    assign s_axi_arsize[p]  = up[p].arsize;
    assign s_axi_arburst[p] = up[p].arburst;
    assign s_axi_aruser[p]  = up[p].aruser;
    assign s_axi_arvalid[p] = up[p].arvalid;
    assign up[p].arready    = s_axi_arready[p];
    assign up[p].rid        = s_axi_rid[p];
    assign up[p].rdata      = s_axi_rdata[p];
    assign up[p].rresp      = s_axi_rresp[p];
    assign up[p].rlast      = s_axi_rlast[p];
    assign up[p].ruser      = s_axi_ruser[p];
    assign up[p].rvalid     = s_axi_rvalid[p];
    assign s_axi_rready[p]  = up[p].rready;
  end

  // the gate netlist has its build options fixed by synthesis and keeps no parameters
`ifdef SMIE_GATE
  smie_top u_dut (
`else
  smie_top #(
      .SMIE_HAS_SEARCH(SMIE_HAS_SEARCH),
      .SMIE_HAS_SCRUB (SMIE_HAS_SCRUB)
  ) u_dut (
`endif
      .clk          (clk),
      .rst_n        (ctl.rst_n),
      .s_axi_awid   (s_axi_awid),
      .s_axi_awaddr (s_axi_awaddr),
      .s_axi_awlen  (s_axi_awlen),
      .s_axi_awsize (s_axi_awsize),
      .s_axi_awburst(s_axi_awburst),
      .s_axi_awuser (s_axi_awuser),
      .s_axi_awvalid(s_axi_awvalid),
      .s_axi_awready(s_axi_awready),
      .s_axi_wdata  (s_axi_wdata),
      .s_axi_wstrb  (s_axi_wstrb),
      .s_axi_wlast  (s_axi_wlast),
      .s_axi_wvalid (s_axi_wvalid),
      .s_axi_wready (s_axi_wready),
      .s_axi_bid    (s_axi_bid),
      .s_axi_bresp  (s_axi_bresp),
      .s_axi_bvalid (s_axi_bvalid),
      .s_axi_bready (s_axi_bready),
      .s_axi_arid   (s_axi_arid),
      .s_axi_araddr (s_axi_araddr),
      .s_axi_arlen  (s_axi_arlen),
      .s_axi_arsize (s_axi_arsize),
      .s_axi_arburst(s_axi_arburst),
      .s_axi_aruser (s_axi_aruser),
      .s_axi_arvalid(s_axi_arvalid),
      .s_axi_arready(s_axi_arready),
      .s_axi_rid    (s_axi_rid),
      .s_axi_rdata  (s_axi_rdata),
      .s_axi_rresp  (s_axi_rresp),
      .s_axi_rlast  (s_axi_rlast),
      .s_axi_ruser  (s_axi_ruser),
      .s_axi_rvalid (s_axi_rvalid),
      .s_axi_rready (s_axi_rready),
      .m_axi_awid   (dn.awid),
      .m_axi_awaddr (dn.awaddr),
      .m_axi_awlen  (dn.awlen),
      .m_axi_awsize (dn.awsize),
      .m_axi_awburst(dn.awburst),
      .m_axi_awvalid(dn.awvalid),
      .m_axi_awready(dn.awready),
      .m_axi_wdata  (dn.wdata),
      .m_axi_wstrb  (dn.wstrb),
      .m_axi_wlast  (dn.wlast),
      .m_axi_wuser  (dn.wuser),
      .m_axi_wvalid (dn.wvalid),
      .m_axi_wready (dn.wready),
      .m_axi_bid    (dn.bid),
      .m_axi_bresp  (dn.bresp),
      .m_axi_bvalid (dn.bvalid),
      .m_axi_bready (dn.bready),
      .m_axi_arid   (dn.arid),
      .m_axi_araddr (dn.araddr),
      .m_axi_arlen  (dn.arlen),
      .m_axi_arsize (dn.arsize),
      .m_axi_arburst(dn.arburst),
      .m_axi_arvalid(dn.arvalid),
      .m_axi_arready(dn.arready),
      .m_axi_rid    (dn.rid),
      .m_axi_rdata  (dn.rdata),
      .m_axi_rresp  (dn.rresp),
      .m_axi_rlast  (dn.rlast),
      .m_axi_ruser  (dn.ruser),
      .m_axi_rvalid (dn.rvalid),
      .m_axi_rready (dn.rready),
      .psel         (apb.psel),
      .penable      (apb.penable),
      .pwrite       (apb.pwrite),
      .paddr        (apb.paddr),
      .pwdata       (apb.pwdata),
      .prdata       (apb.prdata),
      .pready       (apb.pready),
      .pslverr      (apb.pslverr),
      .irq          (apb.irq)
  );

  // one extra acceptance in the correction search, for the ambiguous test. A released variable
  // keeps its forced value until its driver runs again, so it is held low for a cycle first. The
  // search's own netlist (SMIE_GATE_SEARCH in make gate-units) has no such name
`ifndef SMIE_GATE
`ifndef SMIE_GATE_SEARCH
  if (SMIE_HAS_SEARCH) begin : g_force
    initial
      forever begin
        @(posedge ctl.force_accept);
        @(posedge clk);
        #1 force smie_tb_top.u_dut.g_search.u_search.cand_accept = 1'b1;
        @(posedge clk);
        #1 force smie_tb_top.u_dut.g_search.u_search.cand_accept = 1'b0;
        @(posedge clk);
        #1 release smie_tb_top.u_dut.g_search.u_search.cand_accept;
        ctl.force_accept = 1'b0;
      end
  end
`endif
`endif

  // live op table entries, sampled once the flops have settled. The netlist has no such name
`ifdef SMIE_GATE
  initial ctl.optable_live = -1;
`elsif SMIE_GATE_OPTABLE
  initial ctl.optable_live = -1;
`else
  always @(posedge clk) #2 ctl.optable_live = $countones(u_dut.u_optable.entry_valid_q);
`endif

  initial begin
    smie_env env;
    env = new(ctl, up[0], up[1], up[2], up[3], dn, apb);
    env.has_search = SMIE_HAS_SEARCH;
    env.has_scrub = SMIE_HAS_SCRUB;
    env.main();
    $finish;
  end
endmodule
