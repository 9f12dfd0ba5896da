// Scoreboard self-test

`include "dz_defs.vh"

// The driving tasks take plain integers and use only the bits of each port.
/* verilator lint_off UNUSEDSIGNAL */
module tb_scoreboard;

  import dz_tb_mem_pkg::*;
  import dz_ref_pkg::*;

  localparam int NUM_CORES = 1;
  localparam int NUM_SLICES = 1;
  localparam int TAG_W = 6;

  int passed = 0;
  int failed = 0;

  logic clk;
  logic rst = 1;
  longint unsigned cycle;

  // Port signals, driven by this test in place of the block
  logic s_ireq_valid = 0, s_ireq_ready = 0, s_ireq_virt = 0;
  logic [63:0] s_ireq_va = 0;
  logic [1:0] s_ireq_access = 0, s_ireq_priv = 0;
  logic [TAG_W-1:0] s_ireq_tag = 0;
  logic m_irsp_valid = 0, m_irsp_implicit = 0;
  logic [TAG_W-1:0] m_irsp_tag = 0;
  logic [1:0] m_irsp_fault = 0, m_irsp_pbmt = 0;
  logic [43:0] m_irsp_ppn = 0;
  logic [2:0] m_irsp_size = 0;
  logic [`DZ_RSP_GPA_W-1:0] m_irsp_gpa = 0;
  logic s_dreq_valid = 0, s_dreq_ready = 0, s_dreq_virt = 0;
  logic [63:0] s_dreq_va = 0;
  logic [1:0] s_dreq_access = 0, s_dreq_priv = 0;
  logic [TAG_W-1:0] s_dreq_tag = 0;
  logic m_drsp_valid = 0, m_drsp_implicit = 0;
  logic [TAG_W-1:0] m_drsp_tag = 0;
  logic [1:0] m_drsp_fault = 0, m_drsp_pbmt = 0;
  logic [43:0] m_drsp_ppn = 0;
  logic [2:0] m_drsp_size = 0;
  logic [`DZ_RSP_GPA_W-1:0] m_drsp_gpa = 0;
  logic s_ctx_valid = 0, s_ctx_ready = 0;
  logic [63:0] s_ctx_satp = 0, s_ctx_vsatp = 0, s_ctx_hgatp = 0;
  logic s_ctx_sum = 0, s_ctx_mxr = 0, s_ctx_vsum = 0, s_ctx_vmxr = 0;
  logic s_ctx_madue = 0, s_ctx_mpbmte = 0, s_ctx_hadue = 0, s_ctx_hpbmte = 0;
  logic s_fence_valid = 0, s_fence_ready = 0, s_fence_done = 0;
  logic [ 1:0] s_fence_type = 0;
  logic [63:0] s_fence_addr = 0;
  logic s_fence_addr_all = 0, s_fence_asid_all = 0, s_fence_vmid_all = 0;
  logic [15:0] s_fence_pages = 0, s_fence_asid = 0;
  logic [13:0] s_fence_vmid = 0;
  logic m_drain_req = 0, m_drain_ack = 0;
  logic m_axi_awvalid = 0, m_axi_wvalid = 0, m_axi_arvalid = 0, m_axi_bready = 0, m_axi_rready = 0;
  logic m_axi_awready = 0, m_axi_wready = 0, m_axi_wlast = 0;
  logic [55:0] m_axi_awaddr = 0;
  logic [63:0] m_axi_wdata = 0;
  logic s_apb_pready = 0;

  initial begin
    clk   = 0;
    cycle = 0;
  end

  always #5 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  dz_scoreboard #(
      .NUM_CORES(NUM_CORES),
      .NUM_SLICES(NUM_SLICES),
      .TAG_W(TAG_W)
  ) u_scoreboard (
      .clk(clk),
      .rst(rst),
      .cycle(cycle),
      .s_ireq_valid(s_ireq_valid),
      .s_ireq_ready(s_ireq_ready),
      .s_ireq_va(s_ireq_va),
      .s_ireq_access(s_ireq_access),
      .s_ireq_priv(s_ireq_priv),
      .s_ireq_virt(s_ireq_virt),
      .s_ireq_tag(s_ireq_tag),
      .m_irsp_valid(m_irsp_valid),
      .m_irsp_tag(m_irsp_tag),
      .m_irsp_fault(m_irsp_fault),
      .m_irsp_ppn(m_irsp_ppn),
      .m_irsp_size(m_irsp_size),
      .m_irsp_pbmt(m_irsp_pbmt),
      .m_irsp_gpa(m_irsp_gpa),
      .m_irsp_implicit(m_irsp_implicit),
      .s_dreq_valid(s_dreq_valid),
      .s_dreq_ready(s_dreq_ready),
      .s_dreq_va(s_dreq_va),
      .s_dreq_access(s_dreq_access),
      .s_dreq_priv(s_dreq_priv),
      .s_dreq_virt(s_dreq_virt),
      .s_dreq_tag(s_dreq_tag),
      .m_drsp_valid(m_drsp_valid),
      .m_drsp_tag(m_drsp_tag),
      .m_drsp_fault(m_drsp_fault),
      .m_drsp_ppn(m_drsp_ppn),
      .m_drsp_size(m_drsp_size),
      .m_drsp_pbmt(m_drsp_pbmt),
      .m_drsp_gpa(m_drsp_gpa),
      .m_drsp_implicit(m_drsp_implicit),
      .s_ctx_valid(s_ctx_valid),
      .s_ctx_ready(s_ctx_ready),
      .s_ctx_satp(s_ctx_satp),
      .s_ctx_vsatp(s_ctx_vsatp),
      .s_ctx_hgatp(s_ctx_hgatp),
      .s_ctx_sum(s_ctx_sum),
      .s_ctx_mxr(s_ctx_mxr),
      .s_ctx_vsum(s_ctx_vsum),
      .s_ctx_vmxr(s_ctx_vmxr),
      .s_ctx_madue(s_ctx_madue),
      .s_ctx_mpbmte(s_ctx_mpbmte),
      .s_ctx_hadue(s_ctx_hadue),
      .s_ctx_hpbmte(s_ctx_hpbmte),
      .s_fence_valid(s_fence_valid),
      .s_fence_ready(s_fence_ready),
      .s_fence_type(s_fence_type),
      .s_fence_addr(s_fence_addr),
      .s_fence_addr_all(s_fence_addr_all),
      .s_fence_pages(s_fence_pages),
      .s_fence_asid(s_fence_asid),
      .s_fence_asid_all(s_fence_asid_all),
      .s_fence_vmid(s_fence_vmid),
      .s_fence_vmid_all(s_fence_vmid_all),
      .s_fence_done(s_fence_done),
      .m_drain_req(m_drain_req),
      .m_drain_ack(m_drain_ack),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awid(2'b0),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(8'b0),
      .m_axi_awsize(3'b0),
      .m_axi_awburst(2'b0),
      .m_axi_awcache(4'b0),
      .m_axi_awprot(3'b0),
      .m_axi_awatop(6'b0),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(8'b0),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_bvalid(1'b0),
      .m_axi_bready(m_axi_bready),
      .m_axi_bid(2'b0),
      .m_axi_bresp(2'b0),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(1'b0),
      .m_axi_arid(2'b0),
      .m_axi_araddr(56'b0),
      .m_axi_arlen(8'b0),
      .m_axi_arsize(3'b0),
      .m_axi_arburst(2'b0),
      .m_axi_arcache(4'b0),
      .m_axi_arprot(3'b0),
      .m_axi_rvalid(1'b0),
      .m_axi_rready(m_axi_rready),
      .m_axi_rid(2'b0),
      .m_axi_rdata(64'b0),
      .m_axi_rresp(2'b0),
      .m_axi_rlast(1'b0),
      .s_apb_psel(1'b0),
      .s_apb_penable(1'b0),
      .s_apb_pwrite(1'b0),
      .s_apb_paddr(12'b0),
      .s_apb_pwdata(32'b0),
      .s_apb_pstrb(4'b0),
      .s_apb_pprot(3'b0),
      .s_apb_prdata(32'b0),
      .s_apb_pready(s_apb_pready),
      .s_apb_pslverr(1'b0)
  );

  // Record one check
  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("tb_scoreboard: FAIL %s", what);
    end
  endfunction

  // Check how the scoreboard's counts moved since the last step
  int seen_passed = 0;
  int seen_failed = 0;
  task automatic expect_counts(int more_passed, int more_failed, string what);
    check(
        u_scoreboard.passed - seen_passed == more_passed &&
              u_scoreboard.failed - seen_failed == more_failed,
        $sformatf(
        "%s: scoreboard moved by %0d passed, %0d failed, want %0d and %0d",
        what,
        u_scoreboard.passed - seen_passed,
        u_scoreboard.failed - seen_failed,
        more_passed,
        more_failed
        ));
    seen_passed = u_scoreboard.passed;
    seen_failed = u_scoreboard.failed;
    $display("tb_scoreboard: step done: %s", what);
  endtask

  // Drive one cycle of a D-side request
  task automatic request(int tag, longint unsigned va, int access, int priv);
    @(negedge clk);
    s_dreq_valid = 1;
    s_dreq_ready = 1;
    s_dreq_tag = TAG_W'(tag);
    s_dreq_va = va;
    s_dreq_access = 2'(access);
    s_dreq_priv = 2'(priv);
    @(negedge clk);
    s_dreq_valid = 0;
  endtask

  // Drive one cycle of a D-side response
  task automatic respond(int tag, int fault, longint unsigned ppn, int size);
    @(negedge clk);
    m_drsp_valid = 1;
    m_drsp_tag   = TAG_W'(tag);
    m_drsp_fault = 2'(fault);
    m_drsp_ppn   = 44'(ppn);
    m_drsp_size  = 3'(size);
    @(negedge clk);
    m_drsp_valid = 0;
  endtask

  task automatic set_context(longint unsigned satp);
    @(negedge clk);
    s_ctx_valid = 1;
    s_ctx_satp  = satp;
    s_ctx_madue = 1;
    @(negedge clk);
    s_ctx_valid = 0;
  endtask

  task automatic fence(int asid, longint unsigned addr, int wait_cycles);
    @(negedge clk);
    s_fence_valid = 1;
    s_fence_type  = 0;
    s_fence_addr  = addr;
    s_fence_pages = 1;
    s_fence_asid  = 16'(asid);
    @(negedge clk);
    s_fence_valid = 0;
    repeat (wait_cycles) @(negedge clk);
    s_fence_done = 1;
    @(negedge clk);
    s_fence_done = 0;
  endtask

  // Drive one cycle of a V=1 D-side request
  task automatic request_virt(int tag, longint unsigned va, int access);
    s_dreq_virt = 1;
    request(tag, va, access, PRIV_S);
    s_dreq_virt = 0;
  endtask

  // Drive one cycle of a D-side response with every field
  task automatic respond_full(int tag, int fault, longint unsigned ppn, int size, int pbmt,
                              longint unsigned gpa, bit implicit);
    @(negedge clk);
    m_drsp_valid = 1;
    m_drsp_tag = TAG_W'(tag);
    m_drsp_fault = 2'(fault);
    m_drsp_ppn = 44'(ppn);
    m_drsp_size = 3'(size);
    m_drsp_pbmt = 2'(pbmt);
    m_drsp_gpa = gpa;
    m_drsp_implicit = implicit;
    @(negedge clk);
    m_drsp_valid = 0;
    m_drsp_pbmt = 0;
    m_drsp_gpa = 0;
    m_drsp_implicit = 0;
  endtask

  task automatic set_context_nested(longint unsigned vsatp, longint unsigned hgatp);
    @(negedge clk);
    s_ctx_valid  = 1;
    s_ctx_vsatp  = vsatp;
    s_ctx_hgatp  = hgatp;
    s_ctx_madue  = 1;
    s_ctx_hadue  = 1;
    s_ctx_mpbmte = 1;
    s_ctx_hpbmte = 1;
    @(negedge clk);
    s_ctx_valid = 0;
  endtask

  task automatic fence_gvma(int vmid, longint unsigned gpa, int wait_cycles);
    @(negedge clk);
    s_fence_valid = 1;
    s_fence_type  = 2'(FENCE_HGVMA);
    s_fence_addr  = gpa;
    s_fence_pages = 1;
    s_fence_vmid  = 14'(vmid);
    @(negedge clk);
    s_fence_valid = 0;
    s_fence_type  = 0;
    repeat (wait_cycles) @(negedge clk);
    s_fence_done = 1;
    @(negedge clk);
    s_fence_done = 0;
  endtask

  // Drive one AtomicCompare: the address with the compare beat, then the swap beat
  task automatic atomic_compare(longint unsigned addr, longint unsigned compare,
                                longint unsigned swap);
    @(negedge clk);
    m_axi_awvalid = 1;
    m_axi_awready = 1;
    m_axi_awaddr  = 56'(addr);
    m_axi_wvalid  = 1;
    m_axi_wready  = 1;
    m_axi_wdata   = compare;
    m_axi_wlast   = 0;
    @(negedge clk);
    m_axi_awvalid = 0;
    m_axi_wdata   = swap;
    m_axi_wlast   = 1;
    @(negedge clk);
    m_axi_wvalid = 0;
    m_axi_wlast  = 0;
  endtask

  // Host pages of the nested cases
  localparam longint unsigned HOST_A = 64'h9_2000_0000;
  localparam longint unsigned HOST_B0 = 64'h9_3000_0000;
  localparam longint unsigned HOST_B1 = 64'h9_3100_0000;
  localparam longint unsigned HOST_C0 = 64'h9_4000_0000;
  localparam longint unsigned HOST_C1 = 64'h9_4100_0000;
  localparam longint unsigned HOST_D = 64'h9_5000_0000;
  localparam longint unsigned LEAF_NC = PTE_LEAF_RWX | PTE_PBMT_NC;
  localparam longint unsigned LEAF_IO = PTE_LEAF_RWX | PTE_PBMT_IO;
  localparam int VMID = 7;

  longint unsigned groot;
  longint unsigned vsroot;
  longint unsigned vs_leaf_a;
  longint unsigned vs_leaf_b;
  longint unsigned vs_leaf_c;
  longint unsigned g_leaf_a;
  longint unsigned g_leaf_b;
  longint unsigned g_leaf_c;
  longint unsigned g_table_leaf;
  longint unsigned table_gpa;
  longint unsigned table_copy;

  longint unsigned root;
  longint unsigned leaf;
  longint unsigned ad_leaf;
  longint unsigned ad_pte;
  longint unsigned ad_pointer;
  longint unsigned vs_ad_gpa;
  longint unsigned vs_ad_leaf;
  longint unsigned vs_ad_pte;
  longint unsigned g_ad_leaf;
  longint unsigned g_ad_pte;
  longint unsigned pointer_leaf;
  longint unsigned pointer;
  longint unsigned other_table;
  longint unsigned satp;
  int final_failed;

  initial begin
    $display("tb_scoreboard: start");
    mem_clear();
    root = pt_new_root(PT_SV48);
    satp = pt_atp(PT_SV48, root, 5);
    leaf = pt_map(PT_SV48, root, 64'h1000, 64'h9_0000_1000, 0, PTE_LEAF_RWX, 0);

    // Reset outputs
    repeat (2) @(negedge clk);
    s_dreq_ready = 1;
    @(negedge clk);
    s_dreq_ready = 0;
    expect_counts(0, 1, "ready high in reset is an error");
    rst = 0;
    s_ctx_ready = 1;
    s_fence_ready = 1;

    // A request and a context update in one cycle
    @(negedge clk);
    s_dreq_valid = 1;
    s_dreq_ready = 1;
    s_dreq_tag = 1;
    s_dreq_va = 64'h1234;
    s_dreq_access = 2'(ACC_LOAD);
    s_dreq_priv = 2'(PRIV_S);
    s_ctx_valid = 1;
    s_ctx_satp = satp;
    s_ctx_madue = 1;
    @(negedge clk);
    s_dreq_valid = 0;
    s_ctx_valid  = 0;
    respond(1, FAULT_NONE, 64'h1, SIZE_4K);
    expect_counts(1, 0, "request with a context update in one cycle uses the old context");
    request(2, 64'h1234, ACC_LOAD, PRIV_S);
    respond(2, FAULT_NONE, 64'h9_0000_1, SIZE_4K);
    expect_counts(1, 0, "correct translation passes");
    request(3, 64'h1234, ACC_LOAD, PRIV_S);
    respond(3, FAULT_NONE, 64'h9_0000_2, SIZE_4K);
    expect_counts(0, 1, "wrong PPN fails");
    request(4, 64'h1234, ACC_LOAD, PRIV_S);
    respond(4, FAULT_NONE, 64'h9_0000_1, SIZE_2M);
    expect_counts(0, 1, "wrong size fails");
    request(5, 64'h2234, ACC_LOAD, PRIV_S);
    respond(5, FAULT_PAGE, 0, SIZE_4K);
    expect_counts(1, 0, "page fault on an unmapped page passes");
    respond(9, FAULT_NONE, 64'h9_0000_1, SIZE_4K);
    expect_counts(0, 1, "response without a request fails");

    // PTE edit while a request is outstanding: either value passes
    request(10, 64'h1234, ACC_LOAD, PRIV_S);
    request(11, 64'h1234, ACC_LOAD, PRIV_S);
    request(12, 64'h1234, ACC_LOAD, PRIV_S);
    @(negedge clk);
    mem_write(leaf, pt_make_pte(64'h9_0000_5000, PTE_LEAF_RWX), cycle);
    repeat (3) @(negedge clk);
    respond(10, FAULT_NONE, 64'h9_0000_1, SIZE_4K);
    respond(11, FAULT_NONE, 64'h9_0000_5, SIZE_4K);
    respond(12, FAULT_NONE, 64'h9_0000_7, SIZE_4K);
    expect_counts(2, 1, "edit in flight: old and new pass, other fails");

    // Pointer edit in flight: the walk down the new path is found too
    pointer_leaf = pt_map(PT_SV48, root, 64'h4000_5000, 64'h9_1000_1000, 0, PTE_LEAF_RWX, cycle);
    pointer = pt_find(PT_SV48, root, 64'h4000_5000, 1);
    other_table = pt_alloc(64'h1000, 64'h1000);
    mem_write(other_table + (pointer_leaf & 64'hfff), pt_make_pte(64'h9_1000_2000, PTE_LEAF_RWX),
              cycle);
    request(30, 64'h4000_5008, ACC_LOAD, PRIV_S);
    request(31, 64'h4000_5008, ACC_LOAD, PRIV_S);
    request(32, 64'h4000_5008, ACC_LOAD, PRIV_S);
    @(negedge clk);
    mem_write(pointer, pt_make_pte(other_table, PTE_V), cycle);
    repeat (2) @(negedge clk);
    respond(30, FAULT_NONE, 64'h9_1000_1, SIZE_4K);
    respond(31, FAULT_NONE, 64'h9_1000_2, SIZE_4K);
    respond(32, FAULT_NONE, 64'h9_1000_3, SIZE_4K);
    expect_counts(2, 1, "pointer edit in flight: old and new paths pass, other fails");

    // Value from before the request fails
    request(13, 64'h1234, ACC_LOAD, PRIV_S);
    respond(13, FAULT_NONE, 64'h9_0000_1, SIZE_4K);
    expect_counts(0, 1, "stale value from before the request fails");

    // Fence between the edit and the response
    request(14, 64'h1234, ACC_LOAD, PRIV_S);
    request(15, 64'h1234, ACC_LOAD, PRIV_S);
    request(16, 64'h1234, ACC_LOAD, PRIV_S);
    @(negedge clk);
    mem_write(leaf, pt_make_pte(64'h9_0000_6000, PTE_LEAF_RWX), cycle);
    fence(5, 64'h1000, 4);
    respond(14, FAULT_NONE, 64'h9_0000_5, SIZE_4K);
    respond(15, FAULT_NONE, 64'h9_0000_6, SIZE_4K);
    expect_counts(1, 1, "covering fence: old value after done fails, new passes");
    request(17, 64'h1234, ACC_LOAD, PRIV_S);
    @(negedge clk);
    mem_write(leaf, pt_make_pte(64'h9_0000_8000, PTE_LEAF_RWX), cycle);
    fence(6, 64'h1000, 4);
    respond(17, FAULT_NONE, 64'h9_0000_6, SIZE_4K);
    expect_counts(1, 0, "fence of another ASID leaves the old value valid");
    respond(16, FAULT_NONE, 64'h9_0000_5, SIZE_4K);
    expect_counts(0, 1, "value from before a covering fence fails after a later fence too");

    // A/D: a translation needs the update its walk makes
    ad_leaf = pt_map(PT_SV48, root, 64'h3000, 64'h9_0000_3000, 0, PTE_V | PTE_R | PTE_W, cycle);
    ad_pte  = mem_read(ad_leaf);
    request(18, 64'h3008, ACC_STORE, PRIV_S);
    atomic_compare(ad_leaf, ad_pte, ad_pte | PTE_A | PTE_D);
    mem_write(ad_leaf, ad_pte | PTE_A | PTE_D, cycle);
    respond(18, FAULT_NONE, 64'h9_0000_3, SIZE_4K);
    expect_counts(2, 0, "store to a leaf with A and D clear, ADUE set, after its update");
    void'(pt_map(
        PT_SV48, root, 64'ha000, 64'h9_0000_a000, 0, PTE_V | PTE_R | PTE_W | PTE_A, cycle
    ));
    request(19, 64'ha008, ACC_STORE, PRIV_S);
    respond(19, FAULT_NONE, 64'h9_0000_a, SIZE_4K);
    expect_counts(0, 1, "store to a leaf with D clear answered without its update fails");

    // AtomicCompares judged against the walks of outstanding requests
    ad_leaf = pt_map(PT_SV48, root, 64'h7000, 64'h9_0000_7000, 0, PTE_V | PTE_R | PTE_W, cycle);
    ad_pte = mem_read(ad_leaf);
    ad_pointer = pt_find(PT_SV48, root, 64'h7000, 1);
    // Each memory write below is the one the memory model makes for an AtomicCompare that wins.
    request(33, 64'h7008, ACC_LOAD, PRIV_S);
    atomic_compare(ad_leaf, ad_pte, ad_pte | PTE_A);
    mem_write(ad_leaf, ad_pte | PTE_A, cycle);
    respond(33, FAULT_NONE, 64'h9_0000_7, SIZE_4K);
    expect_counts(2, 0, "update of the leaf a load walk reads, A set, passes");
    @(negedge clk);
    mem_write(ad_leaf, ad_pte, cycle);
    request(34, 64'h7008, ACC_LOAD, PRIV_S);
    atomic_compare(ad_leaf, ad_pte, ad_pte | PTE_A | PTE_D);
    mem_write(ad_leaf, ad_pte | PTE_A | PTE_D, cycle);
    respond(34, FAULT_NONE, 64'h9_0000_7, SIZE_4K);
    expect_counts(1, 1, "update that sets D for a load fails");
    @(negedge clk);
    mem_write(ad_leaf, ad_pte, cycle);
    request(35, 64'h1234, ACC_LOAD, PRIV_S);
    atomic_compare(ad_leaf, ad_pte, ad_pte | PTE_A);
    atomic_compare(ad_pointer, mem_read(ad_pointer), mem_read(ad_pointer) | PTE_A);
    respond(35, FAULT_NONE, 64'h9_0000_8, SIZE_4K);
    expect_counts(1, 2, "updates of a PTE the walk never reads and of its non-leaf PTE fail");
    request(36, 64'h7008, ACC_FETCH, PRIV_S);
    atomic_compare(ad_leaf, ad_pte, ad_pte | PTE_A);
    respond(36, FAULT_PAGE, 0, SIZE_4K);
    expect_counts(1, 1, "update of a leaf the access may not use fails");

    // Lost compare: the other agent sets A, and the walk retries on the value returned
    request(37, 64'h7008, ACC_STORE, PRIV_S);
    @(negedge clk);
    m_axi_awvalid = 1;
    m_axi_awready = 1;
    m_axi_awaddr  = 56'(ad_leaf);
    m_axi_wvalid  = 1;
    m_axi_wready  = 1;
    m_axi_wdata   = ad_pte;
    mem_write(ad_leaf, ad_pte | PTE_A, cycle);
    @(negedge clk);
    m_axi_awvalid = 0;
    m_axi_wdata   = ad_pte | PTE_A | PTE_D;
    m_axi_wlast   = 1;
    @(negedge clk);
    m_axi_wvalid = 0;
    m_axi_wlast  = 0;
    atomic_compare(ad_leaf, ad_pte | PTE_A, ad_pte | PTE_A | PTE_D);
    mem_write(ad_leaf, ad_pte | PTE_A | PTE_D, cycle);
    atomic_compare(ad_leaf, ad_pte | PTE_D, ad_pte | PTE_A | PTE_D);
    respond(37, FAULT_NONE, 64'h9_0000_7, SIZE_4K);
    expect_counts(3, 1, "lost compare and its retry pass, a compare the PTE never held fails");

    // A covering fence done before the update leaves only the new PTE to compare
    request(38, 64'h7008, ACC_STORE, PRIV_S);
    @(negedge clk);
    mem_write(ad_leaf, pt_make_pte(64'h9_0000_8000, PTE_V | PTE_R | PTE_W), cycle);
    fence(5, 64'h7000, 2);
    atomic_compare(ad_leaf, ad_pte | PTE_A, ad_pte | PTE_A | PTE_D);
    atomic_compare(ad_leaf, mem_read(ad_leaf), mem_read(ad_leaf) | PTE_A | PTE_D);
    mem_write(ad_leaf, mem_read(ad_leaf) | PTE_A | PTE_D, cycle);
    respond(38, FAULT_NONE, 64'h9_0000_8, SIZE_4K);
    expect_counts(2, 1, "after a covering fence only the new PTE may be updated");

    // Watchdog
    u_scoreboard.timeout_cycles = 20;
    request(20, 64'h1234, ACC_LOAD, PRIV_S);
    repeat (25) @(negedge clk);
    expect_counts(0, 1, "unanswered request trips the watchdog");
    respond(20, FAULT_NONE, 64'h9_0000_8, SIZE_4K);
    expect_counts(1, 0, "late answer still checked");

    // Window from the last covering fence: unfenced edits may be missed
    u_scoreboard.window_from_fence = 1;
    @(negedge clk);
    mem_write(leaf, pt_make_pte(64'h9_0000_A000, PTE_LEAF_RWX), cycle);
    request(22, 64'h1234, ACC_LOAD, PRIV_S);
    respond(22, FAULT_NONE, 64'h9_0000_8, SIZE_4K);
    expect_counts(1, 0, "fence window: value from before an unfenced edit passes");
    fence(5, 64'h3000, 2);
    request(23, 64'h1234, ACC_LOAD, PRIV_S);
    respond(23, FAULT_NONE, 64'h9_0000_8, SIZE_4K);
    expect_counts(1, 0, "fence window: a fence of another page leaves it valid");
    fence(5, 64'h1000, 2);
    request(24, 64'h1234, ACC_LOAD, PRIV_S);
    respond(24, FAULT_NONE, 64'h9_0000_8, SIZE_4K);
    expect_counts(0, 1, "fence window: value from before a covering fence fails");
    request(25, 64'h1234, ACC_LOAD, PRIV_S);
    respond(25, FAULT_NONE, 64'h9_0000_A, SIZE_4K);
    expect_counts(1, 0, "fence window: current value passes");
    @(negedge clk);
    mem_write(leaf, 0, cycle);
    request(26, 64'h1234, ACC_LOAD, PRIV_S);
    respond(26, FAULT_NONE, 64'h9_0000_A, SIZE_4K);
    request(27, 64'h1234, ACC_LOAD, PRIV_S);
    respond(27, FAULT_PAGE, 0, SIZE_4K);
    expect_counts(2, 0, "fence window: unfenced removal, cached or fresh both pass");
    @(negedge clk);
    mem_write(leaf, pt_make_pte(64'h9_0000_B000, PTE_LEAF_RWX), cycle);
    request(28, 64'h1234, ACC_LOAD, PRIV_S);
    respond(28, FAULT_PAGE, 0, SIZE_4K);
    expect_counts(0, 1, "fence window: a fault from before the request fails");
    u_scoreboard.window_from_fence = 0;

    // Nested walks whose reads see each word at their own cycle, in walk order
    // Every nested case reads the VS-stage leaf before the G-stage leaf of its data page.
    groot = pt_new_root(PT_SV48X4);
    vsroot = pt_new_guest_root(PT_SV48X4, groot, cycle);
    vs_leaf_a = pt_gpa_to_pa(
        PT_SV48X4,
        groot,
        pt_map_guest(
            PT_SV48, vsroot, PT_SV48X4, groot, 64'h5000, 64'h7000_0000, 0, PTE_LEAF_RWX, cycle)
    );
    g_leaf_a = pt_map(PT_SV48X4, groot, 64'h7000_0000, HOST_A, 0, PTE_GSTAGE, cycle);
    vs_leaf_b = pt_gpa_to_pa(
        PT_SV48X4,
        groot,
        pt_map_guest(
            PT_SV48, vsroot, PT_SV48X4, groot, 64'h6000, 64'h7100_0000, 0, LEAF_NC, cycle)
    );
    g_leaf_b = pt_map(PT_SV48X4, groot, 64'h7100_0000, HOST_B0, 0, PTE_GSTAGE, cycle);
    vs_leaf_c = pt_gpa_to_pa(
        PT_SV48X4,
        groot,
        pt_map_guest(
            PT_SV48, vsroot, PT_SV48X4, groot, 64'h8000, 64'h7200_0000, 0, LEAF_NC, cycle)
    );
    g_leaf_c = pt_map(PT_SV48X4, groot, 64'h7200_0000, HOST_C0, 0, PTE_GSTAGE, cycle);
    set_context_nested(pt_atp(PT_SV48, vsroot, 3), pt_atp(PT_SV48X4, groot, 64'(VMID)));

    // Old VS leaf, then a G leaf that lost W: a guest page fault no single cycle gives
    request_virt(40, 64'h5008, ACC_STORE);
    request_virt(41, 64'h5008, ACC_STORE);
    request_virt(42, 64'h5008, ACC_STORE);
    request_virt(43, 64'h5008, ACC_STORE);
    @(negedge clk);
    mem_write(vs_leaf_a, 0, cycle);
    repeat (2) @(negedge clk);
    mem_write(g_leaf_a, pt_make_pte(HOST_A, PTE_V | PTE_R | PTE_U), cycle);
    repeat (2) @(negedge clk);
    respond_full(40, FAULT_GUEST, 0, SIZE_4K, 0, 64'h7000_0008, 0);
    respond_full(41, FAULT_NONE, HOST_A >> 12, SIZE_4K, 0, 0, 0);
    respond_full(42, FAULT_PAGE, 0, SIZE_4K, 0, 0, 0);
    respond_full(43, FAULT_GUEST, 0, SIZE_4K, 0, 64'h7000_0008, 1);
    expect_counts(3, 1, "old VS leaf then G leaf without W: guest fault passes, implicit fails");

    // Old VS leaf, then a new G leaf: a translation no single cycle gives
    request_virt(44, 64'h8010, ACC_LOAD);
    request_virt(45, 64'h8010, ACC_LOAD);
    request_virt(46, 64'h8010, ACC_LOAD);
    request_virt(47, 64'h8010, ACC_LOAD);
    @(negedge clk);
    mem_write(vs_leaf_c, pt_make_pte(64'h7200_0000, LEAF_IO), cycle);
    repeat (2) @(negedge clk);
    mem_write(g_leaf_c, pt_make_pte(HOST_C1, PTE_GSTAGE), cycle);
    repeat (2) @(negedge clk);
    respond_full(44, FAULT_NONE, HOST_C1 >> 12, SIZE_4K, 1, 0, 0);
    respond_full(45, FAULT_NONE, HOST_C0 >> 12, SIZE_4K, 1, 0, 0);
    respond_full(46, FAULT_NONE, HOST_C1 >> 12, SIZE_4K, 2, 0, 0);
    respond_full(47, FAULT_NONE, HOST_C0 >> 12, SIZE_4K, 2, 0, 0);
    expect_counts(4, 0, "old VS leaf with new G leaf passes beside the three single states");

    // New VS leaf with an older G leaf: the later read would see an earlier cycle
    request_virt(48, 64'h6010, ACC_LOAD);
    request_virt(49, 64'h6010, ACC_LOAD);
    request_virt(50, 64'h6010, ACC_LOAD);
    request_virt(51, 64'h6010, ACC_LOAD);
    @(negedge clk);
    mem_write(g_leaf_b, pt_make_pte(HOST_B1, PTE_GSTAGE), cycle);
    repeat (2) @(negedge clk);
    mem_write(vs_leaf_b, pt_make_pte(64'h7100_0000, LEAF_IO), cycle);
    repeat (2) @(negedge clk);
    respond_full(48, FAULT_NONE, HOST_B0 >> 12, SIZE_4K, 1, 0, 0);
    respond_full(49, FAULT_NONE, HOST_B1 >> 12, SIZE_4K, 1, 0, 0);
    respond_full(50, FAULT_NONE, HOST_B1 >> 12, SIZE_4K, 2, 0, 0);
    respond_full(51, FAULT_NONE, HOST_B0 >> 12, SIZE_4K, 2, 0, 0);
    expect_counts(3, 1, "new VS leaf with an older G leaf fails, ordered states pass");

    // Values never held in the window
    request_virt(52, 64'h6010, ACC_LOAD);
    request_virt(53, 64'h6010, ACC_LOAD);
    request_virt(54, 64'h6010, ACC_LOAD);
    respond_full(52, FAULT_NONE, (HOST_B1 >> 12) + 1, SIZE_4K, 2, 0, 0);
    respond_full(53, FAULT_NONE, HOST_B1 >> 12, SIZE_4K, 1, 0, 0);
    respond_full(54, FAULT_NONE, HOST_B1 >> 12, SIZE_4K, 2, 0, 0);
    expect_counts(1, 2, "a PPN never held and a VS leaf from before the request fail");

    // HFENCE.GVMA of the page that holds the VS leaf table
    // Remap that page to a copy of the table whose leaf is NC. Before a fence of the table's page
    // the old copy's answer may still be given; after it, it may not.
    u_scoreboard.window_from_fence = 1;
    begin
      longint unsigned leaf_gpa;
      longint unsigned table_base;
      table_base = vsroot;
      for (int level = 3; level > 0; level--)
      table_base = pt_pte_pa(
          pt_guest_read(PT_SV48X4, groot, table_base + 8 * pt_index(PT_SV48, 64'h6000, level)));
      leaf_gpa = table_base + 8 * pt_index(PT_SV48, 64'h6000, 0);
      table_gpa = leaf_gpa & ~64'hfff;
      g_table_leaf = pt_find(PT_SV48X4, groot, table_gpa, 0);
      table_copy = pt_alloc(64'h1000, 64'h1000);
      mem_write(table_copy + (leaf_gpa & 64'hfff), pt_make_pte(64'h7100_0000, LEAF_NC), cycle);
    end
    @(negedge clk);
    mem_write(g_table_leaf, pt_make_pte(table_copy, PTE_GSTAGE), cycle);
    request_virt(55, 64'h6010, ACC_LOAD);
    respond_full(55, FAULT_NONE, HOST_B1 >> 12, SIZE_4K, 2, 0, 0);
    expect_counts(1, 0, "old table copy before any fence passes in the fence window");
    fence_gvma(VMID, 64'h7300_0000, 2);
    request_virt(56, 64'h6010, ACC_LOAD);
    respond_full(56, FAULT_NONE, HOST_B1 >> 12, SIZE_4K, 2, 0, 0);
    expect_counts(1, 0, "HFENCE.GVMA of an unrelated page leaves the old table copy valid");
    fence_gvma(VMID + 1, table_gpa, 2);
    request_virt(57, 64'h6010, ACC_LOAD);
    respond_full(57, FAULT_NONE, HOST_B1 >> 12, SIZE_4K, 2, 0, 0);
    expect_counts(1, 0, "HFENCE.GVMA of the table page in another VMID leaves it valid");
    fence_gvma(VMID, table_gpa, 2);
    request_virt(58, 64'h6010, ACC_LOAD);
    request_virt(59, 64'h6010, ACC_LOAD);
    respond_full(58, FAULT_NONE, HOST_B1 >> 12, SIZE_4K, 2, 0, 0);
    respond_full(59, FAULT_NONE, HOST_B1 >> 12, SIZE_4K, 1, 0, 0);
    expect_counts(1, 1, "HFENCE.GVMA of the table page: old copy fails, new copy passes");
    u_scoreboard.window_from_fence = 0;

    // VS-stage updates are implicit stores at the G stage
    // The VS leaf's table sits in a guest page of its own, so its G-stage leaf can lose D or W.
    vs_ad_gpa = pt_map_guest(
        PT_SV48,
        vsroot,
        PT_SV48X4,
        groot,
        64'h40_9000,
        64'h7400_0000,
        0,
        PTE_V | PTE_R | PTE_W,
        cycle
    );
    void'(pt_map(PT_SV48X4, groot, 64'h7400_0000, HOST_D, 0, PTE_GSTAGE, cycle));
    vs_ad_leaf = pt_gpa_to_pa(PT_SV48X4, groot, vs_ad_gpa);
    vs_ad_pte  = mem_read(vs_ad_leaf);
    g_ad_leaf  = pt_find(PT_SV48X4, groot, vs_ad_gpa & ~64'hfff, 0);
    g_ad_pte   = pt_make_pte(vs_ad_leaf & ~64'hfff, PTE_V | PTE_R | PTE_W | PTE_U | PTE_A);
    @(negedge clk);
    mem_write(g_ad_leaf, g_ad_pte, cycle);
    request_virt(39, 64'h40_9008, ACC_LOAD);
    atomic_compare(g_ad_leaf, g_ad_pte, g_ad_pte | PTE_D);
    mem_write(g_ad_leaf, g_ad_pte | PTE_D, cycle);
    atomic_compare(vs_ad_leaf, vs_ad_pte, vs_ad_pte | PTE_A);
    mem_write(vs_ad_leaf, vs_ad_pte | PTE_A, cycle);
    respond_full(39, FAULT_NONE, HOST_D >> 12, SIZE_4K, 0, 0, 0);
    expect_counts(3, 0, "G-stage D of the VS leaf's page, then the VS leaf's A, pass");
    @(negedge clk);
    mem_write(vs_ad_leaf, vs_ad_pte, cycle);
    mem_write(g_ad_leaf, pt_make_pte(vs_ad_leaf & ~64'hfff, PTE_V | PTE_R | PTE_U | PTE_A | PTE_D),
              cycle);
    request_virt(61, 64'h40_9008, ACC_LOAD);
    atomic_compare(vs_ad_leaf, vs_ad_pte, vs_ad_pte | PTE_A);
    respond_full(61, FAULT_GUEST, 0, SIZE_4K, 0, vs_ad_gpa, 1);
    expect_counts(1, 1, "VS leaf update without G-stage W fails, the guest page fault passes");

    // A reset discards the request whose walk could have made the update
    request(62, 64'h7008, ACC_STORE, PRIV_S);
    @(negedge clk);
    rst = 1;
    s_dreq_ready = 0;
    s_ctx_ready = 0;
    s_fence_ready = 0;
    repeat (2) @(negedge clk);
    rst = 0;
    s_ctx_ready = 1;
    s_fence_ready = 1;
    atomic_compare(ad_leaf, mem_read(ad_leaf), mem_read(ad_leaf) | PTE_A | PTE_D);
    expect_counts(0, 1, "update after a reset that discarded its request fails");

    // Sv57: a 256 TiB leaf passes only at its own size
    root = pt_new_root(PT_SV57);
    void'(pt_map(
        PT_SV57, root, 64'h0001_0000_0000_0000, 64'h0002_0000_0000_0000, 4, PTE_LEAF_RWX, cycle
    ));
    set_context(pt_atp(PT_SV57, root, 9));
    request(50, 64'h0001_1234_5678_9008, ACC_LOAD, PRIV_S);
    request(51, 64'h0001_1234_5678_9008, ACC_LOAD, PRIV_S);
    respond(50, FAULT_NONE, 64'h0002_1234_5678_9, SIZE_256T);
    respond(51, FAULT_NONE, 64'h0002_1234_5678_9, SIZE_512G);
    expect_counts(1, 1, "Sv57 256 TiB leaf: size 5 passes, size 4 fails");

    // A G-stage-only address above the Sv57x4 range is reported whole
    groot = pt_new_root(PT_SV57X4);
    void'(pt_map(PT_SV57X4, groot, 64'h3000, HOST_D, 0, PTE_GSTAGE, cycle));
    set_context_nested(0, pt_atp(PT_SV57X4, groot, 64'(VMID)));
    request_virt(52, 64'h0800_0000_0000_3008, ACC_LOAD);
    request_virt(53, 64'h0800_0000_0000_3008, ACC_LOAD);
    request_virt(54, 64'h0800_0000_0000_3008, ACC_LOAD);
    respond_full(52, FAULT_GUEST, 0, SIZE_4K, 0, 64'h0800_0000_0000_3008, 0);
    respond_full(53, FAULT_GUEST, 0, SIZE_4K, 0, 64'h0000_0000_0000_3008, 0);
    respond_full(54, FAULT_NONE, HOST_D >> 12, SIZE_4K, 0, 0, 0);
    expect_counts(1, 2,
                  "GPA above Sv57x4: the whole address passes, a truncated one or a walk fails");

    // Outstanding at the end
    request(21, 64'h1234, ACC_LOAD, PRIV_S);
    request(21, 64'h1234, ACC_LOAD, PRIV_S);
    expect_counts(0, 1, "tag reused while outstanding fails");
    check(u_scoreboard.outstanding() == 1, "one request outstanding");
    final_failed = u_scoreboard.final_report();
    check(final_failed == u_scoreboard.failed, "final report returns failures");
    expect_counts(0, 1, "final report counts the request never answered");

    $display("tb_scoreboard: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_scoreboard: failures");
    $finish;
  end

  // Watchdog
  initial begin
    #100000;
    $fatal(1, "tb_scoreboard: watchdog expired");
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */
