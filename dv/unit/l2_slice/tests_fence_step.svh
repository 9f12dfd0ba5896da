// Single-page fence steps beside new requests

// Fence step as it entered stage 1
typedef struct {
  longint unsigned at;
  bit shared;
  bit request_waiting;
  bit write_cycle;
  bit sweep_waiting;
  bit done_waiting;
  bit done_entered;
  bit fill_ahead;
} step_event_t;

step_event_t step_events[$];

// Record every fence step in the cycle it enters stage 1
// The record only finds the cycle and its neighbours; expected outcomes come from the descriptor.
always @(posedge clk) begin
  if (rst) begin
    step_events.delete();
  end else if (dut.u_pipe.u_issue.sel_fence) begin
    step_event_t e;
    e.at = cycle;
    e.shared = dut.u_pipe.s_req_valid && dut.u_pipe.s_req_ready;
    e.request_waiting = dut.u_pipe.s_req_valid;
    e.write_cycle = dut.u_pipe.write_valid;
    e.sweep_waiting = dut.u_pipe.s_sweep_valid;
    e.done_waiting = dut.u_pipe.s_done_valid;
    e.done_entered = dut.u_pipe.s_done_valid && dut.u_pipe.s_done_ready;
    e.fill_ahead = dut.u_pipe.u_compare.fill_ok;
    step_events.push_back(e);
  end
end

// Slice of a page by the network hash
function automatic int slice_of_va(longint unsigned va);
  longint unsigned vpn = va >> 12;
  return int'((vpn ^ (vpn >> 10) ^ (vpn >> 12)) & 64'h3);
endfunction

// Move a VA onto the page of its 16-page block that hashes to a given slice
function automatic longint unsigned in_slice(longint unsigned va, int slice);
  longint unsigned vpn = (va >> 12) & ((64'h1 << `DZ_VPN_W) - 1);
  longint unsigned low = ((vpn >> 10) ^ (vpn >> 12) ^ slice) & 64'h3;
  return (va & ~64'h3000) | (low << 12);
endfunction

// A fence that the specification lets share stage 1 here: one page of SFENCE.VMA or HFENCE.VVMA
// at an address, in a page that hashes to another slice
function automatic bit side_expected(tfence_t f);
  return !f.fence.addr_all && f.fence.pages <= 1 && f.fence.ftype != FENCE_HGVMA &&
      slice_of_va(f.fence.addr) != SLICE_ID;
endfunction

// Request accepted in a cycle, or -1
function automatic int accepted_at(int first, longint unsigned at);
  for (int id = first; id < next_id; id++) begin
    if (first_accept.exists(id) && first_accept[id] == at) return id;
  end
  return -1;
endfunction

// Judge every step since a fence index against its descriptor
// A side step takes a waiting request unless a fill's write cycle holds the macros or a sweep
// read is due, and every other step enters alone. No step takes a completion.
task automatic judge_steps(int first_fence, string what);
  pass_check(step_events.size() == fences_all.size(), $sformatf(
             "%s: %0d steps entered for %0d fences", what, step_events.size(), fences_all.size()));
  for (int i = first_fence; i < fences_all.size() && i < step_events.size(); i++) begin
    step_event_t e = step_events[i];
    bit side = side_expected(fences_all[i]);
    pass_check(!e.done_entered, $sformatf("%s: fence %0d took a completion into stage 1", what, i));
    if (!side) begin
      pass_check(!e.shared, $sformatf(
                 "%s: fence %0d of slice %0d shared stage 1",
                 what,
                 i,
                 slice_of_va(
                     fences_all[i].fence.addr
                 )
                 ));
    end else if (e.request_waiting && !e.write_cycle && !e.sweep_waiting) begin
      pass_check(e.shared, $sformatf("%s: side step %0d left a waiting request out", what, i));
    end
    if (e.write_cycle)
      pass_check(side && !e.shared, $sformatf("%s: fence %0d entered a fill's write cycle", what, i
                 ));
  end
endtask

// Hits in a covering superpage beside a side step that clears it
// The request that shares the fence's stage-1 cycle is ordered before the fence: it hits the old
// entry, its answer epoch does not count the fence and it leaves no later than the
// acknowledgement. Every request taken after that cycle misses and sees the new mapping.
task automatic test_fence_step_hit();
  longint unsigned root = pt_new_root(PT_SV48);
  ref_ctx_t c = make_ctx(pt_atp(PT_SV48, root, 21), 0, 0);
  int shared_rounds = 0;
  test_name = "fence_step_hit";
  $display("tb_l2_slice: running %s", test_name);
  wait_fences();
  for (int round = 0; round < 6; round++) begin
    longint unsigned va = fresh_va(64'h20_0000) & ~64'h1f_ffff;
    longint unsigned pa_old = fresh_pa(64'h20_0000);
    longint unsigned pa_new = fresh_pa(64'h20_0000);
    longint unsigned leaf = pt_map(PT_SV48, root, va, pa_old, 1, PTE_LEAF_RWX, cycle);
    longint unsigned fence_va = in_slice(va + 64'h4_0000 + round * 64'h1000, 1 + round % 3);
    int fence_index;
    int first;
    int shared_id;
    int id;
    longint unsigned side_at;
    id = send(0, 0, here(va + 64'h5000), ACC_LOAD, PRIV_S, 0, c, 0, 0);
    drain();
    pass_check(reqs_all[id].fill && reqs_all[id].size == SIZE_2M, "superpage filled");

    // Map the superpage anew, then fence one of its pages that another slice owns
    edit_pte(leaf, pt_make_pte(pa_new, PTE_LEAF_RWX));
    first = next_id;
    for (int n = 0; n < 14; n++) begin
      int port;
      int slot;
      free_slot(port, slot);
      void'(send(
          port, slot, here(va + (n + 1) * 64'h1_0000 + 64'h3000), ACC_LOAD, PRIV_S, 0, c, 0, 0
      ));
    end
    wait_cycles(round % 3);
    fence_index = fences_all.size() + fence_q.size();
    fence(FENCE_SFENCE, fence_va, 0, 1, 21, 0, 0, 0);
    wait_fences();
    drain();
    judge_steps(fence_index, "fence_step_hit");
    if (fence_index >= step_events.size()) continue;
    side_at   = step_events[fence_index].at;
    shared_id = accepted_at(first, side_at);
    if (shared_id >= 0) shared_rounds++;

    // Requests before and beside the fence hit the old page, those after it see the new one
    for (int k = first; k < next_id; k++) begin
      longint unsigned offset = (reqs_all[k].req.va >> 12) & 64'h1ff;
      bit early = first_accept[k] <= side_at;
      longint unsigned want = ((early ? pa_old : pa_new) >> 12) + offset;
      pass_check(reqs_all[k].ppn == want, $sformatf(
                 "round %0d request %0d taken %s the side step: ppn %h, expected %h",
                 round,
                 k,
                 early ? "before or beside" : "after",
                 reqs_all[k].ppn,
                 want
                 ));
    end
    if (shared_id >= 0) begin
      pass_check(answer_latency(shared_id) == 2, $sformatf(
                 "request beside the side step hits (latency %0d)", answer_latency(shared_id)));
      pass_check(reqs_all[shared_id].answer_epoch == (fence_index % 32), $sformatf(
                 "answer epoch %0d beside fence %0d counts no fence of its own",
                 reqs_all[shared_id].answer_epoch,
                 fence_index
                 ));
      pass_check(reqs_all[shared_id].answer_cycle <= fences_all[fence_index].ack_cycle,
                 "answer beside the side step leaves no later than the acknowledgement");
    end
  end
  $display("tb_l2_slice: %s: %0d of 6 rounds shared a side step", test_name, shared_rounds);
  pass_check(shared_rounds > 0, $sformatf("%0d of 6 rounds shared a side step", shared_rounds));
endtask

// Misses beside a side step of their own 16-page block, and of another address space
// A miss whose request epoch predates a covering address fence fills nothing, wherever the fence
// entered relative to it. The same miss beside a fence of another ASID fills as usual.
task automatic test_fence_step_miss();
  longint unsigned root = pt_new_root(PT_SV48);
  ref_ctx_t c = make_ctx(pt_atp(PT_SV48, root, 22), 0, 0);
  int shared_rounds = 0;
  int shared_other = 0;
  test_name = "fence_step_miss";
  $display("tb_l2_slice: running %s", test_name);
  wait_fences();
  for (int round = 0; round < 12; round++) begin
    bit covering = round < 6;
    longint unsigned va = fresh_va(64'h1000);
    longint unsigned pa = fresh_pa(64'h1000);
    longint unsigned fence_va = in_slice(va, 1 + round % 3);
    int fence_index;
    int first = next_id;
    int id;
    int again;
    int reads;
    void'(pt_map(PT_SV48, root, va, pa, 0, PTE_LEAF_RWX, cycle));
    fence_index = fences_all.size() + fence_q.size();
    fence(FENCE_SFENCE, fence_va, 0, 1, covering ? 22 : 23, 0, 0, 0);
    wait_cycles(round % 6);
    id = send(3, 1, va, ACC_LOAD, PRIV_S, 0, c, 0, 0);
    wait_fences();
    drain();
    judge_steps(fence_index, "fence_step_miss");
    if (fence_index < step_events.size() && accepted_at(
            first, step_events[fence_index].at
        ) == id) begin
      if (covering) shared_rounds++;
      else shared_other++;
    end
    pass_check(reqs_all[id].ppn == (pa >> 12), "miss answered from its walk");
    pass_check(reqs_all[id].fill == !covering, $sformatf(
               "round %0d: miss beside a %s fence has fill %0d",
               round,
               covering ? "covering" : "foreign",
               reqs_all[id].fill
               ));

    // A refused miss left nothing behind, a filled one hits
    reads = ar_count;
    again = send(3, 2, va, ACC_LOAD, PRIV_S, 0, c, 0, 0);
    drain();
    pass_check(reqs_all[again].fill && reqs_all[again].ppn == (pa >> 12), "lookup after fills");
    pass_check((ar_count == reads) == !covering, $sformatf(
               "round %0d: lookup after the fence %s", round, covering ? "walks" : "hits"));
  end
  $display("tb_l2_slice: %s: misses shared %0d covering and %0d foreign side steps", test_name,
           shared_rounds, shared_other);
  pass_check(
      shared_rounds > 0 && shared_other > 0, $sformatf(
      "misses shared side steps in %0d covering and %0d foreign rounds", shared_rounds, shared_other
      ));
endtask

// Side step at every offset from a walk's leaf read, and what it meets in the pipeline
// A superpage fill that enters stage 1 ahead of a covering side step is cleared by it, and a
// completion waiting in the step's cycle waits. After the acknowledgement the page is walked
// again and gives the new mapping.
task automatic fence_step_offsets(string what, output int fills_ahead, output int done_waits);
  longint unsigned root = pt_new_root(PT_SV48);
  ref_ctx_t c = make_ctx(pt_atp(PT_SV48, root, 24), 0, 0);
  fills_ahead = 0;
  done_waits  = 0;
  wait_fences();
  for (int offset = 0; offset < 24; offset++) begin
    longint unsigned va = fresh_va(64'h20_0000) & ~64'h1f_ffff;
    longint unsigned pa_new = fresh_pa(64'h20_0000);
    longint unsigned leaf = pt_map(
        PT_SV48, root, va, fresh_pa(64'h20_0000), 1, PTE_LEAF_RWX, cycle
    );
    int fence_index;
    int guard = 0;
    int second;
    void'(send(14, 0, here(va + 64'h6000), ACC_LOAD, PRIV_S, 0, c, 0, 0));
    while (!(arvalid && arready && araddr == leaf) && guard < 1000) begin
      @(posedge clk);
      guard++;
    end
    wait_cycles(offset);
    edit_pte(leaf, pt_make_pte(pa_new, PTE_LEAF_RWX));
    fence_index = fences_all.size() + fence_q.size();
    fence(FENCE_SFENCE, in_slice(va + 64'h9000, 2), 0, 1, 24, 0, 0, 0);
    wait_fences();
    drain();
    judge_steps(fence_index, what);
    if (fence_index < step_events.size()) begin
      if (step_events[fence_index].fill_ahead) fills_ahead++;
      if (step_events[fence_index].done_waiting) done_waits++;
    end
    second = send(15, 0, here(va + 64'h1_2000), ACC_LOAD, PRIV_S, 0, c, 0, 0);
    drain();
    pass_check(reqs_all[second].ppn == (pa_new >> 12) + ((here(va + 64'h1_2000) >> 12) & 64'h1ff),
               $sformatf("%s offset %0d: lookup after the side step sees the new page", what, offset
               ));
  end
endtask

task automatic test_fence_step_fill_ahead();
  int fills_ahead;
  int done_waits;
  test_name = "fence_step_fill_ahead";
  $display("tb_l2_slice: running %s", test_name);
  fence_step_offsets(test_name, fills_ahead, done_waits);
  $display("tb_l2_slice: %s: %0d side steps entered behind a fill", test_name, fills_ahead);
  pass_check(fills_ahead > 0, $sformatf("%0d side steps entered behind a fill", fills_ahead));
endtask

task automatic test_fence_step_completion();
  int fills_ahead;
  int done_waits;
  test_name = "fence_step_completion";
  $display("tb_l2_slice: running %s", test_name);
  axi_cfg[SLICE_ID].r_latency_min = 3;
  axi_cfg[SLICE_ID].r_latency_max = 9;
  fence_step_offsets(test_name, fills_ahead, done_waits);
  settle_memory();
  $display("tb_l2_slice: %s: %0d side steps met a waiting completion", test_name, done_waits);
  pass_check(done_waits > 0, $sformatf("%0d side steps met a waiting completion", done_waits));
endtask

// Side step in a 4 KiB fill's write cycle
// The fence is of another ASID, so the fill stays and is hit afterwards.
task automatic test_fence_step_write_cycle();
  longint unsigned root = pt_new_root(PT_SV48);
  ref_ctx_t c = make_ctx(pt_atp(PT_SV48, root, 25), 0, 0);
  int in_write = 0;
  test_name = "fence_step_write_cycle";
  $display("tb_l2_slice: running %s", test_name);
  wait_fences();
  for (int offset = 0; offset < 24; offset++) begin
    longint unsigned va = fresh_va(64'h1000);
    longint unsigned pa = fresh_pa(64'h1000);
    longint unsigned leaf = pt_map(PT_SV48, root, va, pa, 0, PTE_LEAF_RWX, cycle);
    int fence_index;
    int guard = 0;
    int again;
    int reads;
    void'(send(13, 0, va, ACC_LOAD, PRIV_S, 0, c, 0, 0));
    while (!(arvalid && arready && araddr == leaf) && guard < 1000) begin
      @(posedge clk);
      guard++;
    end
    wait_cycles(offset);
    fence_index = fences_all.size() + fence_q.size();
    fence(FENCE_SFENCE, in_slice(va, 3), 0, 1, 26, 0, 0, 0);
    wait_fences();
    drain();
    judge_steps(fence_index, test_name);
    if (fence_index < step_events.size() && step_events[fence_index].write_cycle) in_write++;
    reads = ar_count;
    again = send(13, 1, va, ACC_LOAD, PRIV_S, 0, c, 0, 0);
    drain();
    pass_check(ar_count == reads && reqs_all[again].ppn == (pa >> 12), $sformatf(
               "offset %0d: fill kept past a foreign side step", offset));
  end
  $display("tb_l2_slice: %s: %0d side steps entered a write cycle", test_name, in_write);
  pass_check(in_write > 0, $sformatf("%0d side steps entered a write cycle", in_write));
endtask

// Steps that keep stage 1 alone while requests wait: the owning slice's page, ranges, a sweep
// and a flush, beside side steps of the same stream
task automatic test_fence_step_alone();
  longint unsigned root = pt_new_root(PT_SV48);
  ref_ctx_t c = make_ctx(pt_atp(PT_SV48, root, 27), 0, 0);
  longint unsigned hot[$];
  int first_fence;
  int held_own = 0;
  test_name = "fence_step_alone";
  $display("tb_l2_slice: running %s", test_name);
  for (int i = 0; i < 4; i++) begin
    longint unsigned va = fresh_va(64'h1000);
    void'(pt_map(PT_SV48, root, va, fresh_pa(64'h1000), 0, PTE_LEAF_RWX, cycle));
    hot.push_back(va);
    void'(send(i, 0, va, ACC_LOAD, PRIV_S, 0, c, 0, 0));
  end
  drain();
  wait_fences();
  first_fence = fences_all.size();
  for (int round = 0; round < 24; round++) begin
    longint unsigned page = fresh_va(64'h1000);
    for (int n = 0; n < 8; n++) begin
      int port;
      int slot;
      free_slot(port, slot);
      void'(send(port, slot, hot[n%4], ACC_LOAD, PRIV_S, 0, c, 0, 0));
    end
    wait_cycles(2);
    case (round % 6)
      0: fence(FENCE_SFENCE, page, 0, 1, 28, 0, 0, 0);
      1: fence(FENCE_SFENCE, in_slice(page, 1), 0, 1, 28, 0, 0, 0);
      2: fence(FENCE_SFENCE, in_slice(page, 2), 0, 2, 28, 0, 0, 0);
      3: fence(FENCE_HVVMA, in_slice(page, 3), 0, 1, 28, 0, 3, 0);
      4: fence(FENCE_SFENCE, in_slice(page, 1), 0, 16, 28, 1, 0, 0);
      default: fence(FENCE_SFENCE, page, 0, 1, 28, 0, 0, 0);
    endcase
    wait_fences();
    drain();
  end

  // A sweep and a full flush last, because they clear the hot pages
  for (int n = 0; n < 8; n++) void'(send(8 + n, 3, hot[n%4], ACC_LOAD, PRIV_S, 0, c, 0, 0));
  wait_cycles(2);
  fence(FENCE_SFENCE, 0, 1, 0, 28, 0, 0, 0);
  fence(FENCE_SFENCE, in_slice(hot[0], 1), 0, 1, 28, 0, 0, 0);
  fence(FENCE_SFENCE, 0, 1, 0, 0, 1, 0, 0);
  wait_fences();
  drain();
  judge_steps(first_fence, test_name);
  for (int i = first_fence; i < fences_all.size() && i < step_events.size(); i++) begin
    if (slice_of_va(
            fences_all[i].fence.addr
        ) == SLICE_ID && fences_all[i].fence.pages == 1 && !fences_all[i].fence.addr_all &&
            step_events[i].request_waiting)
      held_own++;
  end
  $display("tb_l2_slice: %s: %0d own-page steps held a request back", test_name, held_own);
  pass_check(held_own > 0, $sformatf("%0d own-page steps held a waiting request back", held_own));
endtask

// Guest page whose VS-stage leaf is 2 MiB over 4 KiB G-stage pages, so its L2 way is splintered
task automatic splinter_guest(longint unsigned vsroot, longint unsigned groot,
                              output longint unsigned va, output longint unsigned gleaf);
  longint unsigned gpa = pt_alloc_guest(64'h20_0000, 64'h20_0000);
  va = fresh_va(64'h20_0000) & ~64'h1f_ffff;
  void'(pt_map_guest(PT_SV39, vsroot, PT_SV39X4, groot, va, gpa, 1, PTE_LEAF_URWX, cycle));
  va = here(va + 64'h3_0000);
  gleaf =
      pt_map(PT_SV39X4, groot, gpa + (va & 64'h1f_f000), fresh_pa(64'h1000), 0, PTE_GSTAGE, cycle);
endtask

// A lookup that fails parity beside an HFENCE.VVMA side step
// Both operations clear valid bits in one stage-2 cycle: the lookup its failing way, the step
// every splintered way. Both clears must hold and the parity event counts the lookup's way alone.
task automatic test_fence_step_parity_shared();
  longint unsigned groot = pt_new_root(PT_SV39X4);
  longint unsigned vsroot = pt_new_guest_root(PT_SV39X4, groot, cycle);
  longint unsigned root = pt_new_root(PT_SV48);
  ref_ctx_t cv = make_ctx(0, pt_atp(PT_SV39, vsroot, 9), pt_atp(PT_SV39X4, groot, 5));
  ref_ctx_t c = make_ctx(pt_atp(PT_SV48, root, 29), 0, 0);
  int shared_rounds = 0;
  test_name = "fence_step_parity_shared";
  $display("tb_l2_slice: running %s", test_name);
  wait_fences();
  for (int round = 0; round < 8; round++) begin
    longint unsigned va_x;
    longint unsigned gleaf;
    longint unsigned va_r = fresh_va(64'h1000);
    longint unsigned fence_va;
    ref_fence_t f;
    int fence_index;
    int first;
    int id_r;
    int events;
    int ways;
    bit walked;
    int id;
    splinter_guest(vsroot, groot, va_x, gleaf);
    fence_va = in_slice(va_x + 64'h5_0000, 1 + round % 3);
    f = make_fence(FENCE_HVVMA, fence_va, 1, 9, 1'b0, 5);
    void'(pt_map(PT_SV48, root, va_r, fresh_pa(64'h1000), 0, PTE_LEAF_RWX, cycle));
    void'(send(7, 0, va_x, ACC_LOAD, PRIV_U, 1, cv, 0, 0));
    void'(send(7, 1, va_r, ACC_LOAD, PRIV_S, 0, c, 0, 0));
    drain();
    break_way(set_of_va(va_r), va_r);

    // Send the fence and the broken lookup a few cycles apart
    events = parity_count;
    ways = parity_way_count;
    first = next_id;
    fence_index = fences_all.size() + fence_q.size();
    fence(FENCE_HVVMA, fence_va, 0, 1, 9, 0, 5, 0);
    wait_cycles(round % 4);
    id_r = send(7, 2, va_r, ACC_LOAD, PRIV_S, 0, c, 0, 0);
    wait_fences();
    drain();
    judge_steps(fence_index, test_name);
    if (fence_index < step_events.size() && accepted_at(first, step_events[fence_index].at) == id_r)
      shared_rounds++;
    pass_check(parity_count == events + 1 && parity_way_count == ways + 1, $sformatf(
               "round %0d: one parity event of one way (%0d events, %0d ways)",
               round,
               parity_count - events,
               parity_way_count - ways
               ));

    // The splintered way is gone and the failing way was replaced by the lookup's walk
    pass_check(model_covers(f, va_x, 1, PRIV_U, cv), "fence covers the splintered page");
    lookup_walks(7, 3, va_x, 1, PRIV_U, cv, 0, walked, id);
    pass_check(walked, $sformatf("round %0d: splintered way cleared by the side step", round));
    ways = parity_way_count;
    lookup_walks(7, 3, va_r, 0, PRIV_S, c, 0, walked, id);
    pass_check(!walked && parity_way_count == ways, $sformatf(
               "round %0d: refilled way hits without a parity error", round));
  end
  $display("tb_l2_slice: %s: %0d rounds shared the side step with the broken lookup", test_name,
           shared_rounds);
  pass_check(shared_rounds > 0, $sformatf("%0d rounds shared the side step", shared_rounds));
endtask

// HFENCE.VVMA side step at every offset from a splintered fill's last read
// The fill either enters ahead of the step and is cleared by its splinter clear, the write cycle
// included, or is refused by the fence. A lookup after the acknowledgement walks again.
task automatic test_fence_step_vvma_offsets();
  longint unsigned groot = pt_new_root(PT_SV39X4);
  longint unsigned vsroot = pt_new_guest_root(PT_SV39X4, groot, cycle);
  ref_ctx_t cv = make_ctx(0, pt_atp(PT_SV39, vsroot, 9), pt_atp(PT_SV39X4, groot, 6));
  int in_write = 0;
  int fills_ahead = 0;
  test_name = "fence_step_vvma_offsets";
  $display("tb_l2_slice: running %s", test_name);
  wait_fences();
  for (int offset = 0; offset < 24; offset++) begin
    longint unsigned va_x;
    longint unsigned gleaf;
    longint unsigned fence_va;
    int fence_index;
    int guard = 0;
    bit walked;
    int id;
    splinter_guest(vsroot, groot, va_x, gleaf);
    fence_va = in_slice(va_x + 64'h9_0000, 2);
    void'(send(6, 0, va_x, ACC_LOAD, PRIV_U, 1, cv, 0, 0));
    while (!(arvalid && arready && araddr == gleaf) && guard < 1000) begin
      @(posedge clk);
      guard++;
    end
    wait_cycles(offset);
    fence_index = fences_all.size() + fence_q.size();
    fence(FENCE_HVVMA, fence_va, 0, 1, 9, 0, 6, 0);
    wait_fences();
    drain();
    judge_steps(fence_index, test_name);
    if (fence_index < step_events.size()) begin
      if (step_events[fence_index].write_cycle) in_write++;
      if (step_events[fence_index].fill_ahead) fills_ahead++;
    end
    lookup_walks(6, 1, va_x, 1, PRIV_U, cv, 0, walked, id);
    pass_check(walked, $sformatf("offset %0d: splintered page walks after the side step", offset));
  end
  $display("tb_l2_slice: %s: %0d side steps behind the fill, %0d in its write cycle", test_name,
           fills_ahead, in_write);
  pass_check(fills_ahead > 0 && in_write > 0, $sformatf(
             "side steps met the splintered fill (%0d behind it, %0d in its write cycle)",
             fills_ahead,
             in_write
             ));
endtask

task automatic run_fence_step_tests(string only);
  bit all = only == "" || only == "fence_step";
  if (all || only == "fence_step_hit") test_fence_step_hit();
  if (all || only == "fence_step_miss") test_fence_step_miss();
  if (all || only == "fence_step_fill_ahead") test_fence_step_fill_ahead();
  if (all || only == "fence_step_completion") test_fence_step_completion();
  if (all || only == "fence_step_write_cycle") test_fence_step_write_cycle();
  if (all || only == "fence_step_parity_shared") test_fence_step_parity_shared();
  if (all || only == "fence_step_vvma_offsets") test_fence_step_vvma_offsets();
  if (all || only == "fence_step_alone") test_fence_step_alone();
endtask
