// AXI errors on A/D updates, included in tb_top

// Collect the logged transactions of one word on every slice, in order of acceptance per slice
function automatic void ad_error_log_of(longint unsigned addr, bit atomic, ref axi_rec_t found[$]);
  found.delete();
  for (int s = 0; s < NUM_SLICES; s++)
    foreach (axi_log[s][i])
      if (axi_log[s][i].addr == (addr & ~64'h7) && axi_log[s][i].atomic == atomic)
        found.push_back(axi_log[s][i]);
endfunction

function automatic void ad_error_log_clear();
  for (int s = 0; s < NUM_SLICES; s++) axi_log[s].delete();
endfunction

// Check that a word's AtomicCompares got the error on the chosen channel and its reads did not
function automatic void ad_error_check_log(longint unsigned addr, int resp, bit on_r, int compares,
                                           string what);
  axi_rec_t atomics[$];
  axi_rec_t reads[$];
  int bad = 0;
  ad_error_log_of(addr, 1'b1, atomics);
  ad_error_log_of(addr, 1'b0, reads);
  foreach (atomics[i])
    if (atomics[i].resp != (on_r ? resp : 0) || atomics[i].b_resp != (on_r ? 0 : resp)) bad++;
  foreach (reads[i]) if (reads[i].resp != 0) bad++;
  check(atomics.size() == compares && bad == 0, $sformatf(
        "%s: %0d AtomicCompares expected with %s %0d alone, seen %0d, %0d responses otherwise",
        what,
        compares,
        on_r ? "RRESP" : "BRESP",
        resp,
        atomics.size(),
        bad
        ));
endfunction

// One store or load whose A/D update gets an error on its AtomicCompare alone
task automatic ad_error_case(string what, int access, bit virt, longint unsigned va,
                             longint unsigned compare_word, int resp, bit on_r);
  int id;
  int priv = virt ? PRIV_U : PRIV_S;
  $display("[%0d] ad_compare_error: %s", cycle, what);
  mem_set_compare_error(compare_word, resp, on_r);
  ad_error_log_clear();
  axi_log_on = 1'b1;
  translate(0, SIDE_D, va + 64'h18, access, priv, virt, id);
  expect_fault(id, `DZ_FAULT_ACCESS, 0, 0, what);
  expect_model(id, {what, " (model)"});

  // Nothing was cached, so the same access walks and fails again
  translate(0, SIDE_D, va + 64'h20, access, priv, virt, id);
  expect_fault(id, `DZ_FAULT_ACCESS, 0, 0, {what, ", again"});
  expect_model(id, {what, ", again (model)"});
  wait_idle();
  axi_log_on = 1'b0;
  ad_error_check_log(compare_word, resp, on_r, 2, what);
  mem_set_compare_error(compare_word, MEM_RESP_OKAY);
endtask

// Stores and loads whose AtomicCompare alone gets SLVERR or DECERR
task automatic test_ad_compare_error();
  longint unsigned root = pt_new_root(PT_SV48);
  longint unsigned va = 64'h0000_0000_7800_0000;
  longint unsigned pte_addr;
  longint unsigned pte;
  int resps[3] = '{MEM_RESP_SLVERR, MEM_RESP_DECERR, MEM_RESP_SLVERR};
  bit on_r[3] = '{1'b0, 1'b0, 1'b1};
  int id;
  set_ctx(0, ctx_make(pt_atp(PT_SV48, root, corner_id()), 0, 0));
  if (SVADU_EN == 0) begin
    $display("[%0d] ad_compare_error: no Svadu, a store with D clear must fault", cycle);
    pte_addr = pt_map(PT_SV48, root, va, 64'h3_7800_0000, 0, PTE_V | PTE_R | PTE_W | PTE_A, cycle);
    mem_set_compare_error(pte_addr, MEM_RESP_SLVERR);
    check_fault(0, SIDE_D, va, ACC_STORE, PRIV_S, 0, `DZ_FAULT_PAGE, 0, 0,
                "store with D clear without Svadu");
    mem_set_compare_error(pte_addr, MEM_RESP_OKAY);
    return;
  end

  // Single stage: D update of a store, on BRESP and on RRESP
  for (int k = 0; k < 3; k++) begin
    longint unsigned page_va = va + 64'h1000 * k;
    longint unsigned pa = 64'h3_7800_0000 + 64'h1000 * k;
    string what = $sformatf(
        "V=0 store, D update gets %s on %s",
        resps[k] == MEM_RESP_SLVERR ? "SLVERR" : "DECERR",
        on_r[k] ? "RRESP" : "BRESP"
    );
    pte_addr = pt_map(PT_SV48, root, page_va, pa, 0, PTE_V | PTE_R | PTE_W | PTE_A, cycle);
    ad_error_case(what, ACC_STORE, 0, page_va, pte_addr, resps[k], on_r[k]);
    pte = mem_read(pte_addr);
    check((pte & PTE_D) == 0, $sformatf("%s: D still clear after the failed compares, PTE %h", what,
                                        pte));

    // A load needs no update, then a store over the load's entry must update D again
    check_map(0, SIDE_D, page_va + 64'h28, ACC_LOAD, PRIV_S, 0, pa, `DZ_SIZE_4K, 0,
              {what, ": load without an update"});
    mem_set_compare_error(pte_addr, resps[k], on_r[k]);
    check_fault(0, SIDE_D, page_va + 64'h30, ACC_STORE, PRIV_S, 0, `DZ_FAULT_ACCESS, 0, 0,
                {what, ": store after the load"});
    mem_set_compare_error(pte_addr, MEM_RESP_OKAY);

    // Without the error the store sets D
    translate(0, SIDE_D, page_va + 64'h38, ACC_STORE, PRIV_S, 0, id);
    expect_ok(id, pa, `DZ_SIZE_4K, 0, {what, ": store after the error is removed"});
    expect_model(id, {what, ": store after the error is removed (model)"});
    pte = mem_read(pte_addr);
    check((pte & PTE_D) != 0, $sformatf("%s: store sets D once the error is removed, PTE %h", what,
                                        pte));
  end

  // Single stage: A update of a load
  pte_addr = pt_map(PT_SV48, root, va + 64'h4000, 64'h3_7800_4000, 0, PTE_V | PTE_R | PTE_W, cycle);
  ad_error_case("V=0 load, A update gets DECERR on BRESP", ACC_LOAD, 0, va + 64'h4000, pte_addr,
                MEM_RESP_DECERR, 1'b0);
  check_map(0, SIDE_D, va + 64'h4008, ACC_LOAD, PRIV_S, 0, 64'h3_7800_4000, `DZ_SIZE_4K, 0,
            "V=0 load after the A update error is removed");
  if (HYP_EN == 0) return;
  ad_error_guest();
  ad_error_g_read_for_update(1'b0);
  ad_error_g_read_for_update(1'b1);
endtask

// Two-stage walks: the VS-stage D update, the G-stage D update of the VS leaf's page and of the data
task automatic ad_error_guest();
  longint unsigned va = 64'h0000_0000_7900_0000;
  longint unsigned gpa = 64'h0000_0001_7900_0000;
  longint unsigned pa = 64'h0000_0007_7900_0000;
  longint unsigned bits_vs = PTE_V | PTE_R | PTE_W | PTE_U | PTE_A;
  longint unsigned bits_g_no_d = PTE_GSTAGE & ~PTE_D;
  int id;
  for (int k = 0; k < 3; k++) begin
    guest_t g = guest_new(PT_SV48, PT_SV48X4, corner_id(), corner_id());
    longint unsigned leaf_gpa;
    longint unsigned compare_word;
    string what;
    case (k)
      0: begin
        what = "V=1 store, VS-stage D update gets SLVERR on BRESP";
        leaf_gpa = guest_map(g, va, gpa, 0, bits_vs, pa, 0, PTE_GSTAGE);
        compare_word = pt_gpa_to_pa(g.gmode, g.groot, leaf_gpa);
      end
      1: begin
        what = "V=1 store, G-stage D update of the VS leaf's page gets DECERR on BRESP";
        leaf_gpa = guest_map(g, va, gpa, 0, bits_vs, pa, 0, PTE_GSTAGE);
        compare_word = pt_find(g.gmode, g.groot, leaf_gpa, 0);
        mem_write(compare_word, mem_read(compare_word) & ~PTE_D, cycle);
      end
      default: begin
        what = "V=1 store, G-stage D update of the data page gets SLVERR on BRESP";
        leaf_gpa = guest_map(g, va, gpa, 0, bits_vs | PTE_D, pa, 0, bits_g_no_d);
        compare_word = pt_find(g.gmode, g.groot, gpa, 0);
      end
    endcase
    set_ctx(0, guest_ctx(g));
    ad_error_case(what, ACC_STORE, 1, va, compare_word, k == 1 ? MEM_RESP_DECERR : MEM_RESP_SLVERR,
                  1'b0);
    translate(0, SIDE_D, va + 64'h40, ACC_STORE, PRIV_U, 1, id);
    expect_ok(id, pa, `DZ_SIZE_4K, 0, {what, ": store after the error is removed"});
    expect_model(id, {what, ": store after the error is removed (model)"});
  end
endtask

// The G-stage read that a VS-stage update makes of its PTE's page fails
// The G leaf of the page that holds the VS leaf gets its error when the VS leaf is read, so only
// the G-stage translation made for the update can meet it.
task automatic ad_error_g_read_for_update(bit g_dirty_clear);
  guest_t g = guest_new(PT_SV48, PT_SV48X4, corner_id(), corner_id());
  longint unsigned va = 64'h0000_0000_7a00_0000;
  longint unsigned gpa = 64'h0000_0001_7a00_0000;
  longint unsigned pa = 64'h0000_0007_7a00_0000;
  longint unsigned leaf_gpa;
  longint unsigned leaf_pa;
  longint unsigned g_leaf;
  axi_rec_t leaf_reads[$];
  axi_rec_t g_reads[$];
  axi_rec_t g_atomics[$];
  int errors_after = 0;
  int id;
  string what = $sformatf(
      "V=1 store, G-stage read for the VS D update gets SLVERR, G leaf D %s",
      g_dirty_clear ? "clear" : "set"
  );
  $display("[%0d] ad_compare_error: %s", cycle, what);
  leaf_gpa = guest_map(g, va, gpa, 0, PTE_V | PTE_R | PTE_W | PTE_U | PTE_A, pa, 0, PTE_GSTAGE);
  leaf_pa = pt_gpa_to_pa(g.gmode, g.groot, leaf_gpa);
  g_leaf = pt_find(g.gmode, g.groot, leaf_gpa, 0);
  check(pt_find(g.gmode, g.groot, gpa, 0) != g_leaf, {what, ": the data page has its own G leaf"});
  if (g_dirty_clear) mem_write(g_leaf, mem_read(g_leaf) & ~PTE_D, cycle);
  set_ctx(0, guest_ctx(g));

  ad_error_log_clear();
  axi_log_on = 1'b1;
  mem_arm_error(leaf_pa, g_leaf, MEM_RESP_SLVERR);
  translate(0, SIDE_D, va + 64'h18, ACC_STORE, PRIV_U, 1, id);
  wait_idle();
  axi_log_on = 1'b0;
  check(mem_armed_errors() == 0, {what, ": the VS leaf was read"});

  // Count the G leaf transactions that met the error, which starts at the VS leaf read
  ad_error_log_of(leaf_pa, 1'b0, leaf_reads);
  ad_error_log_of(g_leaf, 1'b0, g_reads);
  ad_error_log_of(g_leaf, 1'b1, g_atomics);
  foreach (g_reads[i]) if (g_reads[i].resp != 0) errors_after++;
  foreach (g_atomics[i]) if (g_atomics[i].resp != 0 || g_atomics[i].b_resp != 0) errors_after++;
  check(leaf_reads.size() == 1 && g_reads.size() >= 1 && g_reads[0].resp == 0, $sformatf(
        "%s: one VS leaf read (%0d) after a G leaf read without error (%0d reads)",
        what,
        leaf_reads.size(),
        g_reads.size()
        ));
  $display("[%0d] ad_compare_error: %0d G leaf reads, %0d G leaf compares, %0d with an error",
           cycle, g_reads.size(), g_atomics.size(), errors_after);

  // An error met by a read or compare of the walk turns it into an access fault, and a walk that
  // met none translates as the tables stood before the error
  if (errors_after > 0) begin
    expect_fault(id, `DZ_FAULT_ACCESS, 0, 0, what);
    expect_model_at(id, reqs[id].rsp_cycle, {what, " (model at the response)"});
    check((mem_read(leaf_pa) & PTE_D) == 0, {what, ": VS leaf D still clear"});
  end else begin
    expect_ok(id, pa, `DZ_SIZE_4K, 0, {what, ", no read or compare met the error"});
    expect_model(id, {what, ", no read or compare met the error (model)"});
  end

  // Without the error the store walks again and sets D at both stages
  mem_set_error_at(g_leaf, MEM_RESP_OKAY, cycle);
  translate(0, SIDE_D, va + 64'h20, ACC_STORE, PRIV_U, 1, id);
  expect_ok(id, pa, `DZ_SIZE_4K, 0, {what, ": store after the error is removed"});
  expect_model(id, {what, ": store after the error is removed (model)"});
  check((mem_read(leaf_pa) & PTE_D) != 0 && (mem_read(g_leaf) & PTE_D) != 0, $sformatf(
        "%s: D set in the VS leaf (%h) and its page's G leaf (%h)",
        what,
        mem_read(
            leaf_pa
        ),
        mem_read(
            g_leaf
        )
        ));
endtask
