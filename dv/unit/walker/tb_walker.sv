// Walker unit testbench

`include "dz_defs.vh"

module tb_walker;
  import dz_tb_mem_pkg::*;
  import dz_ref_pkg::*;

  parameter int HYP_EN = 1;
  parameter int SVADU_EN = 1;
  parameter int SVNAPOT_EN = 1;
  localparam int MSHR_W = 4;
  localparam int WALKS = 1 << MSHR_W;
  localparam longint unsigned WATCHDOG = 400000;

  // Clock and reset
  logic clk = 1'b0;
  logic rst = 1'b1;
  always #5 clk = ~clk;
  longint unsigned cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // Walker ports
  logic s_start_valid = 1'b0;
  wire s_start_ready;
  logic [MSHR_W-1:0] s_start_mshr = '0;
  logic [`DZ_VPN_W-1:0] s_start_vpn = '0;
  logic [`DZ_ACC_W-1:0] s_start_access = '0;
  logic [`DZ_PRIV_W-1:0] s_start_priv = '0;
  logic s_start_virt = 1'b0;
  logic [`DZ_SNAP_W-1:0] s_start_ctx = '0;
  logic s_start_nofill = 1'b0;
  wire m_done_valid;
  logic done_ready_draw = 1'b0;
  wire m_done_ready;
  wire [MSHR_W-1:0] m_done_mshr;
  wire m_done_marked;
  wire [`DZ_FAULT_W-1:0] m_done_fault;
  wire [`DZ_GPA_W-1:0] m_done_gpa;
  wire m_done_implicit;
  wire m_done_fill;
  wire [`DZ_PPN_W-1:0] m_done_ppn;
  wire [`DZ_SIZE_W-1:0] m_done_size;
  wire [`DZ_PBMT_W-1:0] m_done_pbmt;
  wire m_done_global;
  wire [`DZ_PERM_W-1:0] m_done_perm;
  wire [`DZ_GPERM_W-1:0] m_done_gperm;
  wire [`DZ_SIZE_W-1:0] m_done_s1_size;
  logic s_mark_valid = 1'b0;
  logic [`DZ_FENCE_TYPE_W-1:0] s_mark_type = '0;
  logic [`DZ_ASID_W-1:0] s_mark_asid = '0;
  logic s_mark_asid_all = 1'b0;
  logic [`DZ_VMID_W-1:0] s_mark_vmid = '0;
  logic s_mark_vmid_all = 1'b0;
  logic s_mark_address = 1'b0;
  logic [`DZ_VPN_W-1:4] s_mark_first = '0;
  logic [`DZ_VPN_W-1:4] s_mark_last = '0;
  logic [31:0] s_mark_pages = '0;
  wire s_mark_settle;
  wire m_rd_valid;
  logic m_rd_ready = 1'b0;
  wire [`DZ_AXI_ID_W-1:0] m_rd_id;
  wire [`DZ_PA_W-1:0] m_rd_addr;
  logic s_rdrsp_valid = 1'b0;
  logic [`DZ_AXI_ID_W-1:0] s_rdrsp_id = '0;
  logic [`DZ_XLEN-1:0] s_rdrsp_data = '0;
  logic s_rdrsp_err = 1'b0;
  wire m_amo_valid;
  logic m_amo_ready = 1'b0;
  wire [`DZ_AXI_ID_W-1:0] m_amo_id;
  wire [`DZ_PA_W-1:0] m_amo_addr;
  wire [`DZ_XLEN-1:0] m_amo_compare;
  wire [`DZ_XLEN-1:0] m_amo_swap;
  logic s_amorsp_valid = 1'b0;
  logic [`DZ_AXI_ID_W-1:0] s_amorsp_id = '0;
  logic [`DZ_XLEN-1:0] s_amorsp_data = '0;
  logic s_amorsp_err = 1'b0;
  wire event_walk;
  wire event_pte_read;
  wire event_ad_retry;

  dz_walker #(
      .HYP_EN    (HYP_EN),
      .SVADU_EN  (SVADU_EN),
      .SVNAPOT_EN(SVNAPOT_EN),
      .MSHR_W    (MSHR_W)
  ) dut (
      .clk            (clk),
      .rst            (rst),
      .s_start_valid  (s_start_valid),
      .s_start_ready  (s_start_ready),
      .s_start_mshr   (s_start_mshr),
      .s_start_vpn    (s_start_vpn),
      .s_start_access (s_start_access),
      .s_start_priv   (s_start_priv),
      .s_start_virt   (s_start_virt),
      .s_start_ctx    (s_start_ctx),
      .s_start_nofill (s_start_nofill),
      .m_done_valid   (m_done_valid),
      .m_done_ready   (m_done_ready),
      .m_done_mshr    (m_done_mshr),
      .m_done_marked  (m_done_marked),
      .m_done_fault   (m_done_fault),
      .m_done_gpa     (m_done_gpa),
      .m_done_implicit(m_done_implicit),
      .m_done_fill    (m_done_fill),
      .m_done_ppn     (m_done_ppn),
      .m_done_size    (m_done_size),
      .m_done_pbmt    (m_done_pbmt),
      .m_done_global  (m_done_global),
      .m_done_perm    (m_done_perm),
      .m_done_gperm   (m_done_gperm),
      .m_done_s1_size (m_done_s1_size),
      .s_mark_valid   (s_mark_valid),
      .s_mark_type    (s_mark_type),
      .s_mark_asid    (s_mark_asid),
      .s_mark_asid_all(s_mark_asid_all),
      .s_mark_vmid    (s_mark_vmid),
      .s_mark_vmid_all(s_mark_vmid_all),
      .s_mark_address (s_mark_address),
      .s_mark_first   (s_mark_first),
      .s_mark_last    (s_mark_last),
      .s_mark_pages   (s_mark_pages),
      .s_mark_settle  (s_mark_settle),
      .m_rd_valid     (m_rd_valid),
      .m_rd_ready     (m_rd_ready),
      .m_rd_id        (m_rd_id),
      .m_rd_addr      (m_rd_addr),
      .s_rdrsp_valid  (s_rdrsp_valid),
      .s_rdrsp_id     (s_rdrsp_id),
      .s_rdrsp_data   (s_rdrsp_data),
      .s_rdrsp_err    (s_rdrsp_err),
      .m_amo_valid    (m_amo_valid),
      .m_amo_ready    (m_amo_ready),
      .m_amo_id       (m_amo_id),
      .m_amo_addr     (m_amo_addr),
      .m_amo_compare  (m_amo_compare),
      .m_amo_swap     (m_amo_swap),
      .s_amorsp_valid (s_amorsp_valid),
      .s_amorsp_id    (s_amorsp_id),
      .s_amorsp_data  (s_amorsp_data),
      .s_amorsp_err   (s_amorsp_err),
      .event_walk     (event_walk),
      .event_pte_read (event_pte_read),
      .event_ad_retry (event_ad_retry)
  );

  // Results
  int passed = 0;
  int failed = 0;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL [%0d] %s", cycle, what);
    end
  endfunction

  // Memory responder
  typedef struct {
    bit busy;
    bit atomic;
    longint unsigned addr;
    longint unsigned compare;
    longint unsigned swap;
    longint unsigned due;
  } txn_t;

  txn_t txn[4];
  int unsigned latency_min = 4;
  int unsigned latency_max = 4;
  int unsigned read_ready_pct = 100;
  int unsigned atomic_ready_pct = 100;
  int unsigned done_ready_pct = 100;
  int reads_seen = 0;
  int atomics_seen = 0;
  int retries_seen = 0;

  // Second agent: one edit applied just before an atomic reaches its word
  bit race_armed = 0;
  longint unsigned race_addr = 0;
  longint unsigned race_data = 0;

  function automatic longint unsigned draw_latency();
    return longint'($urandom_range(latency_max, latency_min));
  endfunction

  always @(posedge clk) begin
    if (rst) begin
      for (int id = 0; id < 4; id++) txn[id].busy = 0;
      s_rdrsp_valid <= 1'b0;
      s_amorsp_valid <= 1'b0;
      m_rd_ready <= 1'b0;
      m_amo_ready <= 1'b0;
    end else begin
      int pick;
      longint unsigned best;

      // Accept requests
      if (m_rd_valid && m_rd_ready) begin
        txn[m_rd_id] = '{1, 0, m_rd_addr, 0, 0, cycle + draw_latency()};
        reads_seen++;
      end
      if (m_amo_valid && m_amo_ready) begin
        txn[m_amo_id] = '{1, 1, m_amo_addr, m_amo_compare, m_amo_swap, cycle + draw_latency()};
        atomics_seen++;
      end

      // Return the oldest due read
      pick = -1;
      best = 0;
      for (int id = 0; id < 4; id++) begin
        if (txn[id].busy && !txn[id].atomic && txn[id].due <= cycle &&
            (pick < 0 || txn[id].due < best)) begin
          pick = id;
          best = txn[id].due;
        end
      end
      s_rdrsp_valid <= (pick >= 0);
      if (pick >= 0) begin
        s_rdrsp_id   <= 2'(pick);
        s_rdrsp_data <= mem_read(txn[pick].addr);
        s_rdrsp_err  <= (mem_error(txn[pick].addr) != 0);
        txn[pick].busy = 0;
      end

      // Perform the oldest due atomic on memory
      pick = -1;
      for (int id = 0; id < 4; id++) begin
        if (txn[id].busy && txn[id].atomic && txn[id].due <= cycle && pick < 0) pick = id;
      end
      s_amorsp_valid <= (pick >= 0);
      if (pick >= 0) begin
        longint unsigned old;
        bit error;
        if (race_armed && ((txn[pick].addr & ~64'h7) == race_addr)) begin
          mem_write(race_addr, race_data, cycle);
          race_armed = 0;
        end
        old   = mem_read(txn[pick].addr);
        error = (mem_error(txn[pick].addr) != 0);
        if (!error && old == txn[pick].compare) mem_write(txn[pick].addr, txn[pick].swap, cycle);
        s_amorsp_id   <= 2'(pick);
        s_amorsp_data <= old;
        s_amorsp_err  <= error;
        txn[pick].busy = 0;
      end

      if (event_ad_retry) retries_seen++;
      m_rd_ready  <= ($urandom_range(99) < read_ready_pct);
      m_amo_ready <= ($urandom_range(99) < atomic_ready_pct);
    end
  end

  // Walker overhead: R beat to the next read request of the same ID
  longint unsigned beat_cycle[4];
  bit beat_pending[4];
  bit measure = 0;
  string measure_kind = "";
  longint unsigned overhead_sum[string];
  longint unsigned overhead_count[string];
  longint unsigned overhead_max[string];

  always @(posedge clk) begin
    if (rst) begin
      for (int id = 0; id < 4; id++) beat_pending[id] = 0;
    end else begin
      if (m_rd_valid && beat_pending[m_rd_id]) begin
        longint unsigned gap;
        gap = cycle - beat_cycle[m_rd_id];
        beat_pending[m_rd_id] = 0;
        if (measure) begin
          if (!overhead_count.exists(measure_kind)) begin
            overhead_sum[measure_kind]   = 0;
            overhead_count[measure_kind] = 0;
            overhead_max[measure_kind]   = 0;
          end
          overhead_sum[measure_kind] += gap;
          overhead_count[measure_kind]++;
          if (gap > overhead_max[measure_kind]) overhead_max[measure_kind] = gap;
        end
      end
      if (m_amo_valid) beat_pending[m_amo_id] = 0;
      if (s_rdrsp_valid && !s_rdrsp_err) begin
        beat_cycle[s_rdrsp_id]   = cycle;
        beat_pending[s_rdrsp_id] = 1;
      end
      if (s_amorsp_valid) beat_pending[s_amorsp_id] = 0;
      if (m_done_valid && m_done_ready) for (int id = 0; id < 4; id++) beat_pending[id] = 0;
    end
  end

  // Walks in flight and their expectations
  typedef struct {
    bit active;
    ref_req_t req;
    ref_ctx_t ctx;
    int domain;
    bit nofill;
    longint unsigned start;
    bit use_model;
    int exp_fault;
    int exp_fill;
    int exp_marked;
    int exp_perm;
    int exp_gperm;
    int exp_global;
    int exp_s1_size;
    int exp_size;
    string name;
  } walk_t;

  typedef struct {
    bit marked;
    int fault;
    longint unsigned gpa;
    bit implicit;
    bit fill;
    longint unsigned ppn;
    int size;
    int pbmt;
    bit global_map;
    int perm;
    int gperm;
    int s1_size;
  } done_t;

  walk_t walks[WALKS];
  done_t results[WALKS];
  int completions = 0;
  int marked_count = 0;
  int fault_count[4] = '{0, 0, 0, 0};
  ref_build_t build;

  function automatic walk_t expect_none(string name);
    walk_t w;
    w.active = 0;
    w.use_model = 1;
    w.exp_fault = -1;
    w.exp_fill = -1;
    w.exp_marked = 0;
    w.exp_perm = -1;
    w.exp_gperm = -1;
    w.exp_global = -1;
    w.exp_s1_size = -1;
    w.exp_size = -1;
    w.name = name;
    return w;
  endfunction

  // Compare a completion with the model at every cycle a touched word changed in the walk window
  function automatic bit model_matches(walk_t w, done_t d, output ref_rsp_t shown);
    longint unsigned cycles[$];
    ref_trace trace = new();
    ref_rsp_t rsp;
    longint unsigned words[$];
    rsp   = ref_translate(w.req, w.ctx, build, w.start, trace);
    words = trace.words;
    rsp   = ref_translate(w.req, w.ctx, build, REF_NOW, trace);
    shown = rsp;
    foreach (trace.words[index]) words.push_back(trace.words[index]);
    cycles.push_back(w.start);
    foreach (words[index]) begin
      cycle_q_t edits;
      mem_edit_cycles(words[index], w.start, cycle, edits);
      foreach (edits[e]) cycles.push_back(edits[e]);
    end
    for (int attempt = -1; attempt < cycles.size(); attempt++) begin
      bit same;
      if (attempt >= 0) rsp = ref_translate(w.req, w.ctx, build, cycles[attempt], trace);
      same = (rsp.fault == d.fault) && (rsp.implicit == d.implicit);
      if (rsp.fault == FAULT_NONE)
        same &= (rsp.ppn == d.ppn) && (rsp.size == d.size) && (rsp.pbmt == d.pbmt);
      if (rsp.fault == FAULT_GUEST)
        same &= d.implicit ? (rsp.gpa == d.gpa) : ((rsp.gpa & ~64'hfff) == d.gpa);
      if (same) return 1;
    end
    return 0;
  endfunction

  // Check completions
  always @(posedge clk) begin
    if (!rst && m_done_valid && m_done_ready) begin
      done_t d;
      walk_t w;
      ref_rsp_t shown;
      w = walks[m_done_mshr];
      d.marked = m_done_marked;
      d.fault = int'(m_done_fault);
      d.gpa = longint'(m_done_gpa);
      d.implicit = m_done_implicit;
      d.fill = m_done_fill;
      d.ppn = longint'(m_done_ppn);
      d.size = int'(m_done_size);
      d.pbmt = int'(m_done_pbmt);
      d.global_map = m_done_global;
      d.perm = int'(m_done_perm);
      d.gperm = int'(m_done_gperm);
      d.s1_size = int'(m_done_s1_size);
      results[m_done_mshr] = d;
      completions++;
      if (d.marked) marked_count++;
      else fault_count[d.fault]++;
      check(w.active, $sformatf("completion for idle MSHR %0d", m_done_mshr));
      walks[m_done_mshr].active = 0;
      if (w.exp_marked >= 0)
        check(d.marked == w.exp_marked, $sformatf(
              "%s: marked %0d, expected %0d", w.name, d.marked, w.exp_marked));
      if (!d.marked) begin
        if (w.use_model) begin
          bit ok;
          ok = model_matches(w, d, shown);
          check(ok, $sformatf(
                "%s: walker fault=%0d ppn=%h size=%0d pbmt=%0d gpa=%h imp=%0d, model %s",
                w.name,
                d.fault,
                d.ppn,
                d.size,
                d.pbmt,
                d.gpa,
                d.implicit,
                rsp_string(
                    shown
                )
                ));
        end
        if (w.exp_fault >= 0)
          check(d.fault == w.exp_fault, $sformatf(
                "%s: fault %0d, expected %0d", w.name, d.fault, w.exp_fault));
        if (w.exp_fill >= 0)
          check(d.fill == w.exp_fill, $sformatf(
                "%s: fill %0d, expected %0d", w.name, d.fill, w.exp_fill));
        if (w.exp_perm >= 0)
          check(d.perm == w.exp_perm, $sformatf(
                "%s: perm %b, expected %b", w.name, d.perm, w.exp_perm));
        if (w.exp_gperm >= 0)
          check(d.gperm == w.exp_gperm, $sformatf(
                "%s: gperm %b, expected %b", w.name, d.gperm, w.exp_gperm));
        if (w.exp_global >= 0)
          check(d.global_map == w.exp_global, $sformatf(
                "%s: global %0d, expected %0d", w.name, d.global_map, w.exp_global));
        if (w.exp_s1_size >= 0)
          check(d.s1_size == w.exp_s1_size, $sformatf(
                "%s: s1_size %0d, expected %0d", w.name, d.s1_size, w.exp_s1_size));
        if (w.exp_size >= 0)
          check(d.size == w.exp_size, $sformatf(
                "%s: size %0d, expected %0d", w.name, d.size, w.exp_size));
        if (w.nofill) check(!d.fill, $sformatf("%s: nofill walk asks for a fill", w.name));
        if (d.fault == FAULT_ACCESS || (d.fault != FAULT_NONE && d.implicit))
          check(!d.fill, $sformatf("%s: fill after an access fault or implicit fault", w.name));
      end else begin
        check(!d.fill, $sformatf("%s: marked completion asks for a fill", w.name));
      end
    end
  end

  // Take completions at random, never in a mark cycle: the slice's fence step holds stage 1 alone
  always @(posedge clk) done_ready_draw <= !rst && ($urandom_range(99) < done_ready_pct);
  assign m_done_ready = done_ready_draw && !s_mark_valid;

  // Settle pulses
  int marks_sent = 0;
  int settles_seen = 0;
  always @(posedge clk) if (!rst && s_mark_settle) settles_seen++;

  // Watchdog
  always @(posedge clk) begin
    if (cycle > WATCHDOG) begin
      $display("tb_walker: watchdog after %0d cycles", cycle);
      $display("tb_walker: %0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "tb_walker: hung");
    end
  end

  // Contexts
  function automatic ref_ctx_t make_ctx(longint unsigned satp, longint unsigned vsatp,
                                        longint unsigned hgatp);
    ref_ctx_t c;
    c.satp = satp;
    c.vsatp = vsatp;
    c.hgatp = hgatp;
    c.sum = 0;
    c.mxr = 0;
    c.vsum = 0;
    c.vmxr = 0;
    c.madue = 1;
    c.mpbmte = 1;
    c.hadue = 1;
    c.hpbmte = 1;
    return c;
  endfunction

  // Snapshot a miss carries: the stage-1 register of its V, and the G stage at V=1 only
  function automatic logic [`DZ_SNAP_W-1:0] snapshot_bits(ref_ctx_t c, bit virt, int domain);
    logic [`DZ_SNAP_W-1:0] bits = '0;
    bits[`DZ_SNAP_S1_ATP_HI:`DZ_SNAP_S1_ATP_LO] = virt ? c.vsatp : c.satp;
    if (virt) begin
      bits[`DZ_SNAP_G_ROOT_HI:`DZ_SNAP_G_ROOT_LO] = c.hgatp[43:2];
      bits[`DZ_SNAP_G_VMID_HI:`DZ_SNAP_G_VMID_LO] = c.hgatp[57:44];
      bits[`DZ_SNAP_G_MODE_HI:`DZ_SNAP_G_MODE_LO] = c.hgatp[63:60];
      bits[`DZ_SNAP_G_MXR] = c.mxr;
      bits[`DZ_SNAP_G_ADUE] = c.madue;
      bits[`DZ_SNAP_G_PBMTE] = c.mpbmte;
    end
    bits[`DZ_SNAP_S1_SUM] = virt ? c.vsum : c.sum;
    bits[`DZ_SNAP_S1_MXR] = virt ? (c.vmxr | c.mxr) : c.mxr;
    bits[`DZ_SNAP_S1_ADUE] = virt ? c.hadue : c.madue;
    bits[`DZ_SNAP_S1_PBMTE] = virt ? c.hpbmte : c.mpbmte;
    bits[`DZ_SNAP_DOMAIN_HI:`DZ_SNAP_DOMAIN_LO] = 3'(domain);
    return bits;
  endfunction

  // Drivers
  task automatic start_walk(int mshr, walk_t w);
    @(negedge clk);
    present_walk(mshr, w);
  endtask

  // Drive a walk start from the current negedge until it is accepted
  task automatic present_walk(int mshr, walk_t w);
    while (walks[mshr].active) @(negedge clk);
    w.active = 1;
    w.start = cycle;
    walks[mshr] = w;
    s_start_valid = 1'b1;
    s_start_mshr = MSHR_W'(mshr);
    s_start_vpn = w.req.va[58:12];
    s_start_access = 2'(w.req.access);
    s_start_priv = 2'(w.req.priv);
    s_start_virt = w.req.virt;
    s_start_ctx = snapshot_bits(w.ctx, w.req.virt, w.domain);
    s_start_nofill = w.nofill;
    while (!s_start_ready) @(negedge clk);
    @(negedge clk);
    s_start_valid = 1'b0;
  endtask

  task automatic wait_walk(int mshr);
    while (walks[mshr].active) @(negedge clk);
  endtask

  task automatic wait_all();
    for (int m = 0; m < WALKS; m++) wait_walk(m);
  endtask

  // Run one walk to completion and return its result
  task automatic run(walk_t w, int mshr, output done_t d);
    start_walk(mshr, w);
    wait_walk(mshr);
    d = results[mshr];
  endtask

  task automatic fence(int ftype, int asid, bit asid_all, int vmid, bit vmid_all);
    @(negedge clk);
    s_mark_valid = 1'b1;
    s_mark_type = 2'(ftype);
    s_mark_asid = 16'(asid);
    s_mark_asid_all = asid_all;
    s_mark_vmid = 14'(vmid);
    s_mark_vmid_all = vmid_all;
    marks_sent++;
    @(negedge clk);
    s_mark_valid = 1'b0;
  endtask

  // Pages of a fence range in its first 16-page block, then in its last
  function automatic void range_pages(longint unsigned first_page, longint unsigned last_page);
    s_mark_pages = '0;
    for (longint unsigned page = first_page; page <= last_page; page++) begin
      if ((page >> 4) == (first_page >> 4)) s_mark_pages[page[3:0]] = 1'b1;
      if ((page >> 4) == (last_page >> 4)) s_mark_pages[16+page[3:0]] = 1'b1;
    end
  endfunction

  task automatic fence_all();
    fence(FENCE_SFENCE, 0, 1, 0, 1);
    if (HYP_EN != 0) fence(FENCE_HGVMA, 0, 1, 0, 1);
  endtask

  function automatic walk_t make_walk(string name, longint unsigned va, int access, int priv,
                                      bit virt, ref_ctx_t c);
    walk_t w = expect_none(name);
    w.req.va = va;
    w.req.access = access;
    w.req.priv = priv;
    w.req.virt = virt;
    w.ctx = c;
    w.domain = 0;
    w.nofill = 0;
    return w;
  endfunction

  // Perm vector {D, U, X, W, R} of a PTE
  function automatic int perm_of(longint unsigned pte);
    return int'({pte[`DZ_PTE_D], pte[`DZ_PTE_U], pte[`DZ_PTE_X], pte[`DZ_PTE_W], pte[`DZ_PTE_R]});
  endfunction

  function automatic int gperm_of(longint unsigned pte);
    return int'({pte[`DZ_PTE_D], pte[`DZ_PTE_X], pte[`DZ_PTE_W], pte[`DZ_PTE_R]});
  endfunction

  function automatic longint unsigned sext39(longint unsigned va);
    return va[38] ? (va | 64'hffff_ff80_0000_0000) : (va & 64'h0000_007f_ffff_ffff);
  endfunction

  function automatic longint unsigned sext48(longint unsigned va);
    return va[47] ? (va | 64'hffff_0000_0000_0000) : (va & 64'h0000_ffff_ffff_ffff);
  endfunction

  `include "tb_walker_tests.svh"
  `include "tb_walker_sv57.svh"
  `include "tb_walker_fence_ad.svh"
  `include "tb_walker_gvma256.svh"
  `include "tb_walker_mxr.svh"

  // Main
  initial begin
    int seed;
    string test;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test)) test = "all";
    void'($urandom(seed));
    build.hyp_en = (HYP_EN != 0);
    build.svadu_en = (SVADU_EN != 0);
    build.svnapot_en = (SVNAPOT_EN != 0);
    $display("tb_walker: seed %0d, test %s, HYP_EN=%0d SVADU_EN=%0d SVNAPOT_EN=%0d", seed, test,
             HYP_EN, SVADU_EN, SVNAPOT_EN);
    mem_clear();
    repeat (4) @(negedge clk);
    rst = 1'b0;
    repeat (2) @(negedge clk);
    run_tests(test);
    run_fence_ad_tests(test);
    run_gvma256_tests(test);
    run_mxr_tests(test);
    wait_all();
    repeat (10) @(negedge clk);
    foreach (overhead_count[kind]) begin
      $display(
          "tb_walker: walker overhead per PTE read beyond memory latency, %s: max %0d, mean %0.2f cycles over %0d reads (target 4)",
          kind, overhead_max[kind], real'(overhead_sum[kind]) / real'(overhead_count[kind]),
          overhead_count[kind]);
      check(overhead_max[kind] <= 4, $sformatf(
            "%s overhead %0d above 4 cycles", kind, overhead_max[kind]));
    end
    check(settles_seen == marks_sent, $sformatf("settles %0d, marks %0d", settles_seen, marks_sent
          ));
    $display("tb_walker: %0d walks, %0d PTE reads, %0d atomics, %0d A/D retries", completions,
             reads_seen, atomics_seen, retries_seen);
    $display(
        "tb_walker: outcomes: %0d translated, %0d page faults, %0d access faults, %0d guest page faults, %0d marked",
        fault_count[0], fault_count[1], fault_count[2], fault_count[3], marked_count);
    $display("tb_walker: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_walker: failures");
    $finish;
  end

endmodule
