// disable iff samples the asynchronous reset, which is expected for assertions
/* verilator lint_off SYNCASYNCNET */
module smie_maint_chk
  import smie_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic                      search_maint_req_valid,
    input smie_req_t                 search_maint_req,
    input logic                      maint_search_req_ready,
    input logic                      init_maint_req_valid,
    input smie_req_t                 init_maint_req,
    input logic                      maint_init_req_ready,
    input logic                      scrub_maint_req_valid,
    input smie_req_t                 scrub_maint_req,
    input logic                      maint_scrub_req_ready,
    input logic                      maint_optable_req_valid,
    input smie_req_t                 maint_optable_req,
    input logic                      optable_maint_req_ready,
    input logic      [NUM_SLOTS-1:0] maint_optable_slot_pending
);

  localparam int unsigned NUM_CLIENTS = 3;

  logic      [NUM_CLIENTS-1:0] valid;
  logic      [NUM_CLIENTS-1:0] ready;
  smie_req_t [NUM_CLIENTS-1:0] req;

  assign valid = {scrub_maint_req_valid, init_maint_req_valid, search_maint_req_valid};
  assign ready = {maint_scrub_req_ready, maint_init_req_ready, maint_search_req_ready};
  assign req   = {scrub_maint_req, init_maint_req, search_maint_req};

  // clients hold their requests until taken, and one is taken per cycle
  for (genvar c = 0; c < NUM_CLIENTS; c++) begin : g_client
    a_client_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
      valid[c] && !ready[c] |=> valid[c] && $stable(
        req[c]
    ));

    a_ready_valid :
    assert property (@(posedge clk) disable iff (!rst_n) ready[c] |-> valid[c]);

    a_taken_forwarded :
    assert property (@(posedge clk) disable iff (!rst_n)
      ready[c] |=> maint_optable_req_valid && (maint_optable_req.kind == $past(
        req[c].kind
    )) && (maint_optable_req.slot == $past(
        req[c].slot
    )) && (maint_optable_req.line == $past(
        req[c].line
    )));
  end

  a_one_taken :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(ready));

  // the kinds each client issues
  a_search_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
    search_maint_req_valid |-> search_maint_req.kind inside {OP_RAW, OP_WBACK});

  a_init_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
    init_maint_req_valid |-> init_maint_req.kind == OP_INIT);

  a_scrub_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
    scrub_maint_req_valid |-> scrub_maint_req.kind == OP_SCRUB);

  // source 4 of the op table
  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    maint_optable_req_valid && !optable_maint_req_ready
    |=> maint_optable_req_valid && $stable(
      maint_optable_req
  ));

  a_out_source :
  assert property (@(posedge clk) disable iff (!rst_n)
    maint_optable_req_valid |-> (maint_optable_req.src == SRC_W'(SRC_MAINT))
        && (maint_optable_req.axi_id == '0));

  a_take_on_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    (ready != '0) |-> !maint_optable_req_valid || optable_maint_req_ready);

  // the release query sees the slot of every request not yet taken by the op table
  logic [NUM_SLOTS-1:0] pending_expect;

  always_comb begin
    pending_expect = '0;
    for (int c = 0; c < NUM_CLIENTS; c++) begin
      if (valid[c]) begin
        pending_expect[req[c].slot] = 1'b1;
      end
    end
    if (maint_optable_req_valid) begin
      pending_expect[maint_optable_req.slot] = 1'b1;
    end
  end

  a_slot_pending :
  assert property (@(posedge clk) disable iff (!rst_n) maint_optable_slot_pending == pending_expect);

  // the output holds exactly the request taken and not yet delivered
  logic held_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= 1'b0;
    end else if ((ready != '0) || optable_maint_req_ready) begin
      held_q <= ready != '0;
    end
  end

  a_forwarded_once :
  assert property (@(posedge clk) disable iff (!rst_n) maint_optable_req_valid == held_q);

  // a waiting client is taken within three loads of the source
  logic [NUM_CLIENTS-1:0][1:0] passed_q;

  for (genvar c = 0; c < NUM_CLIENTS; c++) begin : g_fair
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        passed_q[c] <= '0;
      end else if (!valid[c] || ready[c]) begin
        passed_q[c] <= '0;
      end else if (ready != '0) begin
        passed_q[c] <= passed_q[c] + 2'd1;
      end
    end

    a_round_robin :
    assert property (@(posedge clk) disable iff (!rst_n) passed_q[c] <= 2'd2);
  end

endmodule
/* verilator lint_on SYNCASYNCNET */
