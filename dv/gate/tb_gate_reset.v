// Gate-level reset from unknown state
`timescale 1ns / 10ps
`include "dz_defs.vh"

module tb_gate_reset;

  // Reduced layout build
  localparam integer NUM_CORES = 2;
  localparam integer NUM_SLICES = 2;
  localparam integer TAG_W = 6;
  localparam integer RESET_CYCLES = 16;
  localparam integer CHECK_CYCLES = 64;

  reg clk = 1'b0;
  reg rst;

  // Control inputs are held idle. Data inputs stay unknown unless +known_data is given.
  reg [NUM_CORES-1:0] s_ireq_valid = {NUM_CORES{1'b0}};
  reg [NUM_CORES*`DZ_VA_W-1:0] s_ireq_va;
  reg [NUM_CORES*`DZ_ACC_W-1:0] s_ireq_access;
  reg [NUM_CORES*`DZ_PRIV_W-1:0] s_ireq_priv;
  reg [NUM_CORES-1:0] s_ireq_virt;
  reg [NUM_CORES*TAG_W-1:0] s_ireq_tag;
  reg [NUM_CORES-1:0] s_dreq_valid = {NUM_CORES{1'b0}};
  reg [NUM_CORES*`DZ_VA_W-1:0] s_dreq_va;
  reg [NUM_CORES*`DZ_ACC_W-1:0] s_dreq_access;
  reg [NUM_CORES*`DZ_PRIV_W-1:0] s_dreq_priv;
  reg [NUM_CORES-1:0] s_dreq_virt;
  reg [NUM_CORES*TAG_W-1:0] s_dreq_tag;
  reg [NUM_CORES-1:0] s_ctx_valid = {NUM_CORES{1'b0}};
  reg [NUM_CORES*`DZ_XLEN-1:0] s_ctx_satp;
  reg [NUM_CORES*`DZ_XLEN-1:0] s_ctx_vsatp;
  reg [NUM_CORES*`DZ_XLEN-1:0] s_ctx_hgatp;
  reg [NUM_CORES-1:0] s_ctx_sum;
  reg [NUM_CORES-1:0] s_ctx_mxr;
  reg [NUM_CORES-1:0] s_ctx_vsum;
  reg [NUM_CORES-1:0] s_ctx_vmxr;
  reg [NUM_CORES-1:0] s_ctx_madue;
  reg [NUM_CORES-1:0] s_ctx_mpbmte;
  reg [NUM_CORES-1:0] s_ctx_hadue;
  reg [NUM_CORES-1:0] s_ctx_hpbmte;
  reg [NUM_CORES-1:0] s_fence_valid = {NUM_CORES{1'b0}};
  reg [NUM_CORES*`DZ_FENCE_TYPE_W-1:0] s_fence_type;
  reg [NUM_CORES*`DZ_VA_W-1:0] s_fence_addr;
  reg [NUM_CORES-1:0] s_fence_addr_all;
  reg [NUM_CORES*`DZ_FENCE_PAGES_W-1:0] s_fence_pages;
  reg [NUM_CORES*`DZ_ASID_W-1:0] s_fence_asid;
  reg [NUM_CORES-1:0] s_fence_asid_all;
  reg [NUM_CORES*`DZ_VMID_W-1:0] s_fence_vmid;
  reg [NUM_CORES-1:0] s_fence_vmid_all;
  reg [NUM_CORES-1:0] m_drain_ack = {NUM_CORES{1'b0}};
  reg [NUM_SLICES-1:0] m_axi_awready = {NUM_SLICES{1'b0}};
  reg [NUM_SLICES-1:0] m_axi_wready = {NUM_SLICES{1'b0}};
  reg [NUM_SLICES-1:0] m_axi_bvalid = {NUM_SLICES{1'b0}};
  reg [NUM_SLICES*`DZ_AXI_ID_W-1:0] m_axi_bid;
  reg [NUM_SLICES*2-1:0] m_axi_bresp;
  reg [NUM_SLICES-1:0] m_axi_arready = {NUM_SLICES{1'b0}};
  reg [NUM_SLICES-1:0] m_axi_rvalid = {NUM_SLICES{1'b0}};
  reg [NUM_SLICES*`DZ_AXI_ID_W-1:0] m_axi_rid;
  reg [NUM_SLICES*`DZ_AXI_DATA_W-1:0] m_axi_rdata;
  reg [NUM_SLICES*2-1:0] m_axi_rresp;
  reg [NUM_SLICES-1:0] m_axi_rlast;
  reg s_apb_psel = 1'b0;
  reg s_apb_penable = 1'b0;
  reg s_apb_pwrite;
  reg [`DZ_APB_ADDR_W-1:0] s_apb_paddr;
  reg [`DZ_APB_DATA_W-1:0] s_apb_pwdata;
  reg [3:0] s_apb_pstrb;
  reg [2:0] s_apb_pprot;

  // Outputs
  wire [NUM_CORES-1:0] s_ireq_ready;
  wire [NUM_CORES-1:0] m_irsp_valid;
  wire [NUM_CORES*TAG_W-1:0] m_irsp_tag;
  wire [NUM_CORES*`DZ_FAULT_W-1:0] m_irsp_fault;
  wire [NUM_CORES*`DZ_PPN_W-1:0] m_irsp_ppn;
  wire [NUM_CORES*`DZ_SIZE_W-1:0] m_irsp_size;
  wire [NUM_CORES*`DZ_PBMT_W-1:0] m_irsp_pbmt;
  wire [NUM_CORES*`DZ_GPA_W-1:0] m_irsp_gpa;
  wire [NUM_CORES-1:0] m_irsp_implicit;
  wire [NUM_CORES-1:0] s_dreq_ready;
  wire [NUM_CORES-1:0] m_drsp_valid;
  wire [NUM_CORES*TAG_W-1:0] m_drsp_tag;
  wire [NUM_CORES*`DZ_FAULT_W-1:0] m_drsp_fault;
  wire [NUM_CORES*`DZ_PPN_W-1:0] m_drsp_ppn;
  wire [NUM_CORES*`DZ_SIZE_W-1:0] m_drsp_size;
  wire [NUM_CORES*`DZ_PBMT_W-1:0] m_drsp_pbmt;
  wire [NUM_CORES*`DZ_GPA_W-1:0] m_drsp_gpa;
  wire [NUM_CORES-1:0] m_drsp_implicit;
  wire [NUM_CORES-1:0] s_ctx_ready;
  wire [NUM_CORES-1:0] s_fence_ready;
  wire [NUM_CORES-1:0] s_fence_done;
  wire [NUM_CORES-1:0] m_drain_req;
  wire [NUM_SLICES-1:0] m_axi_awvalid;
  wire [NUM_SLICES*`DZ_AXI_ID_W-1:0] m_axi_awid;
  wire [NUM_SLICES*`DZ_PA_W-1:0] m_axi_awaddr;
  wire [NUM_SLICES*8-1:0] m_axi_awlen;
  wire [NUM_SLICES*3-1:0] m_axi_awsize;
  wire [NUM_SLICES*2-1:0] m_axi_awburst;
  wire [NUM_SLICES*4-1:0] m_axi_awcache;
  wire [NUM_SLICES*3-1:0] m_axi_awprot;
  wire [NUM_SLICES*6-1:0] m_axi_awatop;
  wire [NUM_SLICES-1:0] m_axi_wvalid;
  wire [NUM_SLICES*`DZ_AXI_DATA_W-1:0] m_axi_wdata;
  wire [NUM_SLICES*`DZ_AXI_DATA_W/8-1:0] m_axi_wstrb;
  wire [NUM_SLICES-1:0] m_axi_wlast;
  wire [NUM_SLICES-1:0] m_axi_bready;
  wire [NUM_SLICES-1:0] m_axi_arvalid;
  wire [NUM_SLICES*`DZ_AXI_ID_W-1:0] m_axi_arid;
  wire [NUM_SLICES*`DZ_PA_W-1:0] m_axi_araddr;
  wire [NUM_SLICES*8-1:0] m_axi_arlen;
  wire [NUM_SLICES*3-1:0] m_axi_arsize;
  wire [NUM_SLICES*2-1:0] m_axi_arburst;
  wire [NUM_SLICES*4-1:0] m_axi_arcache;
  wire [NUM_SLICES*3-1:0] m_axi_arprot;
  wire [NUM_SLICES-1:0] m_axi_rready;
  wire [`DZ_APB_DATA_W-1:0] s_apb_prdata;
  wire s_apb_pready;
  wire s_apb_pslverr;

  // Synthesized netlist
  dz_top u_dut (.*);

  // Control outputs, low in reset and known once reset is released
  wire [8*NUM_CORES-1:0] core_controls = {
    s_ireq_ready, m_irsp_valid, s_dreq_ready, m_drsp_valid,
    s_ctx_ready, s_fence_ready, s_fence_done, m_drain_req
  };
  wire [5*NUM_SLICES-1:0] axi_controls = {
    m_axi_awvalid, m_axi_wvalid, m_axi_bready, m_axi_arvalid, m_axi_rready
  };
  wire [1:0] apb_controls = {s_apb_pready, s_apb_pslverr};

  always #1.111 clk = !clk;

  integer cycle;
  integer checks;
  integer failures;

  // Report every unknown control bit of one cycle
  task check_controls;
    begin
      checks = checks + 1;
      if (^core_controls === 1'bx || ^axi_controls === 1'bx || ^apb_controls === 1'bx) begin
        failures = failures + 1;
        if (failures <= 10) begin
          $display("tb_gate_reset: cycle %0d unknown control output", cycle);
          $display("  ireq_ready %b irsp_valid %b dreq_ready %b drsp_valid %b",
                   s_ireq_ready, m_irsp_valid, s_dreq_ready, m_drsp_valid);
          $display("  ctx_ready %b fence_ready %b fence_done %b drain_req %b",
                   s_ctx_ready, s_fence_ready, s_fence_done, m_drain_req);
          $display("  awvalid %b wvalid %b bready %b arvalid %b rready %b pready %b pslverr %b",
                   m_axi_awvalid, m_axi_wvalid, m_axi_bready, m_axi_arvalid, m_axi_rready,
                   s_apb_pready, s_apb_pslverr);
        end
      end
    end
  endtask

  // Report a control output that is not low in reset
  task check_low_in_reset;
    begin
      checks = checks + 1;
      if ({core_controls, axi_controls, apb_controls} !== 0) begin
        failures = failures + 1;
        $display("tb_gate_reset: reset cycle %0d, control output not low: core %b axi %b apb %b",
                 cycle, core_controls, axi_controls, apb_controls);
      end
    end
  endtask

  // Report a channel that is not ready in the first cycle after reset
  task check_ready_after_reset;
    begin
      checks = checks + 1;
      if (&{s_ireq_ready, s_dreq_ready, s_ctx_ready, s_fence_ready} !== 1'b1 ||
          &{m_axi_bready, m_axi_rready, s_apb_pready} !== 1'b1) begin
        failures = failures + 1;
        $display("tb_gate_reset: channel not ready in the first cycle after reset");
        $display("  ireq_ready %b dreq_ready %b ctx_ready %b fence_ready %b",
                 s_ireq_ready, s_dreq_ready, s_ctx_ready, s_fence_ready);
        $display("  bready %b rready %b pready %b", m_axi_bready, m_axi_rready, s_apb_pready);
      end
    end
  endtask

  initial begin
    checks   = 0;
    failures = 0;
    if ($test$plusargs("known_data")) begin
      $display("tb_gate_reset: data inputs held at zero");
      {s_ireq_va, s_ireq_access, s_ireq_priv, s_ireq_virt, s_ireq_tag} = 0;
      {s_dreq_va, s_dreq_access, s_dreq_priv, s_dreq_virt, s_dreq_tag} = 0;
      {s_ctx_satp, s_ctx_vsatp, s_ctx_hgatp, s_ctx_sum, s_ctx_mxr, s_ctx_vsum, s_ctx_vmxr} = 0;
      {s_ctx_madue, s_ctx_mpbmte, s_ctx_hadue, s_ctx_hpbmte} = 0;
      {s_fence_type, s_fence_addr, s_fence_addr_all, s_fence_pages} = 0;
      {s_fence_asid, s_fence_asid_all, s_fence_vmid, s_fence_vmid_all} = 0;
      {m_axi_bid, m_axi_bresp, m_axi_rid, m_axi_rdata, m_axi_rresp, m_axi_rlast} = 0;
      {s_apb_pwrite, s_apb_paddr, s_apb_pwdata, s_apb_pstrb, s_apb_pprot} = 0;
    end else begin
      $display("tb_gate_reset: data inputs left unknown");
    end

    // Hold reset from an unknown state. With +skip_reset the design is never reset, which
    // must leave outputs unknown and shows that the check can fail.
    if ($test$plusargs("skip_reset")) begin
      rst = 1'b0;
      $display("tb_gate_reset: reset skipped");
    end else begin
      rst = 1'b1;
      $display("tb_gate_reset: reset for %0d cycles", RESET_CYCLES);
    end
    // Check the controls low from the second reset cycle, once every register has seen an edge
    for (cycle = 0; cycle < RESET_CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      if (rst && cycle > 0) check_low_in_reset();
      @(posedge clk);
    end

    // Release reset and watch the idle design
    #0.2 rst = 1'b0;
    $display("tb_gate_reset: reset released, checking %0d cycles", CHECK_CYCLES);
    for (cycle = 0; cycle < CHECK_CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      check_controls();
      if (cycle == 0) check_ready_after_reset();
    end

    $display("tb_gate_reset: %0d passed, %0d failed", checks - failures, failures);
    $finish;
  end

endmodule
