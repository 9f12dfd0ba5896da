// Top-level testbench

`timescale 1ns / 1ps

`include "dz_defs.vh"

module tb_top
  import dz_bfm_pkg::*;
  import dz_tb_mem_pkg::*;
  import dz_ref_pkg::*;
#(
    parameter integer NUM_CORES = 8,
    parameter integer NUM_SLICES = 4,
    parameter integer HYP_EN = 1,
    parameter integer SVADU_EN = 1,
    parameter integer SVNAPOT_EN = 1,
    parameter integer PARITY_EN = 1,
    parameter integer TAG_W = 6,
    parameter integer ITLB_ENTRIES = 32,
    parameter integer DTLB_ENTRIES = 48,
    parameter integer SET_BITS = 8,
    parameter integer SP_ENTRIES = 32,
    parameter integer MSHR_ENTRIES = 16,
    parameter integer S1WC_ENTRIES = 32,
    parameter integer GWC_ENTRIES = 32,
    parameter integer NTLB_ENTRIES = 64,
    parameter integer FILTER_ENTRIES = 4
);

  // Clock, reset and cycle count
  logic clk = 1'b0;
  logic rst = 1'b1;
  logic rst_cmd = 1'b1;
  longint unsigned cycle = 0;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    rst   <= rst_cmd;
    cycle <= cycle + 1;
    now = cycle + 1;
  end

  // I-side requests and responses
  wire [                  NUM_CORES-1:0] s_ireq_valid;
  wire [                  NUM_CORES-1:0] s_ireq_ready;
  wire [         NUM_CORES*`DZ_VA_W-1:0] s_ireq_va;
  wire [        NUM_CORES*`DZ_ACC_W-1:0] s_ireq_access;
  wire [       NUM_CORES*`DZ_PRIV_W-1:0] s_ireq_priv;
  wire [                  NUM_CORES-1:0] s_ireq_virt;
  wire [            NUM_CORES*TAG_W-1:0] s_ireq_tag;
  wire [                  NUM_CORES-1:0] m_irsp_valid;
  wire [            NUM_CORES*TAG_W-1:0] m_irsp_tag;
  wire [      NUM_CORES*`DZ_FAULT_W-1:0] m_irsp_fault;
  wire [        NUM_CORES*`DZ_PPN_W-1:0] m_irsp_ppn;
  wire [       NUM_CORES*`DZ_SIZE_W-1:0] m_irsp_size;
  wire [       NUM_CORES*`DZ_PBMT_W-1:0] m_irsp_pbmt;
  wire [    NUM_CORES*`DZ_RSP_GPA_W-1:0] m_irsp_gpa;
  wire [                  NUM_CORES-1:0] m_irsp_implicit;

  // D-side requests and responses
  wire [                  NUM_CORES-1:0] s_dreq_valid;
  wire [                  NUM_CORES-1:0] s_dreq_ready;
  wire [         NUM_CORES*`DZ_VA_W-1:0] s_dreq_va;
  wire [        NUM_CORES*`DZ_ACC_W-1:0] s_dreq_access;
  wire [       NUM_CORES*`DZ_PRIV_W-1:0] s_dreq_priv;
  wire [                  NUM_CORES-1:0] s_dreq_virt;
  wire [            NUM_CORES*TAG_W-1:0] s_dreq_tag;
  wire [                  NUM_CORES-1:0] m_drsp_valid;
  wire [            NUM_CORES*TAG_W-1:0] m_drsp_tag;
  wire [      NUM_CORES*`DZ_FAULT_W-1:0] m_drsp_fault;
  wire [        NUM_CORES*`DZ_PPN_W-1:0] m_drsp_ppn;
  wire [       NUM_CORES*`DZ_SIZE_W-1:0] m_drsp_size;
  wire [       NUM_CORES*`DZ_PBMT_W-1:0] m_drsp_pbmt;
  wire [    NUM_CORES*`DZ_RSP_GPA_W-1:0] m_drsp_gpa;
  wire [                  NUM_CORES-1:0] m_drsp_implicit;

  // Context
  wire [                  NUM_CORES-1:0] s_ctx_valid;
  wire [                  NUM_CORES-1:0] s_ctx_ready;
  wire [         NUM_CORES*`DZ_XLEN-1:0] s_ctx_satp;
  wire [         NUM_CORES*`DZ_XLEN-1:0] s_ctx_vsatp;
  wire [         NUM_CORES*`DZ_XLEN-1:0] s_ctx_hgatp;
  wire [                  NUM_CORES-1:0] s_ctx_sum;
  wire [                  NUM_CORES-1:0] s_ctx_mxr;
  wire [                  NUM_CORES-1:0] s_ctx_vsum;
  wire [                  NUM_CORES-1:0] s_ctx_vmxr;
  wire [                  NUM_CORES-1:0] s_ctx_madue;
  wire [                  NUM_CORES-1:0] s_ctx_mpbmte;
  wire [                  NUM_CORES-1:0] s_ctx_hadue;
  wire [                  NUM_CORES-1:0] s_ctx_hpbmte;

  // Fences and drains
  wire [                  NUM_CORES-1:0] s_fence_valid;
  wire [                  NUM_CORES-1:0] s_fence_ready;
  wire [ NUM_CORES*`DZ_FENCE_TYPE_W-1:0] s_fence_type;
  wire [         NUM_CORES*`DZ_VA_W-1:0] s_fence_addr;
  wire [                  NUM_CORES-1:0] s_fence_addr_all;
  wire [NUM_CORES*`DZ_FENCE_PAGES_W-1:0] s_fence_pages;
  wire [       NUM_CORES*`DZ_ASID_W-1:0] s_fence_asid;
  wire [                  NUM_CORES-1:0] s_fence_asid_all;
  wire [       NUM_CORES*`DZ_VMID_W-1:0] s_fence_vmid;
  wire [                  NUM_CORES-1:0] s_fence_vmid_all;
  wire [                  NUM_CORES-1:0] s_fence_done;
  wire [                  NUM_CORES-1:0] m_drain_req;
  wire [                  NUM_CORES-1:0] m_drain_ack;

  // AXI
  wire [                 NUM_SLICES-1:0] m_axi_awvalid;
  wire [                 NUM_SLICES-1:0] m_axi_awready;
  wire [    NUM_SLICES*`DZ_AXI_ID_W-1:0] m_axi_awid;
  wire [        NUM_SLICES*`DZ_PA_W-1:0] m_axi_awaddr;
  wire [               NUM_SLICES*8-1:0] m_axi_awlen;
  wire [               NUM_SLICES*3-1:0] m_axi_awsize;
  wire [               NUM_SLICES*2-1:0] m_axi_awburst;
  wire [               NUM_SLICES*4-1:0] m_axi_awcache;
  wire [               NUM_SLICES*3-1:0] m_axi_awprot;
  wire [               NUM_SLICES*6-1:0] m_axi_awatop;
  wire [                 NUM_SLICES-1:0] m_axi_wvalid;
  wire [                 NUM_SLICES-1:0] m_axi_wready;
  wire [  NUM_SLICES*`DZ_AXI_DATA_W-1:0] m_axi_wdata;
  wire [NUM_SLICES*`DZ_AXI_DATA_W/8-1:0] m_axi_wstrb;
  wire [                 NUM_SLICES-1:0] m_axi_wlast;
  wire [                 NUM_SLICES-1:0] m_axi_bvalid;
  wire [                 NUM_SLICES-1:0] m_axi_bready;
  wire [    NUM_SLICES*`DZ_AXI_ID_W-1:0] m_axi_bid;
  wire [               NUM_SLICES*2-1:0] m_axi_bresp;
  wire [                 NUM_SLICES-1:0] m_axi_arvalid;
  wire [                 NUM_SLICES-1:0] m_axi_arready;
  wire [    NUM_SLICES*`DZ_AXI_ID_W-1:0] m_axi_arid;
  wire [        NUM_SLICES*`DZ_PA_W-1:0] m_axi_araddr;
  wire [               NUM_SLICES*8-1:0] m_axi_arlen;
  wire [               NUM_SLICES*3-1:0] m_axi_arsize;
  wire [               NUM_SLICES*2-1:0] m_axi_arburst;
  wire [               NUM_SLICES*4-1:0] m_axi_arcache;
  wire [               NUM_SLICES*3-1:0] m_axi_arprot;
  wire [                 NUM_SLICES-1:0] m_axi_rvalid;
  wire [                 NUM_SLICES-1:0] m_axi_rready;
  wire [    NUM_SLICES*`DZ_AXI_ID_W-1:0] m_axi_rid;
  wire [  NUM_SLICES*`DZ_AXI_DATA_W-1:0] m_axi_rdata;
  wire [               NUM_SLICES*2-1:0] m_axi_rresp;
  wire [                 NUM_SLICES-1:0] m_axi_rlast;

  // APB
  wire                                   s_apb_psel;
  wire                                   s_apb_penable;
  wire                                   s_apb_pwrite;
  wire [             `DZ_APB_ADDR_W-1:0] s_apb_paddr;
  wire [             `DZ_APB_DATA_W-1:0] s_apb_pwdata;
  wire [                            3:0] s_apb_pstrb;
  wire [                            2:0] s_apb_pprot;
  wire [             `DZ_APB_DATA_W-1:0] s_apb_prdata;
  wire                                   s_apb_pready;
  wire                                   s_apb_pslverr;

  // Design
  dz_top #(
      .NUM_CORES(NUM_CORES),
      .NUM_SLICES(NUM_SLICES),
      .HYP_EN(HYP_EN),
      .SVADU_EN(SVADU_EN),
      .SVNAPOT_EN(SVNAPOT_EN),
      .PARITY_EN(PARITY_EN),
      .TAG_W(TAG_W),
      .ITLB_ENTRIES(ITLB_ENTRIES),
      .DTLB_ENTRIES(DTLB_ENTRIES),
      .SET_BITS(SET_BITS),
      .SP_ENTRIES(SP_ENTRIES),
      .MSHR_ENTRIES(MSHR_ENTRIES),
      .S1WC_ENTRIES(S1WC_ENTRIES),
      .GWC_ENTRIES(GWC_ENTRIES),
      .NTLB_ENTRIES(NTLB_ENTRIES),
      .FILTER_ENTRIES(FILTER_ENTRIES)
  ) u_dut (
      .*
  );

  // Reference checks beside the design
  dz_scoreboard #(
      .NUM_CORES(NUM_CORES),
      .NUM_SLICES(NUM_SLICES),
      .HYP_EN(HYP_EN),
      .SVADU_EN(SVADU_EN),
      .SVNAPOT_EN(SVNAPOT_EN),
      .PARITY_EN(PARITY_EN),
      .TAG_W(TAG_W)
  ) u_scoreboard (
      .*
  );

  // Cores
  for (genvar c = 0; c < NUM_CORES; c++) begin : g_core
    dz_core_bfm #(
        .CORE (c),
        .TAG_W(TAG_W)
    ) u_core (
        .clk(clk),
        .rst(rst),
        .rst_next(rst_cmd),
        .cycle(cycle),
        .ireq_valid(s_ireq_valid[c]),
        .ireq_ready(s_ireq_ready[c]),
        .ireq_va(s_ireq_va[c*`DZ_VA_W+:`DZ_VA_W]),
        .ireq_access(s_ireq_access[c*`DZ_ACC_W+:`DZ_ACC_W]),
        .ireq_priv(s_ireq_priv[c*`DZ_PRIV_W+:`DZ_PRIV_W]),
        .ireq_virt(s_ireq_virt[c]),
        .ireq_tag(s_ireq_tag[c*TAG_W+:TAG_W]),
        .irsp_valid(m_irsp_valid[c]),
        .irsp_tag(m_irsp_tag[c*TAG_W+:TAG_W]),
        .irsp_fault(m_irsp_fault[c*`DZ_FAULT_W+:`DZ_FAULT_W]),
        .irsp_ppn(m_irsp_ppn[c*`DZ_PPN_W+:`DZ_PPN_W]),
        .irsp_size(m_irsp_size[c*`DZ_SIZE_W+:`DZ_SIZE_W]),
        .irsp_pbmt(m_irsp_pbmt[c*`DZ_PBMT_W+:`DZ_PBMT_W]),
        .irsp_gpa(m_irsp_gpa[c*`DZ_RSP_GPA_W+:`DZ_RSP_GPA_W]),
        .irsp_implicit(m_irsp_implicit[c]),
        .dreq_valid(s_dreq_valid[c]),
        .dreq_ready(s_dreq_ready[c]),
        .dreq_va(s_dreq_va[c*`DZ_VA_W+:`DZ_VA_W]),
        .dreq_access(s_dreq_access[c*`DZ_ACC_W+:`DZ_ACC_W]),
        .dreq_priv(s_dreq_priv[c*`DZ_PRIV_W+:`DZ_PRIV_W]),
        .dreq_virt(s_dreq_virt[c]),
        .dreq_tag(s_dreq_tag[c*TAG_W+:TAG_W]),
        .drsp_valid(m_drsp_valid[c]),
        .drsp_tag(m_drsp_tag[c*TAG_W+:TAG_W]),
        .drsp_fault(m_drsp_fault[c*`DZ_FAULT_W+:`DZ_FAULT_W]),
        .drsp_ppn(m_drsp_ppn[c*`DZ_PPN_W+:`DZ_PPN_W]),
        .drsp_size(m_drsp_size[c*`DZ_SIZE_W+:`DZ_SIZE_W]),
        .drsp_pbmt(m_drsp_pbmt[c*`DZ_PBMT_W+:`DZ_PBMT_W]),
        .drsp_gpa(m_drsp_gpa[c*`DZ_RSP_GPA_W+:`DZ_RSP_GPA_W]),
        .drsp_implicit(m_drsp_implicit[c]),
        .ctx_valid(s_ctx_valid[c]),
        .ctx_ready(s_ctx_ready[c]),
        .ctx_satp(s_ctx_satp[c*`DZ_XLEN+:`DZ_XLEN]),
        .ctx_vsatp(s_ctx_vsatp[c*`DZ_XLEN+:`DZ_XLEN]),
        .ctx_hgatp(s_ctx_hgatp[c*`DZ_XLEN+:`DZ_XLEN]),
        .ctx_sum(s_ctx_sum[c]),
        .ctx_mxr(s_ctx_mxr[c]),
        .ctx_vsum(s_ctx_vsum[c]),
        .ctx_vmxr(s_ctx_vmxr[c]),
        .ctx_madue(s_ctx_madue[c]),
        .ctx_mpbmte(s_ctx_mpbmte[c]),
        .ctx_hadue(s_ctx_hadue[c]),
        .ctx_hpbmte(s_ctx_hpbmte[c]),
        .fence_valid(s_fence_valid[c]),
        .fence_ready(s_fence_ready[c]),
        .fence_type(s_fence_type[c*`DZ_FENCE_TYPE_W+:`DZ_FENCE_TYPE_W]),
        .fence_addr(s_fence_addr[c*`DZ_VA_W+:`DZ_VA_W]),
        .fence_addr_all(s_fence_addr_all[c]),
        .fence_pages(s_fence_pages[c*`DZ_FENCE_PAGES_W+:`DZ_FENCE_PAGES_W]),
        .fence_asid(s_fence_asid[c*`DZ_ASID_W+:`DZ_ASID_W]),
        .fence_asid_all(s_fence_asid_all[c]),
        .fence_vmid(s_fence_vmid[c*`DZ_VMID_W+:`DZ_VMID_W]),
        .fence_vmid_all(s_fence_vmid_all[c]),
        .fence_done(s_fence_done[c]),
        .drain_req(m_drain_req[c]),
        .drain_ack(m_drain_ack[c])
    );
  end

  // Memories, one per slice
  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_mem
    dz_axi_mem_bfm #(
        .SLICE(s)
    ) u_mem (
        .clk(clk),
        .rst(rst),
        .cycle(cycle),
        .awvalid(m_axi_awvalid[s]),
        .awready(m_axi_awready[s]),
        .awid(m_axi_awid[s*`DZ_AXI_ID_W+:`DZ_AXI_ID_W]),
        .awaddr(m_axi_awaddr[s*`DZ_PA_W+:`DZ_PA_W]),
        .awlen(m_axi_awlen[s*8+:8]),
        .awsize(m_axi_awsize[s*3+:3]),
        .awburst(m_axi_awburst[s*2+:2]),
        .awcache(m_axi_awcache[s*4+:4]),
        .awprot(m_axi_awprot[s*3+:3]),
        .awatop(m_axi_awatop[s*6+:6]),
        .wvalid(m_axi_wvalid[s]),
        .wready(m_axi_wready[s]),
        .wdata(m_axi_wdata[s*`DZ_AXI_DATA_W+:`DZ_AXI_DATA_W]),
        .wstrb(m_axi_wstrb[s*`DZ_AXI_DATA_W/8+:`DZ_AXI_DATA_W/8]),
        .wlast(m_axi_wlast[s]),
        .bvalid(m_axi_bvalid[s]),
        .bready(m_axi_bready[s]),
        .bid(m_axi_bid[s*`DZ_AXI_ID_W+:`DZ_AXI_ID_W]),
        .bresp(m_axi_bresp[s*2+:2]),
        .arvalid(m_axi_arvalid[s]),
        .arready(m_axi_arready[s]),
        .arid(m_axi_arid[s*`DZ_AXI_ID_W+:`DZ_AXI_ID_W]),
        .araddr(m_axi_araddr[s*`DZ_PA_W+:`DZ_PA_W]),
        .arlen(m_axi_arlen[s*8+:8]),
        .arsize(m_axi_arsize[s*3+:3]),
        .arburst(m_axi_arburst[s*2+:2]),
        .arcache(m_axi_arcache[s*4+:4]),
        .arprot(m_axi_arprot[s*3+:3]),
        .rvalid(m_axi_rvalid[s]),
        .rready(m_axi_rready[s]),
        .rid(m_axi_rid[s*`DZ_AXI_ID_W+:`DZ_AXI_ID_W]),
        .rdata(m_axi_rdata[s*`DZ_AXI_DATA_W+:`DZ_AXI_DATA_W]),
        .rresp(m_axi_rresp[s*2+:2]),
        .rlast(m_axi_rlast[s])
    );
  end

  // Second page-table agent
  dz_pte_agent #(
      .NUM_SLICES(NUM_SLICES)
  ) u_agent (
      .clk(clk),
      .rst(rst),
      .cycle(cycle),
      .awvalid(m_axi_awvalid),
      .awready(m_axi_awready),
      .awaddr(m_axi_awaddr)
  );

  // Configuration port
  dz_apb_bfm u_apb (
      .clk(clk),
      .rst(rst),
      .rst_next(rst_cmd),
      .cycle(cycle),
      .psel(s_apb_psel),
      .penable(s_apb_penable),
      .pwrite(s_apb_pwrite),
      .paddr(s_apb_paddr),
      .pwdata(s_apb_pwdata),
      .pstrb(s_apb_pstrb),
      .pprot(s_apb_pprot),
      .prdata(s_apb_prdata),
      .pready(s_apb_pready),
      .pslverr(s_apb_pslverr)
  );

  // Outputs quiet in reset, from the second reset cycle on
  logic rst_before = 1'b0;
  always @(posedge clk) begin
    if (rst && rst_before) begin
      if (s_ireq_ready != 0) bfm_error($sformatf("s_ireq_ready %b in reset", s_ireq_ready));
      if (s_dreq_ready != 0) bfm_error($sformatf("s_dreq_ready %b in reset", s_dreq_ready));
      if (s_ctx_ready != 0) bfm_error($sformatf("s_ctx_ready %b in reset", s_ctx_ready));
      if (s_fence_ready != 0) bfm_error($sformatf("s_fence_ready %b in reset", s_fence_ready));
      if (m_irsp_valid != 0) bfm_error($sformatf("m_irsp_valid %b in reset", m_irsp_valid));
      if (m_drsp_valid != 0) bfm_error($sformatf("m_drsp_valid %b in reset", m_drsp_valid));
      if (s_fence_done != 0) bfm_error($sformatf("s_fence_done %b in reset", s_fence_done));
      if (m_drain_req != 0) bfm_error($sformatf("m_drain_req %b in reset", m_drain_req));
      if (s_apb_pready) bfm_error("s_apb_pready is high in reset");
    end
    if (!rst && $isunknown(
            {
              s_ireq_ready,
              s_dreq_ready,
              s_ctx_ready,
              s_fence_ready,
              m_irsp_valid,
              m_drsp_valid,
              s_fence_done,
              m_drain_req,
              m_axi_arvalid,
              m_axi_awvalid,
              m_axi_wvalid
            }
        ))
      bfm_error("X on a control output outside reset");
    rst_before <= rst;
  end

  // Fence and drain trace, with +trace_fence
  bit trace_fence;
  bit trace_atomic_open[MAX_SLICES][1<<`DZ_AXI_ID_W];
  initial trace_fence = $test$plusargs("trace_fence");
  always @(posedge clk) begin
    if (trace_fence && !rst) begin
      for (int c = 0; c < NUM_CORES; c++) begin
        if (s_fence_valid[c] && s_fence_ready[c])
          $display(
              "[%0d] trace: core %0d fence accepted, type %0d",
              cycle,
              c,
              s_fence_type[c*`DZ_FENCE_TYPE_W+:`DZ_FENCE_TYPE_W]
          );
        if (s_fence_done[c]) $display("[%0d] trace: core %0d fence done", cycle, c);
        if (m_drain_req[c]) $display("[%0d] trace: core %0d drain request", cycle, c);
        if (m_drain_ack[c]) $display("[%0d] trace: core %0d drain acknowledge", cycle, c);
      end
      for (int s = 0; s < NUM_SLICES; s++) begin
        int rid;
        rid = int'(m_axi_rid[s*`DZ_AXI_ID_W+:`DZ_AXI_ID_W]);
        if (m_axi_rvalid[s] && m_axi_rready[s] && trace_atomic_open[s][rid]) begin
          $display("[%0d] trace: slice %0d AtomicCompare read data, ID %0d", cycle, s, rid);
          trace_atomic_open[s][rid] = 1'b0;
        end
        if (m_axi_awvalid[s] && m_axi_awready[s])
          trace_atomic_open[s][m_axi_awid[s*`DZ_AXI_ID_W+:`DZ_AXI_ID_W]] = 1'b1;
        if (m_axi_awvalid[s] && m_axi_awready[s])
          $display(
              "[%0d] trace: slice %0d AtomicCompare to %h sent, ID %0d",
              cycle,
              s,
              m_axi_awaddr[s*`DZ_PA_W+:`DZ_PA_W],
              m_axi_awid[s*`DZ_AXI_ID_W+:`DZ_AXI_ID_W]
          );
        if (m_axi_bvalid[s] && m_axi_bready[s])
          $display(
              "[%0d] trace: slice %0d write response, ID %0d",
              cycle,
              s,
              m_axi_bid[s*`DZ_AXI_ID_W+:`DZ_AXI_ID_W]
          );
      end
    end
  end

  // Test programs
  `include "dz_tb_util.svh"
  `include "dz_tests_basic.svh"
  `include "dz_tests_fence.svh"
  `include "dz_tests_review.svh"
  `include "dz_tests_random.svh"
  `include "dz_tests_reset.svh"
  `include "dz_tests_perf.svh"
  `include "dz_tests_fence_live.svh"
  `include "dz_tests_live_report.svh"
  `include "dz_tests_live_breakdown.svh"
  `include "dz_tests_live_ad.svh"
  `include "dz_tests_fence_drain.svh"
  `include "dz_tests_corner.svh"
  `include "dz_tests_model.svh"
  `include "dz_tests_findings.svh"
  `include "dz_tests_precision.svh"
  `include "dz_tests_no_hyp.svh"
  `include "dz_tests_ad_error.svh"
  `include "dz_tests_sweep.svh"
  `include "dz_tests_exact.svh"
  `include "dz_tests_step.svh"
  `include "dz_tests_meet.svh"
  `include "dz_tests_sv57.svh"
  `include "dz_tests_ad_fence.svh"
  `include "dz_tests_fence_step.svh"
  `include "dz_tests_probe.svh"
  `include "dz_tests_mxr.svh"
  `include "dz_tests_port_edges.svh"
  `include "dz_tests_fence_storm.svh"

  // Test selection
  string test_name;
  int seed;
  longint unsigned watchdog_cycles;
  bit test_started = 1'b0;
  bit test_matched = 1'b0;

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "basic";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("watchdog=%d", watchdog_cycles)) watchdog_cycles = 400000;
    process::self().srandom(seed);
    bfm_defaults();
    bfm_flush();
    tag_count = 1 << TAG_W;
    $display("tb_top %s: seed %0d, %0d cores, %0d slices, HYP_EN %0d SVADU_EN %0d SVNAPOT_EN %0d",
             test_name, seed, NUM_CORES, NUM_SLICES, HYP_EN, SVADU_EN, SVNAPOT_EN);
    reset_block(4);
    test_started = 1'b1;
    tick(1);
    if (!test_matched) begin
      check(1'b0, {"test ", test_name, " is not compiled into this build"});
      finish_test();
    end
  end

  // Compile only the tests that the build names with a DZ_TEST_<name> define, one process each.
  // Each test is inlined into its own function, so a build that leaves a test out compiles far less.
  `define DZ_TEST(name) \
  initial begin \
    wait (test_started); \
    if (test_name == `"name`") begin \
      test_matched = 1'b1; \
      process::self().srandom(seed); \
      test_``name(); \
      finish_test(); \
    end \
  end
`ifdef DZ_TEST_basic
  `DZ_TEST(basic)
`endif
`ifdef DZ_TEST_bare_modes
  `DZ_TEST(bare_modes)
`endif
`ifdef DZ_TEST_two_stage
  `DZ_TEST(two_stage)
`endif
`ifdef DZ_TEST_faults
  `DZ_TEST(faults)
`endif
`ifdef DZ_TEST_napot
  `DZ_TEST(napot)
`endif
`ifdef DZ_TEST_pbmt
  `DZ_TEST(pbmt)
`endif
`ifdef DZ_TEST_ad
  `DZ_TEST(ad)
`endif
`ifdef DZ_TEST_ctx_switch
  `DZ_TEST(ctx_switch)
`endif
`ifdef DZ_TEST_apb
  `DZ_TEST(apb)
`endif
`ifdef DZ_TEST_reset
  `DZ_TEST(reset)
`endif
`ifdef DZ_TEST_fences
  `DZ_TEST(fences)
`endif
`ifdef DZ_TEST_fence_race
  `DZ_TEST(fence_race)
`endif
`ifdef DZ_TEST_hfence_no_hyp
  `DZ_TEST(hfence_no_hyp)
`endif
`ifdef DZ_TEST_asid_reuse_inflight
  `DZ_TEST(asid_reuse_inflight)
`endif
`ifdef DZ_TEST_asid_domains
  `DZ_TEST(asid_domains)
`endif
`ifdef DZ_TEST_vsatp_bare_to_paged
  `DZ_TEST(vsatp_bare_to_paged)
`endif
`ifdef DZ_TEST_fence_waits_ad_update
  `DZ_TEST(fence_waits_ad_update)
`endif
`ifdef DZ_TEST_starve_guard
  `DZ_TEST(starve_guard)
`endif
`ifdef DZ_TEST_random
  `DZ_TEST(random)
`endif
`ifdef DZ_TEST_reset_first_cycle
  `DZ_TEST(reset_first_cycle)
`endif
`ifdef DZ_TEST_perf_l1
  `DZ_TEST(perf_l1)
`endif
`ifdef DZ_TEST_perf_hit_under_miss
  `DZ_TEST(perf_hit_under_miss)
`endif
`ifdef DZ_TEST_merge
  `DZ_TEST(merge)
`endif
`ifdef DZ_TEST_sum_mxr
  `DZ_TEST(sum_mxr)
`endif
`ifdef DZ_TEST_mxr_implicit
  `DZ_TEST(mxr_implicit)
`endif
`ifdef DZ_TEST_perf_l2
  `DZ_TEST(perf_l2)
`endif
`ifdef DZ_TEST_perf_l2_load
  `DZ_TEST(perf_l2_load)
`endif
`ifdef DZ_TEST_perf_walk
  `DZ_TEST(perf_walk)
`endif
`ifdef DZ_TEST_perf_fence
  `DZ_TEST(perf_fence)
`endif
`ifdef DZ_TEST_perf_fence_burst
  `DZ_TEST(perf_fence_burst)
`endif
`ifdef DZ_TEST_perf_fence_serial
  `DZ_TEST(perf_fence_serial)
`endif
`ifdef DZ_TEST_perf_fence_b2b
  `DZ_TEST(perf_fence_b2b)
`endif
`ifdef DZ_TEST_fence_drain
  `DZ_TEST(fence_drain)
`endif
`ifdef DZ_TEST_fence_splinter
  `DZ_TEST(fence_splinter)
`endif
`ifdef DZ_TEST_fence_leaf_race
  `DZ_TEST(fence_leaf_race)
`endif
`ifdef DZ_TEST_corner_gfault
  `DZ_TEST(corner_gfault)
`endif
`ifdef DZ_TEST_corner_misaligned
  `DZ_TEST(corner_misaligned)
`endif
`ifdef DZ_TEST_corner_ad_race
  `DZ_TEST(corner_ad_race)
`endif
`ifdef DZ_TEST_corner_ctx_inflight
  `DZ_TEST(corner_ctx_inflight)
`endif
`ifdef DZ_TEST_model_abandoned
  `DZ_TEST(model_abandoned)
`endif
`ifdef DZ_TEST_model_held_refill
  `DZ_TEST(model_held_refill)
`endif
`ifdef DZ_TEST_model_released_ctx
  `DZ_TEST(model_released_ctx)
`endif
`ifdef DZ_TEST_model_sweep_race
  `DZ_TEST(model_sweep_race)
`endif
`ifdef DZ_TEST_model_starve
  `DZ_TEST(model_starve)
`endif
`ifdef DZ_TEST_model_no_outstanding_mark
  `DZ_TEST(model_no_outstanding_mark)
`endif
`ifdef DZ_TEST_model_held_only_judged
  `DZ_TEST(model_held_only_judged)
`endif
`ifdef DZ_TEST_model_leaf_size_4k
  `DZ_TEST(model_leaf_size_4k)
`endif
`ifdef DZ_TEST_model_history_forgets
  `DZ_TEST(model_history_forgets)
`endif
`ifdef DZ_TEST_model_gpa_size_4k
  `DZ_TEST(model_gpa_size_4k)
`endif
`ifdef DZ_TEST_fence_gvma_leaf_inflight
  `DZ_TEST(fence_gvma_leaf_inflight)
`endif
`ifdef DZ_TEST_fence_gvma_superpage
  `DZ_TEST(fence_gvma_superpage)
`endif
`ifdef DZ_TEST_fence_slot_superpage
  `DZ_TEST(fence_slot_superpage)
`endif
`ifdef DZ_TEST_fence_unrelated_fill
  `DZ_TEST(fence_unrelated_fill)
`endif
`ifdef DZ_TEST_fence_nested_no_restart
  `DZ_TEST(fence_nested_no_restart)
`endif
`ifdef DZ_TEST_ad_compare_error
  `DZ_TEST(ad_compare_error)
`endif
`ifdef DZ_TEST_sweep_filter_full
  `DZ_TEST(sweep_filter_full)
`endif
`ifdef DZ_TEST_sweep_filter_install_full
  `DZ_TEST(sweep_filter_install_full)
`endif
`ifdef DZ_TEST_exact_set_ways
  `DZ_TEST(exact_set_ways)
`endif
`ifdef DZ_TEST_exact_fill_offsets
  `DZ_TEST(exact_fill_offsets)
`endif
`ifdef DZ_TEST_exact_parity
  `DZ_TEST(exact_parity)
`endif
`ifdef DZ_TEST_exact_l1_block
  `DZ_TEST(exact_l1_block)
`endif
`ifdef DZ_TEST_exact_gvma_gpa
  `DZ_TEST(exact_gvma_gpa)
`endif
`ifdef DZ_TEST_perf_fence_crossing
  `DZ_TEST(perf_fence_crossing)
`endif
`ifdef DZ_TEST_model_marks_after_step
  `DZ_TEST(model_marks_after_step)
`endif
`ifdef DZ_TEST_model_fence_without_bypass
  `DZ_TEST(model_fence_without_bypass)
`endif
`ifdef DZ_TEST_model_one_write_cycle
  `DZ_TEST(model_one_write_cycle)
`endif
`ifdef DZ_TEST_fence_meets_done
  `DZ_TEST(fence_meets_done)
`endif
`ifdef DZ_TEST_sv57_walk
  `DZ_TEST(sv57_walk)
`endif
`ifdef DZ_TEST_sv57x4_full_walk
  `DZ_TEST(sv57x4_full_walk)
`endif
`ifdef DZ_TEST_sv57x4_gfault_levels
  `DZ_TEST(sv57x4_gfault_levels)
`endif
`ifdef DZ_TEST_gpa_above_range
  `DZ_TEST(gpa_above_range)
`endif
`ifdef DZ_TEST_sv57x4_bare_key
  `DZ_TEST(sv57x4_bare_key)
`endif
`ifdef DZ_TEST_sv57_misaligned_256t
  `DZ_TEST(sv57_misaligned_256t)
`endif
`ifdef DZ_TEST_sv57_noncanonical
  `DZ_TEST(sv57_noncanonical)
`endif
`ifdef DZ_TEST_sv57_ctx_switch
  `DZ_TEST(sv57_ctx_switch)
`endif
`ifdef DZ_TEST_sv57_fences
  `DZ_TEST(sv57_fences)
`endif
`ifdef DZ_TEST_sv57_walk_cache
  `DZ_TEST(sv57_walk_cache)
`endif
`ifdef DZ_TEST_fence_ad_uncovered
  `DZ_TEST(fence_ad_uncovered)
`endif
`ifdef DZ_TEST_fence_ad_covered_4k
  `DZ_TEST(fence_ad_covered_4k)
`endif
`ifdef DZ_TEST_fence_ad_covered_super
  `DZ_TEST(fence_ad_covered_super)
`endif
`ifdef DZ_TEST_gvma_ntlb_ad
  `DZ_TEST(gvma_ntlb_ad)
`endif
`ifdef DZ_TEST_gvma_2m_other_page
  `DZ_TEST(gvma_2m_other_page)
`endif
`ifdef DZ_TEST_fence_ad_mark_before_compare
  `DZ_TEST(fence_ad_mark_before_compare)
`endif
`ifdef DZ_TEST_fence_ad_mark_in_retry
  `DZ_TEST(fence_ad_mark_in_retry)
`endif
`ifdef DZ_TEST_fence_step_superpage_fill_race
  `DZ_TEST(fence_step_superpage_fill_race)
`endif
`ifdef DZ_TEST_fence_step_hits_in_burst
  `DZ_TEST(fence_step_hits_in_burst)
`endif
`ifdef DZ_TEST_fence_step_same_cycle_lookup
  `DZ_TEST(fence_step_same_cycle_lookup)
`endif
`ifdef DZ_TEST_fence_step_hvvma_splinter
  `DZ_TEST(fence_step_hvvma_splinter)
`endif
`ifdef DZ_TEST_fence_step_miss_same_cycle
  `DZ_TEST(fence_step_miss_same_cycle)
`endif
`ifdef DZ_TEST_probe_hit_behind_walks
  `DZ_TEST(probe_hit_behind_walks)
`endif
`ifdef DZ_TEST_probe_miss_then_walk
  `DZ_TEST(probe_miss_then_walk)
`endif
`ifdef DZ_TEST_probe_fenced
  `DZ_TEST(probe_fenced)
`endif
`ifdef DZ_TEST_probe_ctx_switch
  `DZ_TEST(probe_ctx_switch)
`endif
`ifdef DZ_TEST_probe_reset
  `DZ_TEST(probe_reset)
`endif
`ifdef DZ_TEST_probe_two_stage
  `DZ_TEST(probe_two_stage)
`endif
`ifdef DZ_TEST_probe_all_ports
  `DZ_TEST(probe_all_ports)
`endif
`ifdef DZ_TEST_probe_ready_slot_free
  `DZ_TEST(probe_ready_slot_free)
`endif
`ifdef DZ_TEST_drain_ack_unrequested
  `DZ_TEST(drain_ack_unrequested)
`endif
`ifdef DZ_TEST_apb_held_reset
  `DZ_TEST(apb_held_reset)
`endif
`ifdef DZ_TEST_fence_storm
  `DZ_TEST(fence_storm)
`endif

  // Watchdog
  always @(posedge clk) begin
    if (cycle > watchdog_cycles) begin
      $display("tb_top %s: watchdog expired at cycle %0d, %0d requests and %0d fences outstanding",
               test_name, cycle, outstanding_reqs(), outstanding_fences());
      checks_failed++;
      $display("tb_top %s: %0d passed, %0d failed", test_name, checks_passed, checks_failed);
      $fatal(1, "tb_top %s: watchdog", test_name);
    end
  end

endmodule
