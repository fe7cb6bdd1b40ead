module smie_search_chk
  import smie_pkg::*;
  import smie_regs_pkg::*;
  import smie_search_pkg::*;
#(
    localparam int unsigned STATE_W = 3
) (
    input logic                                                   clk,
    input logic                                                   rst_n,
    input logic                                                   regs_search_cmd_valid,
    input logic                [    DOMAIN_W-1:0]                 regs_search_cmd_page,
    input logic                                                   search_regs_done_valid,
    input logic                [    DOMAIN_W-1:0]                 search_regs_done_page,
    // the flip indices themselves are checked by the testbenches
    /* verilator lint_off UNUSEDSIGNAL */
    input smie_search_result_t                                    search_regs_done_result,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                                   search_keystore_rd_en,
    input logic                                                   keystore_search_block,
    input logic                                                   search_maint_req_valid,
    input smie_req_t                                              search_maint_req,
    input logic                                                   maint_search_req_ready,
    input logic                                                   ctrl_jobs_busy,
    input logic                [       KEY_W-1:0]                 ctrl_key_k1,
    input logic                [       KEY_W-1:0]                 ctrl_key_k2,
    input logic                                                   ahead_feed_valid,
    input smie_search_tag_t                                       ahead_feed_tag,
    input logic                                                   feed_ahead_pop,
    input smie_search_tag_t                                       feed_ahead_pop_tag,
    input logic                                                   ahead_push,
    input logic                [ AHEAD_CNT_W-1:0]                 ahead_count,
    input logic                [ AHEAD_CNT_W-1:0]                 ahead_reserved,
    input logic                                                   feed_b_valid,
    input smie_search_pos_t                                       feed_b_pos,
    input logic                [MAX_WEIGHT_W-1:0]                 jobs_ctrl_limit,
    input logic                                                   optable_refuse_valid,
    input smie_ctx_t                                              optable_refuse,
    input logic                                                   mac_out_valid,
    input smie_mac_out_t                                          mac_out,
    input logic                [ NUM_DOMAINS-1:0]                 search_optable_job_stale,
    input logic                [ NUM_DOMAINS-1:0][   STATE_W-1:0] jobs_state,
    input logic                [ NUM_DOMAINS-1:0][   EPOCH_W-1:0] jobs_epoch,
    input logic                [ NUM_DOMAINS-1:0][NUM_EPOCHS-1:0] jobs_raw_fly,
    input logic                [ NUM_DOMAINS-1:0]                 jobs_wb_fly,
    input logic                [ NUM_DOMAINS-1:0]                 jobs_watch_stale
);

  // job states, the values of smie_search_jobs
  localparam logic [STATE_W-1:0] JOB_IDLE = 3'd0;
  localparam logic [STATE_W-1:0] JOB_RAW_REQ = 3'd1;
  localparam logic [STATE_W-1:0] JOB_RAW_WAIT = 3'd2;
  localparam logic [STATE_W-1:0] JOB_DONE = 3'd6;

  // raw reads and ungranted write-backs: one per job, one left by a release on the host page,
  // and one per domain whose job went stale between the raw line's mac input and output
  localparam int unsigned SEARCH_OPS_MAX = 2 * NUM_DOMAINS + 1;
  localparam int unsigned ENDED_RAW_MAX = 2;

  // the reset is used only as an asynchronous flop reset, so properties wait on this flop
  logic checks_on_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checks_on_q <= 1'b0;
    end else begin
      checks_on_q <= 1'b1;
    end
  end

  // jobs accepted and not yet ended, one per page
  logic [NUM_DOMAINS-1:0] running_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= '0;
    end else begin
      for (int unsigned d = 0; d < NUM_DOMAINS; d++) begin
        if (regs_search_cmd_valid && (regs_search_cmd_page == DOMAIN_W'(d))) begin
          running_q[d] <= 1'b1;
        end else if (search_regs_done_valid && (search_regs_done_page == DOMAIN_W'(d))) begin
          running_q[d] <= 1'b0;
        end
      end
    end
  end

  search_cmd_idle_a :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
      regs_search_cmd_valid |-> !running_q[regs_search_cmd_page]);

  search_done_once_a :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
      search_regs_done_valid |-> running_q[search_regs_done_page]);

  // result codes and flip registers
  search_done_code_a :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
      search_regs_done_valid |-> search_regs_done_result.code inside {
      CORRECT_FIXED, CORRECT_NONE, CORRECT_AMBIGUOUS, CORRECT_STALE});

  search_done_flips_a :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
      search_regs_done_valid && (search_regs_done_result.code != CORRECT_FIXED)
      |-> (search_regs_done_result.flip_valid == '0) && (search_regs_done_result.data_weight == '0));

  search_done_weight_a :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
      search_regs_done_valid |-> search_regs_done_result.flip_valid
      == MAX_FLIPS'((1 << search_regs_done_result.data_weight) - 1));

  cov_correct_fixed :
  cover property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
      search_regs_done_valid && (search_regs_done_result.code == CORRECT_FIXED));
  cov_correct_none :
  cover property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
      search_regs_done_valid && (search_regs_done_result.code == CORRECT_NONE));
  cov_correct_ambiguous :
  cover property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
      search_regs_done_valid && (search_regs_done_result.code == CORRECT_AMBIGUOUS));
  cov_correct_stale :
  cover property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
      search_regs_done_valid && (search_regs_done_result.code == CORRECT_STALE));
  cov_correct_shared :
  cover property (@(posedge clk) disable iff (!rst_n || !checks_on_q) $countones(running_q) > 1);

  // key copy, never read while the key store writes
  search_key_block_a :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
      search_keystore_rd_en |-> !keystore_search_block);

  search_key_idle_a :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
      !ctrl_jobs_busy |-> (ctrl_key_k1 == '0) && (ctrl_key_k2 == '0));

  // maintenance request held until taken
  search_req_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
      search_maint_req_valid && !maint_search_req_ready
      |=> search_maint_req_valid && $stable(
      search_maint_req
  ));

  // a request names the epoch and domain of an operation in flight
  logic [DOMAIN_W-1:0] req_domain;
  logic [ EPOCH_W-1:0] req_epoch;
  logic                req_tracked;

  assign req_domain = search_maint_req.trk[DOMAIN_W-1:0];
  assign req_epoch = search_maint_req.trk[DOMAIN_W+:EPOCH_W];
  assign req_tracked = (search_maint_req.kind == OP_RAW) ? jobs_raw_fly[req_domain][req_epoch]
      : jobs_wb_fly[req_domain] && (jobs_epoch[req_domain] == req_epoch);

  search_req_kind_a :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
      search_maint_req_valid |-> (search_maint_req.kind inside {OP_RAW, OP_WBACK})
      && req_tracked && (search_maint_req.src == '0)
      && (search_maint_req.axi_id == '0) && (search_maint_req.arrival == '0));

  // a write-back is refused as stale only for its own job
  search_wback_refuse_own_a :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
      optable_refuse_valid && (optable_refuse.src == SRC_W'(SRC_MAINT))
      && (optable_refuse.kind == OP_WBACK)
      |-> search_optable_job_stale[optable_refuse.trk[DOMAIN_W-1:0]]
      && jobs_watch_stale[optable_refuse.trk[DOMAIN_W-1:0]]);

  // every raw read that ends was in flight under its epoch
  logic [DOMAIN_W-1:0] mac_domain;
  logic [ EPOCH_W-1:0] mac_epoch;
  logic                mac_raw;
  logic [DOMAIN_W-1:0] refuse_domain;
  logic [ EPOCH_W-1:0] refuse_epoch;
  logic                refuse_raw;

  assign mac_domain = mac_out.ctx.trk[DOMAIN_W-1:0];
  assign mac_epoch = mac_out.ctx.trk[DOMAIN_W+:EPOCH_W];
  assign mac_raw = mac_out_valid && (mac_out.ctx.src == SRC_W'(SRC_MAINT))
      && (mac_out.ctx.kind == OP_RAW);
  assign refuse_domain = optable_refuse.trk[DOMAIN_W-1:0];
  assign refuse_epoch = optable_refuse.trk[DOMAIN_W+:EPOCH_W];
  assign refuse_raw = optable_refuse_valid && (optable_refuse.src == SRC_W'(SRC_MAINT))
      && (optable_refuse.kind == OP_RAW);

  search_raw_end_tracked_a :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
      (!mac_raw || jobs_raw_fly[mac_domain][mac_epoch])
      && (!refuse_raw || jobs_raw_fly[refuse_domain][refuse_epoch]));

  // The line of the current epoch reaches the job only while it waits for it or after the job
  // has ended, so the line store and the result take no line of another job.
  search_raw_line_current_a :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
      mac_raw && (jobs_epoch[mac_domain] == mac_epoch)
      |-> jobs_state[mac_domain] inside {JOB_RAW_WAIT, JOB_DONE, JOB_IDLE});

  // epochs and operations of each job
  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_epoch
    logic [NUM_EPOCHS-1:0] ended_raw;

    assign ended_raw = jobs_raw_fly[d] & ~((jobs_state[d] == JOB_RAW_WAIT)
        ? NUM_EPOCHS'(1) << jobs_epoch[d] : '0);

    search_epoch_free_a :
    assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
        regs_search_cmd_valid && (regs_search_cmd_page == DOMAIN_W'(d))
        && (jobs_state[d] == JOB_IDLE) |-> !(&jobs_raw_fly[d]));

    search_ended_raw_a :
    assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q) $countones(
        ended_raw
    ) <= ENDED_RAW_MAX);

    search_epoch_own_a :
    assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
        ((jobs_state[d] != JOB_RAW_REQ) || !jobs_raw_fly[d][jobs_epoch[d]])
        && ((jobs_state[d] != JOB_RAW_WAIT) || jobs_raw_fly[d][jobs_epoch[d]]));

    search_wb_in_job_a :
    assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
        jobs_state[d] inside {JOB_IDLE, JOB_DONE} |-> !jobs_wb_fly[d]);
  end

  search_ops_max_a :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q) ($countones(
      jobs_raw_fly
  ) + $countones(
      jobs_wb_fly
  )) <= SEARCH_OPS_MAX);

  // the run-ahead fifo serves the outer sets in order
  search_fifo_pop_a :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
      feed_ahead_pop |-> ahead_feed_valid && (ahead_feed_tag == feed_ahead_pop_tag));

  // room is reserved at issue, so a push always fits
  search_fifo_room_a :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
      (ahead_count <= ahead_reserved) && (ahead_reserved <= AHEAD_CNT_W'(AHEAD_DEPTH))
      && (!ahead_push || (ahead_count != AHEAD_CNT_W'(AHEAD_DEPTH))));

  // candidates stay within the weight limit and keep their indices ordered
  search_cand_order_a :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
      feed_b_valid |-> (feed_b_pos.weight <= jobs_ctrl_limit)
      && ((feed_b_pos.weight < 2'd2) || (feed_b_pos.first < feed_b_pos.inner))
      && ((feed_b_pos.weight < 2'd3) || (feed_b_pos.first < feed_b_pos.second
      && feed_b_pos.second < feed_b_pos.inner)));

endmodule
