// L2 probe checker

`include "dz_defs.vh"

module dz_l2_probe_chk (
    input logic clk,
    input logic rst,

    input logic                  s_req_valid,
    input logic                  s_req_ready,
    input logic [  `DZ_PORT_W:0] s_req_entry,
    input logic [`DZ_PORT_W-1:0] s_req_port,
    input logic                  s_req_probe,

    input logic                   p2_valid,
    input logic [`DZ_L2_OP_W-1:0] p2_op,
    input logic                   p2_probe,
    input logic                   lookup_hit,

    input logic alloc_write,
    input logic alloc_valid,
    input logic requeue_valid,

    input logic                s_release_valid,
    input logic [`DZ_PORT_W:0] s_release_entry,
    input logic                s_retry_valid,

    input logic                   m_ret_valid,
    input logic [ `DZ_PORT_W-1:0] m_ret_port,
    input logic [`DZ_FAULT_W-1:0] m_ret_fault,
    input logic [  `DZ_PPN_W-1:0] m_ret_ppn,
    input logic [ `DZ_SIZE_W-1:0] m_ret_size,
    input logic [ `DZ_PBMT_W-1:0] m_ret_pbmt,
    input logic [  `DZ_GPA_W-1:0] m_ret_gpa,
    input logic                   m_ret_implicit,
    input logic                   m_ret_fill,
    input logic                   m_ret_global,
    input logic [ `DZ_PERM_W-1:0] m_ret_perm,
    input logic [`DZ_GPERM_W-1:0] m_ret_gperm,
    input logic [ `DZ_SIZE_W-1:0] m_ret_s1_size,
    input logic                   m_ret_probe,
    input logic                   m_ret_absent
);

  localparam logic [`DZ_L2_OP_W-1:0] OP_REQ = `DZ_L2_OP_REQ;

  wire probe_taken = s_req_valid && s_req_ready && s_req_probe;
  wire probe_stage = p2_valid && p2_op == OP_REQ && p2_probe;

  // Answer with no translation
  wire absent_empty = m_ret_fault == `DZ_FAULT_NONE && !m_ret_fill && m_ret_ppn == '0 &&
      m_ret_size == '0 && m_ret_pbmt == '0 && m_ret_gpa == '0 && !m_ret_implicit &&
      !m_ret_global && m_ret_perm == '0 && m_ret_gperm == '0 && m_ret_s1_size == '0;

  // Reset
  a_probe_reset_quiet :
  assert property (@(posedge clk) rst |-> !m_ret_probe && !m_ret_absent);

  // Every taken probe answered once, two cycles later, like any lookup
  a_probe_answered :
  assert property (@(posedge clk) disable iff (rst) probe_taken |->
      ##2 (m_ret_valid && m_ret_probe && m_ret_port == $past(
      s_req_port, 2
  )));
  a_probe_answer_taken :
  assert property (@(posedge clk) disable iff (rst) m_ret_probe |-> m_ret_valid && $past(
      probe_taken, 2
  ));

  // Every taken probe releases its ingress entry and is never refused
  a_probe_released :
  assert property (@(posedge clk) disable iff (rst) probe_taken |->
      ##2 (s_release_valid && !s_retry_valid && s_release_entry == $past(
      s_req_entry, 2
  )));

  // A probe stays out of the miss handler
  a_probe_no_mshr :
  assert property (@(posedge clk) disable iff (rst) probe_stage |->
      !alloc_write && !alloc_valid && !requeue_valid);

  // Absent exactly when the lookup would not answer, and then with no translation
  a_probe_absent_on_miss :
  assert property (@(posedge clk) disable iff (rst) probe_stage |=> m_ret_absent == $past(
      !lookup_hit
  ));
  a_absent_is_probe :
  assert property (@(posedge clk) disable iff (rst) m_ret_absent |-> m_ret_probe);
  a_absent_empty :
  assert property (@(posedge clk) disable iff (rst) m_ret_absent |-> absent_empty);
  a_probe_hit_fills :
  assert property (@(posedge clk) disable iff (rst) m_ret_probe && !m_ret_absent |->
      m_ret_fill && m_ret_fault == `DZ_FAULT_NONE);

  // Count probe answers for the run's report
  int probes_answered = 0;
  int probes_absent = 0;
  always @(posedge clk) begin
    if (!rst && m_ret_probe) begin
      probes_answered++;
      if (m_ret_absent) probes_absent++;
    end
  end

  final begin
    $display("dz_l2_probe_chk: %m %0d probes answered, %0d absent", probes_answered, probes_absent);
  end

endmodule

bind dz_l2_pipe dz_l2_probe_chk u_l2_probe_chk (
    .lookup_hit(u_compare.lookup_hit),
    .*
);
