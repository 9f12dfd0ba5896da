// L1 TLB cover points

`include "dz_defs.vh"

module dz_l1_tlb_cov (
    input logic                  clk,
    input logic                  rst,
    input logic                  req_lookup,
    input logic                  lookup_hit,
    input logic [`DZ_SIZE_W-1:0] lookup_size
);

  // Page size of an L1 hit
  covergroup cg_l1_hit with function sample (logic [`DZ_SIZE_W-1:0] size);
    huge_page: coverpoint size {bins hit_256t = {`DZ_SIZE_256T};}
  endgroup

  cg_l1_hit hit_cg = new;

  // Sample every lookup that hits
  always @(posedge clk) begin
    if (!rst && req_lookup && lookup_hit) hit_cg.sample(lookup_size);
  end

endmodule

bind dz_l1_tlb dz_l1_tlb_cov u_l1_tlb_cov (
    .clk        (clk),
    .rst        (rst),
    .req_lookup (req_lookup),
    .lookup_hit (lookup_hit),
    .lookup_size(lookup_size)
);
