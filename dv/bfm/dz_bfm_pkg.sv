// Testbench BFM commands and records

`include "dz_defs.vh"

package dz_bfm_pkg;

  localparam int MAX_CORES = 8;
  localparam int MAX_SLICES = 4;
  localparam int MAX_TAGS = 256;
  localparam int SIDE_I = 0;
  localparam int SIDE_D = 1;

  // Context channel contents
  typedef struct {
    longint unsigned satp;
    longint unsigned vsatp;
    longint unsigned hgatp;
    bit sum;
    bit mxr;
    bit vsum;
    bit vmxr;
    bit madue;
    bit mpbmte;
    bit hadue;
    bit hpbmte;
  } ctx_t;

  // Queued core operation: a request or a context update
  typedef struct {
    bit   is_ctx;
    int   id;
    int   side;
    ctx_t ctx;
    int   gap;
  } core_op_t;

  // One translation request from issue to response
  typedef struct {
    int core;
    int side;
    int tag;
    longint unsigned va;
    int access;
    int priv;
    bit virt;
    ctx_t ctx;
    longint unsigned present_cycle;
    longint unsigned accept_cycle;
    longint unsigned rsp_cycle;
    bit accepted;
    bit answered;
    int fault;
    longint unsigned ppn;
    int size;
    int pbmt;
    longint unsigned gpa;
    bit implicit;
  } req_rec_t;

  // Fence as the core issues it
  typedef struct {
    int ftype;
    longint unsigned addr;
    bit addr_all;
    int pages;
    int asid;
    bit asid_all;
    int vmid;
    bit vmid_all;
  } fence_t;

  typedef struct {
    int core;
    fence_t fence;
    longint unsigned present_cycle;
    longint unsigned accept_cycle;
    longint unsigned done_cycle;
    bit accepted;
    bit done;
  } fence_rec_t;

  // One AXI transaction seen by a memory model
  typedef struct {
    bit atomic;
    int id;
    longint unsigned addr;
    longint unsigned start_cycle;
    longint unsigned end_cycle;
    longint unsigned b_cycle;
    longint unsigned compare;
    longint unsigned swap;
    longint unsigned data;
    int resp;
    int b_resp;
  } axi_rec_t;

  // AXI memory model settings, one per slice
  typedef struct {
    int ar_ready_pct;
    int aw_ready_pct;
    int w_ready_pct;
    int r_latency_min;
    int r_latency_max;
    int b_latency_min;
    int b_latency_max;
    int atomic_delay;
    bit reorder;
    bit read_early;
  } axi_cfg_t;

  // Records
  req_rec_t reqs[int];
  int next_req_id = 0;
  fence_rec_t fences[int];
  int next_fence_id = 0;
  axi_rec_t axi_log[MAX_SLICES][$];
  bit axi_log_on = 1'b0;

  // AtomicCompares executed by each memory model, and those that lost without an error response
  int atomic_count[MAX_SLICES];
  int atomic_lost[MAX_SLICES];

  // Per-core queues and tag owners (-1 when free)
  core_op_t core_q[MAX_CORES][$];
  int fence_q[MAX_CORES][$];
  int tag_owner[MAX_CORES][2][MAX_TAGS];
  int tag_next[MAX_CORES][2];
  int tag_count = 64;
  ctx_t ctx_now[MAX_CORES];

  // Drain log per core: request and acknowledge cycles
  longint unsigned drain_req_log[MAX_CORES][$];
  longint unsigned drain_ack_log[MAX_CORES][$];

  // Cycles in which a core raises its drain acknowledge for no drain request, in order
  longint unsigned drain_ack_unrequested[MAX_CORES][$];

  // Context updates: acceptance cycles, and whether requests queued behind an update are
  // presented in the same cycle as it
  longint unsigned ctx_accept_log[MAX_CORES][$];
  bit ctx_with_req[MAX_CORES];

  // Settings
  bit reset_stimulus = 1'b0;
  int drain_delay[MAX_CORES];
  int req_gap_pct[MAX_CORES];
  int req_gap_max[MAX_CORES];
  axi_cfg_t axi_cfg[MAX_SLICES];

  // Check counts shared by the BFMs and the tests
  int checks_passed = 0;
  int checks_failed = 0;
  longint unsigned now = 0;

  function automatic void check(bit ok, string what);
    if (ok) begin
      checks_passed++;
    end else begin
      checks_failed++;
      $display("[%0d] CHECK FAILED: %s", now, what);
    end
  endfunction

  // Report a protocol or bookkeeping error
  function automatic void bfm_error(string what);
    checks_failed++;
    $display("[%0d] BFM ERROR: %s", now, what);
  endfunction

  // Restore default settings
  function automatic void bfm_defaults();
    for (int c = 0; c < MAX_CORES; c++) begin
      drain_delay[c]  = 4;
      req_gap_pct[c]  = 0;
      req_gap_max[c]  = 0;
      ctx_with_req[c] = 1'b0;
    end
    for (int s = 0; s < MAX_SLICES; s++) begin
      axi_cfg[s].ar_ready_pct = 100;
      axi_cfg[s].aw_ready_pct = 100;
      axi_cfg[s].w_ready_pct = 100;
      axi_cfg[s].r_latency_min = 10;
      axi_cfg[s].r_latency_max = 10;
      axi_cfg[s].b_latency_min = 2;
      axi_cfg[s].b_latency_max = 2;
      axi_cfg[s].atomic_delay = 0;
      axi_cfg[s].reorder = 1'b0;
      axi_cfg[s].read_early = 1'b0;
    end
  endfunction

  // Forget every queued and outstanding operation (reset)
  function automatic void bfm_flush();
    for (int c = 0; c < MAX_CORES; c++) begin
      ctx_now[c] = ctx_make(0, 0, 0);
      ctx_now[c].madue = 1'b0;
      ctx_now[c].mpbmte = 1'b0;
      ctx_now[c].hadue = 1'b0;
      ctx_now[c].hpbmte = 1'b0;
      core_q[c].delete();
      fence_q[c].delete();
      drain_req_log[c].delete();
      drain_ack_log[c].delete();
      drain_ack_unrequested[c].delete();
      ctx_accept_log[c].delete();
      for (int s = 0; s < 2; s++) begin
        tag_next[c][s] = 0;
        for (int t = 0; t < MAX_TAGS; t++) tag_owner[c][s][t] = -1;
      end
    end
    foreach (reqs[i]) if (!reqs[i].answered) reqs.delete(i);
    foreach (fences[i]) if (!fences[i].done) fences.delete(i);
  endfunction

  // Pick a free tag of one side, or -1
  function automatic int tag_take(int core, int side, int id);
    for (int n = 0; n < tag_count; n++) begin
      int tag = (tag_next[core][side] + n) % tag_count;
      if (tag_owner[core][side][tag] < 0) begin
        tag_owner[core][side][tag] = id;
        tag_next[core][side] = (tag + 1) % tag_count;
        return tag;
      end
    end
    return -1;
  endfunction

  function automatic int tags_in_use(int core, int side);
    int count = 0;
    for (int t = 0; t < tag_count; t++) if (tag_owner[core][side][t] >= 0) count++;
    return count;
  endfunction

  function automatic int pick_gap(int core);
    if (req_gap_pct[core] == 0 || req_gap_max[core] == 0) return 0;
    if ($urandom_range(99) >= req_gap_pct[core]) return 0;
    return $urandom_range(req_gap_max[core], 1);
  endfunction

  // Queue a request; return its id, or -1 when every tag is in use
  function automatic int req_push(int core, int side, longint unsigned va, int access, int priv,
                                  bit virt);
    core_op_t op;
    req_rec_t rec;
    int id = next_req_id;
    int tag = tag_take(core, side, id);
    if (tag < 0) return -1;
    next_req_id++;
    rec.core = core;
    rec.side = side;
    rec.tag = tag;
    rec.va = va;
    rec.access = access;
    rec.priv = priv;
    rec.virt = virt;
    rec.present_cycle = 0;
    rec.accepted = 1'b0;
    rec.answered = 1'b0;
    reqs[id] = rec;
    op.is_ctx = 1'b0;
    op.id = id;
    op.side = side;
    op.gap = pick_gap(core);
    core_q[core].push_back(op);
    return id;
  endfunction

  // Queue a context update, ordered with the requests around it
  function automatic void ctx_push(int core, ctx_t ctx);
    core_op_t op;
    op.is_ctx = 1'b1;
    op.id = -1;
    op.side = 0;
    op.ctx = ctx;
    op.gap = 0;
    core_q[core].push_back(op);
  endfunction

  // Queue a fence; return its id
  function automatic int fence_push(int core, fence_t fence);
    fence_rec_t rec;
    int id = next_fence_id++;
    rec.core = core;
    rec.fence = fence;
    rec.present_cycle = 0;
    rec.accepted = 1'b0;
    rec.done = 1'b0;
    fences[id] = rec;
    fence_q[core].push_back(id);
    return id;
  endfunction

  function automatic int outstanding_reqs();
    int count = 0;
    foreach (reqs[i]) if (!reqs[i].answered) count++;
    return count;
  endfunction

  function automatic int outstanding_fences();
    int count = 0;
    foreach (fences[i]) if (!fences[i].done) count++;
    return count;
  endfunction

  function automatic ctx_t ctx_make(longint unsigned satp, longint unsigned vsatp,
                                    longint unsigned hgatp);
    ctx_t ctx;
    ctx.satp = satp;
    ctx.vsatp = vsatp;
    ctx.hgatp = hgatp;
    ctx.sum = 1'b0;
    ctx.mxr = 1'b0;
    ctx.vsum = 1'b0;
    ctx.vmxr = 1'b0;
    ctx.madue = 1'b1;
    ctx.mpbmte = 1'b1;
    ctx.hadue = 1'b1;
    ctx.hpbmte = 1'b1;
    return ctx;
  endfunction

  // Percentile of a list of latencies
  function automatic int percentile(int values[$], int pct);
    int sorted[$] = values;
    int index;
    if (sorted.size() == 0) return -1;
    sorted.sort();
    index = (sorted.size() * pct + 99) / 100 - 1;
    if (index < 0) index = 0;
    return sorted[index];
  endfunction

endpackage
