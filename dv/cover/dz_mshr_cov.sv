// Miss handler cover points

module dz_mshr_cov (
    input logic clk,
    input logic rst,

    input logic alloc_valid,
    input logic alloc_waiter,
    input logic requeue_valid,
    input logic finish_valid,
    input logic finish_marked,
    input logic m_replay_valid,
    input logic m_replay_ready
);

  // Merge into a walk in flight, and each way a replay starts
  covergroup cg_mshr_merge_replay @(posedge clk iff !rst);
    merge: coverpoint alloc_valid && alloc_waiter {bins merged = {1};}
    replay: coverpoint m_replay_valid && m_replay_ready {bins replayed = {1};}
    marked_walk: coverpoint finish_valid && finish_marked {bins replayed_after_fence = {1};}
    requeue: coverpoint requeue_valid {bins requeued = {1};}
  endgroup

  cg_mshr_merge_replay merge_replay_cg = new;

endmodule

bind dz_mshr dz_mshr_cov u_mshr_cov (
    .clk           (clk),
    .rst           (rst),
    .alloc_valid   (alloc_valid),
    .alloc_waiter  (alloc_waiter),
    .requeue_valid (requeue_valid),
    .finish_valid  (finish_valid),
    .finish_marked (finish_marked),
    .m_replay_valid(m_replay_valid),
    .m_replay_ready(m_replay_ready)
);
