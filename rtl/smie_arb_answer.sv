module smie_arb_answer
  import smie_pkg::*;
  import smie_list_pkg::*;
  import smie_arb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // port source of the registers, tied off by the parent
    input logic [SRC_W-1:0] answer_src,

    // upstream answers of this cycle
    input logic [NUM_PORTS-1:0]             ingress_arb_rdone_valid,
    input logic [NUM_PORTS-1:0][SLOT_W-1:0] ingress_arb_rdone_slot,
    input logic [NUM_PORTS-1:0]             ingress_arb_bdone_valid,
    input logic [NUM_PORTS-1:0][SLOT_W-1:0] ingress_arb_bdone_slot,

    // slots whose cap the answers of this cycle open, usable slots only
    input logic [NUM_SLOTS-1:0] cap_rd_return,
    input logic [NUM_SLOTS-1:0] cap_wr_return,

    // caps without room before the answers of this cycle, and caps with room in usable slots
    // without hold
    input logic [NUM_SLOTS-1:0] cap_rd_full,
    input logic [NUM_SLOTS-1:0] cap_wr_full,
    input logic [NUM_SLOTS-1:0] cap_rd_open,
    input logic [NUM_SLOTS-1:0] cap_wr_open,

    // list counts of the source and the write class turn of each slot
    input logic [NUM_SLOTS-1:0][CAP_CLASSES-1:0][SAT_COUNT_W-1:0] group_answer_count,
    input logic [NUM_SLOTS-1:0]                                   group_answer_partial_first,

    // appends of the previous cycle and the registered pick
    input logic       [2:0] append_valid_prev_q,
    input smie_list_t [2:0] append_list_prev_q,
    input logic             pick_valid_q,
    input smie_list_t       pick_list_q,

    // slots with an entry that an answer would offer
    output logic [NUM_SLOTS-1:0] answer_rd_waiting,
    output logic [NUM_SLOTS-1:0] answer_wr_waiting,

    // entries and their checks in a2, without credits and meter
    output smie_arb_answer_t [ANSWER_KINDS-1:0][ANSWER_ENTRIES-1:0] answer_entry_a2_q,
    output logic             [ANSWER_KINDS-1:0][ANSWER_ENTRIES-1:0] answer_room_a2,
    output logic             [ANSWER_KINDS-1:0][ANSWER_ENTRIES-1:0] answer_open_a2
);

  logic             [   NUM_SLOTS-1:0][CAP_CLASSES-1:0][SAT_COUNT_W-1:0] offer_count;
  logic             [ANSWER_KINDS-1:0][  NUM_PORTS-1:0]                  answer_hit;
  logic             [ANSWER_KINDS-1:0][  NUM_PORTS-1:0]                  answer_first;
  logic             [ANSWER_KINDS-1:0]                                   answer_load;
  smie_arb_answer_t [ANSWER_KINDS-1:0]                                   answer_new;
  logic             [   NUM_PORTS-1:0]                                   own_port;

  function automatic smie_list_t answer_list(logic [CLASS_W-1:0] class_index,
                                             logic [SLOT_W-1:0] slot);
    return '{refuse: 1'b0, class_index: class_index, src: answer_src, slot: slot};
  endfunction

  function automatic logic list_picked(logic [CLASS_W-1:0] class_index, logic [SLOT_W-1:0] slot);
    return pick_valid_q && (pick_list_q == answer_list(class_index, slot));
  endfunction

  function automatic logic [NUM_PORTS-1:0] lowest_port(logic [NUM_PORTS-1:0] vec);
    logic [NUM_PORTS-1:0] below;
    below = vec;
    for (int k = 1; k < NUM_PORTS; k = k * 2) begin
      below = below | (below << k);
    end
    return vec & ~(below << 1);
  endfunction

  // An answer may offer the entries of a list less its appends of the last cycle, which a0, a1
  // and a2 could not pick yet, and less a pick in pick_q.
  always_comb begin
    for (int t = 0; t < NUM_SLOTS; t++) begin
      for (int c = 0; c < CAP_CLASSES; c++) begin
        smie_list_t                 list;
        logic       [SAT_COUNT_W:0] taken;
        list  = answer_list(CLASS_W'(c), SLOT_W'(t));
        taken = (SAT_COUNT_W + 1)'(pick_valid_q && (pick_list_q == list));
        for (int a = 0; a < 3; a++) begin
          taken = taken + (SAT_COUNT_W + 1)'(append_valid_prev_q[a] &&
                                             (append_list_prev_q[a] == list));
        end
        offer_count[t][c] = ({1'b0, group_answer_count[t][c]} > taken) ?
            SAT_COUNT_W'({1'b0, group_answer_count[t][c]} - taken) : '0;
      end
      answer_rd_waiting[t] = offer_count[t][CLASS_READ] != '0;
      answer_wr_waiting[t] = (offer_count[t][CLASS_WRITE] != '0) ||
          (offer_count[t][CLASS_PARTIAL] != '0);
    end
  end

  // answers that return a place to this source, its own port first and then in port order
  assign own_port = NUM_PORTS'(1) << answer_src;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      answer_hit[ANSWER_RD][p] = ingress_arb_rdone_valid[p] &&
          cap_rd_return[ingress_arb_rdone_slot[p]] && answer_rd_waiting[ingress_arb_rdone_slot[p]];
      answer_hit[ANSWER_WR][p] = ingress_arb_bdone_valid[p] &&
          cap_wr_return[ingress_arb_bdone_slot[p]] && answer_wr_waiting[ingress_arb_bdone_slot[p]];
    end
    for (int k = 0; k < ANSWER_KINDS; k++) begin
      answer_load[k]  = |answer_hit[k];
      answer_first[k] = (|(answer_hit[k] & own_port)) ? own_port : lowest_port(answer_hit[k]);
    end
  end

  // The entry of each answer is formed beside the choice, so that the choice selects it last.
  always_comb begin
    smie_arb_answer_t [NUM_PORTS-1:0] rd_entry;
    smie_arb_answer_t [NUM_PORTS-1:0] wr_entry;
    for (int p = 0; p < NUM_PORTS; p++) begin
      logic [SLOT_W-1:0] rd_slot;
      logic [SLOT_W-1:0] wr_slot;
      logic              partial;
      rd_slot = ingress_arb_rdone_slot[p];
      wr_slot = ingress_arb_bdone_slot[p];
      rd_entry[p] = '{
          valid: 1'b1,
          second: 1'b0,
          class_index: CLASS_READ,
          slot: rd_slot,
          count: offer_count[rd_slot][CLASS_READ]
      };

      // with both write lists waiting, the one the class turn of the slot gives, as in a0
      partial = (offer_count[wr_slot][CLASS_PARTIAL] != '0) &&
          ((offer_count[wr_slot][CLASS_WRITE] == '0) || group_answer_partial_first[wr_slot]);
      wr_entry[p] = '{
          valid: 1'b1,
          second: 1'b0,
          class_index: partial ? CLASS_PARTIAL : CLASS_WRITE,
          slot: wr_slot,
          count: partial ? offer_count[wr_slot][CLASS_PARTIAL] : offer_count[wr_slot][CLASS_WRITE]
      };
    end
    answer_new = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      answer_new[ANSWER_RD] |= answer_first[ANSWER_RD][p] ? rd_entry[p] : '0;
      answer_new[ANSWER_WR] |= answer_first[ANSWER_WR][p] ? wr_entry[p] : '0;
    end
  end

  // Each entry lives two cycles. A load takes the entry not in its first cycle, so with one load
  // per cycle no entry is replaced while it can still be offered.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      answer_entry_a2_q <= '0;
    end else begin
      for (int k = 0; k < ANSWER_KINDS; k++) begin
        int target;
        target = (answer_entry_a2_q[k][0].valid && !answer_entry_a2_q[k][0].second) ? 1 : 0;
        for (int e = 0; e < ANSWER_ENTRIES; e++) begin
          smie_arb_answer_t entry;
          entry = answer_entry_a2_q[k][e];
          if (answer_load[k] && (e == target)) begin
            answer_entry_a2_q[k][e] <= answer_new[k];
          end else if (entry.valid && !entry.second) begin
            entry.second = 1'b1;
            entry.count  = entry.count - SAT_COUNT_W'(list_picked(entry.class_index, entry.slot));
            answer_entry_a2_q[k][e] <= entry;
          end else begin
            answer_entry_a2_q[k][e] <= '0;
          end
        end
      end
    end
  end

  // a2 checks from registers, the answers of this cycle left out
  always_comb begin
    for (int k = 0; k < ANSWER_KINDS; k++) begin
      for (int e = 0; e < ANSWER_ENTRIES; e++) begin
        logic [SLOT_W-1:0] slot;
        logic              listed;
        slot = answer_entry_a2_q[k][e].slot;
        listed = answer_entry_a2_q[k][e].valid &&
            (answer_entry_a2_q[k][e].count >
             SAT_COUNT_W'(list_picked(answer_entry_a2_q[k][e].class_index, slot)));
        answer_room_a2[k][e] = listed &&
            ((k == ANSWER_RD) ? !cap_rd_full[slot] : !cap_wr_full[slot]);
        answer_open_a2[k][e] = listed && ((k == ANSWER_RD) ? cap_rd_open[slot] : cap_wr_open[slot]);
      end
    end
  end

endmodule
