`timescale 1ns / 1ps

// Picks and received MAC slots of every source, from the arbiter's ports alone. The share
// tests place the grants of the ports' requests from the pick log. The maintenance source is not
// seen at the ports, so it counts as waiting while one of its lists holds an entry that could be
// picked, from the cycle after the append. A refusal counts as one MAC slot received.
/* verilator lint_off UNUSEDSIGNAL */
module smie_tb_grant_mon
  import smie_pkg::*;
  import smie_list_pkg::*;
  import smie_tb_grant_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic       [NUM_APPEND_LANES-1:0] optable_arb_append_valid,
    input smie_list_t [NUM_APPEND_LANES-1:0] optable_arb_append_list,

    input logic [NUM_SLOTS-1:0]               optable_arb_wback_stale,
    input logic [NUM_SLOTS-1:0]               keystore_arb_slot_usable,
    input logic [NUM_SLOTS-1:0]               keystore_arb_slot_hold,
    input logic [NUM_SLOTS-1:0][   CAP_W-1:0] keystore_arb_slot_max_rd,
    input logic [NUM_SLOTS-1:0][   CAP_W-1:0] keystore_arb_slot_max_wr,
    input logic [ NUM_SRCS-1:0][WEIGHT_W-1:0] regs_arb_src_weight,

    input logic [NUM_PORTS-1:0]             ingress_arb_rdone_valid,
    input logic [NUM_PORTS-1:0][SLOT_W-1:0] ingress_arb_rdone_slot,
    input logic [NUM_PORTS-1:0]             ingress_arb_bdone_valid,
    input logic [NUM_PORTS-1:0][SLOT_W-1:0] ingress_arb_bdone_slot,

    input logic       arb_optable_pick_valid,
    input smie_list_t arb_optable_pick_list,
    input logic       arb_optable_pick_refuse
);
  localparam int unsigned NUM_APPEND_LANES = 3;

  longint cycle;
  int     entries    [NUM_LISTS];
  int     out_rd     [NUM_SLOTS];
  int     out_wr     [NUM_SLOTS];
  int     last_max_rd[NUM_SLOTS];
  int     last_max_wr[NUM_SLOTS];
  longint got_total  [NUM_SRCS];
  longint maint_total;

  initial begin
    present = 1'b1;
    cycle   = 0;
    clear();
  end

  function automatic void clear();
    for (int l = 0; l < NUM_LISTS; l++) entries[l] = 0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      out_rd[s] = 0;
      out_wr[s] = 0;
    end
  endfunction

  function automatic void fault(string text);
    if (faults == 0) first_fault = $sformatf("cycle %0d: %s", cycle, text);
    faults++;
  endfunction

  // fields of a list index, the refusal lists after the write-back lists
  function automatic int class_of(int list);
    return list >= int'(WBACK_LIST_BASE) ? int'(CLASS_WBACK) : list / int'(CLASS_LISTS);
  endfunction

  function automatic int src_of(int list);
    if (list >= int'(REFUSE_LIST_BASE)) return list - int'(REFUSE_LIST_BASE);
    return list >= int'(WBACK_LIST_BASE) ? int'(SRC_MAINT) :
        (list % int'(CLASS_LISTS)) / int'(NUM_SLOTS);
  endfunction

  function automatic int slot_of(int list);
    return list >= int'(WBACK_LIST_BASE) ? list - int'(WBACK_LIST_BASE) : list % int'(NUM_SLOTS);
  endfunction

  // a queued entry of the list could be granted now, normal or refused
  function automatic bit refused(int list);
    if (list >= int'(REFUSE_LIST_BASE)) return 1'b1;
    if (keystore_arb_slot_usable[slot_of(list)] !== 1'b1) return 1'b1;
    return class_of(list) == int'(CLASS_WBACK) && optable_arb_wback_stale[slot_of(list)] !== 1'b0;
  endfunction

  function automatic bit grantable(int list);
    int slot = slot_of(list);
    int class_index = class_of(list);
    if (refused(list)) return 1'b1;
    if (keystore_arb_slot_hold[slot] !== 1'b0) return 1'b0;
    if (class_index == int'(CLASS_WBACK)) return 1'b1;
    if (src_of(list) == int'(SRC_MAINT)) return 1'b1;
    if (class_index == int'(CLASS_READ)) return out_rd[slot] < int'(keystore_arb_slot_max_rd[slot]);
    return out_wr[slot] < int'(keystore_arb_slot_max_wr[slot]);
  endfunction

  // MAC slots of a normal pick, two for a partial write and none for a raw read
  function automatic int cost_of(int list);
    if (class_of(list) != int'(CLASS_PARTIAL)) return 1;
    return src_of(list) == int'(SRC_MAINT) ? 0 : 2;
  endfunction

  // A cap set by command can reach the arbiter in the cycle of a pick made under the cap before
  // it, which the specification allows until the command completes, so the larger cap holds
  // in the cycle of a change.
  function automatic bit under_last_cap(int list);
    int slot = slot_of(list);
    if (src_of(list) == int'(SRC_MAINT) || class_of(list) == int'(CLASS_WBACK)) return 1'b0;
    if (keystore_arb_slot_hold[slot] !== 1'b0) return 1'b0;
    if (class_of(list) == int'(CLASS_READ)) return out_rd[slot] < last_max_rd[slot];
    return out_wr[slot] < last_max_wr[slot];
  endfunction

  function automatic void check_pick(int list);
    if (!refused(list) && grantable(list)) return;
    if (!refused(list) && under_last_cap(list)) begin
      last_cap_picks++;
      return;
    end
    if (unready_picks == 0)
      first_unready = $sformatf(
          "cycle %0d: source %0d slot %0d class %0d, %0d reads and %0d writes out under caps %0d and %0d, usable %0b, hold %0b",
          cycle, src_of(list), slot_of(list), class_of(list), out_rd[slot_of(list)],
          out_wr[slot_of(list)], keystore_arb_slot_max_rd[slot_of(list)],
          keystore_arb_slot_max_wr[slot_of(list)], keystore_arb_slot_usable[slot_of(list)],
          keystore_arb_slot_hold[slot_of(list)]);
    unready_picks++;
  endfunction

  // one cycle of picks, received MAC slots and maintenance entries
  function automatic void record(bit live);
    int pick = int'(list_index(arb_optable_pick_list));
    bit picked = live && arb_optable_pick_valid === 1'b1;
    bit normal = picked && arb_optable_pick_refuse === 1'b0 && !arb_optable_pick_list.refuse;
    bit maint = 1'b0;
    if (first_cycle < 0) begin
      first_cycle = cycle;
      for (int s = 0; s < NUM_SRCS; s++) got_total[s] = 0;
      maint_total = 0;
    end

    if (live)
      for (int l = 0; l < int'(NUM_LISTS); l++)
        if (entries[l] != 0 && src_of(l) == int'(SRC_MAINT) && grantable(l)) maint = 1'b1;
    maint_total += longint'(maint);

    for (int lane = 0; lane < int'(NUM_APPEND_LANES); lane++)
      if (live && optable_arb_append_valid[lane] === 1'b1) appends[lane]++;
    if (picked) begin
      smie_pick_t entry;
      entry.cycle       = cycle;
      entry.src         = src_of(pick);
      entry.slot        = slot_of(pick);
      entry.class_index = class_of(pick);
      entry.refused     = !normal;
      pick_log.push_back(entry);
      picks++;
      if (!normal) refusals++;
      got_total[src_of(pick)] += normal ? longint'(cost_of(pick)) : 1;
      if (normal) check_pick(pick);
    end

    for (int s = 0; s < NUM_SRCS; s++) received[s].push_back(got_total[s]);
    maint_queued.push_back(maint_total);
  endfunction

  // list contents and outstanding counts at the end of the cycle
  function automatic void update();
    if (arb_optable_pick_valid === 1'b1) begin
      int list = int'(list_index(arb_optable_pick_list));
      bit normal = arb_optable_pick_refuse === 1'b0 && !arb_optable_pick_list.refuse;
      if (entries[list] == 0) fault($sformatf("pick of list %0d, which holds no entry", list));
      else entries[list]--;
      if (normal && src_of(list) != int'(SRC_MAINT)) begin
        if (class_of(list) == int'(CLASS_READ)) out_rd[slot_of(list)]++;
        else out_wr[slot_of(list)]++;
      end
    end

    for (int p = 0; p < NUM_PORTS; p++) begin
      if (ingress_arb_rdone_valid[p] === 1'b1) begin
        if (out_rd[ingress_arb_rdone_slot[p]] == 0)
          fault($sformatf("read answer of slot %0d on port %0d, none out", ingress_arb_rdone_slot[p], p));
        else out_rd[ingress_arb_rdone_slot[p]]--;
      end
      if (ingress_arb_bdone_valid[p] === 1'b1) begin
        if (out_wr[ingress_arb_bdone_slot[p]] == 0)
          fault($sformatf("write answer of slot %0d on port %0d, none out", ingress_arb_bdone_slot[p], p));
        else out_wr[ingress_arb_bdone_slot[p]]--;
      end
    end

    for (int lane = 0; lane < int'(NUM_APPEND_LANES); lane++)
      if (optable_arb_append_valid[lane] === 1'b1)
        entries[list_index(optable_arb_append_list[lane])]++;
  endfunction

  always @(posedge clk) begin
    if (recording) record(rst_n === 1'b1);
    if (rst_n !== 1'b1) clear();
    else update();
    for (int s = 0; s < NUM_SLOTS; s++) begin
      last_max_rd[s] = int'(keystore_arb_slot_max_rd[s]);
      last_max_wr[s] = int'(keystore_arb_slot_max_wr[s]);
    end
    cycle++;
  end
endmodule
/* verilator lint_on UNUSEDSIGNAL */
