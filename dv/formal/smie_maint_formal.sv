// Every request taken from a client reaches the op table exactly once and unchanged, in the
// order taken (smie_maint_chk a_taken_forwarded, a_out_stable and a_forwarded_once), and a
// waiting client is taken within three loads of the source (a_round_robin). The slot of every
// request not yet taken by the op table is reported pending (a_slot_pending). Clients hold a
// request until it is taken, which smie_maint_chk checks as a_client_stable.
module smie_maint_formal
  import smie_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic      [TIME_W-1:0] time_now,
    input logic      [       2:0] client_valid,
    input smie_req_t [       2:0] client_req,
    input logic                   optable_ready
);

  localparam int unsigned NUM_CLIENTS = 3;

  logic                        reset_q = 1'b1;
  logic      [NUM_CLIENTS-1:0] client_ready;
  logic                        out_valid;
  smie_req_t                   out_req;
  logic      [  NUM_SLOTS-1:0] slot_pending;

  smie_maint u_dut (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .optable_maint_time        (time_now),
      .search_maint_req_valid    (client_valid[0]),
      .search_maint_req          (client_req[0]),
      .maint_search_req_ready    (client_ready[0]),
      .init_maint_req_valid      (client_valid[1]),
      .init_maint_req            (client_req[1]),
      .maint_init_req_ready      (client_ready[1]),
      .scrub_maint_req_valid     (client_valid[2]),
      .scrub_maint_req           (client_req[2]),
      .maint_scrub_req_ready     (client_ready[2]),
      .maint_optable_req_valid   (out_valid),
      .maint_optable_req         (out_req),
      .optable_maint_req_ready   (optable_ready),
      .maint_optable_slot_pending(slot_pending)
  );

  // reset in the first cycle, and again whenever the solver likes
  always_ff @(posedge clk) begin
    reset_q <= 1'b0;
  end

  // clients hold a request until it is taken
  logic      [NUM_CLIENTS-1:0] wait_q;
  smie_req_t [NUM_CLIENTS-1:0] wait_req_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q     <= '0;
      wait_req_q <= '0;
    end else begin
      wait_q     <= client_valid & ~client_ready;
      wait_req_q <= client_req;
    end
  end

  always_comb begin
    if (reset_q) begin
      assume (!rst_n);
    end
    for (int c = 0; c < NUM_CLIENTS; c++) begin
      if (wait_q[c]) begin
        assume (client_valid[c] && (client_req[c] == wait_req_q[c]));
      end
    end
  end

  // the request taken and not yet delivered
  logic      held_q;
  smie_req_t held_req_q;
  logic      take;
  smie_req_t take_req;
  logic      deliver;

  assign deliver = out_valid && optable_ready;

  always_comb begin
    take     = 1'b0;
    take_req = '0;
    for (int c = 0; c < NUM_CLIENTS; c++) begin
      if (client_ready[c]) begin
        take     = 1'b1;
        take_req = client_req[c];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q     <= 1'b0;
      held_req_q <= '0;
    end else begin
      if (take) begin
        held_q     <= 1'b1;
        held_req_q <= take_req;
      end else if (deliver) begin
        held_q <= 1'b0;
      end
    end
  end

  // loads of the source that passed over each waiting client
  logic [NUM_CLIENTS-1:0][1:0] passed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      passed_q <= '0;
    end else begin
      for (int c = 0; c < NUM_CLIENTS; c++) begin
        if (!client_valid[c] || client_ready[c]) begin
          passed_q[c] <= '0;
        end else if (take) begin
          passed_q[c] <= passed_q[c] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      assert ((client_ready & (client_ready - 1'b1)) == '0);
      assert ((client_ready & ~client_valid) == '0);
      assert (!take || !out_valid || optable_ready);
      assert (out_valid == held_q);
      if (out_valid) begin
        assert (out_req.kind == held_req_q.kind);
        assert (out_req.trk == held_req_q.trk);
        assert (out_req.slot == held_req_q.slot);
        assert (out_req.line == held_req_q.line);
        assert (out_req.src == SRC_W'(SRC_MAINT));
      end
      for (int c = 0; c < NUM_CLIENTS; c++) begin
        assert (passed_q[c] <= 2'd2);
        if (client_valid[c]) begin
          assert (slot_pending[client_req[c].slot]);
        end
      end
      if (held_q) begin
        assert (slot_pending[held_req_q.slot]);
      end
    end
  end

endmodule
