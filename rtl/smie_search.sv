module smie_search
  import smie_pkg::*;
  import smie_regs_pkg::*;
  import smie_search_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // jobs, one per domain
    input  logic                               regs_search_cmd_valid,
    input  smie_search_cmd_t                   regs_search_cmd,
    output logic                               search_regs_done_valid,
    output logic                [DOMAIN_W-1:0] search_regs_done_page,
    output smie_search_result_t                search_regs_done_result,

    // search key copy, row one cycle after the read
    output logic                  search_keystore_rd_en,
    output logic [    SLOT_W-1:0] search_keystore_rd_slot,
    input  logic [KEY_PAIR_W-1:0] keystore_search_rd_key,
    input  logic                  keystore_search_block,

    // slot state
    input logic [NUM_SLOTS-1:0] keystore_search_slot_hold,
    input logic [NUM_SLOTS-1:0] keystore_search_slot_closing,

    // raw reads and write-backs
    output logic      search_maint_req_valid,
    output smie_req_t search_maint_req,
    input  logic      maint_search_req_ready,

    // grants, refusals and mac results, for job events and the stale watch
    input logic          optable_tweak_grant_valid,
    input smie_ctx_t     optable_tweak_grant,
    input logic          optable_refuse_valid,
    input smie_ctx_t     optable_refuse,
    input logic          mac_out_valid,
    input smie_mac_out_t mac_out,

    // write-backs of stale jobs are refused, one level per job
    output logic [NUM_DOMAINS-1:0] search_optable_job_stale,

    // corrected line of a job, one cycle after the read
    input  logic                wpath_search_rd_en,
    input  logic [DOMAIN_W-1:0] wpath_search_rd_job,
    output logic [  DATA_W-1:0] search_wpath_rd_data
);

  logic                                             cand_accept;
  smie_search_pos_t                                 cmp_pos_q;

  // engine control
  logic             [ NUM_DOMAINS-1:0]              jobs_ctrl_ready;
  logic                                             jobs_ctrl_kill;
  logic             [      SLOT_W-1:0]              jobs_ctrl_slot;
  logic             [      LINE_W-1:0]              jobs_ctrl_line;
  logic             [MAX_WEIGHT_W-1:0]              jobs_ctrl_limit;
  smie_search_pos_t                                 jobs_ctrl_pos;
  logic             [      DATA_W-1:0]              jobs_engine_data;
  logic             [       TAG_W-1:0]              jobs_engine_stored_tag;
  logic                                             ctrl_jobs_busy;
  logic             [    DOMAIN_W-1:0]              ctrl_jobs_active;
  logic                                             ctrl_jobs_save;
  smie_search_pos_t                                 ctrl_jobs_save_pos;
  logic                                             ctrl_jobs_save_finished;
  logic             [       KEY_W-1:0]              ctrl_key_k1;
  logic             [       KEY_W-1:0]              ctrl_key_k2;
  logic                                             ctrl_clear;
  logic                                             ctrl_ahead_pro_valid;
  logic             [     BLOCK_W-1:0]              ctrl_ahead_pro_plain;
  logic                                             ctrl_ahead_pro_tweak;
  logic             [ BLOCK_SEL_W-1:0]              ctrl_ahead_pro_index;
  logic                                             ahead_ctrl_pro_valid;
  logic                                             ahead_ctrl_pro_tweak;
  logic             [ BLOCK_SEL_W-1:0]              ahead_ctrl_pro_index;
  logic             [     BLOCK_W-1:0]              ahead_ctrl_pro_value;
  logic             [  NUM_BLOCKS-1:0][BLOCK_W-1:0] ctrl_tweak;
  logic             [  NUM_BLOCKS-1:0][BLOCK_W-1:0] ctrl_block;
  logic             [     BLOCK_W-1:0]              ctrl_block_sum;
  logic                                             ctrl_feed_start;
  logic                                             ctrl_feed_run;
  logic                                             ctrl_ahead_start;
  logic                                             ctrl_ahead_run;
  logic                                             feed_ctrl_issue;
  logic                                             feed_ctrl_finished;
  smie_search_pos_t                                 feed_ctrl_pos;
  logic                                             pipes_ctrl_busy;

  // run-ahead fifo and pipeline b input
  logic                                             ahead_feed_valid;
  logic             [     BLOCK_W-1:0]              ahead_feed_value;
  logic                                             feed_ahead_pop;
  // the set tags of the fifo are compared by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  smie_search_tag_t                                 ahead_feed_tag;
  smie_search_tag_t                                 feed_ahead_pop_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                             feed_b_valid;
  logic             [     BLOCK_W-1:0]              feed_b_plain;
  logic             [     BLOCK_W-1:0]              feed_b_outer;
  smie_search_pos_t                                 feed_b_pos;

  smie_search_jobs u_jobs (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .regs_search_cmd_valid       (regs_search_cmd_valid),
      .regs_search_cmd             (regs_search_cmd),
      .search_regs_done_valid      (search_regs_done_valid),
      .search_regs_done_page       (search_regs_done_page),
      .search_regs_done_result     (search_regs_done_result),
      .keystore_search_slot_hold   (keystore_search_slot_hold),
      .keystore_search_slot_closing(keystore_search_slot_closing),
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
      .search_wpath_rd_data        (search_wpath_rd_data),
      .jobs_ctrl_ready             (jobs_ctrl_ready),
      .jobs_ctrl_kill              (jobs_ctrl_kill),
      .jobs_ctrl_slot              (jobs_ctrl_slot),
      .jobs_ctrl_line              (jobs_ctrl_line),
      .jobs_ctrl_limit             (jobs_ctrl_limit),
      .jobs_ctrl_pos               (jobs_ctrl_pos),
      .jobs_engine_data            (jobs_engine_data),
      .jobs_engine_stored_tag      (jobs_engine_stored_tag),
      .ctrl_jobs_busy              (ctrl_jobs_busy),
      .ctrl_jobs_active            (ctrl_jobs_active),
      .ctrl_jobs_save              (ctrl_jobs_save),
      .ctrl_jobs_save_pos          (ctrl_jobs_save_pos),
      .ctrl_jobs_save_finished     (ctrl_jobs_save_finished),
      .cand_accept                 (cand_accept),
      .cand_pos                    (cmp_pos_q)
  );

  smie_search_ctrl u_ctrl (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .jobs_ctrl_ready        (jobs_ctrl_ready),
      .jobs_ctrl_kill         (jobs_ctrl_kill),
      .jobs_ctrl_slot         (jobs_ctrl_slot),
      .jobs_ctrl_line         (jobs_ctrl_line),
      .jobs_ctrl_data         (jobs_engine_data),
      .ctrl_jobs_busy         (ctrl_jobs_busy),
      .ctrl_jobs_active       (ctrl_jobs_active),
      .ctrl_jobs_save         (ctrl_jobs_save),
      .ctrl_jobs_save_pos     (ctrl_jobs_save_pos),
      .ctrl_jobs_save_finished(ctrl_jobs_save_finished),
      .search_keystore_rd_en  (search_keystore_rd_en),
      .search_keystore_rd_slot(search_keystore_rd_slot),
      .keystore_search_rd_key (keystore_search_rd_key),
      .keystore_search_block  (keystore_search_block),
      .ctrl_key_k1            (ctrl_key_k1),
      .ctrl_key_k2            (ctrl_key_k2),
      .ctrl_clear             (ctrl_clear),
      .ctrl_ahead_pro_valid   (ctrl_ahead_pro_valid),
      .ctrl_ahead_pro_plain   (ctrl_ahead_pro_plain),
      .ctrl_ahead_pro_tweak   (ctrl_ahead_pro_tweak),
      .ctrl_ahead_pro_index   (ctrl_ahead_pro_index),
      .ahead_ctrl_pro_valid   (ahead_ctrl_pro_valid),
      .ahead_ctrl_pro_tweak   (ahead_ctrl_pro_tweak),
      .ahead_ctrl_pro_index   (ahead_ctrl_pro_index),
      .ahead_ctrl_pro_value   (ahead_ctrl_pro_value),
      .ctrl_tweak             (ctrl_tweak),
      .ctrl_block             (ctrl_block),
      .ctrl_block_sum         (ctrl_block_sum),
      .ctrl_feed_start        (ctrl_feed_start),
      .ctrl_feed_run          (ctrl_feed_run),
      .ctrl_ahead_start       (ctrl_ahead_start),
      .ctrl_ahead_run         (ctrl_ahead_run),
      .feed_ctrl_issue        (feed_ctrl_issue),
      .feed_ctrl_finished     (feed_ctrl_finished),
      .feed_ctrl_pos          (feed_ctrl_pos),
      .pipes_ctrl_busy        (pipes_ctrl_busy)
  );

  // pipeline a, prologue and the outer flipped blocks
  smie_search_ahead u_ahead (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ctrl_ahead_start    (ctrl_ahead_start),
      .ctrl_ahead_run      (ctrl_ahead_run),
      .ctrl_ahead_flush    (ctrl_clear),
      .ctrl_ahead_wipe     (ctrl_clear),
      .ctrl_ahead_pos      (jobs_ctrl_pos),
      .ctrl_ahead_limit    (jobs_ctrl_limit),
      .ctrl_ahead_key      (ctrl_key_k1),
      .ctrl_ahead_pro_valid(ctrl_ahead_pro_valid),
      .ctrl_ahead_pro_plain(ctrl_ahead_pro_plain),
      .ctrl_ahead_pro_tweak(ctrl_ahead_pro_tweak),
      .ctrl_ahead_pro_index(ctrl_ahead_pro_index),
      .ahead_ctrl_pro_valid(ahead_ctrl_pro_valid),
      .ahead_ctrl_pro_tweak(ahead_ctrl_pro_tweak),
      .ahead_ctrl_pro_index(ahead_ctrl_pro_index),
      .ahead_ctrl_pro_value(ahead_ctrl_pro_value),
      .jobs_ahead_data     (jobs_engine_data),
      .ctrl_ahead_tweak    (ctrl_tweak),
      .ahead_feed_valid    (ahead_feed_valid),
      .ahead_feed_value    (ahead_feed_value),
      .ahead_feed_tag      (ahead_feed_tag),
      .feed_ahead_pop      (feed_ahead_pop)
  );

  smie_search_feed u_feed (
      .clk                (clk),
      .rst_n              (rst_n),
      .ctrl_feed_start    (ctrl_feed_start),
      .ctrl_feed_run      (ctrl_feed_run),
      .ctrl_feed_flush    (ctrl_clear),
      .ctrl_feed_pos      (jobs_ctrl_pos),
      .ctrl_feed_limit    (jobs_ctrl_limit),
      .feed_ctrl_issue    (feed_ctrl_issue),
      .feed_ctrl_finished (feed_ctrl_finished),
      .feed_ctrl_pos      (feed_ctrl_pos),
      .jobs_feed_data     (jobs_engine_data),
      .ctrl_feed_tweak    (ctrl_tweak),
      .ctrl_feed_block    (ctrl_block),
      .ctrl_feed_block_sum(ctrl_block_sum),
      .ahead_feed_valid   (ahead_feed_valid),
      .ahead_feed_value   (ahead_feed_value),
      .feed_ahead_pop     (feed_ahead_pop),
      .feed_ahead_pop_tag (feed_ahead_pop_tag),
      .feed_b_valid       (feed_b_valid),
      .feed_b_plain       (feed_b_plain),
      .feed_b_outer       (feed_b_outer),
      .feed_b_pos         (feed_b_pos)
  );

  // pipeline b, the block of the inner flipped bit
  typedef struct packed {
    logic [BLOCK_W-1:0] outer;
    smie_search_pos_t   pos;
  } b_side_t;

  b_side_t               b_in_side;
  logic                  b_out_valid;
  logic    [BLOCK_W-1:0] b_out_state;
  b_side_t               b_out_side;
  logic                  b_busy;

  assign b_in_side = '{outer: feed_b_outer, pos: feed_b_pos};

  smie_search_aes #(
      .SIDE_W($bits(b_side_t))
  ) u_aes_b (
      .clk      (clk),
      .rst_n    (rst_n),
      .aes_flush(ctrl_clear),
      .aes_wipe (ctrl_clear),
      .in_valid (feed_b_valid),
      .in_plain (feed_b_plain),
      .in_key   (ctrl_key_k1),
      .in_side  (b_in_side),
      .out_valid(b_out_valid),
      .out_state(b_out_state),
      .out_side (b_out_side),
      .aes_busy (b_busy)
  );

  // final pipeline under k2, the lane sum rides in its first stage
  logic                           final_out_valid;
  // the tag keeps bytes 0 to 7 of the last round only
  /* verilator lint_off UNUSEDSIGNAL */
  logic             [BLOCK_W-1:0] final_out_state;
  /* verilator lint_on UNUSEDSIGNAL */
  smie_search_pos_t               final_out_pos;
  logic                           final_busy;

  smie_search_aes #(
      .SIDE_W($bits(smie_search_pos_t))
  ) u_aes_final (
      .clk      (clk),
      .rst_n    (rst_n),
      .aes_flush(ctrl_clear),
      .aes_wipe (ctrl_clear),
      .in_valid (b_out_valid),
      .in_plain (b_out_state ^ b_out_side.outer),
      .in_key   (ctrl_key_k2),
      .in_side  (b_out_side.pos),
      .out_valid(final_out_valid),
      .out_state(final_out_state),
      .out_side (final_out_pos),
      .aes_busy (final_busy)
  );

  // compare stage
  logic                    cmp_valid_q;
  logic [       TAG_W-1:0] cmp_diff_q;
  logic [MAX_WEIGHT_W-1:0] cmp_limit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmp_valid_q <= 1'b0;
    end else begin
      cmp_valid_q <= final_out_valid && !ctrl_clear;
    end
  end

  always_ff @(posedge clk) begin
    if (final_out_valid) begin
      cmp_diff_q <= final_out_state[TAG_W-1:0] ^ jobs_engine_stored_tag;
      cmp_pos_q  <= final_out_pos;
    end
  end

  // accepted within w - j tag bits
  assign cmp_limit = jobs_ctrl_limit - cmp_pos_q.weight;
  assign cand_accept = cmp_valid_q && (tag_distance(cmp_diff_q) <= SYN_W'(cmp_limit));

  assign pipes_ctrl_busy = feed_b_valid || b_busy || final_busy || cmp_valid_q;

endmodule
