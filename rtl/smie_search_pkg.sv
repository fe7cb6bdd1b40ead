package smie_search_pkg;
  import smie_pkg::*;

  // bit indices of a mask, block and bit within the block
  localparam int unsigned INDEX_W = FLIP_W;
  localparam int unsigned BIT_W = 7;
  localparam int unsigned BLOCK_SEL_W = INDEX_W - BIT_W;
  localparam logic [INDEX_W-1:0] INDEX_LAST = INDEX_W'(DATA_W - 1);
  localparam logic [BLOCK_SEL_W-1:0] BLOCK_LAST = BLOCK_SEL_W'(NUM_BLOCKS - 1);

  // turns and the run-ahead fifo
  localparam int unsigned TURN_W = 12;
  localparam int unsigned AHEAD_DEPTH = 4;
  localparam int unsigned AHEAD_CNT_W = 3;

  // job epoch, carried in trk above the domain
  localparam int unsigned EPOCH_W = 2;
  localparam int unsigned NUM_EPOCHS = 4;

  // candidate mask, weight j and its indices in ascending order, inner last
  typedef struct packed {
    logic [MAX_WEIGHT_W-1:0] weight;
    logic [INDEX_W-1:0]      first;
    logic [INDEX_W-1:0]      second;
    logic [INDEX_W-1:0]      inner;
  } smie_search_pos_t;

  typedef struct packed {
    smie_search_pos_t pos;
    logic             finished;
  } smie_search_step_t;

  // names the outer set a run-ahead block belongs to
  typedef struct packed {
    logic [MAX_WEIGHT_W-1:0] weight;
    logic [INDEX_W-1:0]      first;
    logic [INDEX_W-1:0]      second;
  } smie_search_tag_t;

  // each of the two takes its own part of the index
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [BLOCK_SEL_W-1:0] index_block(logic [INDEX_W-1:0] index);
    return index[INDEX_W-1:BIT_W];
  endfunction

  function automatic logic [BLOCK_W-1:0] index_bit(logic [INDEX_W-1:0] index);
    return BLOCK_W'(1) << index[BIT_W-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // first mask of a weight
  function automatic smie_search_pos_t first_pos(logic [MAX_WEIGHT_W-1:0] weight);
    smie_search_pos_t pos;
    pos.weight = weight;
    pos.first  = '0;
    pos.second = '0;
    pos.inner  = '0;
    case (weight)
      2'd2: pos.inner = INDEX_W'(1);
      2'd3: begin
        pos.second = INDEX_W'(1);
        pos.inner  = INDEX_W'(2);
      end
      default: ;
    endcase
    return pos;
  endfunction

  // next mask in the search order, by weight and then lexicographic
  function automatic smie_search_step_t next_pos(smie_search_pos_t pos,
                                                 logic [MAX_WEIGHT_W-1:0] limit);
    smie_search_step_t step;
    step.pos = pos;
    step.finished = 1'b0;
    if ((pos.weight != '0) && (pos.inner != INDEX_LAST)) begin
      step.pos.inner = pos.inner + INDEX_W'(1);
    end else if ((pos.weight == 2'd3) && (pos.second != INDEX_LAST - INDEX_W'(1))) begin
      step.pos.second = pos.second + INDEX_W'(1);
      step.pos.inner  = pos.second + INDEX_W'(2);
    end else if ((pos.weight == 2'd3) && (pos.first != INDEX_LAST - INDEX_W'(2))) begin
      step.pos.first  = pos.first + INDEX_W'(1);
      step.pos.second = pos.first + INDEX_W'(2);
      step.pos.inner  = pos.first + INDEX_W'(3);
    end else if ((pos.weight == 2'd2) && (pos.first != INDEX_LAST - INDEX_W'(1))) begin
      step.pos.first = pos.first + INDEX_W'(1);
      step.pos.inner = pos.first + INDEX_W'(2);
    end else if (pos.weight != limit) begin
      step.pos = first_pos(pos.weight + 1'b1);
    end else begin
      step.finished = 1'b1;
    end
    return step;
  endfunction

  // data bits flipped by a mask
  function automatic logic [DATA_W-1:0] pos_mask(smie_search_pos_t pos);
    logic [DATA_W-1:0] mask;
    mask = '0;
    if (pos.weight != '0) begin
      mask[pos.inner] = 1'b1;
    end
    if (pos.weight >= 2'd2) begin
      mask[pos.first] = 1'b1;
    end
    if (pos.weight == 2'd3) begin
      mask[pos.second] = 1'b1;
    end
    return mask;
  endfunction

  // adder tree, as in the mac syndrome
  function automatic logic [SYN_W-1:0] tag_distance(logic [TAG_W-1:0] bits);
    logic [ TAG_W/2-1:0][1:0] count2;
    logic [ TAG_W/4-1:0][2:0] count4;
    logic [ TAG_W/8-1:0][3:0] count8;
    logic [TAG_W/16-1:0][4:0] count16;
    logic [TAG_W/32-1:0][5:0] count32;
    for (int unsigned i = 0; i < TAG_W / 2; i++) begin
      count2[i] = {1'b0, bits[2*i]} + {1'b0, bits[2*i+1]};
    end
    for (int unsigned i = 0; i < TAG_W / 4; i++) begin
      count4[i] = {1'b0, count2[2*i]} + {1'b0, count2[2*i+1]};
    end
    for (int unsigned i = 0; i < TAG_W / 8; i++) begin
      count8[i] = {1'b0, count4[2*i]} + {1'b0, count4[2*i+1]};
    end
    for (int unsigned i = 0; i < TAG_W / 16; i++) begin
      count16[i] = {1'b0, count8[2*i]} + {1'b0, count8[2*i+1]};
    end
    for (int unsigned i = 0; i < TAG_W / 32; i++) begin
      count32[i] = {1'b0, count16[2*i]} + {1'b0, count16[2*i+1]};
    end
    return {1'b0, count32[0]} + {1'b0, count32[1]};
  endfunction

endpackage
