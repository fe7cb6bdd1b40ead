// answer registers of the arbiter
/* verilator lint_off UNUSEDPARAM */
package smie_arb_pkg;
  import smie_pkg::*;
  import smie_list_pkg::*;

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

endpackage
/* verilator lint_on UNUSEDPARAM */
