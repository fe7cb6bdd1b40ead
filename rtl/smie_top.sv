module smie_top
  import smie_pkg::*;
#(
  parameter bit SMIE_HAS_SEARCH = 1'b1,
  parameter bit SMIE_HAS_SCRUB  = 1'b1
) (
  input  logic                                    clk,
  input  logic                                    rst_n,

  // upstream axi4 slave ports
  input  logic [NUM_PORTS-1:0][ID_W-1:0]          s_axi_awid,
  input  logic [NUM_PORTS-1:0][ADDR_W-1:0]        s_axi_awaddr,
  input  logic [NUM_PORTS-1:0][LEN_W-1:0]         s_axi_awlen,
  input  logic [NUM_PORTS-1:0][2:0]               s_axi_awsize,
  input  logic [NUM_PORTS-1:0][1:0]               s_axi_awburst,
  input  logic [NUM_PORTS-1:0][SLOT_W-1:0]        s_axi_awuser,
  input  logic [NUM_PORTS-1:0]                    s_axi_awvalid,
  output logic [NUM_PORTS-1:0]                    s_axi_awready,
  input  logic [NUM_PORTS-1:0][DATA_W-1:0]        s_axi_wdata,
  input  logic [NUM_PORTS-1:0][STRB_W-1:0]        s_axi_wstrb,
  input  logic [NUM_PORTS-1:0]                    s_axi_wlast,
  input  logic [NUM_PORTS-1:0]                    s_axi_wvalid,
  output logic [NUM_PORTS-1:0]                    s_axi_wready,
  output logic [NUM_PORTS-1:0][ID_W-1:0]          s_axi_bid,
  output logic [NUM_PORTS-1:0][RESP_W-1:0]        s_axi_bresp,
  output logic [NUM_PORTS-1:0]                    s_axi_bvalid,
  input  logic [NUM_PORTS-1:0]                    s_axi_bready,
  input  logic [NUM_PORTS-1:0][ID_W-1:0]          s_axi_arid,
  input  logic [NUM_PORTS-1:0][ADDR_W-1:0]        s_axi_araddr,
  input  logic [NUM_PORTS-1:0][LEN_W-1:0]         s_axi_arlen,
  input  logic [NUM_PORTS-1:0][2:0]               s_axi_arsize,
  input  logic [NUM_PORTS-1:0][1:0]               s_axi_arburst,
  input  logic [NUM_PORTS-1:0][SLOT_W-1:0]        s_axi_aruser,
  input  logic [NUM_PORTS-1:0]                    s_axi_arvalid,
  output logic [NUM_PORTS-1:0]                    s_axi_arready,
  output logic [NUM_PORTS-1:0][ID_W-1:0]          s_axi_rid,
  output logic [NUM_PORTS-1:0][DATA_W-1:0]        s_axi_rdata,
  output logic [NUM_PORTS-1:0][RESP_W-1:0]        s_axi_rresp,
  output logic [NUM_PORTS-1:0]                    s_axi_rlast,
  output logic [NUM_PORTS-1:0]                    s_axi_ruser,
  output logic [NUM_PORTS-1:0]                    s_axi_rvalid,
  input  logic [NUM_PORTS-1:0]                    s_axi_rready,

  // downstream axi4 master
  output logic [ID_W-1:0]                         m_axi_awid,
  output logic [ADDR_W-1:0]                       m_axi_awaddr,
  output logic [LEN_W-1:0]                        m_axi_awlen,
  output logic [2:0]                              m_axi_awsize,
  output logic [1:0]                              m_axi_awburst,
  output logic                                    m_axi_awvalid,
  input  logic                                    m_axi_awready,
  output logic [DATA_W-1:0]                       m_axi_wdata,
  output logic [STRB_W-1:0]                       m_axi_wstrb,
  output logic                                    m_axi_wlast,
  output logic [TAG_W-1:0]                        m_axi_wuser,
  output logic                                    m_axi_wvalid,
  input  logic                                    m_axi_wready,
  input  logic [ID_W-1:0]                         m_axi_bid,
  input  logic [RESP_W-1:0]                       m_axi_bresp,
  input  logic                                    m_axi_bvalid,
  output logic                                    m_axi_bready,
  output logic [ID_W-1:0]                         m_axi_arid,
  output logic [ADDR_W-1:0]                       m_axi_araddr,
  output logic [LEN_W-1:0]                        m_axi_arlen,
  output logic [2:0]                              m_axi_arsize,
  output logic [1:0]                              m_axi_arburst,
  output logic                                    m_axi_arvalid,
  input  logic                                    m_axi_arready,
  input  logic [ID_W-1:0]                         m_axi_rid,
  input  logic [DATA_W-1:0]                       m_axi_rdata,
  input  logic [RESP_W-1:0]                       m_axi_rresp,
  input  logic                                    m_axi_rlast,
  input  logic [TAG_W-1:0]                        m_axi_ruser,
  input  logic                                    m_axi_rvalid,
  output logic                                    m_axi_rready,

  // apb slave, eight 4 KB domain pages
  input  logic                                    psel,
  input  logic                                    penable,
  input  logic                                    pwrite,
  input  logic [APB_ADDR_W-1:0]                   paddr,
  input  logic [APB_DATA_W-1:0]                   pwdata,
  output logic [APB_DATA_W-1:0]                   prdata,
  output logic                                    pready,
  output logic                                    pslverr,

  // one level interrupt per domain
  output logic [NUM_DOMAINS-1:0]                  irq
);

  // reset
  logic rst_core_n;

  smie_rst_sync u_rst_sync (
    .clk       (clk),
    .rst_n     (rst_n),
    .rst_sync_n(rst_core_n)
  );

  // key store state
  logic                                    keystore_top_ready;
  logic [NUM_SLOTS-1:0]                    keystore_slot_bound;
  logic [NUM_SLOTS-1:0]                    keystore_slot_usable;
  logic [NUM_SLOTS-1:0]                    keystore_slot_hold;
  logic [NUM_SLOTS-1:0]                    keystore_slot_closing;
  logic [NUM_SLOTS-1:0][DOMAIN_W-1:0]      keystore_slot_domain;
  logic [NUM_SLOTS-1:0][GEN_W-1:0]         keystore_slot_gen;
  logic [NUM_SLOTS-1:0][WEIGHT_W-1:0]      keystore_slot_weight;
  logic [NUM_SLOTS-1:0][CAP_W-1:0]         keystore_slot_max_rd;
  logic [NUM_SLOTS-1:0][CAP_W-1:0]         keystore_slot_max_wr;
  logic                                    regs_keystore_cmd_valid;
  smie_ks_cmd_t                            regs_keystore_cmd;
  logic                                    keystore_regs_cmd_ready;
  logic                                    keystore_regs_done_valid;
  smie_ks_status_e                         keystore_regs_done_status;
  logic [DOMAIN_W-1:0]                     keystore_regs_done_page;
  logic [SLOT_W-1:0]                       keystore_optable_query_slot;
  logic                                    optable_keystore_slot_live;
  logic                                    tweak_keystore_rd_en;
  logic [SLOT_W-1:0]                       tweak_keystore_rd_slot;
  logic [KEY_PAIR_W-1:0]                   keystore_tweak_rd_key;
  logic                                    keystore_tweak_block;
  logic                                    mac_keystore_rd_en;
  logic [SLOT_W-1:0]                       mac_keystore_rd_slot;
  logic [KEY_PAIR_W-1:0]                   keystore_mac_rd_key;
  logic                                    keystore_mac_block;
  logic                                    search_keystore_rd_en;
  logic [SLOT_W-1:0]                       search_keystore_rd_slot;
  // the search copy has no reader in a build without the search
  /* verilator lint_off UNUSEDSIGNAL */
  logic [KEY_PAIR_W-1:0]                   keystore_search_rd_key;
  logic                                    keystore_search_block;
  /* verilator lint_on UNUSEDSIGNAL */

  // arrivals and grants
  logic [TIME_W-1:0]                       optable_ingress_time;
  logic [NUM_SRCS-1:0]                     src_optable_req_valid;
  smie_req_t [NUM_SRCS-1:0]                src_optable_req;
  logic [NUM_SRCS-1:0]                     optable_src_req_ready;
  // ready lists between the op table and the arbiter
  logic [NUM_SRCS-1:0]                     src_optable_next_valid;
  logic [NUM_SRCS-1:0][TIME_W-1:0]         src_optable_next_time;
  logic [2:0]                              optable_arb_append_valid;
  smie_list_pkg::smie_list_t [2:0]         optable_arb_append_list;
  logic [NUM_SLOTS-1:0]                    optable_arb_wback_stale;
  logic                                    arb_optable_pick_valid;
  smie_list_pkg::smie_list_t               arb_optable_pick_list;
  logic [SLOT_W-1:0]                       arb_optable_pick_slot;
  logic                                    arb_optable_pick_refuse;
  logic                                    optable_tweak_grant_valid;
  smie_ctx_t                               optable_tweak_grant;
  logic                                    optable_refuse_valid;
  smie_ctx_t                               optable_refuse;
  logic [NUM_SRCS-1:0][WEIGHT_W-1:0]       regs_arb_src_weight;

  // maintenance source and its clients
  logic                                    search_maint_req_valid;
  smie_req_t                               search_maint_req;
  logic                                    maint_search_req_ready;
  logic                                    init_maint_req_valid;
  smie_req_t                               init_maint_req;
  logic                                    maint_init_req_ready;
  logic                                    scrub_maint_req_valid;
  smie_req_t                               scrub_maint_req;
  logic                                    maint_scrub_req_ready;
  logic [NUM_SLOTS-1:0]                    maint_optable_slot_pending;
  logic                                    regs_init_cmd_valid;
  smie_range_cmd_t                         regs_init_cmd;
  logic                                    init_regs_cmd_ready;
  logic                                    init_regs_done_valid;
  logic [DOMAIN_W-1:0]                     init_regs_done_page;
  smie_regs_pkg::smie_regs_status_e        init_regs_done_status;
  logic                                    regs_scrub_cmd_valid;
  smie_range_cmd_t                         regs_scrub_cmd;
  logic                                    regs_scrub_enable;
  logic [SCRUB_INTERVAL_W-1:0]             regs_scrub_interval;
  logic                                    regs_search_cmd_valid;
  smie_search_cmd_t                        regs_search_cmd;
  logic                                    search_regs_done_valid;
  logic [DOMAIN_W-1:0]                     search_regs_done_page;
  smie_search_result_t                     search_regs_done_result;
  logic [NUM_DOMAINS-1:0]                  search_optable_job_stale;
  logic                                    wpath_search_rd_en;
  logic [DOMAIN_W-1:0]                     wpath_search_rd_job;
  logic [DATA_W-1:0]                       search_wpath_rd_data;
  logic                                    dnport_maint_bdone_valid;
  smie_op_kind_e                           dnport_maint_bdone_kind;

  // tweak and mac
  logic                                    mac_tweak_rd_en;
  logic [OP_W-1:0]                         mac_tweak_rd_op;
  logic [BLOCK_W-1:0]                      tweak_mac_rd_tweak;
  smie_ctx_t                               tweak_mac_rd_ctx;
  logic                                    tweak_dnport_ar_valid;
  smie_ctx_t                               tweak_dnport_ar;
  logic                                    tweak_wpath_wtag_valid;
  smie_ctx_t                               tweak_wpath_wtag;
  logic                                    wpath_mac_merge_valid;
  smie_mac_in_t                            wpath_mac_merge;
  logic                                    mac_wpath_merge_ready;
  logic                                    dnport_mac_rline_valid;
  smie_mac_in_t                            dnport_mac_rline;
  logic                                    mac_dnport_rline_ready;
  logic                                    wpath_mac_wtag_valid;
  smie_mac_in_t                            wpath_mac_wtag;
  logic                                    mac_wpath_wtag_ready;
  logic                                    mac_out_valid;
  smie_mac_out_t                           mac_out;

  // credits and completions
  logic [1:0]                              wpath_arb_wq_credit;
  logic                                    wpath_arb_wtag_credit;
  logic                                    dnport_arb_ar_credit;
  logic                                    dnport_optable_cpl_rd_valid;
  logic [OP_W-1:0]                         dnport_optable_cpl_rd_op;
  logic                                    dnport_optable_cpl_wr_valid;
  logic [OP_W-1:0]                         dnport_optable_cpl_wr_op;
  logic                                    wpath_optable_cpl_valid;
  logic [OP_W-1:0]                         wpath_optable_cpl_op;
  logic                                    wpath_dnport_wline_valid;
  smie_wline_t                             wpath_dnport_wline;
  logic                                    dnport_wpath_wline_ready;

  // per-port response paths
  logic [NUM_PORTS-1:0]                    ingress_wpath_wbeat_valid;
  logic [NUM_PORTS-1:0][WR_TRK_W-1:0]      ingress_wpath_wbeat_trk;
  logic [NUM_PORTS-1:0][DATA_W-1:0]        ingress_wpath_wbeat_data;
  logic [NUM_PORTS-1:0][STRB_W-1:0]        ingress_wpath_wbeat_strb;
  logic [NUM_PORTS-1:0]                    wpath_ingress_wbeat_ready;
  logic [NUM_PORTS-1:0][NUM_RD_TRK-1:0]    ingress_rverify_order_ok;
  logic [NUM_PORTS-1:0]                    ingress_rverify_room;
  logic [NUM_PORTS-1:0]                    rverify_ingress_r_valid;
  smie_rsp_t [NUM_PORTS-1:0]               rverify_ingress_r;
  logic [NUM_PORTS-1:0]                    wpath_ingress_bmac_valid;
  smie_bresp_t                             wpath_ingress_bmac;
  logic [NUM_PORTS-1:0]                    wpath_ingress_bref_valid;
  smie_bresp_t                             wpath_ingress_bref;
  logic [NUM_PORTS-1:0]                    ingress_top_rdone_valid;
  logic [NUM_PORTS-1:0][SLOT_W-1:0]        ingress_top_rdone_slot;
  logic [NUM_PORTS-1:0]                    ingress_top_bdone_valid;
  logic [NUM_PORTS-1:0][SLOT_W-1:0]        ingress_top_bdone_slot;

  // faults
  logic                                    rverify_faultq_valid;
  logic [DOMAIN_W-1:0]                     rverify_faultq_domain;
  smie_fault_t                             rverify_faultq_record;
  logic                                    dnport_faultq_valid;
  logic [DOMAIN_W-1:0]                     dnport_faultq_domain;
  smie_fault_t                             dnport_faultq_record;
  logic                                    regs_faultq_pop_valid;
  logic [DOMAIN_W-1:0]                     regs_faultq_pop_domain;
  logic                                    regs_faultq_clear_valid;
  logic [DOMAIN_W-1:0]                     regs_faultq_clear_domain;
  logic [NUM_DOMAINS-1:0][FQ_CNT_W-1:0]    faultq_regs_count;
  smie_fault_t [NUM_DOMAINS-1:0]           faultq_regs_head;
  logic [NUM_DOMAINS-1:0]                  faultq_regs_overflow;
  logic [NUM_DOMAINS-1:0][DROP_W-1:0]      faultq_regs_drops;

  // upstream ports
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_ingress
    smie_ingress #(
      .PORT(port)
    ) u_ingress (
      .clk                        (clk),
      .rst_n                      (rst_core_n),
      .top_ingress_enable         (keystore_top_ready),
      .optable_ingress_time       (optable_ingress_time),
      .s_axi_awid                 (s_axi_awid[port]),
      .s_axi_awaddr               (s_axi_awaddr[port]),
      .s_axi_awlen                (s_axi_awlen[port]),
      .s_axi_awsize               (s_axi_awsize[port]),
      .s_axi_awburst              (s_axi_awburst[port]),
      .s_axi_awuser               (s_axi_awuser[port]),
      .s_axi_awvalid              (s_axi_awvalid[port]),
      .s_axi_awready              (s_axi_awready[port]),
      .s_axi_wdata                (s_axi_wdata[port]),
      .s_axi_wstrb                (s_axi_wstrb[port]),
      .s_axi_wlast                (s_axi_wlast[port]),
      .s_axi_wvalid               (s_axi_wvalid[port]),
      .s_axi_wready               (s_axi_wready[port]),
      .s_axi_bid                  (s_axi_bid[port]),
      .s_axi_bresp                (s_axi_bresp[port]),
      .s_axi_bvalid               (s_axi_bvalid[port]),
      .s_axi_bready               (s_axi_bready[port]),
      .s_axi_arid                 (s_axi_arid[port]),
      .s_axi_araddr               (s_axi_araddr[port]),
      .s_axi_arlen                (s_axi_arlen[port]),
      .s_axi_arsize               (s_axi_arsize[port]),
      .s_axi_arburst              (s_axi_arburst[port]),
      .s_axi_aruser               (s_axi_aruser[port]),
      .s_axi_arvalid              (s_axi_arvalid[port]),
      .s_axi_arready              (s_axi_arready[port]),
      .s_axi_rid                  (s_axi_rid[port]),
      .s_axi_rdata                (s_axi_rdata[port]),
      .s_axi_rresp                (s_axi_rresp[port]),
      .s_axi_rlast                (s_axi_rlast[port]),
      .s_axi_ruser                (s_axi_ruser[port]),
      .s_axi_rvalid               (s_axi_rvalid[port]),
      .s_axi_rready               (s_axi_rready[port]),
      .ingress_optable_req_valid  (src_optable_req_valid[port]),
      .ingress_optable_req        (src_optable_req[port]),
      .optable_ingress_req_ready  (optable_src_req_ready[port]),
      .ingress_optable_next_valid (src_optable_next_valid[port]),
      .ingress_optable_next_time  (src_optable_next_time[port]),
      .ingress_wpath_wbeat_valid  (ingress_wpath_wbeat_valid[port]),
      .ingress_wpath_wbeat_trk    (ingress_wpath_wbeat_trk[port]),
      .ingress_wpath_wbeat_data   (ingress_wpath_wbeat_data[port]),
      .ingress_wpath_wbeat_strb   (ingress_wpath_wbeat_strb[port]),
      .wpath_ingress_wbeat_ready  (wpath_ingress_wbeat_ready[port]),
      .ingress_rverify_order_ok   (ingress_rverify_order_ok[port]),
      .ingress_rverify_room       (ingress_rverify_room[port]),
      .rverify_ingress_r_valid    (rverify_ingress_r_valid[port]),
      .rverify_ingress_r          (rverify_ingress_r[port]),
      .wpath_ingress_bmac_valid   (wpath_ingress_bmac_valid[port]),
      .wpath_ingress_bmac         (wpath_ingress_bmac),
      .wpath_ingress_bref_valid   (wpath_ingress_bref_valid[port]),
      .wpath_ingress_bref         (wpath_ingress_bref),
      .ingress_top_rdone_valid    (ingress_top_rdone_valid[port]),
      .ingress_top_rdone_slot     (ingress_top_rdone_slot[port]),
      .ingress_top_bdone_valid    (ingress_top_bdone_valid[port]),
      .ingress_top_bdone_slot     (ingress_top_bdone_slot[port])
    );
  end

  // maintenance source, whose next request is stamped when it is taken
  assign src_optable_next_valid[SRC_MAINT] = 1'b0;
  assign src_optable_next_time[SRC_MAINT]  = '0;

  smie_maint u_maint (
    .clk                       (clk),
    .rst_n                     (rst_core_n),
    .optable_maint_time        (optable_ingress_time),
    .search_maint_req_valid    (search_maint_req_valid),
    .search_maint_req          (search_maint_req),
    .maint_search_req_ready    (maint_search_req_ready),
    .init_maint_req_valid      (init_maint_req_valid),
    .init_maint_req            (init_maint_req),
    .maint_init_req_ready      (maint_init_req_ready),
    .scrub_maint_req_valid     (scrub_maint_req_valid),
    .scrub_maint_req           (scrub_maint_req),
    .maint_scrub_req_ready     (maint_scrub_req_ready),
    .maint_optable_req_valid   (src_optable_req_valid[SRC_MAINT]),
    .maint_optable_req         (src_optable_req[SRC_MAINT]),
    .optable_maint_req_ready   (optable_src_req_ready[SRC_MAINT]),
    .maint_optable_slot_pending(maint_optable_slot_pending)
  );

  // initializer
  smie_init u_init (
    .clk                       (clk),
    .rst_n                     (rst_core_n),
    .regs_init_cmd_valid       (regs_init_cmd_valid),
    .regs_init_cmd             (regs_init_cmd),
    .init_regs_cmd_ready       (init_regs_cmd_ready),
    .init_regs_done_valid      (init_regs_done_valid),
    .init_regs_done_page       (init_regs_done_page),
    .init_regs_done_status     (init_regs_done_status),
    .keystore_init_slot_closing(keystore_slot_closing),
    .init_maint_req_valid      (init_maint_req_valid),
    .init_maint_req            (init_maint_req),
    .maint_init_req_ready      (maint_init_req_ready),
    .optable_refuse_valid      (optable_refuse_valid),
    .optable_refuse            (optable_refuse),
    .dnport_maint_bdone_valid  (dnport_maint_bdone_valid),
    .dnport_maint_bdone_kind   (dnport_maint_bdone_kind)
  );

  // patrol scrubber
  if (SMIE_HAS_SCRUB) begin : g_scrub
    smie_scrub u_scrub (
      .clk                        (clk),
      .rst_n                      (rst_core_n),
      .regs_scrub_cmd_valid       (regs_scrub_cmd_valid),
      .regs_scrub_cmd             (regs_scrub_cmd),
      .regs_scrub_enable          (regs_scrub_enable),
      .regs_scrub_interval        (regs_scrub_interval),
      .keystore_scrub_slot_closing(keystore_slot_closing),
      .scrub_maint_req_valid      (scrub_maint_req_valid),
      .scrub_maint_req            (scrub_maint_req),
      .maint_scrub_req_ready      (maint_scrub_req_ready),
      .mac_out_valid              (mac_out_valid),
      .mac_out                    (mac_out),
      .optable_refuse_valid       (optable_refuse_valid),
      .optable_refuse             (optable_refuse)
    );
  end else begin : g_no_scrub
    // scrub_region answers UNSUPPORTED in the registers
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_scrub;
    assign unused_scrub = ^{regs_scrub_cmd_valid, regs_scrub_cmd, regs_scrub_enable,
                            regs_scrub_interval, maint_scrub_req_ready};
    /* verilator lint_on UNUSEDSIGNAL */
    assign scrub_maint_req_valid = 1'b0;
    assign scrub_maint_req       = '0;
  end

  // correction search
  if (SMIE_HAS_SEARCH) begin : g_search
    smie_search u_search (
      .clk                         (clk),
      .rst_n                       (rst_core_n),
      .regs_search_cmd_valid       (regs_search_cmd_valid),
      .regs_search_cmd             (regs_search_cmd),
      .search_regs_done_valid      (search_regs_done_valid),
      .search_regs_done_page       (search_regs_done_page),
      .search_regs_done_result     (search_regs_done_result),
      .search_keystore_rd_en       (search_keystore_rd_en),
      .search_keystore_rd_slot     (search_keystore_rd_slot),
      .keystore_search_rd_key      (keystore_search_rd_key),
      .keystore_search_block       (keystore_search_block),
      .keystore_search_slot_hold   (keystore_slot_hold),
      .keystore_search_slot_closing(keystore_slot_closing),
      .search_maint_req_valid      (search_maint_req_valid),
      .search_maint_req            (search_maint_req),
      .maint_search_req_ready      (maint_search_req_ready),
      .optable_tweak_grant_valid   (optable_tweak_grant_valid),
      .optable_tweak_grant         (optable_tweak_grant),
      .optable_refuse_valid        (optable_refuse_valid),
      .optable_refuse              (optable_refuse),
      .mac_out_valid               (mac_out_valid),
      .mac_out                     (mac_out),
      .search_optable_job_stale    (search_optable_job_stale),
      .wpath_search_rd_en          (wpath_search_rd_en),
      .wpath_search_rd_job         (wpath_search_rd_job),
      .search_wpath_rd_data        (search_wpath_rd_data)
    );
  end else begin : g_no_search
    // correct answers UNSUPPORTED in the registers
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_search;
    assign unused_search = ^{regs_search_cmd_valid, regs_search_cmd, maint_search_req_ready,
                             wpath_search_rd_en, wpath_search_rd_job};
    /* verilator lint_on UNUSEDSIGNAL */
    assign search_regs_done_valid     = 1'b0;
    assign search_regs_done_page      = '0;
    assign search_regs_done_result    = '0;
    assign search_keystore_rd_en      = 1'b0;
    assign search_keystore_rd_slot    = '0;
    assign search_maint_req_valid     = 1'b0;
    assign search_maint_req           = '0;
    assign search_optable_job_stale   = '0;
    assign search_wpath_rd_data       = '0;
  end

  // op table
  smie_optable u_optable (
    .clk                          (clk),
    .rst_n                        (rst_core_n),
    .optable_ingress_time         (optable_ingress_time),
    .src_optable_req_valid        (src_optable_req_valid),
    .src_optable_req              (src_optable_req),
    .optable_src_req_ready        (optable_src_req_ready),
    .src_optable_next_valid       (src_optable_next_valid),
    .src_optable_next_time        (src_optable_next_time),
    .keystore_optable_slot_closing(keystore_slot_closing),
    .keystore_optable_slot_domain (keystore_slot_domain),
    .keystore_optable_slot_gen    (keystore_slot_gen),
    .search_optable_job_stale     (search_optable_job_stale),
    .optable_arb_wback_stale      (optable_arb_wback_stale),
    .optable_arb_append_valid     (optable_arb_append_valid),
    .optable_arb_append_list      (optable_arb_append_list),
    .arb_optable_pick_valid       (arb_optable_pick_valid),
    .arb_optable_pick_list        (arb_optable_pick_list),
    .arb_optable_pick_refuse      (arb_optable_pick_refuse),
    .optable_tweak_grant_valid    (optable_tweak_grant_valid),
    .optable_tweak_grant          (optable_tweak_grant),
    .optable_refuse_valid         (optable_refuse_valid),
    .optable_refuse               (optable_refuse),
    .dnport_optable_cpl_rd_valid  (dnport_optable_cpl_rd_valid),
    .dnport_optable_cpl_rd_op     (dnport_optable_cpl_rd_op),
    .dnport_optable_cpl_wr_valid  (dnport_optable_cpl_wr_valid),
    .dnport_optable_cpl_wr_op     (dnport_optable_cpl_wr_op),
    .wpath_optable_cpl_valid      (wpath_optable_cpl_valid),
    .wpath_optable_cpl_op         (wpath_optable_cpl_op),
    .maint_optable_slot_pending   (maint_optable_slot_pending),
    .keystore_optable_query_slot  (keystore_optable_query_slot),
    .optable_keystore_slot_live   (optable_keystore_slot_live)
  );

  // arbiter
  smie_arb u_arb (
    .clk                      (clk),
    .rst_n                    (rst_core_n),
    .optable_arb_append_valid (optable_arb_append_valid),
    .optable_arb_append_list  (optable_arb_append_list),
    .optable_arb_wback_stale  (optable_arb_wback_stale),
    .keystore_arb_slot_usable (keystore_slot_usable),
    .keystore_arb_slot_hold   (keystore_slot_hold),
    .keystore_arb_slot_weight (keystore_slot_weight),
    .keystore_arb_slot_max_rd (keystore_slot_max_rd),
    .keystore_arb_slot_max_wr (keystore_slot_max_wr),
    .keystore_arb_tweak_block (keystore_tweak_block),
    .regs_arb_src_weight      (regs_arb_src_weight),
    .wpath_arb_wq_credit      (wpath_arb_wq_credit),
    .wpath_arb_wtag_credit    (wpath_arb_wtag_credit),
    .dnport_arb_ar_credit     (dnport_arb_ar_credit),
    .ingress_arb_rdone_valid  (ingress_top_rdone_valid),
    .ingress_arb_rdone_slot   (ingress_top_rdone_slot),
    .ingress_arb_bdone_valid  (ingress_top_bdone_valid),
    .ingress_arb_bdone_slot   (ingress_top_bdone_slot),
    .arb_optable_pick_valid   (arb_optable_pick_valid),
    .arb_optable_pick_list    (arb_optable_pick_list),
    .arb_optable_pick_slot    (arb_optable_pick_slot),
    .arb_optable_pick_refuse  (arb_optable_pick_refuse)
  );

  // key store
  smie_keystore #(
    .SMIE_HAS_SEARCH(SMIE_HAS_SEARCH)
  ) u_keystore (
    .clk                          (clk),
    .rst_n                        (rst_core_n),
    .keystore_top_ready           (keystore_top_ready),
    .regs_keystore_cmd_valid      (regs_keystore_cmd_valid),
    .regs_keystore_cmd            (regs_keystore_cmd),
    .keystore_regs_cmd_ready      (keystore_regs_cmd_ready),
    .keystore_regs_done_valid     (keystore_regs_done_valid),
    .keystore_regs_done_status    (keystore_regs_done_status),
    .keystore_regs_done_page      (keystore_regs_done_page),
    .keystore_slot_bound          (keystore_slot_bound),
    .keystore_slot_usable         (keystore_slot_usable),
    .keystore_slot_hold           (keystore_slot_hold),
    .keystore_slot_closing        (keystore_slot_closing),
    .keystore_slot_domain         (keystore_slot_domain),
    .keystore_slot_gen            (keystore_slot_gen),
    .keystore_slot_weight         (keystore_slot_weight),
    .keystore_slot_max_rd         (keystore_slot_max_rd),
    .keystore_slot_max_wr         (keystore_slot_max_wr),
    .arb_keystore_pick_valid      (arb_optable_pick_valid),
    .arb_keystore_pick_slot       (arb_optable_pick_slot),
    .arb_keystore_pick_refuse     (arb_optable_pick_refuse),
    .mac_keystore_out_valid       (mac_out_valid),
    .mac_keystore_out             (mac_out),
    .ingress_keystore_rdone_valid (ingress_top_rdone_valid),
    .ingress_keystore_rdone_slot  (ingress_top_rdone_slot),
    .keystore_optable_query_slot  (keystore_optable_query_slot),
    .optable_keystore_slot_live   (optable_keystore_slot_live),
    .tweak_keystore_rd_en         (tweak_keystore_rd_en),
    .tweak_keystore_rd_slot       (tweak_keystore_rd_slot),
    .keystore_tweak_rd_key        (keystore_tweak_rd_key),
    .keystore_tweak_block         (keystore_tweak_block),
    .mac_keystore_rd_en           (mac_keystore_rd_en),
    .mac_keystore_rd_slot         (mac_keystore_rd_slot),
    .keystore_mac_rd_key          (keystore_mac_rd_key),
    .keystore_mac_block           (keystore_mac_block),
    .search_keystore_rd_en        (search_keystore_rd_en),
    .search_keystore_rd_slot      (search_keystore_rd_slot),
    .keystore_search_rd_key       (keystore_search_rd_key),
    .keystore_search_block        (keystore_search_block)
  );

  // tweak pipeline
  smie_tweak u_tweak (
    .clk                      (clk),
    .rst_n                    (rst_core_n),
    .optable_tweak_grant_valid(optable_tweak_grant_valid),
    .optable_tweak_grant      (optable_tweak_grant),
    .tweak_keystore_rd_en     (tweak_keystore_rd_en),
    .tweak_keystore_rd_slot   (tweak_keystore_rd_slot),
    .keystore_tweak_rd_key    (keystore_tweak_rd_key),
    .mac_tweak_rd_en          (mac_tweak_rd_en),
    .mac_tweak_rd_op          (mac_tweak_rd_op),
    .tweak_mac_rd_tweak       (tweak_mac_rd_tweak),
    .tweak_mac_rd_ctx         (tweak_mac_rd_ctx),
    .tweak_dnport_ar_valid    (tweak_dnport_ar_valid),
    .tweak_dnport_ar          (tweak_dnport_ar),
    .tweak_wpath_wtag_valid   (tweak_wpath_wtag_valid),
    .tweak_wpath_wtag         (tweak_wpath_wtag)
  );

  // mac pipeline
  smie_mac u_mac (
    .clk                   (clk),
    .rst_n                 (rst_core_n),
    .wpath_mac_merge_valid (wpath_mac_merge_valid),
    .wpath_mac_merge       (wpath_mac_merge),
    .mac_wpath_merge_ready (mac_wpath_merge_ready),
    .dnport_mac_rline_valid(dnport_mac_rline_valid),
    .dnport_mac_rline      (dnport_mac_rline),
    .mac_dnport_rline_ready(mac_dnport_rline_ready),
    .wpath_mac_wtag_valid  (wpath_mac_wtag_valid),
    .wpath_mac_wtag        (wpath_mac_wtag),
    .mac_wpath_wtag_ready  (mac_wpath_wtag_ready),
    .keystore_mac_block    (keystore_mac_block),
    .mac_keystore_rd_en    (mac_keystore_rd_en),
    .mac_keystore_rd_slot  (mac_keystore_rd_slot),
    .keystore_mac_rd_key   (keystore_mac_rd_key),
    .keystore_mac_slot_gen (keystore_slot_gen),
    .mac_tweak_rd_en       (mac_tweak_rd_en),
    .mac_tweak_rd_op       (mac_tweak_rd_op),
    .tweak_mac_rd_tweak    (tweak_mac_rd_tweak),
    .tweak_mac_rd_ctx      (tweak_mac_rd_ctx),
    .mac_out_valid         (mac_out_valid),
    .mac_out               (mac_out)
  );

  // downstream port
  smie_dnport u_dnport (
    .clk                        (clk),
    .rst_n                      (rst_core_n),
    .m_axi_awid                 (m_axi_awid),
    .m_axi_awaddr               (m_axi_awaddr),
    .m_axi_awlen                (m_axi_awlen),
    .m_axi_awsize               (m_axi_awsize),
    .m_axi_awburst              (m_axi_awburst),
    .m_axi_awvalid              (m_axi_awvalid),
    .m_axi_awready              (m_axi_awready),
    .m_axi_wdata                (m_axi_wdata),
    .m_axi_wstrb                (m_axi_wstrb),
    .m_axi_wlast                (m_axi_wlast),
    .m_axi_wuser                (m_axi_wuser),
    .m_axi_wvalid               (m_axi_wvalid),
    .m_axi_wready               (m_axi_wready),
    .m_axi_bid                  (m_axi_bid),
    .m_axi_bresp                (m_axi_bresp),
    .m_axi_bvalid               (m_axi_bvalid),
    .m_axi_bready               (m_axi_bready),
    .m_axi_arid                 (m_axi_arid),
    .m_axi_araddr               (m_axi_araddr),
    .m_axi_arlen                (m_axi_arlen),
    .m_axi_arsize               (m_axi_arsize),
    .m_axi_arburst              (m_axi_arburst),
    .m_axi_arvalid              (m_axi_arvalid),
    .m_axi_arready              (m_axi_arready),
    .m_axi_rid                  (m_axi_rid),
    .m_axi_rdata                (m_axi_rdata),
    .m_axi_rresp                (m_axi_rresp),
    .m_axi_rlast                (m_axi_rlast),
    .m_axi_ruser                (m_axi_ruser),
    .m_axi_rvalid               (m_axi_rvalid),
    .m_axi_rready               (m_axi_rready),
    .tweak_dnport_ar_valid      (tweak_dnport_ar_valid),
    .tweak_dnport_ar            (tweak_dnport_ar),
    .dnport_arb_ar_credit       (dnport_arb_ar_credit),
    .wpath_dnport_wline_valid   (wpath_dnport_wline_valid),
    .wpath_dnport_wline         (wpath_dnport_wline),
    .dnport_wpath_wline_ready   (dnport_wpath_wline_ready),
    .dnport_mac_rline_valid     (dnport_mac_rline_valid),
    .dnport_mac_rline           (dnport_mac_rline),
    .mac_dnport_rline_ready     (mac_dnport_rline_ready),
    .dnport_optable_cpl_rd_valid(dnport_optable_cpl_rd_valid),
    .dnport_optable_cpl_rd_op   (dnport_optable_cpl_rd_op),
    .dnport_optable_cpl_wr_valid(dnport_optable_cpl_wr_valid),
    .dnport_optable_cpl_wr_op   (dnport_optable_cpl_wr_op),
    .dnport_faultq_valid        (dnport_faultq_valid),
    .dnport_faultq_domain       (dnport_faultq_domain),
    .dnport_faultq_record       (dnport_faultq_record),
    .dnport_maint_bdone_valid   (dnport_maint_bdone_valid),
    .dnport_maint_bdone_kind    (dnport_maint_bdone_kind)
  );

  // write path
  smie_wpath u_wpath (
    .clk                      (clk),
    .rst_n                    (rst_core_n),
    .ingress_wpath_wbeat_valid(ingress_wpath_wbeat_valid),
    .ingress_wpath_wbeat_trk  (ingress_wpath_wbeat_trk),
    .ingress_wpath_wbeat_data (ingress_wpath_wbeat_data),
    .ingress_wpath_wbeat_strb (ingress_wpath_wbeat_strb),
    .wpath_ingress_wbeat_ready(wpath_ingress_wbeat_ready),
    .tweak_wpath_wtag_valid   (tweak_wpath_wtag_valid),
    .tweak_wpath_wtag         (tweak_wpath_wtag),
    .wpath_arb_wtag_credit    (wpath_arb_wtag_credit),
    .wpath_mac_merge_valid    (wpath_mac_merge_valid),
    .wpath_mac_merge          (wpath_mac_merge),
    .mac_wpath_merge_ready    (mac_wpath_merge_ready),
    .wpath_mac_wtag_valid     (wpath_mac_wtag_valid),
    .wpath_mac_wtag           (wpath_mac_wtag),
    .mac_wpath_wtag_ready     (mac_wpath_wtag_ready),
    .mac_out_valid            (mac_out_valid),
    .mac_out                  (mac_out),
    .optable_refuse_valid     (optable_refuse_valid),
    .optable_refuse           (optable_refuse),
    .wpath_search_rd_en       (wpath_search_rd_en),
    .wpath_search_rd_job      (wpath_search_rd_job),
    .search_wpath_rd_data     (search_wpath_rd_data),
    .wpath_dnport_wline_valid (wpath_dnport_wline_valid),
    .wpath_dnport_wline       (wpath_dnport_wline),
    .dnport_wpath_wline_ready (dnport_wpath_wline_ready),
    .wpath_arb_wq_credit      (wpath_arb_wq_credit),
    .wpath_ingress_bmac_valid (wpath_ingress_bmac_valid),
    .wpath_ingress_bmac       (wpath_ingress_bmac),
    .wpath_ingress_bref_valid (wpath_ingress_bref_valid),
    .wpath_ingress_bref       (wpath_ingress_bref),
    .wpath_optable_cpl_valid  (wpath_optable_cpl_valid),
    .wpath_optable_cpl_op     (wpath_optable_cpl_op)
  );

  // read verifier
  smie_rverify u_rverify (
    .clk                     (clk),
    .rst_n                   (rst_core_n),
    .mac_out_valid           (mac_out_valid),
    .mac_out                 (mac_out),
    .optable_refuse_valid    (optable_refuse_valid),
    .optable_refuse          (optable_refuse),
    .ingress_rverify_order_ok(ingress_rverify_order_ok),
    .ingress_rverify_room    (ingress_rverify_room),
    .rverify_ingress_r_valid (rverify_ingress_r_valid),
    .rverify_ingress_r       (rverify_ingress_r),
    .rverify_faultq_valid    (rverify_faultq_valid),
    .rverify_faultq_domain   (rverify_faultq_domain),
    .rverify_faultq_record   (rverify_faultq_record)
  );

  // fault queues
  smie_faultq u_faultq (
    .clk                     (clk),
    .rst_n                   (rst_core_n),
    .rverify_faultq_valid    (rverify_faultq_valid),
    .rverify_faultq_domain   (rverify_faultq_domain),
    .rverify_faultq_record   (rverify_faultq_record),
    .dnport_faultq_valid     (dnport_faultq_valid),
    .dnport_faultq_domain    (dnport_faultq_domain),
    .dnport_faultq_record    (dnport_faultq_record),
    .regs_faultq_pop_valid   (regs_faultq_pop_valid),
    .regs_faultq_pop_domain  (regs_faultq_pop_domain),
    .regs_faultq_clear_valid (regs_faultq_clear_valid),
    .regs_faultq_clear_domain(regs_faultq_clear_domain),
    .faultq_regs_count       (faultq_regs_count),
    .faultq_regs_head        (faultq_regs_head),
    .faultq_regs_overflow    (faultq_regs_overflow),
    .faultq_regs_drops       (faultq_regs_drops)
  );

  // registers
  smie_regs #(
    .SMIE_HAS_SEARCH(SMIE_HAS_SEARCH),
    .SMIE_HAS_SCRUB (SMIE_HAS_SCRUB)
  ) u_regs (
    .clk                      (clk),
    .rst_n                    (rst_core_n),
    .keystore_regs_ready      (keystore_top_ready),
    .psel                     (psel),
    .penable                  (penable),
    .pwrite                   (pwrite),
    .paddr                    (paddr),
    .pwdata                   (pwdata),
    .prdata                   (prdata),
    .pready                   (pready),
    .pslverr                  (pslverr),
    .regs_keystore_cmd_valid  (regs_keystore_cmd_valid),
    .regs_keystore_cmd        (regs_keystore_cmd),
    .keystore_regs_cmd_ready  (keystore_regs_cmd_ready),
    .keystore_regs_done_valid (keystore_regs_done_valid),
    .keystore_regs_done_status(keystore_regs_done_status),
    .keystore_regs_done_page  (keystore_regs_done_page),
    .keystore_regs_slot_bound (keystore_slot_bound),
    .keystore_regs_slot_domain(keystore_slot_domain),
    .keystore_regs_slot_usable(keystore_slot_usable),
    .regs_arb_src_weight      (regs_arb_src_weight),
    .regs_init_cmd_valid      (regs_init_cmd_valid),
    .regs_init_cmd            (regs_init_cmd),
    .init_regs_cmd_ready      (init_regs_cmd_ready),
    .init_regs_done_valid     (init_regs_done_valid),
    .init_regs_done_page      (init_regs_done_page),
    .init_regs_done_status    (init_regs_done_status),
    .regs_scrub_cmd_valid     (regs_scrub_cmd_valid),
    .regs_scrub_cmd           (regs_scrub_cmd),
    .regs_scrub_enable        (regs_scrub_enable),
    .regs_scrub_interval      (regs_scrub_interval),
    .regs_search_cmd_valid    (regs_search_cmd_valid),
    .regs_search_cmd          (regs_search_cmd),
    .search_regs_done_valid   (search_regs_done_valid),
    .search_regs_done_page    (search_regs_done_page),
    .search_regs_done_result  (search_regs_done_result),
    .regs_faultq_pop_valid    (regs_faultq_pop_valid),
    .regs_faultq_pop_domain   (regs_faultq_pop_domain),
    .regs_faultq_clear_valid  (regs_faultq_clear_valid),
    .regs_faultq_clear_domain (regs_faultq_clear_domain),
    .faultq_regs_count        (faultq_regs_count),
    .faultq_regs_head         (faultq_regs_head),
    .faultq_regs_overflow     (faultq_regs_overflow),
    .faultq_regs_drops        (faultq_regs_drops),
    .irq                      (irq)
  );

endmodule
