// Live fence probe counts

`timescale 1ns / 1ps

package dz_live_probe_pkg;

  // Report period in cycles, zero when off (+live_probe=N)
  int period = 0;
  bit period_read = 1'b0;

  // Age at which an open slot, MSHR or walk is reported once
  int stuck_age = 4000;

  // Event counts over the whole run
  longint unsigned walk_starts = 0;
  longint unsigned walk_nofill_starts = 0;
  longint unsigned walk_marked_ends = 0;
  longint unsigned slot_restarts = 0;
  longint unsigned starve_cycles = 0;

  function automatic int get_period();
    if (!period_read) begin
      period_read = 1'b1;
      if (!$value$plusargs("live_probe=%d", period)) period = 0;
      if (!$value$plusargs("live_probe_age=%d", stuck_age)) stuck_age = 4000;
    end
    return period;
  endfunction

endpackage
