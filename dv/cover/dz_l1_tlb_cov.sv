// L1 TLB cover points

`include "dz_defs.vh"

module dz_l1_tlb_cov (
    input logic                  clk,
    input logic                  rst,
    input logic                  req_lookup,
    input logic                  lookup_hit,
    input logic [`DZ_SIZE_W-1:0] lookup_size,
    input logic                  answer_hold,
    input logic                  probe_arrive,
    input logic                  probe_absent,
    input logic [           1:0] probe_state_reg,
    input logic [           1:0] probe_state_next
);

  localparam logic [1:0] PROBE_OUT = 2'd1;
  localparam logic [1:0] PROBE_BACK = 2'd2;
  localparam logic [1:0] PROBE_DONE = 2'd3;

  // Outcomes of a probe of the held miss
  localparam int OUTCOME_HIT = 0;
  localparam int OUTCOME_ABSENT = 1;
  localparam int OUTCOME_STALE = 2;

  // Page size of an L1 hit
  covergroup cg_l1_hit with function sample (logic [`DZ_SIZE_W-1:0] size);
    huge_page: coverpoint size {bins hit_256t = {`DZ_SIZE_256T};}
  endgroup

  cg_l1_hit hit_cg = new;

  // Probe answered from the holding register, absent and sent as a miss, or made stale by a fence
  covergroup cg_l1_probe with function sample (int kind);
    outcome: coverpoint kind {
      bins hit_answered = {OUTCOME_HIT};
      bins absent_fallback = {OUTCOME_ABSENT};
      bins fence_stale = {OUTCOME_STALE};
    }
  endgroup

  cg_l1_probe probe_cg = new;

  // Sample every lookup that hits
  always @(posedge clk) begin
    if (!rst && req_lookup && lookup_hit) hit_cg.sample(lookup_size);
  end

  // Sample every probe outcome
  always @(posedge clk) begin
    if (!rst) begin
      if (answer_hold) probe_cg.sample(OUTCOME_HIT);
      if ((probe_state_reg == PROBE_OUT) && probe_arrive && probe_absent) begin
        probe_cg.sample(OUTCOME_ABSENT);
      end
      if ((probe_state_next == PROBE_DONE) && !(probe_arrive && probe_absent) &&
          ((probe_state_reg == PROBE_OUT) || (probe_state_reg == PROBE_BACK))) begin
        probe_cg.sample(OUTCOME_STALE);
      end
    end
  end

endmodule

bind dz_l1_tlb dz_l1_tlb_cov u_l1_tlb_cov (
    .clk             (clk),
    .rst             (rst),
    .req_lookup      (req_lookup),
    .lookup_hit      (lookup_hit),
    .lookup_size     (lookup_size),
    .answer_hold     (slots.answer_hold),
    .probe_arrive    (slots.probe_arrive),
    .probe_absent    (slots.probe_absent),
    .probe_state_reg (slots.probe_state_reg),
    .probe_state_next(slots.probe_state_next)
);
