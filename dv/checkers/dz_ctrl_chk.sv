// Context and control checker

`include "dz_defs.vh"

module dz_ctrl_chk #(
    parameter integer NUM_CORES = 8,
    parameter integer HYP_EN = 1,
    parameter integer SVADU_EN = 1
) (
    input wire clk,
    input wire rst,

    input wire [          NUM_CORES-1:0] s_ctx_valid,
    input wire [          NUM_CORES-1:0] s_ctx_ready,
    input wire [ NUM_CORES*`DZ_XLEN-1:0] s_ctx_satp,
    input wire [ NUM_CORES*`DZ_XLEN-1:0] s_ctx_vsatp,
    input wire [ NUM_CORES*`DZ_XLEN-1:0] s_ctx_hgatp,
    input wire [          NUM_CORES-1:0] s_ctx_sum,
    input wire [          NUM_CORES-1:0] s_ctx_mxr,
    input wire [NUM_CORES*`DZ_CTX_W-1:0] ctx,

    input wire                 drain_start,
    input wire                 drain_done,
    input wire [NUM_CORES-1:0] m_drain_req,
    input wire [NUM_CORES-1:0] m_drain_ack,
    input wire [NUM_CORES-1:0] drain_ack_accept,

    input wire                      s_apb_psel,
    input wire                      s_apb_penable,
    input wire                      s_apb_pwrite,
    input wire [`DZ_APB_ADDR_W-1:0] s_apb_paddr,
    input wire                      s_apb_pready,
    input wire                      s_apb_pslverr
);

  localparam integer MAX_OUTSTANDING = 16;

  // Drain bookkeeping from the ports
  // Count an acknowledge only when it answers a drain request sent since reset, because the block
  // ignores the others.
  int started;
  int done;
  int requested[NUM_CORES];
  int answered[NUM_CORES];
  logic [NUM_CORES-1:0] answering;
  logic done_expected;
  logic outstanding_ok;

  always_comb begin
    done_expected  = 1'b1;
    outstanding_ok = (started - done) <= MAX_OUTSTANDING;
    for (int core = 0; core < NUM_CORES; core++) begin
      answering[core] = m_drain_ack[core] &&
          (m_drain_req[core] || answered[core] < requested[core]);
      if (answered[core] <= done) done_expected = 1'b0;
      if (requested[core] - answered[core] > MAX_OUTSTANDING) outstanding_ok = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      started <= 0;
      done <= 0;
      for (int core = 0; core < NUM_CORES; core++) begin
        requested[core] <= 0;
        answered[core]  <= 0;
      end
    end else begin
      started <= started + int'(drain_start);
      done <= done + int'(drain_done);
      for (int core = 0; core < NUM_CORES; core++) begin
        requested[core] <= requested[core] + int'(m_drain_req[core]);
        answered[core]  <= answered[core] + int'(answering[core]);
      end
    end
  end

  // APB transfer that may be in its access phase
  // Leave it out of reset, because an access phase held through a reset completes in the first
  // cycle after it.
  logic apb_access_open;
  logic [`DZ_APB_ADDR_W-1:0] apb_address;
  logic apb_write;
  logic apb_access_held;

  assign apb_access_held = s_apb_psel && s_apb_penable && apb_access_open && !s_apb_pready &&
      s_apb_paddr == apb_address && s_apb_pwrite == apb_write;

  always @(posedge clk) begin
    apb_access_open <= s_apb_psel && !s_apb_penable || apb_access_held;
    apb_address <= s_apb_paddr;
    apb_write <= s_apb_pwrite;
  end

  // Reset
  a_reset_quiet :
  assert property (@(posedge clk) rst |->
      !(|s_ctx_ready) && !s_apb_pready && !s_apb_pslverr && !(|m_drain_req) && !drain_done);
  a_ready_out_of_reset :
  assert property (@(posedge clk) !rst |-> &s_ctx_ready && s_apb_pready);

  // Context visible the cycle after acceptance
  for (genvar core = 0; core < NUM_CORES; core++) begin : g_core
    a_ctx_registered :
    assert property (@(posedge clk) disable iff (rst)
        s_ctx_valid[core] && s_ctx_ready[core] |=>
        ctx[core*`DZ_CTX_W+`DZ_CTX_SATP_LO+:`DZ_XLEN] == $past(
        s_ctx_satp[core*`DZ_XLEN+:`DZ_XLEN]
    ) && ctx[core*`DZ_CTX_W+`DZ_CTX_SUM] == $past(
        s_ctx_sum[core]
    ) && ctx[core*`DZ_CTX_W+`DZ_CTX_MXR] == $past(
        s_ctx_mxr[core]
    ) && (HYP_EN == 0 || ctx[core*`DZ_CTX_W+`DZ_CTX_VSATP_LO+:`DZ_XLEN] == $past(
        s_ctx_vsatp[core*`DZ_XLEN+:`DZ_XLEN]
    ) && ctx[core*`DZ_CTX_W+`DZ_CTX_HGATP_LO+:`DZ_XLEN] == $past(
        s_ctx_hgatp[core*`DZ_XLEN+:`DZ_XLEN]
    )));
    a_ctx_held :
    assert property (@(posedge clk) disable iff (rst) !s_ctx_valid[core] |=> $stable(
        ctx[core*`DZ_CTX_W+:`DZ_CTX_DOMAIN_LO]
    ));
    a_domain_changes_on_write :
    assert property (@(posedge clk) disable iff (rst)
        !(s_apb_psel && s_apb_penable && s_apb_pwrite) |=>
        $stable(
        ctx[core*`DZ_CTX_W+`DZ_CTX_DOMAIN_LO+:`DZ_DOMAIN_W]
    ));
    a_guest_fields_zero :
    assert property (@(posedge clk) disable iff (rst)
        HYP_EN != 0 || ctx[core*`DZ_CTX_W+`DZ_CTX_VSATP_LO+:2*`DZ_XLEN] == '0);
    a_adue_zero :
    assert property (@(posedge clk) disable iff (rst)
        SVADU_EN != 0 || !ctx[core*`DZ_CTX_W+`DZ_CTX_MADUE] && !ctx[core*`DZ_CTX_W+`DZ_CTX_HADUE]);
  end

  // Drain
  a_drain_request_follows_start :
  assert property (@(posedge clk) disable iff (rst) !$past(
      rst
  ) |-> m_drain_req == {NUM_CORES{$past(
      drain_start
  )}});
  // Compare the drain unit's acceptance with the answering acknowledges
  a_drain_ack_has_request :
  assert property (@(posedge clk) disable iff (rst) drain_ack_accept == answering);
  a_drain_outstanding_bound :
  assert property (@(posedge clk) disable iff (rst) outstanding_ok);
  a_drain_done_when_acked :
  assert property (@(posedge clk) disable iff (rst) drain_done == done_expected);

  // APB
  a_apb_access_after_setup :
  assert property (@(posedge clk) disable iff (rst) s_apb_psel && s_apb_penable |->
      apb_access_open);
  a_apb_stable_in_access :
  assert property (@(posedge clk) disable iff (rst) s_apb_psel && s_apb_penable |-> $stable(
      s_apb_paddr
  ) && $stable(
      s_apb_pwrite
  ));
  a_apb_error_in_access :
  assert property (@(posedge clk) s_apb_pslverr |-> s_apb_psel && s_apb_penable && s_apb_pready);

endmodule

bind dz_ctrl dz_ctrl_chk #(
    .NUM_CORES(NUM_CORES),
    .HYP_EN(HYP_EN),
    .SVADU_EN(SVADU_EN)
) u_ctrl_chk (
    .drain_ack_accept(u_drain.ack_accept),
    .*
);
