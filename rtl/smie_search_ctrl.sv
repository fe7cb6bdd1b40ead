module smie_search_ctrl
  import smie_pkg::*;
  import smie_search_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // jobs waiting for a turn, and the active one
    input  logic             [NUM_DOMAINS-1:0] jobs_ctrl_ready,
    input  logic                               jobs_ctrl_kill,
    input  logic             [     SLOT_W-1:0] jobs_ctrl_slot,
    input  logic             [     LINE_W-1:0] jobs_ctrl_line,
    input  logic             [     DATA_W-1:0] jobs_ctrl_data,
    output logic                               ctrl_jobs_busy,
    output logic             [   DOMAIN_W-1:0] ctrl_jobs_active,
    output logic                               ctrl_jobs_save,
    output smie_search_pos_t                   ctrl_jobs_save_pos,
    output logic                               ctrl_jobs_save_finished,

    // search key copy
    output logic                  search_keystore_rd_en,
    output logic [    SLOT_W-1:0] search_keystore_rd_slot,
    input  logic [KEY_PAIR_W-1:0] keystore_search_rd_key,
    input  logic                  keystore_search_block,

    // keys and clear of the pipelines
    output logic [KEY_W-1:0] ctrl_key_k1,
    output logic [KEY_W-1:0] ctrl_key_k2,
    output logic             ctrl_clear,

    // prologue through pipeline a
    output logic                   ctrl_ahead_pro_valid,
    output logic [    BLOCK_W-1:0] ctrl_ahead_pro_plain,
    output logic                   ctrl_ahead_pro_tweak,
    output logic [BLOCK_SEL_W-1:0] ctrl_ahead_pro_index,
    input  logic                   ahead_ctrl_pro_valid,
    input  logic                   ahead_ctrl_pro_tweak,
    input  logic [BLOCK_SEL_W-1:0] ahead_ctrl_pro_index,
    input  logic [    BLOCK_W-1:0] ahead_ctrl_pro_value,

    output logic [NUM_BLOCKS-1:0][BLOCK_W-1:0] ctrl_tweak,
    output logic [NUM_BLOCKS-1:0][BLOCK_W-1:0] ctrl_block,
    output logic [   BLOCK_W-1:0]              ctrl_block_sum,

    // candidate issue
    output logic             ctrl_feed_start,
    output logic             ctrl_feed_run,
    output logic             ctrl_ahead_start,
    output logic             ctrl_ahead_run,
    input  logic             feed_ctrl_issue,
    input  logic             feed_ctrl_finished,
    input  smie_search_pos_t feed_ctrl_pos,
    input  logic             pipes_ctrl_busy
);

  typedef enum logic [3:0] {
    ST_IDLE        = 4'd0,
    ST_KEY         = 4'd1,
    ST_KEY_WAIT    = 4'd2,
    ST_TWEAK       = 4'd3,
    ST_TWEAK_WAIT  = 4'd4,
    ST_BLOCKS      = 4'd5,
    ST_BLOCKS_WAIT = 4'd6,
    ST_RUN         = 4'd7,
    ST_DRAIN       = 4'd8
  } ctrl_state_e;

  // IEEE 1619 doubling, the vector read as a little-endian integer
  function automatic logic [BLOCK_W-1:0] times_x(logic [BLOCK_W-1:0] value);
    return {value[BLOCK_W-2:0], 1'b0} ^ (value[BLOCK_W-1] ? BLOCK_W'(8'h87) : '0);
  endfunction

  ctrl_state_e                   state_q;
  logic        [   DOMAIN_W-1:0] active_q;
  logic        [BLOCK_SEL_W-1:0] blocks_sent_q;
  logic        [BLOCK_SEL_W-1:0] blocks_seen_q;
  logic        [     TURN_W-1:0] turn_q;

  // next job, round robin after the active one
  logic        [   DOMAIN_W-1:0] pick;
  logic                          pick_found;

  always_comb begin
    pick = active_q;
    pick_found = 1'b0;
    for (int unsigned step = 1; step <= NUM_DOMAINS; step++) begin
      if (!pick_found && jobs_ctrl_ready[DOMAIN_W'(active_q+step)]) begin
        pick = DOMAIN_W'(active_q + step);
        pick_found = 1'b1;
      end
    end
  end

  // turn end, drained only when another job waits
  logic [NUM_DOMAINS-1:0] others_ready;
  logic                   turn_end;
  logic                   drain_done;
  logic                   kill;
  logic                   last_block;

  assign others_ready = jobs_ctrl_ready & ~(NUM_DOMAINS'(1) << active_q);
  assign turn_end = feed_ctrl_issue && (turn_q == '1) && (others_ready != '0);
  assign drain_done = (state_q == ST_DRAIN) && !pipes_ctrl_busy;
  assign kill = (state_q != ST_IDLE) && jobs_ctrl_kill;
  assign last_block = ahead_ctrl_pro_valid && !ahead_ctrl_pro_tweak && (blocks_seen_q == '1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q       <= ST_IDLE;
      active_q      <= '0;
      blocks_sent_q <= '0;
      blocks_seen_q <= '0;
      turn_q        <= '0;
    end else if (kill || drain_done) begin
      state_q <= ST_IDLE;
    end else begin
      case (state_q)
        ST_IDLE: begin
          if (pick_found) begin
            active_q <= pick;
            state_q  <= ST_KEY;
          end
        end
        ST_KEY: begin
          if (!keystore_search_block) begin
            state_q <= ST_KEY_WAIT;
          end
        end
        ST_KEY_WAIT: state_q <= ST_TWEAK;
        ST_TWEAK:    state_q <= ST_TWEAK_WAIT;
        ST_TWEAK_WAIT: begin
          if (ahead_ctrl_pro_valid && ahead_ctrl_pro_tweak) begin
            state_q       <= ST_BLOCKS;
            blocks_sent_q <= '0;
            blocks_seen_q <= '0;
          end
        end
        ST_BLOCKS: begin
          blocks_sent_q <= blocks_sent_q + 1'b1;
          if (blocks_sent_q == '1) begin
            state_q <= ST_BLOCKS_WAIT;
          end
        end
        ST_BLOCKS_WAIT: begin
          if (ahead_ctrl_pro_valid && !ahead_ctrl_pro_tweak) begin
            blocks_seen_q <= blocks_seen_q + 1'b1;
          end
          if (last_block) begin
            state_q <= ST_RUN;
            turn_q  <= '0;
          end
        end
        ST_RUN: begin
          if (feed_ctrl_issue) begin
            turn_q <= turn_q + 1'b1;
          end
          if (feed_ctrl_finished || turn_end) begin
            state_q <= ST_DRAIN;
          end
        end
        default:     ;
      endcase
    end
  end

  // keys, read at the start of each turn and cleared at its end
  logic [KEY_W-1:0] key_k1_q;
  logic [KEY_W-1:0] key_k2_q;

  assign search_keystore_rd_en   = (state_q == ST_KEY) && !keystore_search_block;
  assign search_keystore_rd_slot = jobs_ctrl_slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      key_k1_q <= '0;
      key_k2_q <= '0;
    end else if (ctrl_clear) begin
      key_k1_q <= '0;
      key_k2_q <= '0;
    end else if (state_q == ST_KEY_WAIT) begin
      key_k1_q <= keystore_search_rd_key[KEY_W-1:0];
      key_k2_q <= keystore_search_rd_key[KEY_PAIR_W-1:KEY_W];
    end
  end

  // prologue, T then the four unflipped blocks
  logic [NUM_BLOCKS-1:0][BLOCK_W-1:0] tweak_q;
  logic [NUM_BLOCKS-1:0][BLOCK_W-1:0] block_q;
  logic [   BLOCK_W-1:0]              block_sum_q;

  assign ctrl_ahead_pro_valid = (state_q == ST_TWEAK) || (state_q == ST_BLOCKS);
  assign ctrl_ahead_pro_tweak = state_q == ST_TWEAK;
  assign ctrl_ahead_pro_index = blocks_sent_q;
  assign ctrl_ahead_pro_plain = (state_q == ST_TWEAK) ? BLOCK_W'({jobs_ctrl_line, LINE_OFFSET_W'(0)})
      : (jobs_ctrl_data[BLOCK_W*blocks_sent_q+:BLOCK_W] ^ tweak_q[blocks_sent_q]);

  always_ff @(posedge clk) begin
    if ((state_q == ST_TWEAK_WAIT) && ahead_ctrl_pro_valid && ahead_ctrl_pro_tweak) begin
      tweak_q[0] <= ahead_ctrl_pro_value;
      tweak_q[1] <= times_x(ahead_ctrl_pro_value);
      tweak_q[2] <= times_x(times_x(ahead_ctrl_pro_value));
      tweak_q[3] <= times_x(times_x(times_x(ahead_ctrl_pro_value)));
    end
  end

  always_ff @(posedge clk) begin
    if ((state_q == ST_BLOCKS_WAIT) && ahead_ctrl_pro_valid && !ahead_ctrl_pro_tweak) begin
      block_q[ahead_ctrl_pro_index] <= ahead_ctrl_pro_value;
      block_sum_q <= ((blocks_seen_q == '0) ? '0 : block_sum_q) ^ ahead_ctrl_pro_value;
    end
  end

  assign ctrl_clear = kill || drain_done;
  assign ctrl_key_k1 = key_k1_q;
  assign ctrl_key_k2 = key_k2_q;
  assign ctrl_tweak = tweak_q;
  assign ctrl_block = block_q;
  assign ctrl_block_sum = block_sum_q;

  assign ctrl_ahead_start = (state_q == ST_TWEAK_WAIT) && ahead_ctrl_pro_valid
      && ahead_ctrl_pro_tweak && !kill;
  assign ctrl_ahead_run = (state_q == ST_BLOCKS) || (state_q == ST_BLOCKS_WAIT)
      || (state_q == ST_RUN);
  assign ctrl_feed_start = (state_q == ST_BLOCKS_WAIT) && last_block && !kill;
  assign ctrl_feed_run = state_q == ST_RUN;

  assign ctrl_jobs_busy = state_q != ST_IDLE;
  assign ctrl_jobs_active = active_q;
  assign ctrl_jobs_save = drain_done && !kill;
  assign ctrl_jobs_save_pos = feed_ctrl_pos;
  assign ctrl_jobs_save_finished = feed_ctrl_finished;

endmodule
