module smie_init
  import smie_pkg::*;
  import smie_regs_pkg::*;
#(
    // Enough lines to cover the round trip of an init line. The limit reserves no op table
    // entries, so a full table makes the next line wait for its merge.
    parameter int unsigned MAX_LINES_IN_FLIGHT = 48,
    localparam int unsigned INFLIGHT_W = $clog2(MAX_LINES_IN_FLIGHT + 1)
) (
    input logic clk,
    input logic rst_n,

    // jobs in the order of their commands
    input  logic                             regs_init_cmd_valid,
    input  smie_range_cmd_t                  regs_init_cmd,
    output logic                             init_regs_cmd_ready,
    output logic                             init_regs_done_valid,
    output logic              [DOMAIN_W-1:0] init_regs_done_page,
    output smie_regs_status_e                init_regs_done_status,

    // slot state
    input logic [NUM_SLOTS-1:0] keystore_init_slot_closing,

    // init lines
    output logic      init_maint_req_valid,
    output smie_req_t init_maint_req,
    input  logic      maint_init_req_ready,

    // ends of init lines, only kind and source of a refusal are used
    /* verilator lint_off UNUSEDSIGNAL */
    input logic          optable_refuse_valid,
    input smie_ctx_t     optable_refuse,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic          dnport_maint_bdone_valid,
    input smie_op_kind_e dnport_maint_bdone_kind
);

  localparam int unsigned ORDER_CNT_W = $clog2(NUM_PAGES + 1);

  // queued jobs, at most one per page, whose page field is the index
  /* verilator lint_off UNUSEDSIGNAL */
  smie_range_cmd_t   [  NUM_PAGES-1:0] job_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic              [  NUM_PAGES-1:0] queued_q;
  logic              [  NUM_PAGES-1:0] cancel_q;
  logic                                order_push_ready;
  logic                                order_pop_valid;
  logic                                order_pop;
  logic              [   DOMAIN_W-1:0] order_page;
  logic                                cmd_fire;

  // read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic              [ORDER_CNT_W-1:0] order_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // running job
  logic                                run_active_q;
  logic              [   DOMAIN_W-1:0] run_page_q;
  logic              [     SLOT_W-1:0] run_slot_q;
  logic              [     LINE_W-1:0] run_line_q;
  logic              [    LINES_W-1:0] run_left_q;
  logic                                run_stop_q;
  logic                                run_stop;
  logic                                run_end;
  logic                                start;

  // lines in flight
  logic              [ INFLIGHT_W-1:0] inflight_q;
  logic                                req_valid_q;
  logic                                req_fire;
  logic                                req_load;
  logic                                end_bdone;
  logic                                end_refuse;

  // done
  logic                                done_valid_q;
  logic              [   DOMAIN_W-1:0] done_page_q;
  smie_regs_status_e                   done_status_q;

  // job order
  assign init_regs_cmd_ready = order_push_ready;
  assign cmd_fire            = regs_init_cmd_valid && order_push_ready;
  assign order_pop           = start;

  smie_fifo #(
      .DEPTH(NUM_PAGES),
      .WIDTH(DOMAIN_W)
  ) u_order (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(regs_init_cmd_valid),
      .push_ready(order_push_ready),
      .push_data (regs_init_cmd.page),
      .pop_valid (order_pop_valid),
      .pop_ready (order_pop),
      .pop_data  (order_page),
      .count     (order_count)
  );

  // A release of the slot cancels a job that has not started yet, so a slot that is
  // released and bound again before the job starts is never written under the new binding.
  for (genvar p = 0; p < NUM_PAGES; p++) begin : g_page
    logic cmd_here;
    logic start_here;

    assign cmd_here   = cmd_fire && (regs_init_cmd.page == DOMAIN_W'(p));
    assign start_here = start && (order_page == DOMAIN_W'(p));

    always_ff @(posedge clk) begin
      if (cmd_here) begin
        job_q[p] <= regs_init_cmd;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        queued_q[p] <= 1'b0;
        cancel_q[p] <= 1'b0;
      end else if (cmd_here) begin
        queued_q[p] <= 1'b1;
        cancel_q[p] <= keystore_init_slot_closing[regs_init_cmd.slot];
      end else if (start_here) begin
        queued_q[p] <= 1'b0;
        cancel_q[p] <= 1'b0;
      end else if (queued_q[p] && keystore_init_slot_closing[job_q[p].slot]) begin
        cancel_q[p] <= 1'b1;
      end
    end
  end

  // one job at a time
  assign start = !run_active_q && order_pop_valid;
  assign end_bdone = dnport_maint_bdone_valid && (dnport_maint_bdone_kind == OP_INIT);
  assign end_refuse = optable_refuse_valid && (optable_refuse.kind == OP_INIT)
      && (optable_refuse.src == SRC_W'(SRC_MAINT));

  // a release or a refused line stops the job, whose lines in flight still end
  assign run_stop = run_stop_q || keystore_init_slot_closing[run_slot_q] || end_refuse;
  assign run_end    = run_active_q && (run_stop_q || (run_left_q == '0)) && !req_valid_q
      && (inflight_q == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_active_q <= 1'b0;
      run_page_q   <= '0;
      run_slot_q   <= '0;
      run_line_q   <= '0;
      run_left_q   <= '0;
      run_stop_q   <= 1'b0;
    end else begin
      if (start) begin
        run_active_q <= 1'b1;
        run_page_q   <= order_page;
        run_slot_q   <= job_q[order_page].slot;
        run_line_q   <= job_q[order_page].base;
        run_left_q   <= job_q[order_page].lines;
        run_stop_q   <= cancel_q[order_page] || keystore_init_slot_closing[job_q[order_page].slot];
      end else if (run_end) begin
        run_active_q <= 1'b0;
        run_stop_q   <= 1'b0;
      end else if (run_active_q) begin
        run_stop_q <= run_stop;
        if (req_load) begin
          run_line_q <= run_line_q + LINE_W'(1);
          run_left_q <= run_left_q - LINES_W'(1);
        end
      end
    end
  end

  // init line requests, held until the maintenance source takes them
  assign req_fire = req_valid_q && maint_init_req_ready;
  assign req_load = run_active_q && !run_stop && (run_left_q != '0)
      && (!req_valid_q || req_fire)
      && (inflight_q + INFLIGHT_W'(req_fire) < INFLIGHT_W'(MAX_LINES_IN_FLIGHT));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q <= 1'b0;
    end else if (req_load) begin
      req_valid_q <= 1'b1;
    end else if (req_fire) begin
      req_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_maint_req <= '0;
    end else if (req_load) begin
      init_maint_req      <= '0;
      init_maint_req.kind <= OP_INIT;
      init_maint_req.slot <= run_slot_q;
      init_maint_req.line <= run_line_q;
    end
  end

  assign init_maint_req_valid = req_valid_q;

  // a line ends at its downstream B or at its refusal
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight_q <= '0;
    end else if (req_fire || end_bdone || end_refuse) begin
      inflight_q <= inflight_q + INFLIGHT_W'(req_fire) - INFLIGHT_W'(end_bdone)
          - INFLIGHT_W'(end_refuse);
    end
  end

  // job done
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_valid_q  <= 1'b0;
      done_page_q   <= '0;
      done_status_q <= STATUS_OK;
    end else begin
      done_valid_q <= run_end;
      if (run_end) begin
        done_page_q   <= run_page_q;
        done_status_q <= run_stop_q ? STATUS_NOT_BOUND : STATUS_OK;
      end
    end
  end

  assign init_regs_done_valid  = done_valid_q;
  assign init_regs_done_page   = done_page_q;
  assign init_regs_done_status = done_status_q;

endmodule
