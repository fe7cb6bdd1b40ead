// A tracker is blocked exactly while an older live tracker of its ID exists
// (smie_ingress_chk a_rd_order_exact and a_wr_order_exact). The harness keeps the trackers the
// way smie_ingress_rd and smie_ingress_wr do: a free tracker is allocated, and only an unblocked
// one is released, which smie_ingress_chk checks as a_rd_release_unblocked and
// a_wr_release_unblocked.
module smie_ingress_order_formal
  import smie_pkg::*;
#(
    parameter  int unsigned NUM     = 4,
    parameter  int unsigned USED_ID = 2,
    localparam int unsigned IDX_W   = $clog2(NUM)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               alloc_valid,
    input logic [  IDX_W-1:0] alloc_idx,
    input logic [USED_ID-1:0] alloc_id,
    input logic               release_valid,
    input logic [  IDX_W-1:0] release_idx
);

  logic                        reset_q = 1'b1;
  logic [NUM-1:0]              live_q;
  logic [NUM-1:0][USED_ID-1:0] id_q;
  logic [NUM-1:0][   ID_W-1:0] trk_id;
  logic [NUM-1:0]              blocked;
  logic [NUM-1:0][    NUM-1:0] older_q;

  smie_ingress_order #(
      .NUM(NUM)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .trk_live     (live_q),
      .trk_id       (trk_id),
      .alloc_valid  (alloc_valid),
      .alloc_idx    (alloc_idx),
      .alloc_id     (ID_W'(alloc_id)),
      .release_valid(release_valid),
      .release_idx  (release_idx),
      .trk_blocked  (blocked)
  );

  // reset in the first cycle, and again whenever the solver likes
  always_ff @(posedge clk) begin
    reset_q <= 1'b0;
  end

  always_comb begin
    if (reset_q) begin
      assume (!rst_n);
    end
    if (alloc_valid) begin
      assume (!live_q[alloc_idx]);
    end
    if (release_valid) begin
      assume (live_q[release_idx] && !blocked[release_idx]);
    end
  end

  // trackers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= '0;
    end else begin
      for (int t = 0; t < NUM; t++) begin
        if (alloc_valid && (alloc_idx == IDX_W'(t))) begin
          live_q[t] <= 1'b1;
        end else if (release_valid && (release_idx == IDX_W'(t))) begin
          live_q[t] <= 1'b0;
        end
      end
    end
  end

  // the unit only compares ids, and four values cover every pattern of four trackers
  always_ff @(posedge clk) begin
    if (alloc_valid) begin
      id_q[alloc_idx] <= alloc_id;
    end
  end

  for (genvar t = 0; t < NUM; t++) begin : g_id
    assign trk_id[t] = ID_W'(id_q[t]);
  end

  // older live trackers of the same id, taken at allocation and dropped at release
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      older_q <= '0;
    end else begin
      for (int t = 0; t < NUM; t++) begin
        for (int u = 0; u < NUM; u++) begin
          if (release_valid && (release_idx == IDX_W'(u))) begin
            older_q[t][u] <= 1'b0;
          end else if (alloc_valid && (alloc_idx == IDX_W'(t))) begin
            older_q[t][u] <= live_q[u] && (id_q[u] == alloc_id);
          end
        end
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      for (int t = 0; t < NUM; t++) begin
        assert (blocked[t] == (live_q[t] && (older_q[t] != '0)));
      end
    end
  end

endmodule
