module smie_rverify
  import smie_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // mac result
    input logic          mac_out_valid,
    // the computed and stored tags are only compared inside the mac
    /* verilator lint_off UNUSEDSIGNAL */
    input smie_mac_out_t mac_out,
    /* verilator lint_on UNUSEDSIGNAL */

    // refused reads
    input logic      optable_refuse_valid,
    // only the fields of the read response are used
    /* verilator lint_off UNUSEDSIGNAL */
    input smie_ctx_t optable_refuse,
    /* verilator lint_on UNUSEDSIGNAL */

    // release to the ingresses
    input  logic      [NUM_PORTS-1:0][NUM_RD_TRK-1:0] ingress_rverify_order_ok,
    input  logic      [NUM_PORTS-1:0]                 ingress_rverify_room,
    output logic      [NUM_PORTS-1:0]                 rverify_ingress_r_valid,
    output smie_rsp_t [NUM_PORTS-1:0]                 rverify_ingress_r,

    // faults from the mac result
    output logic                       rverify_faultq_valid,
    output logic        [DOMAIN_W-1:0] rverify_faultq_domain,
    output smie_fault_t                rverify_faultq_record
);

  // response buffer banks, one per port pair
  localparam int unsigned RBUF_BANK_PORTS = 2;
  localparam int unsigned RBUF_BANKS = NUM_PORTS / RBUF_BANK_PORTS;
  localparam int unsigned RBUF_BANK_DEPTH = RBUF_BANK_PORTS * NUM_RD_TRK;
  localparam int unsigned RBUF_BANK_IDX_W = 1 + RD_TRK_W;

  typedef struct packed {
    logic [RESP_W-1:0] resp;
    logic              poison;
    logic [SLOT_W-1:0] slot;
    logic              counted;
    logic              no_data;
  } entry_meta_t;

  // read result decode
  logic                       mac_out_read_s0;
  logic                       mac_out_ok_s0;
  logic        [  PORT_W-1:0] mac_out_port_s0;
  logic        [RD_TRK_W-1:0] mac_out_trk_s0;
  entry_meta_t                mac_out_meta_s0;
  logic                       refuse_read_s0;
  logic        [  PORT_W-1:0] refuse_port_s0;
  logic        [RD_TRK_W-1:0] refuse_trk_s0;
  entry_meta_t                refuse_meta_s0;

  assign mac_out_read_s0 = mac_out_valid && mac_out.ctx.kind == OP_READ;
  assign mac_out_ok_s0   = mac_out.tag_equal && mac_out.gen_ok && !mac_out.dn_err;
  assign mac_out_port_s0 = mac_out.ctx.src[PORT_W-1:0];
  assign mac_out_trk_s0  = mac_out.ctx.trk;

  always_comb begin
    mac_out_meta_s0.resp    = mac_out_ok_s0 ? RESP_OKAY : RESP_SLVERR;
    mac_out_meta_s0.poison  = !mac_out.tag_equal || !mac_out.gen_ok;
    mac_out_meta_s0.slot    = mac_out.ctx.slot;
    mac_out_meta_s0.counted = 1'b1;
    mac_out_meta_s0.no_data = 1'b0;
  end

  assign refuse_read_s0 = optable_refuse_valid && optable_refuse.kind == OP_READ;
  assign refuse_port_s0 = optable_refuse.src[PORT_W-1:0];
  assign refuse_trk_s0  = optable_refuse.trk;

  always_comb begin
    refuse_meta_s0.resp    = RESP_SLVERR;
    refuse_meta_s0.poison  = 1'b0;
    refuse_meta_s0.slot    = optable_refuse.slot;
    refuse_meta_s0.counted = 1'b0;
    refuse_meta_s0.no_data = 1'b1;
  end

  // entry state
  logic        [NUM_PORTS-1:0][NUM_RD_TRK-1:0] entry_ready_q;
  logic        [NUM_PORTS-1:0][NUM_RD_TRK-1:0] entry_first_q;
  entry_meta_t [NUM_PORTS-1:0][NUM_RD_TRK-1:0] entry_meta_q;

  // pick of each port
  logic        [NUM_PORTS-1:0][NUM_RD_TRK-1:0] rel_entry_refused;
  logic        [NUM_PORTS-1:0]                 rel_fresh_valid;
  logic        [NUM_PORTS-1:0]                 rel_rbuf_ask;
  logic        [NUM_PORTS-1:0][  RD_TRK_W-1:0] rel_rbuf_trk;
  logic        [NUM_PORTS-1:0]                 rel_rbuf_grant;
  logic        [NUM_PORTS-1:0]                 rel_pick_valid;
  logic        [NUM_PORTS-1:0]                 rel_pick_read;
  logic        [NUM_PORTS-1:0]                 rel_pick_bypass;
  logic        [NUM_PORTS-1:0]                 rel_pick_refuse;
  logic        [NUM_PORTS-1:0][  RD_TRK_W-1:0] rel_pick_trk;
  entry_meta_t [NUM_PORTS-1:0]                 rel_pick_meta;

  always_comb begin
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      for (int unsigned trk = 0; trk < NUM_RD_TRK; trk++) begin
        rel_entry_refused[port][trk] = entry_meta_q[port][trk].no_data;
      end
      rel_fresh_valid[port] = mac_out_read_s0 && mac_out_port_s0 == PORT_W'(port);
    end
  end

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_pick
    smie_rverify_pick u_pick (
        .clk          (clk),
        .rst_n        (rst_n),
        .entry_ready  (entry_ready_q[port]),
        .entry_first  (entry_first_q[port]),
        .entry_refused(rel_entry_refused[port]),
        .order_ok     (ingress_rverify_order_ok[port]),
        .room         (ingress_rverify_room[port]),
        .fresh_valid  (rel_fresh_valid[port]),
        .fresh_trk    (mac_out_trk_s0),
        .rbuf_ask     (rel_rbuf_ask[port]),
        .rbuf_trk     (rel_rbuf_trk[port]),
        .rbuf_grant   (rel_rbuf_grant[port]),
        .pick_valid   (rel_pick_valid[port]),
        .pick_read    (rel_pick_read[port]),
        .pick_bypass  (rel_pick_bypass[port]),
        .pick_refuse  (rel_pick_refuse[port]),
        .pick_trk     (rel_pick_trk[port])
    );
  end

  always_comb begin
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      rel_pick_meta[port] = rel_pick_bypass[port]
          ? mac_out_meta_s0
          : entry_meta_q[port][rel_pick_trk[port]];
    end
  end

  // buffer grant of each bank, the two ports in turn when both ask
  logic [RBUF_BANKS-1:0] rbuf_last_odd_q;

  always_comb begin
    for (int unsigned bank = 0; bank < RBUF_BANKS; bank++) begin
      rel_rbuf_grant[2*bank] = rel_rbuf_ask[2*bank]
          && (!rel_rbuf_ask[2*bank+1] || rbuf_last_odd_q[bank]);
      rel_rbuf_grant[2*bank+1] = rel_rbuf_ask[2*bank+1]
          && (!rel_rbuf_ask[2*bank] || !rbuf_last_odd_q[bank]);
    end
  end

  // the even port of each bank goes first after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rbuf_last_odd_q <= '1;
    end else begin
      for (int unsigned bank = 0; bank < RBUF_BANKS; bank++) begin
        if (rel_rbuf_ask[2*bank] || rel_rbuf_ask[2*bank+1]) begin
          rbuf_last_odd_q[bank] <= rel_rbuf_grant[2*bank+1];
        end
      end
    end
  end

  // entry flags
  logic mac_out_store_s0;
  logic mac_out_first_s0;

  assign mac_out_store_s0 = mac_out_read_s0 && !(|rel_pick_bypass);
  assign mac_out_first_s0 = ingress_rverify_order_ok[mac_out_port_s0][mac_out_trk_s0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_ready_q <= '0;
    end else begin
      for (int unsigned port = 0; port < NUM_PORTS; port++) begin
        if (rel_pick_read[port] || rel_pick_refuse[port]) begin
          entry_ready_q[port][rel_pick_trk[port]] <= 1'b0;
        end
      end
      if (mac_out_store_s0) begin
        entry_ready_q[mac_out_port_s0][mac_out_trk_s0] <= 1'b1;
      end
      if (refuse_read_s0) begin
        entry_ready_q[refuse_port_s0][refuse_trk_s0] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_first_q <= '0;
      entry_meta_q  <= '0;
    end else begin
      if (mac_out_store_s0) begin
        entry_first_q[mac_out_port_s0][mac_out_trk_s0] <= mac_out_first_s0;
        entry_meta_q[mac_out_port_s0][mac_out_trk_s0]  <= mac_out_meta_s0;
      end
      if (refuse_read_s0) begin
        entry_first_q[refuse_port_s0][refuse_trk_s0] <= 1'b0;
        entry_meta_q[refuse_port_s0][refuse_trk_s0]  <= refuse_meta_s0;
      end
    end
  end

  // response buffer banks, one per port pair, indexed by {low port bit, tracker}
  logic [     RBUF_BANKS-1:0]                      rbuf_wr_en;
  logic [RBUF_BANK_IDX_W-1:0]                      rbuf_wr_idx;
  logic [     RBUF_BANKS-1:0]                      rbuf_rd_en;
  logic [     RBUF_BANKS-1:0][RBUF_BANK_IDX_W-1:0] rbuf_rd_idx;
  logic [     RBUF_BANKS-1:0][         DATA_W-1:0] rbuf_rd_data_s1;

  assign rbuf_wr_idx = {mac_out_port_s0[0], mac_out_trk_s0};

  always_comb begin
    for (int unsigned bank = 0; bank < RBUF_BANKS; bank++) begin
      rbuf_wr_en[bank] = mac_out_store_s0 && (mac_out_port_s0 >> 1) == PORT_W'(bank);
      rbuf_rd_en[bank] = rel_rbuf_grant[2*bank] || rel_rbuf_grant[2*bank+1];
      rbuf_rd_idx[bank] = rel_rbuf_grant[2*bank+1]
          ? {1'b1, rel_rbuf_trk[2*bank+1]}
          : {1'b0, rel_rbuf_trk[2*bank]};
    end
  end

  for (genvar bank = 0; bank < RBUF_BANKS; bank++) begin : g_bank
    smie_ram_1r1w #(
        .DEPTH(RBUF_BANK_DEPTH),
        .WIDTH(DATA_W)
    ) u_rbuf (
        .clk    (clk),
        .wr_en  (rbuf_wr_en[bank]),
        .wr_addr(rbuf_wr_idx),
        .wr_data(mac_out.data),
        .rd_en  (rbuf_rd_en[bank]),
        .rd_addr(rbuf_rd_idx[bank]),
        .rd_data(rbuf_rd_data_s1[bank])
    );
  end

  // release register of each port
  logic [DATA_W-1:0] rel_bypass_data_s1_q;

  always_ff @(posedge clk) begin
    if (|rel_pick_bypass) begin
      rel_bypass_data_s1_q <= mac_out.data;
    end
  end

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    logic                       rel_bypass_s1_q;
    logic        [RD_TRK_W-1:0] rel_trk_s1_q;
    entry_meta_t                rel_meta_s1_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rverify_ingress_r_valid[port] <= 1'b0;
        rel_bypass_s1_q               <= 1'b0;
        rel_trk_s1_q                  <= '0;
        rel_meta_s1_q                 <= '0;
      end else begin
        rverify_ingress_r_valid[port] <= rel_pick_valid[port];
        if (rel_pick_valid[port]) begin
          rel_bypass_s1_q <= rel_pick_bypass[port];
          rel_trk_s1_q    <= rel_pick_trk[port];
          rel_meta_s1_q   <= rel_pick_meta[port];
        end
      end
    end

    // the bank read data stands in for the register on a buffered release
    always_comb begin
      rverify_ingress_r[port].trk     = rel_trk_s1_q;
      rverify_ingress_r[port].resp    = rel_meta_s1_q.resp;
      rverify_ingress_r[port].poison  = rel_meta_s1_q.poison;
      rverify_ingress_r[port].slot    = rel_meta_s1_q.slot;
      rverify_ingress_r[port].counted = rel_meta_s1_q.counted;
      if (rel_bypass_s1_q) begin
        rverify_ingress_r[port].data = rel_bypass_data_s1_q;
      end else if (rel_meta_s1_q.no_data) begin
        rverify_ingress_r[port].data = '0;
      end else begin
        rverify_ingress_r[port].data = rbuf_rd_data_s1[port/RBUF_BANK_PORTS];
      end
    end
  end

  // fault filing
  logic             fault_read_type_s0;
  logic             fault_mismatch_s0;
  logic             fault_valid_s0;
  smie_fault_kind_e fault_kind_s0;

  assign fault_read_type_s0 = op_is_read_type(
      mac_out.ctx.kind
  ) && !(mac_out.ctx.kind == OP_PWRITE && mac_out.merged);
  assign fault_mismatch_s0 = !mac_out.tag_equal || !mac_out.gen_ok;

  always_comb begin
    fault_kind_s0 = FAULT_NONE;
    if (fault_read_type_s0 && mac_out.dn_err) begin
      fault_kind_s0 = FAULT_DN_READ;
    end else if (fault_mismatch_s0) begin
      case (mac_out.ctx.kind)
        OP_READ:   fault_kind_s0 = FAULT_READ;
        OP_PWRITE: fault_kind_s0 = mac_out.merged ? FAULT_NONE : FAULT_PWRITE;
        OP_SCRUB:  fault_kind_s0 = FAULT_SCRUB;
        default:   fault_kind_s0 = FAULT_NONE;
      endcase
    end
  end

  assign fault_valid_s0 = mac_out_valid && fault_kind_s0 != FAULT_NONE;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rverify_faultq_valid  <= 1'b0;
      rverify_faultq_domain <= '0;
      rverify_faultq_record <= '0;
    end else begin
      rverify_faultq_valid <= fault_valid_s0;
      if (fault_valid_s0) begin
        rverify_faultq_domain          <= mac_out.ctx.domain;
        rverify_faultq_record.kind     <= fault_kind_s0;
        rverify_faultq_record.syndrome <= mac_out.syndrome;
        rverify_faultq_record.slot     <= mac_out.ctx.slot;
        rverify_faultq_record.line     <= mac_out.ctx.line;
      end
    end
  end

endmodule
