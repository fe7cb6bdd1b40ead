`timescale 1ns / 1ps

// What the grant monitor saw, which the share tests read. While recording, every running sum
// gets one entry per cycle after a leading zero, so the sum over cycles [from, to) is the entry
// at to less the entry at from.
package smie_tb_grant_pkg;
  import smie_pkg::*;

  typedef struct {
    longint cycle;
    int     src;
    int     slot;
    int     class_index;
    bit     refused;
  } smie_pick_t;

  bit         present;
  bit         recording;
  longint     first_cycle  = -1;

  // MAC slots received per source, and cycles with a maintenance entry that could be picked
  longint     received     [NUM_SRCS][$];
  longint     maint_queued [$];

  // counted from the last start
  smie_pick_t pick_log     [$];
  longint     picks;
  longint     refusals;
  longint     appends      [3];
  int         faults;
  string      first_fault;
  int         unready_picks;
  string      first_unready;
  int         last_cap_picks;

  function automatic void start();
    for (int s = 0; s < NUM_SRCS; s++) received[s] = '{0};
    maint_queued  = '{0};
    pick_log.delete();
    first_cycle   = -1;
    picks         = 0;
    refusals      = 0;
    appends       = '{0, 0, 0};
    faults        = 0;
    first_fault   = "";
    unready_picks = 0;
    first_unready = "";
    last_cap_picks = 0;
    recording     = 1'b1;
  endfunction

  function automatic void stop();
    recording = 1'b0;
  endfunction

  function automatic int index(longint cycle);
    return int'(cycle - first_cycle);
  endfunction

  function automatic bit covers(longint from, longint to);
    return first_cycle >= 0 && from >= first_cycle && from <= to &&
        to - first_cycle <= longint'(received[0].size() - 1);
  endfunction

  function automatic longint received_in(int src, longint from, longint to);
    return received[src][index(to)] - received[src][index(from)];
  endfunction

  function automatic bit maint_waiting(longint cycle);
    if (!covers(cycle, cycle + 1)) return 1'b0;
    return maint_queued[index(cycle + 1)] != maint_queued[index(cycle)];
  endfunction
endpackage
