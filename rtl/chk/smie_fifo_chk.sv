// disable iff samples the asynchronous reset, which is harmless in assertions
/* verilator lint_off SYNCASYNCNET */
module smie_fifo_chk #(
    parameter  int unsigned DEPTH = 4,
    parameter  int unsigned WIDTH = 8,
    localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned CNT_W = $clog2(DEPTH + 1)
) (
    input logic             clk,
    input logic             rst_n,
    input logic             push_valid,
    input logic             push_ready,
    input logic [WIDTH-1:0] push_data,
    input logic             pop_valid,
    input logic             pop_ready,
    input logic [WIDTH-1:0] pop_data,
    input logic [CNT_W-1:0] count
);

  localparam logic [PTR_W-1:0] LAST = PTR_W'(DEPTH - 1);

  logic             push_fire;
  logic             pop_fire;
  logic [WIDTH-1:0] copy_q    [DEPTH];
  logic [PTR_W-1:0] copy_wr_q;
  logic [PTR_W-1:0] copy_rd_q;
  logic [CNT_W-1:0] held_q;

  assign push_fire = push_valid && push_ready;
  assign pop_fire  = pop_valid && pop_ready;

  // a copy of the queue with its own pointers
  always_ff @(posedge clk) begin
    if (push_fire) begin
      copy_q[copy_wr_q] <= push_data;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_wr_q <= '0;
      copy_rd_q <= '0;
      held_q    <= '0;
    end else begin
      if (push_fire) begin
        copy_wr_q <= (copy_wr_q == LAST) ? '0 : copy_wr_q + 1'b1;
      end
      if (pop_fire) begin
        copy_rd_q <= (copy_rd_q == LAST) ? '0 : copy_rd_q + 1'b1;
      end
      held_q <= held_q + CNT_W'(push_fire) - CNT_W'(pop_fire);
    end
  end

  // nothing lost, duplicated or reordered
  a_count_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
    (count == held_q) && (pop_valid == (held_q != '0)) && (push_ready == (held_q != CNT_W'(DEPTH))));

  a_pop_order :
  assert property (@(posedge clk) disable iff (!rst_n) pop_fire |-> pop_data == copy_q[copy_rd_q]);

endmodule
/* verilator lint_on SYNCASYNCNET */
