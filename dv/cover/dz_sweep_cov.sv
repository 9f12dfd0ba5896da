// Sweep filter cover points

module dz_sweep_cov (
    input logic clk,
    input logic rst,

    input logic s_install_valid,
    input logic s_flush,
    input logic filter_full,
    input logic sweep_active
);

  // Filter full, an install while full, and a flush with sweeps pending
  covergroup cg_sweep_filter @(posedge clk iff !rst);
    full: coverpoint filter_full {bins full = {1};}
    install_when_full: coverpoint s_install_valid && filter_full {bins held = {1};}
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
