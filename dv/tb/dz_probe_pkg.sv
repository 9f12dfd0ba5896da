// Sweep read log

`timescale 1ns / 1ps

package dz_probe_pkg;

  // One sweep read taken by a slice pipeline
  typedef struct {
    string path;
    longint unsigned stamp;
    int set;
  } sweep_read_t;

  sweep_read_t sweep_reads[$];
  bit sweep_log_on = 1'b0;

  // Filter events per sweep engine, keyed by instance path
  int filter_installs[string];
  int filter_installs_full[string];
  int filter_flushes[string];
  int filter_flushes_full[string];
  int filter_full_cycles[string];
  bit filter_count_on = 1'b0;

  function automatic void filter_clear();
    filter_installs.delete();
    filter_installs_full.delete();
    filter_flushes.delete();
    filter_flushes_full.delete();
    filter_full_cycles.delete();
  endfunction

  function automatic int filter_total(ref int counts[string]);
    int total = 0;
    foreach (counts[path]) total += counts[path];
    return total;
  endfunction

  // Engines with at least one event
  function automatic int filter_engines(ref int counts[string]);
    int engines = 0;
    foreach (counts[path]) if (counts[path] > 0) engines++;
    return engines;
  endfunction

endpackage
