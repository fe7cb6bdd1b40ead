`timescale 1ns / 1ps

module smie_gate_reset_tb;

  localparam NUM_PORTS = 4;
  localparam NUM_DOMAINS = 8;
  localparam ID_W = 8;
  localparam ADDR_W = 40;
  localparam LEN_W = 8;
  localparam SLOT_W = 6;
  localparam DATA_W = 512;
  localparam STRB_W = DATA_W / 8;
  localparam RESP_W = 2;
  localparam TAG_W = 64;
  localparam APB_ADDR_W = 15;
  localparam APB_DATA_W = 32;

  localparam X_CYCLES = 4;
  localparam RESET_CYCLES = 16;
  localparam RUN_CYCLES = 400;
  localparam NUM_CHECKS = 13;

  reg                            clk;
  reg                            rst_n;
  integer                        cycle;
  integer                        unknown_count;
  reg     [      NUM_CHECKS-1:0] unknown_seen;

  wire    [       NUM_PORTS-1:0] s_axi_awready;
  wire    [       NUM_PORTS-1:0] s_axi_wready;
  wire    [  NUM_PORTS*ID_W-1:0] s_axi_bid;
  wire    [NUM_PORTS*RESP_W-1:0] s_axi_bresp;
  wire    [       NUM_PORTS-1:0] s_axi_bvalid;
  wire    [       NUM_PORTS-1:0] s_axi_arready;
  wire    [  NUM_PORTS*ID_W-1:0] s_axi_rid;
  wire    [NUM_PORTS*DATA_W-1:0] s_axi_rdata;
  wire    [NUM_PORTS*RESP_W-1:0] s_axi_rresp;
  wire    [       NUM_PORTS-1:0] s_axi_rlast;
  wire    [       NUM_PORTS-1:0] s_axi_ruser;
  wire    [       NUM_PORTS-1:0] s_axi_rvalid;
  wire    [            ID_W-1:0] m_axi_awid;
  wire    [          ADDR_W-1:0] m_axi_awaddr;
  wire    [           LEN_W-1:0] m_axi_awlen;
  wire    [                 2:0] m_axi_awsize;
  wire    [                 1:0] m_axi_awburst;
  wire                           m_axi_awvalid;
  wire    [          DATA_W-1:0] m_axi_wdata;
  wire    [          STRB_W-1:0] m_axi_wstrb;
  wire                           m_axi_wlast;
  wire    [           TAG_W-1:0] m_axi_wuser;
  wire                           m_axi_wvalid;
  wire                           m_axi_bready;
  wire    [            ID_W-1:0] m_axi_arid;
  wire    [          ADDR_W-1:0] m_axi_araddr;
  wire    [           LEN_W-1:0] m_axi_arlen;
  wire    [                 2:0] m_axi_arsize;
  wire    [                 1:0] m_axi_arburst;
  wire                           m_axi_arvalid;
  wire                           m_axi_rready;
  wire    [      APB_DATA_W-1:0] prdata;
  wire                           pready;
  wire                           pslverr;
  wire    [     NUM_DOMAINS-1:0] irq;

  // every request input idle, every ready input asserted
  smie_top u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axi_awid   ({(NUM_PORTS * ID_W) {1'b0}}),
      .s_axi_awaddr ({(NUM_PORTS * ADDR_W) {1'b0}}),
      .s_axi_awlen  ({(NUM_PORTS * LEN_W) {1'b0}}),
      .s_axi_awsize ({(NUM_PORTS * 3) {1'b0}}),
      .s_axi_awburst({(NUM_PORTS * 2) {1'b0}}),
      .s_axi_awuser ({(NUM_PORTS * SLOT_W) {1'b0}}),
      .s_axi_awvalid({NUM_PORTS{1'b0}}),
      .s_axi_awready(s_axi_awready),
      .s_axi_wdata  ({(NUM_PORTS * DATA_W) {1'b0}}),
      .s_axi_wstrb  ({(NUM_PORTS * STRB_W) {1'b0}}),
      .s_axi_wlast  ({NUM_PORTS{1'b0}}),
      .s_axi_wvalid ({NUM_PORTS{1'b0}}),
      .s_axi_wready (s_axi_wready),
      .s_axi_bid    (s_axi_bid),
      .s_axi_bresp  (s_axi_bresp),
      .s_axi_bvalid (s_axi_bvalid),
      .s_axi_bready ({NUM_PORTS{1'b1}}),
      .s_axi_arid   ({(NUM_PORTS * ID_W) {1'b0}}),
      .s_axi_araddr ({(NUM_PORTS * ADDR_W) {1'b0}}),
      .s_axi_arlen  ({(NUM_PORTS * LEN_W) {1'b0}}),
      .s_axi_arsize ({(NUM_PORTS * 3) {1'b0}}),
      .s_axi_arburst({(NUM_PORTS * 2) {1'b0}}),
      .s_axi_aruser ({(NUM_PORTS * SLOT_W) {1'b0}}),
      .s_axi_arvalid({NUM_PORTS{1'b0}}),
      .s_axi_arready(s_axi_arready),
      .s_axi_rid    (s_axi_rid),
      .s_axi_rdata  (s_axi_rdata),
      .s_axi_rresp  (s_axi_rresp),
      .s_axi_rlast  (s_axi_rlast),
      .s_axi_ruser  (s_axi_ruser),
      .s_axi_rvalid (s_axi_rvalid),
      .s_axi_rready ({NUM_PORTS{1'b1}}),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(1'b1),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wuser  (m_axi_wuser),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (1'b1),
      .m_axi_bid    ({ID_W{1'b0}}),
      .m_axi_bresp  ({RESP_W{1'b0}}),
      .m_axi_bvalid (1'b0),
      .m_axi_bready (m_axi_bready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(1'b1),
      .m_axi_rid    ({ID_W{1'b0}}),
      .m_axi_rdata  ({DATA_W{1'b0}}),
      .m_axi_rresp  ({RESP_W{1'b0}}),
      .m_axi_rlast  (1'b0),
      .m_axi_ruser  ({TAG_W{1'b0}}),
      .m_axi_rvalid (1'b0),
      .m_axi_rready (m_axi_rready),
      .psel         (1'b0),
      .penable      (1'b0),
      .pwrite       (1'b0),
      .paddr        ({APB_ADDR_W{1'b0}}),
      .pwdata       ({APB_DATA_W{1'b0}}),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .irq          (irq)
  );

  // names an output the first cycle it holds an X or Z bit
  task check_known;
    input integer index;
    input [8*16-1:0] name;
    input integer width;
    input [NUM_DOMAINS-1:0] value;
    integer position;
    begin
      if ((^value === 1'bx) && !unknown_seen[index]) begin
        unknown_seen[index] = 1'b1;
        unknown_count = unknown_count + 1;
        $write("unknown %0s = ", name);
        for (position = width - 1; position >= 0; position = position - 1)
          $write("%b", value[position]);
        $display(", %0d cycles after reset", cycle);
      end
    end
  endtask

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // X, then reset, then idle
  initial begin
    rst_n         = 1'bx;
    cycle         = 0;
    unknown_count = 0;
    unknown_seen  = {NUM_CHECKS{1'b0}};
    repeat (X_CYCLES) @(posedge clk);
    #1 rst_n = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    #1 rst_n = 1'b1;

    repeat (RUN_CYCLES) begin
      @(negedge clk);
      check_known(0, "s_axi_awready", NUM_PORTS, s_axi_awready);
      check_known(1, "s_axi_wready", NUM_PORTS, s_axi_wready);
      check_known(2, "s_axi_bvalid", NUM_PORTS, s_axi_bvalid);
      check_known(3, "s_axi_arready", NUM_PORTS, s_axi_arready);
      check_known(4, "s_axi_rvalid", NUM_PORTS, s_axi_rvalid);
      check_known(5, "m_axi_awvalid", 1, m_axi_awvalid);
      check_known(6, "m_axi_wvalid", 1, m_axi_wvalid);
      check_known(7, "m_axi_bready", 1, m_axi_bready);
      check_known(8, "m_axi_arvalid", 1, m_axi_arvalid);
      check_known(9, "m_axi_rready", 1, m_axi_rready);
      check_known(10, "pready", 1, pready);
      check_known(11, "pslverr", 1, pslverr);
      check_known(12, "irq", NUM_DOMAINS, irq);
      cycle = cycle + 1;
    end

    if (unknown_count == 0)
      $display("PASS gate_reset: %0d control outputs known for %0d cycles after reset",
               NUM_CHECKS, RUN_CYCLES);
    else $display("FAIL gate_reset: %0d control outputs unknown after reset", unknown_count);
    $finish;
  end

endmodule
