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

endpackage
