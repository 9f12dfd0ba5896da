// Superpage array cover points

`include "dz_defs.vh"

module dz_sp_array_cov (
    input logic                  clk,
    input logic                  rst,
    input logic                  look_hit,
    input logic [`DZ_SIZE_W-1:0] look_size
);

  // Hit on a 256 TiB page
  covergroup cg_sp_array_hit @(posedge clk iff !rst);
    hit_256t: coverpoint look_hit && (look_size == `DZ_SIZE_256T) {bins hit = {1};}
  endgroup

  cg_sp_array_hit hit_cg = new;

endmodule

bind dz_sp_array dz_sp_array_cov u_sp_array_cov (
    .clk      (clk),
    .rst      (rst),
    .look_hit (look_hit),
    .look_size(look_size)
);
