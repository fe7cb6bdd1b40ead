module smie_search_jobs
  import smie_pkg::*;
  import smie_regs_pkg::*;
  import smie_search_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // commands and results
    input  logic                               regs_search_cmd_valid,
    input  smie_search_cmd_t                   regs_search_cmd,
    output logic                               search_regs_done_valid,
    output logic                [DOMAIN_W-1:0] search_regs_done_page,
    output smie_search_result_t                search_regs_done_result,

    // slot state
    input logic [NUM_SLOTS-1:0] keystore_search_slot_hold,
    input logic [NUM_SLOTS-1:0] keystore_search_slot_closing,

    // raw reads and write-backs
    output logic      search_maint_req_valid,
    output smie_req_t search_maint_req,
    input  logic      maint_search_req_ready,

    // events, of which the search reads a few fields
    /* verilator lint_off UNUSEDSIGNAL */
    input logic          optable_tweak_grant_valid,
    input smie_ctx_t     optable_tweak_grant,
    input logic          optable_refuse_valid,
    input smie_ctx_t     optable_refuse,
    input logic          mac_out_valid,
    input smie_mac_out_t mac_out,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic [NUM_DOMAINS-1:0] search_optable_job_stale,

    input  logic                wpath_search_rd_en,
    input  logic [DOMAIN_W-1:0] wpath_search_rd_job,
    output logic [  DATA_W-1:0] search_wpath_rd_data,

    // engine
    output logic             [ NUM_DOMAINS-1:0] jobs_ctrl_ready,
    output logic                                jobs_ctrl_kill,
    output logic             [      SLOT_W-1:0] jobs_ctrl_slot,
    output logic             [      LINE_W-1:0] jobs_ctrl_line,
    output logic             [MAX_WEIGHT_W-1:0] jobs_ctrl_limit,
    output smie_search_pos_t                    jobs_ctrl_pos,
    output logic             [      DATA_W-1:0] jobs_engine_data,
    output logic             [       TAG_W-1:0] jobs_engine_stored_tag,
    input  logic                                ctrl_jobs_busy,
    input  logic             [    DOMAIN_W-1:0] ctrl_jobs_active,
    input  logic                                ctrl_jobs_save,
    input  smie_search_pos_t                    ctrl_jobs_save_pos,
    input  logic                                ctrl_jobs_save_finished,

    // acceptances at the compare stage
    input logic             cand_accept,
    input smie_search_pos_t cand_pos
);

  typedef enum logic [2:0] {
    JOB_IDLE     = 3'd0,
    JOB_RAW_REQ  = 3'd1,
    JOB_RAW_WAIT = 3'd2,
    JOB_SEARCH   = 3'd3,
    JOB_WB_REQ   = 3'd4,
    JOB_WB_WAIT  = 3'd5,
    JOB_DONE     = 3'd6
  } job_state_e;

  localparam int unsigned ACCEPT_W = 2;
  localparam logic [ACCEPT_W-1:0] ACCEPT_MANY = 2'd2;

  // job table
  job_state_e       [NUM_DOMAINS-1:0]                     state_q;
  logic             [NUM_DOMAINS-1:0][       EPOCH_W-1:0] epoch_q;
  logic             [NUM_DOMAINS-1:0][        SLOT_W-1:0] slot_q;
  logic             [NUM_DOMAINS-1:0][        LINE_W-1:0] line_q;
  logic             [NUM_DOMAINS-1:0][  MAX_WEIGHT_W-1:0] limit_q;
  smie_search_pos_t [NUM_DOMAINS-1:0]                     pos_q;
  logic             [NUM_DOMAINS-1:0][      ACCEPT_W-1:0] accept_count_q;
  smie_search_pos_t [NUM_DOMAINS-1:0]                     accept_pos_q;
  logic             [NUM_DOMAINS-1:0][CORRECT_CODE_W-1:0] code_q;
  logic             [NUM_DOMAINS-1:0]                     granted_q;

  // operations in flight, raw reads also after their job has ended
  logic             [NUM_DOMAINS-1:0][    NUM_EPOCHS-1:0] raw_fly_q;
  logic             [NUM_DOMAINS-1:0]                     wb_fly_q;
  logic             [NUM_DOMAINS-1:0]                     wb_read_q;

  // stale watch, from the raw read's grant to the end of the job or its write-back
  logic             [NUM_DOMAINS-1:0]                     watch_q;
  logic             [NUM_DOMAINS-1:0]                     watch_stale_q;
  logic             [NUM_DOMAINS-1:0][        SLOT_W-1:0] watch_slot_q;
  logic             [NUM_DOMAINS-1:0][        LINE_W-1:0] watch_line_q;

  // raw line and stored tag, corrected in place for the write-back
  logic             [NUM_DOMAINS-1:0][        DATA_W-1:0] data_q;
  logic             [NUM_DOMAINS-1:0][         TAG_W-1:0] stored_tag_q;

  // request register
  logic                                                   req_valid_q;
  smie_req_t                                              req_q;
  logic                                                   req_load;
  logic             [NUM_DOMAINS-1:0]                     want_raw;
  logic             [NUM_DOMAINS-1:0]                     want_wb;
  logic             [   DOMAIN_W-1:0]                     req_pick;
  logic                                                   req_found;
  logic             [NUM_DOMAINS-1:0]                     raw_issue;
  logic             [NUM_DOMAINS-1:0]                     wb_issue;

  // result register
  logic             [NUM_DOMAINS-1:0]                     done_pick;
  logic             [NUM_DOMAINS-1:0]                     end_abort;

  // own operations and events of the cycle
  logic                                                   grant_maint;
  logic                                                   refuse_maint;
  logic                                                   refuse_raw;
  logic                                                   mac_raw;
  logic                                                   grant_writes;
  logic                                                   pwrite_passed;

  assign grant_maint = optable_tweak_grant_valid && (optable_tweak_grant.src == SRC_W'(SRC_MAINT));
  assign refuse_maint = optable_refuse_valid && (optable_refuse.src == SRC_W'(SRC_MAINT));
  assign refuse_raw = refuse_maint && (optable_refuse.kind == OP_RAW);
  assign mac_raw = mac_out_valid && (mac_out.ctx.src == SRC_W'(SRC_MAINT))
      && (mac_out.ctx.kind == OP_RAW);
  assign grant_writes = optable_tweak_grant_valid
      && (optable_tweak_grant.kind inside {OP_WRITE, OP_INIT, OP_WBACK});
  assign pwrite_passed = mac_out_valid && (mac_out.ctx.kind == OP_PWRITE) && !mac_out.merged
      && mac_out.tag_equal && mac_out.gen_ok && !mac_out.dn_err;

  // trk holds the job epoch above the domain
  if (TRK_W < EPOCH_W + DOMAIN_W) begin : g_trk_check
    $error("TRK_W cannot hold the job epoch and the domain");
  end

  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_job
    localparam logic [DOMAIN_W-1:0] DOMAIN = DOMAIN_W'(d);

    logic       [         TRK_W-1:0] job_trk;
    logic       [    NUM_EPOCHS-1:0] job_epoch;
    logic       [    NUM_EPOCHS-1:0] raw_set;
    logic       [    NUM_EPOCHS-1:0] raw_end;
    logic       [       EPOCH_W-1:0] free_epoch;
    logic                            cmd_take;
    logic                            own_grant_raw;
    logic                            own_grant_wb;
    logic                            own_refuse_raw;
    logic                            own_refuse_wb;
    logic                            own_mac_raw;
    logic                            watch_start;
    logic                            watch_now;
    logic       [        SLOT_W-1:0] cmp_slot;
    logic       [        LINE_W-1:0] cmp_line;
    logic                            stale_event;
    logic                            job_stale;
    logic                            closing_job;
    logic                            active;
    logic                            save_here;
    logic                            accept_here;
    logic       [      ACCEPT_W-1:0] accept_count_next;
    job_state_e                      state_next;
    logic       [CORRECT_CODE_W-1:0] code_next;
    logic                            granted_next;
    logic                            wb_fly_next;
    logic                            live_next;
    logic                            watch_next;
    logic                            search_fixed;

    assign cmd_take = regs_search_cmd_valid && (regs_search_cmd.page == DOMAIN)
        && (state_q[d] == JOB_IDLE);

    // lowest epoch without a raw read in flight
    always_comb begin
      free_epoch = '0;
      for (int e = NUM_EPOCHS - 1; e >= 0; e--) begin
        if (!raw_fly_q[d][e]) begin
          free_epoch = EPOCH_W'(e);
        end
      end
    end

    // raw reads end at their mac output or refusal, whichever job they belong to
    assign job_trk   = TRK_W'({epoch_q[d], DOMAIN});
    assign job_epoch = NUM_EPOCHS'(1) << epoch_q[d];
    assign raw_set   = raw_issue[d] ? job_epoch : '0;

    always_comb begin
      raw_end = '0;
      if (refuse_raw && (optable_refuse.trk[DOMAIN_W-1:0] == DOMAIN)) begin
        raw_end[optable_refuse.trk[DOMAIN_W+:EPOCH_W]] = 1'b1;
      end
      if (mac_raw && (mac_out.ctx.trk[DOMAIN_W-1:0] == DOMAIN)) begin
        raw_end[mac_out.ctx.trk[DOMAIN_W+:EPOCH_W]] = 1'b1;
      end
    end

    // events of the current job carry its epoch
    assign own_grant_raw = grant_maint && (optable_tweak_grant.kind == OP_RAW)
        && (optable_tweak_grant.trk == job_trk) && raw_fly_q[d][epoch_q[d]];
    assign own_grant_wb = grant_maint && (optable_tweak_grant.kind == OP_WBACK)
        && (optable_tweak_grant.trk == job_trk) && wb_fly_q[d];
    assign own_refuse_raw = refuse_raw && (optable_refuse.trk == job_trk)
        && raw_fly_q[d][epoch_q[d]];
    assign own_refuse_wb = refuse_maint && (optable_refuse.kind == OP_WBACK)
        && (optable_refuse.trk == job_trk) && wb_fly_q[d];
    assign own_mac_raw = mac_raw && (mac_out.ctx.trk == job_trk) && raw_fly_q[d][epoch_q[d]];

    // stale events, the own write-back excepted
    assign watch_start = own_grant_raw && (state_q[d] == JOB_RAW_WAIT);
    assign watch_now = watch_q[d] || watch_start;
    assign cmp_slot = watch_q[d] ? watch_slot_q[d] : slot_q[d];
    assign cmp_line = watch_q[d] ? watch_line_q[d] : line_q[d];
    assign stale_event = watch_now && (
        (grant_writes && !own_grant_wb && (optable_tweak_grant.line == cmp_line))
        || (pwrite_passed && (mac_out.ctx.line == cmp_line))
        || keystore_search_slot_hold[cmp_slot] || keystore_search_slot_closing[cmp_slot]);
    assign job_stale = (granted_q[d] || watch_start) && (watch_stale_q[d] || stale_event);
    assign closing_job = keystore_search_slot_closing[slot_q[d]];

    // acceptances of the active job
    assign active = ctrl_jobs_busy && (ctrl_jobs_active == DOMAIN_W'(d));
    assign save_here = ctrl_jobs_save && (ctrl_jobs_active == DOMAIN_W'(d));
    assign accept_here = cand_accept && active;
    assign accept_count_next = (accept_here && (accept_count_q[d] != ACCEPT_MANY))
        ? accept_count_q[d] + 1'b1 : accept_count_q[d];

    // job state
    always_comb begin
      state_next = state_q[d];
      code_next = code_q[d];
      end_abort[d] = 1'b0;
      case (state_q[d])
        JOB_IDLE: begin
          if (cmd_take) begin
            state_next = JOB_RAW_REQ;
          end
        end
        JOB_RAW_REQ: begin
          if (closing_job) begin
            state_next = JOB_DONE;
            code_next  = CORRECT_STALE;
          end else if (raw_issue[d]) begin
            state_next = JOB_RAW_WAIT;
          end
        end
        JOB_RAW_WAIT: begin
          if (closing_job || own_refuse_raw || job_stale) begin
            state_next = JOB_DONE;
            code_next  = CORRECT_STALE;
          end else if (own_mac_raw) begin
            state_next = mac_out.dn_err ? JOB_DONE : JOB_SEARCH;
            code_next  = CORRECT_NONE;
          end
        end
        JOB_SEARCH: begin
          if (closing_job || job_stale) begin
            state_next = JOB_DONE;
            code_next = CORRECT_STALE;
            end_abort[d] = 1'b1;
          end else if (save_here && ctrl_jobs_save_finished) begin
            if (accept_count_next == 2'd1) begin
              state_next = JOB_WB_REQ;
            end else begin
              state_next = JOB_DONE;
              code_next  = (accept_count_next == '0) ? CORRECT_NONE : CORRECT_AMBIGUOUS;
            end
          end
        end
        JOB_WB_REQ: begin
          if (closing_job || job_stale) begin
            state_next = JOB_DONE;
            code_next  = CORRECT_STALE;
          end else if (wb_issue[d]) begin
            state_next = JOB_WB_WAIT;
          end
        end
        // a stale write-back is refused by the op table, so its answer decides
        JOB_WB_WAIT: begin
          if (own_grant_wb) begin
            state_next = JOB_DONE;
            code_next  = CORRECT_FIXED;
          end else if (own_refuse_wb) begin
            state_next = JOB_DONE;
            code_next  = CORRECT_STALE;
          end
        end
        JOB_DONE: begin
          if (done_pick[d]) begin
            state_next = JOB_IDLE;
          end
        end
        default: state_next = JOB_IDLE;
      endcase
    end

    assign search_fixed = (state_q[d] == JOB_SEARCH) && (state_next == JOB_WB_REQ);

    // The line store holds one line per domain, so a raw read waits until the write path has
    // read the corrected line of the previous job.
    assign want_raw[d] = (state_q[d] == JOB_RAW_REQ) && !closing_job && !wb_read_q[d];
    assign want_wb[d] = (state_q[d] == JOB_WB_REQ) && !closing_job && !job_stale;

    assign granted_next = !cmd_take && (granted_q[d] || watch_start);
    assign wb_fly_next = (wb_fly_q[d] || wb_issue[d]) && !own_grant_wb && !own_refuse_wb;
    assign live_next = state_next inside {JOB_RAW_WAIT, JOB_SEARCH, JOB_WB_REQ, JOB_WB_WAIT};
    assign watch_next = watch_now && ((live_next && granted_next) || wb_fly_next);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        state_q[d]        <= JOB_IDLE;
        epoch_q[d]        <= '0;
        code_q[d]         <= '0;
        granted_q[d]      <= 1'b0;
        raw_fly_q[d]      <= '0;
        wb_fly_q[d]       <= 1'b0;
        wb_read_q[d]      <= 1'b0;
        watch_q[d]        <= 1'b0;
        watch_stale_q[d]  <= 1'b0;
        watch_slot_q[d]   <= '0;
        watch_line_q[d]   <= '0;
        slot_q[d]         <= '0;
        line_q[d]         <= '0;
        limit_q[d]        <= '0;
        pos_q[d]          <= '0;
        accept_count_q[d] <= '0;
        accept_pos_q[d]   <= '0;
      end else begin
        state_q[d] <= state_next;
        code_q[d] <= code_next;
        granted_q[d] <= granted_next;
        raw_fly_q[d] <= (raw_fly_q[d] | raw_set) & ~raw_end;
        wb_fly_q[d] <= wb_fly_next;
        wb_read_q[d]     <= (wb_read_q[d] || own_grant_wb)
            && !(wpath_search_rd_en && (wpath_search_rd_job == DOMAIN_W'(d)));
        watch_q[d] <= watch_next;
        watch_stale_q[d] <= watch_next && (watch_stale_q[d] || stale_event);
        if (watch_start) begin
          watch_slot_q[d] <= slot_q[d];
          watch_line_q[d] <= line_q[d];
        end
        if (cmd_take) begin
          epoch_q[d]        <= free_epoch;
          slot_q[d]         <= regs_search_cmd.slot;
          line_q[d]         <= regs_search_cmd.line;
          limit_q[d]        <= regs_search_cmd.max_weight;
          pos_q[d]          <= first_pos('0);
          accept_count_q[d] <= '0;
        end else begin
          accept_count_q[d] <= accept_count_next;
          if (save_here && (state_q[d] == JOB_SEARCH)) begin
            pos_q[d] <= ctrl_jobs_save_pos;
          end
        end
        if (accept_here && (accept_count_q[d] == '0)) begin
          accept_pos_q[d] <= cand_pos;
        end
      end
    end

    // line store
    always_ff @(posedge clk) begin
      if (own_mac_raw && (state_q[d] == JOB_RAW_WAIT)) begin
        data_q[d]       <= mac_out.data;
        stored_tag_q[d] <= mac_out.stored_tag;
      end else if (search_fixed) begin
        data_q[d] <= data_q[d] ^ pos_mask(accept_pos_q[d]);
      end
    end

    assign jobs_ctrl_ready[d] = (state_q[d] == JOB_SEARCH) && !end_abort[d];
  end

  // one request at a time, held until taken
  always_comb begin
    req_pick  = '0;
    req_found = 1'b0;
    for (int unsigned d = 0; d < NUM_DOMAINS; d++) begin
      if (!req_found && (want_raw[d] || want_wb[d])) begin
        req_pick  = DOMAIN_W'(d);
        req_found = 1'b1;
      end
    end
  end

  assign req_load = req_found && (!req_valid_q || maint_search_req_ready);

  always_comb begin
    raw_issue = '0;
    wb_issue  = '0;
    if (req_load) begin
      raw_issue[req_pick] = want_raw[req_pick];
      wb_issue[req_pick]  = want_wb[req_pick];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q <= 1'b0;
      req_q       <= '0;
    end else if (req_load) begin
      req_valid_q <= 1'b1;
      req_q       <= '0;
      req_q.kind  <= want_wb[req_pick] ? OP_WBACK : OP_RAW;
      req_q.trk   <= TRK_W'({epoch_q[req_pick], req_pick});
      req_q.slot  <= slot_q[req_pick];
      req_q.line  <= line_q[req_pick];
    end else if (maint_search_req_ready) begin
      req_valid_q <= 1'b0;
    end
  end

  assign search_maint_req_valid = req_valid_q;
  assign search_maint_req = req_q;

  // results leave one per cycle
  logic                               done_found;
  logic                               done_valid_q;
  logic                [DOMAIN_W-1:0] done_page_q;
  smie_search_result_t                done_result_q;
  smie_search_result_t                done_result;
  logic                [DOMAIN_W-1:0] done_page;

  always_comb begin
    done_pick  = '0;
    done_found = 1'b0;
    done_page  = '0;
    for (int unsigned d = 0; d < NUM_DOMAINS; d++) begin
      if (!done_found && (state_q[d] == JOB_DONE)) begin
        done_pick[d] = 1'b1;
        done_page    = DOMAIN_W'(d);
        done_found   = 1'b1;
      end
    end
  end

  always_comb begin
    smie_search_pos_t fixed_pos;
    fixed_pos = accept_pos_q[done_page];
    done_result = '0;
    done_result.code = code_q[done_page];
    if (code_q[done_page] == CORRECT_FIXED) begin
      done_result.data_weight = fixed_pos.weight;
      case (fixed_pos.weight)
        2'd1: begin
          done_result.flip_valid = 3'b001;
          done_result.flip[0] = fixed_pos.inner;
        end
        2'd2: begin
          done_result.flip_valid = 3'b011;
          done_result.flip[0] = fixed_pos.first;
          done_result.flip[1] = fixed_pos.inner;
        end
        2'd3: begin
          done_result.flip_valid = 3'b111;
          done_result.flip[0] = fixed_pos.first;
          done_result.flip[1] = fixed_pos.second;
          done_result.flip[2] = fixed_pos.inner;
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_valid_q  <= 1'b0;
      done_page_q   <= '0;
      done_result_q <= '0;
    end else begin
      done_valid_q <= done_found;
      if (done_found) begin
        done_page_q   <= done_page;
        done_result_q <= done_result;
      end
    end
  end

  assign search_regs_done_valid = done_valid_q;
  assign search_regs_done_page = done_page_q;
  assign search_regs_done_result = done_result_q;

  // write-backs of stale jobs are refused by the op table
  assign search_optable_job_stale = wb_fly_q & watch_stale_q;

  // corrected line for the write path
  logic [DATA_W-1:0] wpath_data_q;

  always_ff @(posedge clk) begin
    if (wpath_search_rd_en) begin
      wpath_data_q <= data_q[wpath_search_rd_job];
    end
  end

  assign search_wpath_rd_data = wpath_data_q;

  // active job
  assign jobs_ctrl_kill = end_abort[ctrl_jobs_active];
  assign jobs_ctrl_slot = slot_q[ctrl_jobs_active];
  assign jobs_ctrl_line = line_q[ctrl_jobs_active];
  assign jobs_ctrl_limit = limit_q[ctrl_jobs_active];
  assign jobs_ctrl_pos = pos_q[ctrl_jobs_active];
  assign jobs_engine_data = data_q[ctrl_jobs_active];
  assign jobs_engine_stored_tag = stored_tag_q[ctrl_jobs_active];

endmodule
