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
    input logic [SET_BITS-1:0] m_sweep_set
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

endmodule

bind dz_sweep dz_sweep_probe #(.SET_BITS(SET_BITS)) u_sweep_probe (.*);
