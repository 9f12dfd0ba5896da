// Sweep filter cover points

module dz_sweep_cov (
    input logic clk,
    input logic rst,

    input logic s_install_valid,
    input logic s_flush,
    input logic filter_full,
    input logic sweep_active
);

  // Filter full, a flush that meets a full filter, and a flush with sweeps pending. The slice
  // turns a sweep fence that finds the filter full into a flush and installs nothing, so under
  // sweep fences a flush while full is a sweep that met the full filter.
  covergroup cg_sweep_filter @(posedge clk iff !rst);
    full: coverpoint filter_full {bins full = {1};}
    sweep_meets_full: coverpoint s_flush && filter_full {bins flushed = {1};}
    flush: coverpoint s_flush && sweep_active {bins flushed_while_sweeping = {1};}
  endgroup

  cg_sweep_filter filter_cg = new;

endmodule

bind dz_sweep dz_sweep_cov u_sweep_cov (
    .clk            (clk),
    .rst            (rst),
    .s_install_valid(s_install_valid),
    .s_flush        (s_flush),
    .filter_full    (filter_full),
    .sweep_active   (sweep_active)
);
