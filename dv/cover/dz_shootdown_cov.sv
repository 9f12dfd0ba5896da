// Shootdown cover points

`include "dz_defs.vh"

module dz_shootdown_cov #(
    parameter int NUM_CORES = 8
) (
    input logic clk,
    input logic rst,

    input logic [                 NUM_CORES-1:0] s_fence_valid,
    input logic [                 NUM_CORES-1:0] s_fence_ready,
    input logic [NUM_CORES*`DZ_FENCE_TYPE_W-1:0] s_fence_type,
    input logic [                 NUM_CORES-1:0] s_fence_addr_all,
    input logic [NUM_CORES*`DZ_FENCE_PAGES_W-1:0] s_fence_pages,
    input logic                                  starve
);

  localparam logic [1:0] FORM_ALL = 2'd0;
  localparam logic [1:0] FORM_PAGE = 2'd1;
  localparam logic [1:0] FORM_RANGE = 2'd2;
  localparam logic [1:0] FORM_BEYOND_RANGE = 2'd3;

  // Fence kind by range form
  covergroup cg_fence_form with function sample (logic [1:0] kind, logic [1:0] form);
    cp_kind: coverpoint kind {
      bins sfence_vma = {`DZ_FENCE_SFENCE};
      bins hfence_vvma = {`DZ_FENCE_HVVMA};
      bins hfence_gvma = {`DZ_FENCE_HGVMA};
    }
    cp_form: coverpoint form {
      bins all = {FORM_ALL};
      bins page = {FORM_PAGE};
      bins range = {FORM_RANGE};
      bins beyond_range = {FORM_BEYOND_RANGE};
    }
    kind_by_form: cross cp_kind, cp_form;
  endgroup

  // Starvation guard
  covergroup cg_fence_starve @(posedge clk iff !rst);
    guard: coverpoint starve {bins raised = {1};}
    fence_held_off: coverpoint starve && (s_fence_valid != 0) {bins held_off = {1};}
  endgroup

  cg_fence_form form_cg = new;
  cg_fence_starve starve_cg = new;

  // Classify each accepted fence
  function automatic logic [1:0] form_of(logic addr_all, logic [`DZ_FENCE_PAGES_W-1:0] pages);
    if (addr_all) return FORM_ALL;
    if (pages <= 1) return FORM_PAGE;
    if (pages <= `DZ_FENCE_RANGE_MAX) return FORM_RANGE;
    return FORM_BEYOND_RANGE;
  endfunction

  always @(posedge clk) begin
    if (!rst) begin
      for (int core = 0; core < NUM_CORES; core++) begin
        if (s_fence_valid[core] && s_fence_ready[core])
          form_cg.sample(
              s_fence_type[core*`DZ_FENCE_TYPE_W+:`DZ_FENCE_TYPE_W],
              form_of(s_fence_addr_all[core], s_fence_pages[core*`DZ_FENCE_PAGES_W+:`DZ_FENCE_PAGES_W])
          );
      end
    end
  end

endmodule

bind dz_shootdown dz_shootdown_cov #(
    .NUM_CORES(NUM_CORES)
) u_shootdown_cov (
    .clk             (clk),
    .rst             (rst),
    .s_fence_valid   (s_fence_valid),
    .s_fence_ready   (s_fence_ready),
    .s_fence_type    (s_fence_type),
    .s_fence_addr_all(s_fence_addr_all),
    .s_fence_pages   (s_fence_pages),
    .starve          (starve)
);
