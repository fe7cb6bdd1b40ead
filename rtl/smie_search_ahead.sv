module smie_search_ahead
  import smie_pkg::*;
  import smie_search_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // turn control
    input logic                                ctrl_ahead_start,
    input logic                                ctrl_ahead_run,
    input logic                                ctrl_ahead_flush,
    input logic                                ctrl_ahead_wipe,
    // the walk starts at the outer set, the inner index is not needed
    /* verilator lint_off UNUSEDSIGNAL */
    input smie_search_pos_t                    ctrl_ahead_pos,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic             [MAX_WEIGHT_W-1:0] ctrl_ahead_limit,
    input logic             [       KEY_W-1:0] ctrl_ahead_key,

    // prologue blocks, ahead of the walk
    input  logic                   ctrl_ahead_pro_valid,
    input  logic [    BLOCK_W-1:0] ctrl_ahead_pro_plain,
    input  logic                   ctrl_ahead_pro_tweak,
    input  logic [BLOCK_SEL_W-1:0] ctrl_ahead_pro_index,
    output logic                   ahead_ctrl_pro_valid,
    output logic                   ahead_ctrl_pro_tweak,
    output logic [BLOCK_SEL_W-1:0] ahead_ctrl_pro_index,
    output logic [    BLOCK_W-1:0] ahead_ctrl_pro_value,

    // line and tweak powers of the job
    input logic [    DATA_W-1:0]              jobs_ahead_data,
    input logic [NUM_BLOCKS-1:0][BLOCK_W-1:0] ctrl_ahead_tweak,

    // fifo head
    output logic                           ahead_feed_valid,
    output logic             [BLOCK_W-1:0] ahead_feed_value,
    output smie_search_tag_t               ahead_feed_tag,
    input  logic                           feed_ahead_pop
);

  typedef enum logic [1:0] {
    ITEM_TWEAK = 2'd0,
    ITEM_BLOCK = 2'd1,
    ITEM_AHEAD = 2'd2
  } item_kind_e;

  typedef struct packed {
    item_kind_e       kind;
    smie_search_tag_t tag;
  } item_side_t;

  // blocks with outer flips are needed only when a later block follows
  localparam logic [INDEX_W-1:0] AHEAD_INDEX_LAST = INDEX_W'(DATA_W - BLOCK_W - 1);

  // walk over the outer sets that need a block
  smie_search_tag_t                   walk_q;
  logic                               walk_pair_q;
  logic                               walk_done_q;
  logic             [    INDEX_W-1:0] walk_next_second_q;
  logic                               walk_emit;
  logic             [AHEAD_CNT_W-1:0] reserved_q;

  assign walk_emit = ctrl_ahead_run && !walk_done_q && !ctrl_ahead_pro_valid
      && (reserved_q != AHEAD_CNT_W'(AHEAD_DEPTH));

  smie_search_tag_t               walk_start;
  logic                           walk_start_done;
  logic             [INDEX_W-1:0] walk_start_second;

  // a job resumes at the set of its next candidate
  always_comb begin
    walk_start        = '{weight: 2'd2, first: '0, second: '0};
    walk_start_second = '0;
    walk_start_done   = ctrl_ahead_limit < 2'd2;
    if (ctrl_ahead_pos.weight == 2'd2) begin
      walk_start.first = ctrl_ahead_pos.first;
    end
    if (ctrl_ahead_pos.weight == 2'd3) begin
      walk_start        = '{weight: 2'd3, first: ctrl_ahead_pos.first, second: '0};
      walk_start_second = ctrl_ahead_pos.second;
    end
    if (walk_start.first > AHEAD_INDEX_LAST) begin
      if ((walk_start.weight == 2'd2) && (ctrl_ahead_limit == 2'd3)) begin
        walk_start        = '{weight: 2'd3, first: '0, second: '0};
        walk_start_second = INDEX_W'(1);
      end else begin
        walk_start_done = 1'b1;
      end
    end
  end

  // after each emitted block
  smie_search_tag_t               walk_next;
  logic                           walk_next_pair;
  logic                           walk_next_done;
  logic             [INDEX_W-1:0] walk_next_second;
  logic             [INDEX_W-1:0] walk_new_first;

  assign walk_new_first = walk_q.first + INDEX_W'(1);

  always_comb begin
    walk_next        = walk_q;
    walk_next_pair   = walk_pair_q;
    walk_next_done   = 1'b0;
    walk_next_second = walk_next_second_q;
    if ((walk_q.weight == 2'd3) && !walk_pair_q && (walk_next_second_q <= AHEAD_INDEX_LAST)) begin
      walk_next_pair   = 1'b1;
      walk_next.second = walk_next_second_q;
    end else if (walk_pair_q && (walk_q.second != AHEAD_INDEX_LAST)) begin
      walk_next.second = walk_q.second + INDEX_W'(1);
    end else if (walk_new_first <= AHEAD_INDEX_LAST) begin
      walk_next_pair   = 1'b0;
      walk_next.first  = walk_new_first;
      walk_next.second = '0;
      walk_next_second = walk_new_first + INDEX_W'(1);
    end else if ((walk_q.weight == 2'd2) && (ctrl_ahead_limit == 2'd3)) begin
      walk_next_pair   = 1'b0;
      walk_next        = '{weight: 2'd3, first: '0, second: '0};
      walk_next_second = INDEX_W'(1);
    end else begin
      walk_next_done = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_q             <= '0;
      walk_pair_q        <= 1'b0;
      walk_done_q        <= 1'b1;
      walk_next_second_q <= '0;
    end else if (ctrl_ahead_flush) begin
      walk_done_q <= 1'b1;
    end else if (ctrl_ahead_start) begin
      walk_q             <= walk_start;
      walk_pair_q        <= 1'b0;
      walk_done_q        <= walk_start_done;
      walk_next_second_q <= walk_start_second;
    end else if (walk_emit) begin
      walk_q             <= walk_next;
      walk_pair_q        <= walk_next_pair;
      walk_done_q        <= walk_next_done;
      walk_next_second_q <= walk_next_second;
    end
  end

  // block of the outer set, with the first index too when it shares the block
  logic [BLOCK_SEL_W-1:0] walk_block;
  logic [    BLOCK_W-1:0] walk_mask;
  logic [    BLOCK_W-1:0] walk_plain;

  assign walk_block = index_block(walk_pair_q ? walk_q.second : walk_q.first);

  always_comb begin
    walk_mask = index_bit(walk_q.first);
    if (walk_pair_q) begin
      walk_mask = index_bit(walk_q.second);
      if (index_block(walk_q.first) == walk_block) begin
        walk_mask = walk_mask | index_bit(walk_q.first);
      end
    end
  end

  assign walk_plain = jobs_ahead_data[BLOCK_W*walk_block+:BLOCK_W]
      ^ ctrl_ahead_tweak[walk_block] ^ walk_mask;

  // pipeline a input register, prologue first
  logic                     a_valid_q;
  logic       [BLOCK_W-1:0] a_plain_q;
  item_side_t               a_side_q;
  item_side_t               a_side_next;

  always_comb begin
    a_side_next = '{kind: ITEM_AHEAD, tag: walk_q};
    if (!walk_pair_q) begin
      a_side_next.tag.second = '0;
    end
    if (ctrl_ahead_pro_valid) begin
      a_side_next.kind = ctrl_ahead_pro_tweak ? ITEM_TWEAK : ITEM_BLOCK;
      a_side_next.tag  = '{weight: '0, first: INDEX_W'(ctrl_ahead_pro_index), second: '0};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_valid_q <= 1'b0;
    end else begin
      a_valid_q <= (ctrl_ahead_pro_valid || walk_emit) && !ctrl_ahead_flush;
    end
  end

  always_ff @(posedge clk) begin
    if (ctrl_ahead_pro_valid || walk_emit) begin
      a_plain_q <= ctrl_ahead_pro_valid ? ctrl_ahead_pro_plain : walk_plain;
      a_side_q  <= a_side_next;
    end
  end

  // pipeline a
  logic                     a_out_valid;
  logic       [BLOCK_W-1:0] a_out_state;
  item_side_t               a_out_side;
  // the turn control watches pipelines b and the final stage only
  /* verilator lint_off UNUSEDSIGNAL */
  logic                     a_busy;
  /* verilator lint_on UNUSEDSIGNAL */

  smie_search_aes #(
      .SIDE_W($bits(item_side_t))
  ) u_aes_a (
      .clk      (clk),
      .rst_n    (rst_n),
      .aes_flush(ctrl_ahead_flush),
      .aes_wipe (ctrl_ahead_wipe),
      .in_valid (a_valid_q),
      .in_plain (a_plain_q),
      .in_key   (ctrl_ahead_key),
      .in_side  (a_side_q),
      .out_valid(a_out_valid),
      .out_state(a_out_state),
      .out_side (a_out_side),
      .aes_busy (a_busy)
  );

  assign ahead_ctrl_pro_valid = a_out_valid && (a_out_side.kind != ITEM_AHEAD);
  assign ahead_ctrl_pro_tweak = a_out_side.kind == ITEM_TWEAK;
  assign ahead_ctrl_pro_index = a_out_side.tag.first[BLOCK_SEL_W-1:0];
  assign ahead_ctrl_pro_value = a_out_state;

  // run-ahead fifo, room is reserved at the walk so a push always fits
  logic                                                    push;
  logic             [        AHEAD_DEPTH-1:0][BLOCK_W-1:0] fifo_value_q;
  smie_search_tag_t [        AHEAD_DEPTH-1:0]              fifo_tag_q;
  logic             [$clog2(AHEAD_DEPTH)-1:0]              wr_ptr_q;
  logic             [$clog2(AHEAD_DEPTH)-1:0]              rd_ptr_q;
  logic             [        AHEAD_CNT_W-1:0]              count_q;

  assign push = a_out_valid && (a_out_side.kind == ITEM_AHEAD);

  always_ff @(posedge clk) begin
    if (push) begin
      fifo_value_q[wr_ptr_q] <= a_out_state;
      fifo_tag_q[wr_ptr_q]   <= a_out_side.tag;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q   <= '0;
      rd_ptr_q   <= '0;
      count_q    <= '0;
      reserved_q <= '0;
    end else if (ctrl_ahead_flush) begin
      wr_ptr_q   <= '0;
      rd_ptr_q   <= '0;
      count_q    <= '0;
      reserved_q <= '0;
    end else begin
      if (push) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (feed_ahead_pop) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      count_q    <= count_q + AHEAD_CNT_W'(push) - AHEAD_CNT_W'(feed_ahead_pop);
      reserved_q <= reserved_q + AHEAD_CNT_W'(walk_emit) - AHEAD_CNT_W'(feed_ahead_pop);
    end
  end

  assign ahead_feed_valid = count_q != '0;
  assign ahead_feed_value = fifo_value_q[rd_ptr_q];
  assign ahead_feed_tag   = fifo_tag_q[rd_ptr_q];

endmodule
