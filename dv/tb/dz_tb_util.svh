// Testbench helper tasks, included in tb_top

// Wait on falling edges, so stimulus never races the rising edge
task automatic tick(int n = 1);
  repeat (n) @(negedge clk);
endtask

// Hold reset for some cycles; in-flight work is forgotten
task automatic reset_block(int cycles);
  tick();
  rst_cmd = 1'b1;
  tick(cycles);
  bfm_flush();
  rst_cmd = 1'b0;
  tick();
endtask

function automatic string rsp_string(int id);
  req_rec_t r;
  if (!reqs.exists(id)) return "no record";
  r = reqs[id];
  if (!r.answered) return "no response";
  return $sformatf(
      "fault %0d ppn %h size %0d pbmt %0d gpa %h implicit %0d",
      r.fault,
      r.ppn,
      r.size,
      r.pbmt,
      r.gpa,
      r.implicit
  );
endfunction

// Queue a request, waiting for a free tag
task automatic issue(int core, int side, longint unsigned va, int access, int priv, bit virt,
                     output int id);
  id = req_push(core, side, va, access, priv, virt);
  while (id < 0) begin
    tick();
    id = req_push(core, side, va, access, priv, virt);
  end
endtask

task automatic wait_req(int id, int limit = 50000);
  int waited = 0;
  while (reqs.exists(
      id
  ) && !reqs[id].answered && waited < limit) begin
    tick();
    waited++;
  end
  if (!reqs.exists(id) || !reqs[id].answered)
    check(1'b0, $sformatf(
          "request %0d (va %h) answered within %0d cycles",
          id,
          reqs.exists(
              id
          ) ? reqs[id].va : 0,
          limit
          ));
endtask

// Issue one request and wait for its response
task automatic translate(int core, int side, longint unsigned va, int access, int priv, bit virt,
                         output int id);
  issue(core, side, va, access, priv, virt, id);
  wait_req(id);
endtask

// Wait until a core has sent everything queued
task automatic drain_queue(int core);
  while (core_q[core].size() > 0) tick();
  tick(2);
endtask

task automatic set_ctx(int core, ctx_t ctx);
  ctx_push(core, ctx);
  drain_queue(core);
endtask

// Wait until every request and fence is answered
task automatic wait_idle(int limit = 100000);
  int waited = 0;
  while ((outstanding_reqs() > 0 || outstanding_fences() > 0) && waited < limit) begin
    tick();
    waited++;
  end
  if (outstanding_reqs() > 0 || outstanding_fences() > 0)
    check(1'b0, $sformatf(
          "%0d requests and %0d fences still outstanding after %0d cycles",
          outstanding_reqs(),
          outstanding_fences(),
          limit
          ));
endtask

// Fences
function automatic fence_t fence_make(int ftype, longint unsigned addr, bit addr_all, int pages,
                                      int asid, bit asid_all, int vmid, bit vmid_all);
  fence_t fence;
  fence.ftype = ftype;
  fence.addr = addr;
  fence.addr_all = addr_all;
  fence.pages = pages;
  fence.asid = asid;
  fence.asid_all = asid_all;
  fence.vmid = vmid;
  fence.vmid_all = vmid_all;
  return fence;
endfunction

task automatic wait_fence(int id, int limit = 20000);
  int waited = 0;
  while (fences.exists(
      id
  ) && !fences[id].done && waited < limit) begin
    tick();
    waited++;
  end
  if (fences.exists(id) && !fences[id].done)
    $display(
        "[%0d] fence %0d of core %0d: accepted %0d, drain requests seen by core 0: %0d",
        cycle,
        id,
        fences[id].core,
        fences[id].accepted,
        drain_req_log[0].size()
    );
  check(fences.exists(id) && fences[id].done, $sformatf(
        "fence %0d done within %0d cycles", id, limit));
endtask

task automatic do_fence(int core, fence_t fence, output int id);
  id = fence_push(core, fence);
  wait_fence(id);
endtask

function automatic longint unsigned fence_latency(int id);
  return fences[id].done_cycle - fences[id].accept_cycle;
endfunction

// Expected results written out by the test from its own page tables
function automatic void expect_ok(int id, longint unsigned pa, int size, int pbmt, string what);
  req_rec_t r = reqs[id];
  check(
      r.answered && r.fault == `DZ_FAULT_NONE && r.ppn == (pa >> 12) && r.size == size &&
              r.pbmt == pbmt && r.gpa == 0 && !r.implicit,
      $sformatf(
      "%s: expected ppn %h size %0d pbmt %0d, seen %s", what, pa >> 12, size, pbmt, rsp_string(id)
      ));
endfunction

// Identity answer: the page size is not checked
function automatic void expect_identity(int id, string what);
  req_rec_t r = reqs[id];
  check(
      r.answered && r.fault == `DZ_FAULT_NONE && r.ppn == ((r.va >> 12) & ((64'h1 << 44) - 1))
              && r.pbmt == 0,
      $sformatf("%s: expected identity ppn %h, seen %s", what, r.va >> 12, rsp_string(id)));
endfunction

function automatic void expect_fault(int id, int kind, longint unsigned gpa, bit implicit,
                                     string what);
  req_rec_t r = reqs[id];
  longint unsigned gpa_expected = (kind == `DZ_FAULT_GUEST) ? gpa : 0;
  bit implicit_expected = (kind == `DZ_FAULT_GUEST) ? implicit : 1'b0;
  check(
      r.answered && r.fault == kind && r.ppn == 0 && r.size == 0 && r.pbmt == 0 &&
              r.gpa == gpa_expected && r.implicit == implicit_expected,
      $sformatf(
      "%s: expected fault %0d gpa %h implicit %0d, seen %s",
      what,
      kind,
      gpa_expected,
      implicit_expected,
      rsp_string(
          id
      )
      ));
endfunction

// Expected result from the reference model, at the acceptance cycle
function automatic ref_rsp_t model_result(int id);
  req_rec_t   r = reqs[id];
  ref_req_t   req;
  ref_ctx_t   ctx;
  ref_build_t build;
  ref_trace   trace = new;
  req.va = r.va;
  req.access = r.access;
  req.priv = r.priv;
  req.virt = r.virt;
  ctx.satp = r.ctx.satp;
  ctx.vsatp = r.ctx.vsatp;
  ctx.hgatp = r.ctx.hgatp;
  ctx.sum = r.ctx.sum;
  ctx.mxr = r.ctx.mxr;
  ctx.vsum = r.ctx.vsum;
  ctx.vmxr = r.ctx.vmxr;
  ctx.madue = r.ctx.madue;
  ctx.mpbmte = r.ctx.mpbmte;
  ctx.hadue = r.ctx.hadue;
  ctx.hpbmte = r.ctx.hpbmte;
  build.hyp_en = HYP_EN != 0;
  build.svadu_en = SVADU_EN != 0;
  build.svnapot_en = SVNAPOT_EN != 0;
  return ref_translate(req, ctx, build, r.accept_cycle, trace);
endfunction

function automatic void expect_model(int id, string what);
  req_rec_t r = reqs[id];
  ref_rsp_t want = model_result(id);
  check(
      r.answered && r.fault == want.fault && r.ppn == want.ppn && r.size == want.size &&
              r.pbmt == want.pbmt && r.gpa == want.gpa && r.implicit == want.implicit,
      $sformatf("%s: model says %s, seen %s", what, rsp_string_ref(want), rsp_string(id)));
endfunction

function automatic string rsp_string_ref(ref_rsp_t want);
  return $sformatf(
      "fault %0d ppn %h size %0d pbmt %0d gpa %h implicit %0d",
      want.fault,
      want.ppn,
      want.size,
      want.pbmt,
      want.gpa,
      want.implicit
  );
endfunction

// Latency of an answered request from its acceptance
function automatic int latency(int id);
  return int'(reqs[id].rsp_cycle - reqs[id].accept_cycle);
endfunction

// Latency from the first cycle the request was presented, which counts its wait for ready
function automatic int present_latency(int id);
  return int'(reqs[id].rsp_cycle - reqs[id].present_cycle);
endfunction

// Cycles a request waited for ready
function automatic int accept_wait(int id);
  return int'(reqs[id].accept_cycle - reqs[id].present_cycle);
endfunction

// Print a set of answered requests' latency from presentation beside that from acceptance
function automatic void latency_compare(string name, int ids[$]);
  int from_present [$];
  int from_accept  [$];
  int waited = 0;
  int wait_max = 0;
  foreach (ids[i]) begin
    from_present.push_back(present_latency(ids[i]));
    from_accept.push_back(latency(ids[i]));
    if (accept_wait(ids[i]) > 0) waited++;
    if (accept_wait(ids[i]) > wait_max) wait_max = accept_wait(ids[i]);
  end
  $display(
      "[%0d] latency_compare: %s: %0d requests, from presentation median %0d p99 %0d max %0d, from acceptance median %0d p99 %0d max %0d, %0d waited for acceptance, longest wait %0d cycles",
      cycle, name, ids.size(), percentile(from_present, 50), percentile(from_present, 99),
      percentile(from_present, 100), percentile(from_accept, 50), percentile(from_accept, 99),
      percentile(from_accept, 100), waited, wait_max);
endfunction

// Slice that serves a 4 KiB page
function automatic int slice_of(longint unsigned va);
  longint unsigned vpn = va >> 12;
  int hash = int'((vpn ^ (vpn >> 10) ^ (vpn >> 12)) & 3);
  if (NUM_SLICES == 4) return hash;
  if (NUM_SLICES == 2) return hash & 1;
  return 0;
endfunction

// Close the test
task automatic finish_test();
  wait_idle();
  tick(20);
  check_scoreboard();
  $display("tb_top %s: %0d passed, %0d failed", test_name, checks_passed, checks_failed);
  if (checks_failed != 0) $fatal(1, "tb_top %s failed", test_name);
  $finish;
endtask

task automatic check_scoreboard();
  int failures = u_scoreboard.final_report();
  check(failures == 0, $sformatf("scoreboard reports %0d failures", failures));
endtask

// Translate and compare with a mapping the test made
task automatic check_map(int core, int side, longint unsigned va, int access, int priv, bit virt,
                         longint unsigned pa, int size, int pbmt, string what);
  int id;
  translate(core, side, va, access, priv, virt, id);
  expect_ok(id, pa, size, pbmt, what);
endtask

task automatic check_fault(int core, int side, longint unsigned va, int access, int priv, bit virt,
                           int kind, longint unsigned gpa, bit implicit, string what);
  int id;
  translate(core, side, va, access, priv, virt, id);
  expect_fault(id, kind, gpa, implicit, what);
endtask

// A guest: VS-stage tables in guest memory behind G-stage tables
typedef struct {
  pt_mode_e vsmode;
  pt_mode_e gmode;
  longint unsigned vsroot;
  longint unsigned groot;
  int asid;
  int vmid;
} guest_t;

function automatic guest_t guest_new(pt_mode_e vsmode, pt_mode_e gmode, int asid, int vmid);
  guest_t g;
  g.vsmode = vsmode;
  g.gmode  = gmode;
  g.asid   = asid;
  g.vmid   = vmid;
  g.groot  = pt_new_root(gmode);
  g.vsroot = pt_new_guest_root(gmode, g.groot, cycle);
  return g;
endfunction

function automatic ctx_t guest_ctx(guest_t g);
  return ctx_make(0, pt_atp(g.vsmode, g.vsroot, g.asid), pt_atp(g.gmode, g.groot, g.vmid));
endfunction

// Map va to gpa at the VS stage and gpa to pa at the G stage; return the VS leaf PTE's GPA
function automatic longint unsigned guest_map(
    guest_t g, longint unsigned va, longint unsigned gpa, int vs_level, longint unsigned vs_bits,
    longint unsigned pa, int g_level, longint unsigned g_bits);
  void'(pt_map(g.gmode, g.groot, gpa, pa, g_level, g_bits, cycle));
  return pt_map_guest(g.vsmode, g.vsroot, g.gmode, g.groot, va, gpa, vs_level, vs_bits, cycle);
endfunction

function automatic longint unsigned level_span(int level);
  return 64'h1 << (12 + 9 * level);
endfunction

function automatic int level_size(int level);
  case (level)
    0: return `DZ_SIZE_4K;
    1: return `DZ_SIZE_2M;
    2: return `DZ_SIZE_1G;
    3: return `DZ_SIZE_512G;
    default: return `DZ_SIZE_256T;
  endcase
endfunction

// Read a register and compare
task automatic apb_expect(logic [11:0] addr, logic [31:0] value, logic [31:0] mask,
                          bit error_expected, string what);
  logic [31:0] data;
  bit error;
  u_apb.read(addr, data, error);
  check((data & mask) == (value & mask) && error == error_expected, $sformatf(
        "%s: register %h expected %h (mask %h) error %0d, seen %h error %0d",
        what,
        addr,
        value,
        mask,
        error_expected,
        data,
        error
        ));
endtask

task automatic apb_counter(int index, output longint unsigned value);
  logic [31:0] low;
  logic [31:0] high;
  logic [31:0] high_again;
  bit error;
  u_apb.read(12'(`DZ_REG_COUNTER_BASE + 8 * index + 4), high, error);
  u_apb.read(12'(`DZ_REG_COUNTER_BASE + 8 * index), low, error);
  u_apb.read(12'(`DZ_REG_COUNTER_BASE + 8 * index + 4), high_again, error);
  if (high_again != high) u_apb.read(12'(`DZ_REG_COUNTER_BASE + 8 * index), low, error);
  value = {high_again, low};
endtask
