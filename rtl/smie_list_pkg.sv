// ready lists of the op table, shared with the arbiter
/* verilator lint_off UNUSEDPARAM */
package smie_list_pkg;
  import smie_pkg::*;

  localparam int unsigned NUM_CLASSES = 4;
  localparam int unsigned CLASS_W = 2;
  localparam logic [CLASS_W-1:0] CLASS_READ = 2'd0;
  localparam logic [CLASS_W-1:0] CLASS_WRITE = 2'd1;
  localparam logic [CLASS_W-1:0] CLASS_PARTIAL = 2'd2;
  localparam logic [CLASS_W-1:0] CLASS_WBACK = 2'd3;

  // table index: class x CLASS_LISTS + {source, slot}, then write-backs by slot, then refusals
  // by source
  localparam int unsigned CLASS_LISTS = NUM_SRCS * NUM_SLOTS;
  localparam int unsigned WBACK_LIST_BASE = 3 * CLASS_LISTS;
  localparam int unsigned REFUSE_LIST_BASE = WBACK_LIST_BASE + NUM_SLOTS;
  localparam int unsigned NUM_LISTS = REFUSE_LIST_BASE + NUM_SRCS;
  localparam int unsigned LIST_INDEX_W = $clog2(NUM_LISTS);
  localparam int unsigned LIST_COUNT_W = OP_W + 1;

  // candidate counts are saturated, three picks can be in flight
  localparam int unsigned SAT_COUNT_W = 3;

  // Groups hold eight slots. A table of fewer slots, built without the arbiter, is one group.
  localparam int unsigned GROUP_SLOTS = (NUM_SLOTS < 8) ? NUM_SLOTS : 8;
  localparam int unsigned GROUP_SLOT_W = $clog2(GROUP_SLOTS);
  localparam int unsigned NUM_GROUPS = NUM_SLOTS / GROUP_SLOTS;
  localparam int unsigned GROUP_W = SLOT_W - GROUP_SLOT_W;

  // a write-back list has class CLASS_WBACK and the maintenance source, a refusal list has its
  // source and every other field zero
  typedef struct packed {
    logic               refuse;
    logic [CLASS_W-1:0] class_index;
    logic [SRC_W-1:0]   src;
    logic [SLOT_W-1:0]  slot;
  } smie_list_t;


  // arbiter deficits, in MAC slots
  localparam int unsigned DEFICIT_W = WEIGHT_W + 2;
  localparam logic signed [DEFICIT_W-1:0] DEFICIT_FLOOR = -(2 ** (DEFICIT_W - 2));

  // Candidate of an arbiter stage. A late candidate had no cap or credit room as registered,
  // and refuse_list marks the refusal list of the source in a1 and a2.
  typedef struct packed {
    logic                   valid;
    logic                   refuse;
    logic                   late;
    logic                   refuse_list;
    logic                   positive;
    logic                   ready;
    logic                   alone;
    logic [CLASS_W-1:0]     class_index;
    logic [SLOT_W-1:0]      slot;
    logic [SAT_COUNT_W-1:0] count;
  } smie_arb_cand_t;

  // Classes under a cap, Read, Write and Partial. A port source has a read and a write answer
  // register of two entries each.
  localparam int unsigned CAP_CLASSES = 3;
  localparam int unsigned ANSWER_KINDS = 2;
  localparam int unsigned ANSWER_RD = 0;
  localparam int unsigned ANSWER_WR = 1;
  localparam int unsigned ANSWER_ENTRIES = 2;

  // An entry is offered in the cycle after its answer and, with second set, in the cycle after.
  typedef struct packed {
    logic                   valid;
    logic                   second;
    logic [CLASS_W-1:0]     class_index;
    logic [SLOT_W-1:0]      slot;
    logic [SAT_COUNT_W-1:0] count;
  } smie_arb_answer_t;

  function automatic logic [CLASS_W-1:0] op_class(smie_op_kind_e kind);
    case (kind)
      OP_READ, OP_SCRUB: return CLASS_READ;
      OP_WRITE, OP_INIT: return CLASS_WRITE;
      OP_WBACK:          return CLASS_WBACK;
      default:           return CLASS_PARTIAL;
    endcase
  endfunction

  // kind of a list, known from its class and source
  function automatic smie_op_kind_e class_kind(logic [CLASS_W-1:0] class_index, logic maint);
    case (class_index)
      CLASS_READ:  return maint ? OP_SCRUB : OP_READ;
      CLASS_WRITE: return maint ? OP_INIT : OP_WRITE;
      CLASS_WBACK: return OP_WBACK;
      default:     return maint ? OP_RAW : OP_PWRITE;
    endcase
  endfunction

  function automatic logic [DEFICIT_W-1:0] quantum(logic [WEIGHT_W-1:0] weight);
    return (weight == '0) ? DEFICIT_W'(1) : DEFICIT_W'(weight);
  endfunction

  // credit is kept up to one quantum and an idle requester keeps only debt
  function automatic logic signed [DEFICIT_W-1:0] refill(
      logic signed [DEFICIT_W-1:0] deficit, logic [WEIGHT_W-1:0] weight, logic backlog);
    logic signed [DEFICIT_W-1:0] sum;
    sum = deficit + $signed(quantum(weight));
    if (!backlog) begin
      return (sum > 0) ? '0 : sum;
    end else if (deficit > 0) begin
      return $signed(quantum(weight));
    end else begin
      return sum;
    end
  endfunction

  function automatic logic refill_positive(logic signed [DEFICIT_W-1:0] deficit,
                                           logic [WEIGHT_W-1:0] weight);
    return (deficit + $signed(quantum(weight))) > 0;
  endfunction

  // A pick made alone is charged only down to zero, and a debt already there stays as it is.
  // Debt stops growing at the floor.
  function automatic logic signed [DEFICIT_W-1:0] charge(logic signed [DEFICIT_W-1:0] deficit,
                                                         logic [1:0] cost, logic alone);
    logic signed [DEFICIT_W-1:0] charged;
    charged = deficit - $signed(DEFICIT_W'(cost));
    if (deficit <= DEFICIT_FLOOR) begin
      return deficit;
    end else if (alone && (charged < 0)) begin
      return (deficit < 0) ? deficit : '0;
    end else begin
      return charged;
    end
  endfunction

  function automatic smie_list_t refuse_list(logic [SRC_W-1:0] src);
    return '{refuse: 1'b1, src: src, default: '0};
  endfunction

  function automatic logic [LIST_INDEX_W-1:0] refuse_list_index(logic [SRC_W-1:0] src);
    return LIST_INDEX_W'(REFUSE_LIST_BASE) + LIST_INDEX_W'(src);
  endfunction

  function automatic logic [LIST_INDEX_W-1:0] list_index(smie_list_t list);
    logic [LIST_INDEX_W-1:0] base;
    if (list.refuse) begin
      return refuse_list_index(list.src);
    end
    case (list.class_index)
      CLASS_READ:  base = '0;
      CLASS_WRITE: base = LIST_INDEX_W'(CLASS_LISTS);
      CLASS_WBACK: return LIST_INDEX_W'(WBACK_LIST_BASE) + LIST_INDEX_W'(list.slot);
      default:     base = LIST_INDEX_W'(2 * CLASS_LISTS);
    endcase
    return base + LIST_INDEX_W'({list.src, list.slot});
  endfunction

endpackage
/* verilator lint_on UNUSEDPARAM */
