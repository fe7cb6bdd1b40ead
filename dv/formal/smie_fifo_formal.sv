// One item pushed at a free choice of the solver is followed to its pop. It must leave after
// exactly the items that were ahead of it and with its own data, which for every choice means
// that nothing is lost, duplicated or reordered (smie_fifo_chk a_pop_order and a_count_exact).
// Depth 3 wraps its pointers early and depth 4 uses their whole range.
module smie_fifo_formal #(
    parameter int unsigned WIDTH = 2
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic [1:0]            push_valid,
    input logic [1:0][WIDTH-1:0] push_data,
    input logic [1:0]            pop_ready,
    input logic [1:0]            watch_start
);

  logic reset_q = 1'b1;

  // reset in the first cycle, and again whenever the solver likes
  always_ff @(posedge clk) begin
    reset_q <= 1'b0;
  end

  always_comb begin
    if (reset_q) begin
      assume (!rst_n);
    end
  end

  for (genvar v = 0; v < 2; v++) begin : g_depth
    localparam int unsigned DEPTH = 3 + v;
    localparam int unsigned CNT_W = $clog2(DEPTH + 1);

    logic             push_ready;
    logic             pop_valid;
    logic [WIDTH-1:0] pop_data;
    logic [CNT_W-1:0] count;
    logic             push_fire;
    logic             pop_fire;

    smie_fifo #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_dut (
        .clk       (clk),
        .rst_n     (rst_n),
        .push_valid(push_valid[v]),
        .push_ready(push_ready),
        .push_data (push_data[v]),
        .pop_valid (pop_valid),
        .pop_ready (pop_ready[v]),
        .pop_data  (pop_data),
        .count     (count)
    );

    assign push_fire = push_valid[v] && push_ready;
    assign pop_fire  = pop_valid && pop_ready[v];

    // items pushed and not yet popped
    logic [CNT_W-1:0] held_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        held_q <= '0;
      end else begin
        held_q <= held_q + CNT_W'(push_fire) - CNT_W'(pop_fire);
      end
    end

    // the watched item and the items still ahead of it
    logic             watch_q;
    logic [WIDTH-1:0] watch_data_q;
    logic [CNT_W-1:0] watch_ahead_q;
    logic             watch_leaves;

    assign watch_leaves = watch_q && pop_fire && (watch_ahead_q == '0);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        watch_q       <= 1'b0;
        watch_data_q  <= '0;
        watch_ahead_q <= '0;
      end else if (!watch_q) begin
        if (push_fire && watch_start[v]) begin
          watch_q       <= 1'b1;
          watch_data_q  <= push_data[v];
          watch_ahead_q <= count - CNT_W'(pop_fire);
        end
      end else if (pop_fire) begin
        watch_q       <= (watch_ahead_q != '0);
        watch_ahead_q <= watch_ahead_q - 1'b1;
      end
    end

    always_comb begin
      if (rst_n) begin
        assert (count == held_q);
        assert (push_ready == (held_q != CNT_W'(DEPTH)));
        assert (pop_valid == (held_q != '0));
        if (watch_q) begin
          assert (watch_ahead_q < held_q);
        end
        if (watch_leaves) begin
          assert (pop_data == watch_data_q);
        end
      end
    end
  end

endmodule
