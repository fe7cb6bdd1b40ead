// disable iff samples the asynchronous reset, which is expected for assertions
/* verilator lint_off SYNCASYNCNET */
module smie_init_chk
  import smie_pkg::*;
  import smie_regs_pkg::*;
#(
    parameter int unsigned MAX_LINES_IN_FLIGHT = 48,
    parameter int unsigned INFLIGHT_W = 6,
    localparam int unsigned ORDER_CNT_W = $clog2(NUM_PAGES + 1)
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                regs_init_cmd_valid,
    input smie_range_cmd_t                     regs_init_cmd,
    input logic                                init_regs_cmd_ready,
    input logic                                init_regs_done_valid,
    input logic              [   DOMAIN_W-1:0] init_regs_done_page,
    input smie_regs_status_e                   init_regs_done_status,
    input logic              [  NUM_SLOTS-1:0] keystore_init_slot_closing,
    input logic                                init_maint_req_valid,
    input smie_req_t                           init_maint_req,
    input logic                                maint_init_req_ready,
    input logic              [  NUM_PAGES-1:0] queued_q,
    input logic              [  NUM_PAGES-1:0] cancel_q,
    input logic              [ORDER_CNT_W-1:0] order_count,
    input logic                                run_active_q,
    input logic              [   DOMAIN_W-1:0] run_page_q,
    input logic              [     SLOT_W-1:0] run_slot_q,
    input logic              [    LINES_W-1:0] run_left_q,
    input logic                                run_stop_q,
    input logic                                start,
    input logic                                req_load,
    input logic                                req_fire,
    input logic                                end_bdone,
    input logic                                end_refuse,
    input logic              [ INFLIGHT_W-1:0] inflight_q
);

  // handshakes
  a_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    init_maint_req_valid && !maint_init_req_ready
    |=> init_maint_req_valid && $stable(
      init_maint_req
  ));

  a_req_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
    init_maint_req_valid |-> (init_maint_req.kind == OP_INIT) && (init_maint_req.slot == run_slot_q)
        && run_active_q);

  a_cmd_taken :
  assert property (@(posedge clk) disable iff (!rst_n) regs_init_cmd_valid |-> init_regs_cmd_ready);

  // lines in flight
  a_inflight_max :
  assert property (@(posedge clk) disable iff (!rst_n)
    inflight_q <= INFLIGHT_W'(MAX_LINES_IN_FLIGHT));

  a_inflight_ends :
  assert property (@(posedge clk) disable iff (!rst_n)
    end_bdone || end_refuse |-> inflight_q >= INFLIGHT_W'(end_bdone) + INFLIGHT_W'(end_refuse));

  a_inflight_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    !run_active_q |-> (inflight_q == '0) && !init_maint_req_valid);

  // no new line once the job is stopped or complete
  a_load_running :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_load |-> run_active_q && !run_stop_q && !keystore_init_slot_closing[run_slot_q]
        && (run_left_q != '0));

  // job order and one done per job
  a_order_count :
  assert property (@(posedge clk) disable iff (!rst_n) order_count == ORDER_CNT_W'($countones(
      queued_q
  )));

  logic [NUM_PAGES-1:0] job_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_open_q <= '0;
    end else begin
      if (regs_init_cmd_valid && init_regs_cmd_ready) begin
        job_open_q[regs_init_cmd.page] <= 1'b1;
      end
      if (init_regs_done_valid) begin
        job_open_q[init_regs_done_page] <= 1'b0;
      end
    end
  end

  a_cmd_new_page :
  assert property (@(posedge clk) disable iff (!rst_n)
    regs_init_cmd_valid |-> !job_open_q[regs_init_cmd.page]);

  a_done_open :
  assert property (@(posedge clk) disable iff (!rst_n)
    init_regs_done_valid |-> job_open_q[init_regs_done_page]
        && (init_regs_done_status inside {STATUS_OK, STATUS_NOT_BOUND}));

  a_done_after_lines :
  assert property (@(posedge clk) disable iff (!rst_n) init_regs_done_valid |-> $past(
      run_active_q && (inflight_q == '0)
  ) && ($past(
      run_page_q
  ) == init_regs_done_page));

  a_done_ok_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
    init_regs_done_valid && (init_regs_done_status == STATUS_OK) |-> $past(
      run_left_q == '0
  ));

  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !run_active_q);

  // lines of a job in ascending order
  logic [LINE_W-1:0] next_line_q;
  logic              line_known_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_line_q  <= '0;
      line_known_q <= 1'b0;
    end else if (start) begin
      line_known_q <= 1'b0;
    end else if (req_fire) begin
      next_line_q  <= init_maint_req.line + LINE_W'(1);
      line_known_q <= 1'b1;
    end
  end

  a_line_ascending :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_fire && line_known_q |-> init_maint_req.line == next_line_q);

  // a cancel mark belongs to a queued job
  a_cancel_queued :
  assert property (@(posedge clk) disable iff (!rst_n) (cancel_q & ~queued_q) == '0);

endmodule
/* verilator lint_on SYNCASYNCNET */
