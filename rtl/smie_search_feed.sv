module smie_search_feed
  import smie_pkg::*;
  import smie_search_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // turn control
    input  logic                                ctrl_feed_start,
    input  logic                                ctrl_feed_run,
    input  logic                                ctrl_feed_flush,
    input  smie_search_pos_t                    ctrl_feed_pos,
    input  logic             [MAX_WEIGHT_W-1:0] ctrl_feed_limit,
    output logic                                feed_ctrl_issue,
    output logic                                feed_ctrl_finished,
    output smie_search_pos_t                    feed_ctrl_pos,

    // line, tweak powers and unflipped block outputs of the job
    input logic [    DATA_W-1:0]              jobs_feed_data,
    input logic [NUM_BLOCKS-1:0][BLOCK_W-1:0] ctrl_feed_tweak,
    input logic [NUM_BLOCKS-1:0][BLOCK_W-1:0] ctrl_feed_block,
    input logic [   BLOCK_W-1:0]              ctrl_feed_block_sum,

    // head of the run-ahead fifo
    input  logic                           ahead_feed_valid,
    input  logic             [BLOCK_W-1:0] ahead_feed_value,
    output logic                           feed_ahead_pop,
    output smie_search_tag_t               feed_ahead_pop_tag,

    // pipeline b input
    output logic                           feed_b_valid,
    output logic             [BLOCK_W-1:0] feed_b_plain,
    output logic             [BLOCK_W-1:0] feed_b_outer,
    output smie_search_pos_t               feed_b_pos
);

  // position of the next candidate
  smie_search_pos_t                   pos_q;
  logic                               finished_q;
  logic                               setup_q;
  logic                               need_first_q;
  logic             [    BLOCK_W-1:0] partial_q;
  logic             [    BLOCK_W-1:0] first_out_q;

  logic             [BLOCK_SEL_W-1:0] first_block;
  logic             [BLOCK_SEL_W-1:0] second_block;
  logic             [BLOCK_SEL_W-1:0] inner_block;
  logic             [BLOCK_SEL_W-1:0] outer_block;
  logic             [    INDEX_W-1:0] outer_index;

  assign first_block  = index_block(pos_q.first);
  assign second_block = index_block(pos_q.second);
  assign inner_block  = index_block(pos_q.inner);
  assign outer_index  = (pos_q.weight == 2'd3) ? pos_q.second : pos_q.first;
  assign outer_block  = index_block(outer_index);

  // setup of an outer set, the sum of all blocks but the outer block
  logic               setup_go;
  logic [BLOCK_W-1:0] first_value;
  logic [BLOCK_W-1:0] setup_partial;

  assign setup_go = ctrl_feed_run && setup_q && !finished_q && (!need_first_q || ahead_feed_valid);
  assign first_value = need_first_q ? ahead_feed_value : first_out_q;

  always_comb begin
    case (pos_q.weight)
      2'd0: setup_partial = ctrl_feed_block_sum ^ ctrl_feed_block[0];
      2'd1: setup_partial = ctrl_feed_block_sum;
      2'd2: setup_partial = ctrl_feed_block_sum ^ ctrl_feed_block[first_block];
      default: begin
        setup_partial = ctrl_feed_block_sum ^ ctrl_feed_block[outer_block];
        if (first_block != outer_block) begin
          setup_partial = setup_partial ^ ctrl_feed_block[first_block] ^ first_value;
        end
      end
    endcase
  end

  // candidate issue
  logic               in_outer_block;
  logic               uses_head;
  logic               issue_go;
  logic               set_end_pop;
  logic [BLOCK_W-1:0] flip_mask;
  logic [BLOCK_W-1:0] issue_plain;
  logic [BLOCK_W-1:0] issue_outer;

  assign in_outer_block = (pos_q.weight == 2'd0)
      || ((pos_q.weight >= 2'd2) && (inner_block == outer_block));
  assign uses_head = (pos_q.weight >= 2'd2) && !in_outer_block;
  assign issue_go = ctrl_feed_run && !setup_q && !finished_q && (!uses_head || ahead_feed_valid);
  assign set_end_pop = issue_go && uses_head && (pos_q.inner == INDEX_LAST);

  always_comb begin
    flip_mask = '0;
    if (pos_q.weight != '0) begin
      flip_mask = flip_mask | index_bit(pos_q.inner);
    end
    if ((pos_q.weight >= 2'd2) && (first_block == inner_block)) begin
      flip_mask = flip_mask | index_bit(pos_q.first);
    end
    if ((pos_q.weight == 2'd3) && (second_block == inner_block)) begin
      flip_mask = flip_mask | index_bit(pos_q.second);
    end
  end

  assign issue_plain = jobs_feed_data[BLOCK_W*inner_block+:BLOCK_W]
      ^ ctrl_feed_tweak[inner_block] ^ flip_mask;
  assign issue_outer = in_outer_block ? partial_q
      : (partial_q ^ ctrl_feed_block[inner_block] ^ (uses_head ? ahead_feed_value : '0));

  // next position and whether its outer sum changes
  smie_search_step_t step;
  logic              step_new_first;
  logic              step_setup;
  logic              step_need_first;

  assign step = next_pos(pos_q, ctrl_feed_limit);
  assign step_new_first = (step.pos.weight != pos_q.weight) || (step.pos.first != pos_q.first);
  assign step_setup = (step.pos.weight != pos_q.weight)
      || ((step.pos.weight == 2'd2) && step_new_first)
      || ((step.pos.weight == 2'd3) && (step_new_first
          || (index_block(
      step.pos.second
  ) != second_block)));
  assign step_need_first = (step.pos.weight == 2'd3) && step_new_first && (index_block(
      step.pos.first
  ) != BLOCK_LAST);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pos_q        <= '0;
      finished_q   <= 1'b1;
      setup_q      <= 1'b0;
      need_first_q <= 1'b0;
    end else if (ctrl_feed_flush) begin
      finished_q   <= 1'b1;
      setup_q      <= 1'b0;
      need_first_q <= 1'b0;
    end else if (ctrl_feed_start) begin
      pos_q <= ctrl_feed_pos;
      finished_q <= 1'b0;
      setup_q <= 1'b1;
      need_first_q <= (ctrl_feed_pos.weight == 2'd3) && (index_block(
          ctrl_feed_pos.first
      ) != BLOCK_LAST);
    end else if (setup_go) begin
      setup_q      <= 1'b0;
      need_first_q <= 1'b0;
    end else if (issue_go) begin
      pos_q        <= step.finished ? pos_q : step.pos;
      finished_q   <= step.finished;
      setup_q      <= step_setup && !step.finished;
      need_first_q <= step_need_first && !step.finished;
    end
  end

  always_ff @(posedge clk) begin
    if (setup_go) begin
      partial_q <= setup_partial;
    end
  end

  always_ff @(posedge clk) begin
    if (setup_go && need_first_q) begin
      first_out_q <= ahead_feed_value;
    end
  end

  assign feed_ahead_pop = set_end_pop || (setup_go && need_first_q);
  assign feed_ahead_pop_tag = '{
          weight: setup_q ? 2'd3 : pos_q.weight,
          first: pos_q.first,
          second: (setup_q || (pos_q.weight == 2'd2)) ? '0 : pos_q.second
      };

  // pipeline b input register
  logic                           b_valid_q;
  logic             [BLOCK_W-1:0] b_plain_q;
  logic             [BLOCK_W-1:0] b_outer_q;
  smie_search_pos_t               b_pos_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid_q <= 1'b0;
    end else begin
      b_valid_q <= issue_go && !ctrl_feed_flush;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_go) begin
      b_plain_q <= issue_plain;
      b_outer_q <= issue_outer;
      b_pos_q   <= pos_q;
    end
  end

  assign feed_b_valid = b_valid_q;
  assign feed_b_plain = b_plain_q;
  assign feed_b_outer = b_outer_q;
  assign feed_b_pos = b_pos_q;

  assign feed_ctrl_issue = issue_go;
  assign feed_ctrl_finished = finished_q;
  assign feed_ctrl_pos = pos_q;

endmodule
