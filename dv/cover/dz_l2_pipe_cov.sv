// L2 pipeline cover points

module dz_l2_pipe_cov (
    input logic clk,
    input logic rst,
    input logic sel_fence,
    input logic sel_req,
    input logic step_side,
    input logic write_cycle
);

  // Side step beside a new request, and alone in a fill's write cycle
  covergroup cg_l2_side_step @(posedge clk iff !rst);
    with_request: coverpoint sel_fence && sel_req {bins entered = {1};}
    in_write_cycle: coverpoint sel_fence && step_side && write_cycle {bins entered = {1};}
  endgroup

  cg_l2_side_step side_step_cg = new;

endmodule

bind dz_l2_pipe dz_l2_pipe_cov u_l2_pipe_cov (
    .clk        (clk),
    .rst        (rst),
    .sel_fence  (u_issue.sel_fence),
    .sel_req    (u_issue.sel_req),
    .step_side  (step_side),
    .write_cycle(write_valid)
);
