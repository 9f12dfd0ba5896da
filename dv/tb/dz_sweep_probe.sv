// Sweep read probe

`timescale 1ns / 1ps

// Bound into every sweep engine; it only watches the engine's own ports
module dz_sweep_probe #(
    parameter int SET_BITS = 8
) (
    input logic                clk,
    input logic                rst,
    input logic                m_sweep_valid,
    input logic                m_sweep_ready,
    input logic [SET_BITS-1:0] m_sweep_set,
    input logic                s_install_valid,
    input logic                s_flush,
    input logic                filter_full
);

  // Log each accepted sweep read with the time of its clock edge
  always @(posedge clk) begin
    if (!rst && dz_probe_pkg::sweep_log_on && m_sweep_valid && m_sweep_ready) begin
      dz_probe_pkg::sweep_read_t read;
      read.path  = $sformatf("%m");
      read.stamp = $time;
      read.set   = int'(m_sweep_set);
      dz_probe_pkg::sweep_reads.push_back(read);
    end
  end

  // Count installs and flushes, and those that meet a full filter. The slice turns a sweep that
  // finds the filter full into a flush, so under sweep fences alone a flush while full is an
  // install attempted while full.
  string path;
  initial path = $sformatf("%m");

  always @(posedge clk) begin
    if (!rst && dz_probe_pkg::filter_count_on) begin
      dz_probe_pkg::filter_installs[path] += int'(s_install_valid);
      dz_probe_pkg::filter_installs_full[path] += int'(s_install_valid && filter_full);
      dz_probe_pkg::filter_flushes[path] += int'(s_flush);
      dz_probe_pkg::filter_flushes_full[path] += int'(s_flush && filter_full);
      dz_probe_pkg::filter_full_cycles[path] += int'(filter_full);
    end
  end

endmodule

bind dz_sweep dz_sweep_probe #(.SET_BITS(SET_BITS)) u_sweep_probe (.*);
