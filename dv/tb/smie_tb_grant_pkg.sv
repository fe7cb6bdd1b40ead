`timescale 1ns / 1ps

// Running sums of the grant monitor, which the share tests read. While recording, every sum
// gets one entry per cycle after a leading zero, so the sum over cycles [from, to) is the entry
// at to less the entry at from.
package smie_tb_grant_pkg;
  import smie_pkg::*;

  bit     present;
  bit     recording;
  longint first_cycle   = -1;

  // owed with a request counted from its append on, and with an arrival counted from five
  // cycles after its append
  real    owed          [NUM_SRCS][$];
  real    owed_late     [NUM_SRCS][$];
  longint received      [NUM_SRCS][$];
  longint backlog       [NUM_SRCS][$];
  longint backlog_late  [NUM_SRCS][$];

  // counted from the last start
  longint picks;
  longint refusals;
  longint appends       [3];
  longint append_cycle  [NUM_SRCS][$];
  longint read_picks    [NUM_SLOTS][$];
  int     faults;
  string  first_fault;
  int     unready_picks;
  string  first_unready;

  function automatic void start();
    for (int s = 0; s < NUM_SRCS; s++) begin
      owed[s]          = '{0.0};
      owed_late[s]     = '{0.0};
      received[s]      = '{0};
      backlog[s]       = '{0};
      backlog_late[s]  = '{0};
      append_cycle[s].delete();
    end
    for (int s = 0; s < NUM_SLOTS; s++) read_picks[s].delete();
    first_cycle   = -1;
    picks         = 0;
    refusals      = 0;
    appends       = '{0, 0, 0};
    faults        = 0;
    first_fault   = "";
    unready_picks = 0;
    first_unready = "";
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
        to - first_cycle <= longint'(owed[0].size() - 1);
  endfunction

  function automatic real owed_in(int src, longint from, longint to);
    return owed[src][index(to)] - owed[src][index(from)];
  endfunction

  function automatic real owed_late_in(int src, longint from, longint to);
    return owed_late[src][index(to)] - owed_late[src][index(from)];
  endfunction

  function automatic longint received_in(int src, longint from, longint to);
    return received[src][index(to)] - received[src][index(from)];
  endfunction

  function automatic longint backlog_in(int src, longint from, longint to);
    return backlog[src][index(to)] - backlog[src][index(from)];
  endfunction

  function automatic longint backlog_late_in(int src, longint from, longint to);
    return backlog_late[src][index(to)] - backlog_late[src][index(from)];
  endfunction

  function automatic real share(int src, longint from, longint to, bit late = 1'b0);
    real due = late ? owed_late_in(src, from, to) : owed_in(src, from, to);
    return due > 0.0 ? real'(received_in(src, from, to)) / due : 1.0e9;
  endfunction

  // lowest share over the windows that start in [from, to - window], and where it starts
  function automatic real lowest_share(int src, longint from, longint to, int window,
                                       output longint at, input bit late = 1'b0);
    real lowest = 1.0e9;
    at = from;
    for (longint a = from; a + longint'(window) <= to; a++) begin
      real ratio = share(src, a, a + longint'(window), late);
      if (ratio < lowest) begin
        lowest = ratio;
        at = a;
      end
    end
    return lowest;
  endfunction

  // first cycle in [from, to) in which every source of the mask is backlogged, or -1
  function automatic longint all_backlogged(bit [NUM_SRCS-1:0] mask, longint from, longint to);
    for (longint c = from; c < to; c++) begin
      bit all = 1'b1;
      for (int s = 0; s < NUM_SRCS; s++)
        if (mask[s] && backlog_in(s, c, c + 1) == 0) all = 1'b0;
      if (all) return c;
    end
    return -1;
  endfunction
endpackage
