// Superpage array and fence history tests at 256 TiB and across the 57-bit space

// Entry of the testbench's own superpage model
typedef struct {
  bit virt;
  int asid;
  int vmid;
  bit s1bare;
  int domain;
  bit global_page;
  longint unsigned vpn;
  int size;
  int s1_size;
  longint unsigned ppn;
} sp_entry_t;

sp_entry_t sp_model[$];
int sp_hits_256t = 0;

localparam longint unsigned SP_VPN_MASK = (64'h1 << `DZ_VPN_W) - 1;
localparam longint unsigned SP_PPN_MASK = (64'h1 << `DZ_PPN_W) - 1;
localparam longint unsigned SP_TOP = SP_VPN_MASK;
localparam int SP_4K = 0;
localparam int SP_64K = 1;
localparam int SP_2M = 2;
localparam int SP_1G = 3;
localparam int SP_512G = 4;
localparam int SP_256T = 5;

// Address space of an operation
typedef struct {
  bit virt;
  int asid;
  int vmid;
  bit s1bare;
  int domain;
} sp_space_t;

// Page bits inside a page of each size: 4, 9, 18, 27 and 36 VPN bits
function automatic longint unsigned sp_offset(int size);
  case (size)
    SP_64K:  return 64'hF;
    SP_2M:   return 64'h1FF;
    SP_1G:   return 64'h3_FFFF;
    SP_512G: return 64'h7FF_FFFF;
    SP_256T: return 64'hF_FFFF_FFFF;
    default: return 64'h0;
  endcase
endfunction

function automatic bit sp_same_space(sp_entry_t e, sp_space_t k);
  return e.virt == k.virt && (!k.virt || e.vmid == k.vmid) && e.s1bare == k.s1bare &&
      e.domain == k.domain;
endfunction

// Model lookup: the index of the entry that holds the page, or -1
function automatic int sp_model_find(sp_space_t k, longint unsigned vpn);
  int found = -1;
  foreach (sp_model[i]) begin
    if (sp_same_space(
            sp_model[i], k
        ) && (sp_model[i].global_page || sp_model[i].asid == k.asid) &&
            (((sp_model[i].vpn ^ vpn) & ~sp_offset(
            sp_model[i].size
        ) & SP_VPN_MASK) == 0)) begin
      pass_check(found < 0, "superpage model holds one entry per page");
      found = i;
    end
  end
  return found;
endfunction

// Drive the key of the operation in this cycle
task automatic sp_key(sp_space_t k, longint unsigned vpn);
  sp_key_virt = k.virt;
  sp_key_asid = `DZ_ASID_W'(k.asid);
  sp_key_vmid = `DZ_VMID_W'(k.vmid);
  sp_key_s1bare = k.s1bare;
  sp_key_domain = `DZ_DOMAIN_W'(k.domain);
  sp_key_vpn = `DZ_VPN_W'(vpn);
endtask

task automatic sp_idle();
  @(negedge clk);
  sp_fill_valid  = 1'b0;
  sp_fence_valid = 1'b0;
endtask

// Look a page up and compare with the model
task automatic sp_lookup(sp_space_t k, longint unsigned vpn, string what);
  int i;
  @(negedge clk);
  sp_fill_valid  = 1'b0;
  sp_fence_valid = 1'b0;
  sp_key(k, vpn);
  #1;
  i = sp_model_find(k, vpn);
  if (i < 0) begin
    pass_check(!sp_look_hit, $sformatf("%s: vpn %h misses", what, vpn));
  end else begin
    longint unsigned ppn = sp_model[i].ppn | (vpn & sp_offset(sp_model[i].size));
    pass_check(sp_look_hit && sp_look_allowed, $sformatf("%s: vpn %h hits", what, vpn));
    pass_check(
        sp_look_ppn == `DZ_PPN_W'(ppn) && int'(sp_look_size) == sp_model[i].size &&
               sp_look_global == sp_model[i].global_page &&
               int'(sp_look_s1_size) == sp_model[i].s1_size,
        $sformatf(
        "%s: vpn %h gives ppn %h size %0d, expected ppn %h size %0d",
        what,
        vpn,
        sp_look_ppn,
        sp_look_size,
        ppn,
        sp_model[i].size
        ));
    if (sp_look_hit && sp_look_size == `DZ_SIZE_256T) sp_hits_256t++;
  end
endtask

// Fill a page; every overlapping entry of the address space leaves the model
task automatic sp_fill(sp_space_t k, longint unsigned vpn, int size, longint unsigned ppn,
                       bit global_page, int s1_size = -1);
  sp_entry_t e;
  @(negedge clk);
  sp_fence_valid = 1'b0;
  sp_key(k, vpn);
  sp_fill_valid = 1'b1;
  sp_fill_ppn = `DZ_PPN_W'(ppn);
  sp_fill_size = `DZ_SIZE_W'(size);
  sp_fill_global = global_page;
  sp_fill_s1_size = `DZ_SIZE_W'((s1_size < 0) ? size : s1_size);
  for (int i = sp_model.size() - 1; i >= 0; i--) begin
    longint unsigned offset = sp_offset(sp_model[i].size) | sp_offset(size);
    if (sp_same_space(
            sp_model[i], k
        ) && (sp_model[i].global_page || global_page || sp_model[i].asid == k.asid) &&
            (((sp_model[i].vpn ^ vpn) & ~offset & SP_VPN_MASK) == 0))
      sp_model.delete(i);
  end
  e.virt = k.virt;
  e.asid = k.asid;
  e.vmid = k.vmid;
  e.s1bare = k.s1bare;
  e.domain = k.domain;
  e.global_page = global_page;
  e.vpn = vpn & ~sp_offset(size) & SP_VPN_MASK;
  e.size = size;
  e.s1_size = (s1_size < 0) ? size : s1_size;
  e.ppn = ppn & ~sp_offset(size) & SP_PPN_MASK;
  sp_model.push_back(e);
  pass_check(sp_model.size() <= SP_ENTRIES, "superpage model fits the array");
endtask

// Fence by match; the model clears every entry whose page meets one of the fenced pages
task automatic sp_fence(int ftype, longint unsigned vpn, bit addr_all, int pages, int asid,
                        bit asid_all, int vmid, bit vmid_all);
  longint unsigned last = (vpn + ((pages < 1) ? 0 : pages - 1)) & SP_VPN_MASK;
  @(negedge clk);
  sp_fill_valid = 1'b0;
  sp_fence_valid = 1'b1;
  sp_fence_type = `DZ_FENCE_TYPE_W'(ftype);
  sp_fence_addr_all = addr_all;
  sp_fence_first = (`DZ_VPN_W - 4)'(vpn >> 4);
  sp_fence_last = (`DZ_VPN_W - 4)'(last >> 4);
  sp_fence_asid = `DZ_ASID_W'(asid);
  sp_fence_asid_all = asid_all;
  sp_fence_vmid = `DZ_VMID_W'(vmid);
  sp_fence_vmid_all = vmid_all;
  for (int i = sp_model.size() - 1; i >= 0; i--) begin
    sp_entry_t e = sp_model[i];
    bit asid_hit = asid_all || (!e.global_page && e.asid == asid);
    bit space_hit;
    bit addr_hit = addr_all || ftype == FENCE_HGVMA;
    int match_size = (e.virt && e.s1_size > e.size) ? e.s1_size : e.size;
    case (ftype)
      FENCE_SFENCE: space_hit = !e.virt && asid_hit;
      FENCE_HVVMA: space_hit = e.virt && e.vmid == vmid && asid_hit;
      default: space_hit = e.virt && (vmid_all || e.vmid == vmid);
    endcase
    for (int p = 0; p < ((pages < 1) ? 1 : pages); p++) begin
      longint unsigned page = (vpn + p) & SP_VPN_MASK;
      if (((page ^ e.vpn) & ~sp_offset(match_size) & SP_VPN_MASK) == 0) addr_hit = 1'b1;
    end
    if (space_hit && addr_hit) sp_model.delete(i);
  end
endtask

// Empty the array and the model
task automatic sp_clear();
  sp_fence(FENCE_SFENCE, 0, 1, 0, 0, 1, 0, 0);
  sp_fence(FENCE_HGVMA, 0, 1, 0, 0, 1, 0, 1);
  sp_idle();
  pass_check(sp_model.size() == 0, "superpage model empty");
endtask

// Check every model entry inside, at both ends, and just beyond each end
task automatic sp_check_all(sp_space_t spaces[$], string what);
  foreach (spaces[s]) begin
    foreach (sp_model[i]) begin
      longint unsigned base = sp_model[i].vpn;
      longint unsigned top = base | sp_offset(sp_model[i].size);
      sp_lookup(spaces[s], base, what);
      sp_lookup(spaces[s], top, what);
      sp_lookup(spaces[s], (base + ($urandom() & sp_offset(sp_model[i].size))) & SP_VPN_MASK, what);
      sp_lookup(spaces[s], (top + 1) & SP_VPN_MASK, what);
      sp_lookup(spaces[s], (base - 1) & SP_VPN_MASK, what);
    end
  end
endtask

function automatic sp_space_t sp_space(bit virt, int asid, int vmid, bit s1bare, int domain);
  sp_space_t k;
  k.virt   = virt;
  k.asid   = asid;
  k.vmid   = vmid;
  k.s1bare = s1bare;
  k.domain = domain;
  return k;
endfunction

// 256 TiB fill, hit, overlap and fences, at the top of the space and on the new high VPN bits
task automatic test_sp_256t();
  sp_space_t a = sp_space(0, 5, 0, 0, 0);
  sp_space_t b = sp_space(0, 6, 0, 0, 0);
  sp_space_t v = sp_space(1, 5, 9, 0, 0);
  sp_space_t spaces[$];
  longint unsigned top_base = SP_TOP & ~sp_offset(SP_256T);
  longint unsigned high_base = 64'h1 << 46;
  test_name = "sp_256t";
  $display("tb_l2_slice: running %s", test_name);
  spaces = '{a, b, v};
  sp_clear();

  // Two 256T pages that differ only in VPN bit 46, and the top 256T page
  sp_fill(a, 64'h0000_0123_4567 & SP_VPN_MASK, SP_256T, 64'hAB_0000_0000, 0);
  sp_fill(a, high_base | 64'h0000_0123_4567, SP_256T, 64'hCD_0000_0000, 0);
  sp_fill(a, SP_TOP, SP_256T, 64'hEF_0000_0000, 0);
  pass_check(sp_model.size() == 3, "three 256T pages held");
  sp_check_all(spaces, "256T pages");
  sp_lookup(a, SP_TOP, "top page");
  sp_lookup(a, top_base, "first page of the top 256T page");
  sp_lookup(a, top_base - 1, "page below the top 256T page");

  // A 2M fill inside a 256T page replaces it, and a 256T fill replaces every smaller page
  sp_fill(a, SP_TOP - 64'h1234, SP_2M, 64'h12_3400, 0);
  pass_check(sp_model.size() == 3, "2M fill replaced the top 256T page");
  sp_fill(a, top_base | 64'h4_0000, SP_1G, 64'h77_0000, 0);
  sp_fill(a, top_base | 64'h800_0000, SP_512G, 64'h66_0000_0000 >> 8, 0);
  sp_fill(b, SP_TOP, SP_512G, 64'h55_0000_0000 >> 8, 0);
  sp_check_all(spaces, "smaller pages in the top 256T page");
  sp_fill(a, top_base | 64'h5_5555_5555, SP_256T, 64'h99_0000_0000, 0);
  sp_check_all(spaces, "256T page over smaller pages");

  // A global 256T fill replaces the other ASID's page and serves both
  sp_fill(b, SP_TOP, SP_256T, 64'h88_0000_0000, 1);
  sp_check_all(spaces, "global 256T page");

  // Fills in consecutive cycles: the second overlaps the first
  sp_fill(v, high_base | 64'h7, SP_512G, 64'h1000_0000, 0, SP_256T);
  sp_fill(v, high_base | 64'hF_0000_0007, SP_256T, 64'h2000_0000_0000 >> 4, 0);
  sp_check_all(spaces, "back-to-back fills");

  // Single-page fence of the top page, with another ASID, then with the global entry's
  sp_fence(FENCE_SFENCE, SP_TOP, 0, 1, 7, 0, 0, 0);
  sp_check_all(spaces, "other ASID fence of the top page");
  sp_fence(FENCE_SFENCE, SP_TOP, 0, 1, 6, 1, 0, 0);
  sp_check_all(spaces, "fence of the top page");

  // A range from the last 4 KiB page of a 256T page into the next one
  sp_fill(a, 64'h0000_0123_4567, SP_256T, 64'hAB_0000_0000, 0);
  sp_fill(a, 64'h0010_0000_0000, SP_256T, 64'hAC_0000_0000, 0);
  sp_fill(a, 64'h0020_0000_0000, SP_256T, 64'hAD_0000_0000, 0);
  sp_check_all(spaces, "three neighbouring 256T pages");
  sp_fence(FENCE_SFENCE, 64'h000F_FFFF_FFFF, 0, 2, 5, 0, 0, 0);
  sp_check_all(spaces, "range across a 256T boundary");
  sp_fence(FENCE_SFENCE, 64'h002F_FFFF_FFFF, 0, 1, 5, 0, 0, 0);
  sp_check_all(spaces, "last page of a 256T page");

  // A range that wraps past the top page
  sp_fill(a, SP_TOP, SP_256T, 64'hEE_0000_0000, 0);
  sp_fill(a, 64'h0, SP_256T, 64'hED_0000_0000, 0);
  sp_fence(FENCE_SFENCE, SP_TOP, 0, 2, 5, 0, 0, 0);
  sp_check_all(spaces, "range over the top page");

  // HFENCE.VVMA meets a 2M combined entry at its 256T VS-stage size
  sp_fill(v, 64'h0030_0000_0000, SP_2M, 64'h3_0000, 0, SP_256T);
  sp_check_all(spaces, "combined entry");
  sp_fence(FENCE_HVVMA, 64'h003F_FFFF_FFF0, 0, 1, 5, 0, 9, 0);
  sp_check_all(spaces, "VS-stage fence at the 256T size");
  sp_fence(FENCE_HGVMA, 0, 0, 1, 0, 0, 9, 0);
  sp_check_all(spaces, "G-stage fence of the VMID");
  sp_idle();
  pass_check(sp_hits_256t > 0, $sformatf("%0d 256T hits", sp_hits_256t));
endtask

// Random fills, fences and lookups over a pool of pages that includes the top of the space
task automatic test_sp_random(int ops);
  sp_space_t spaces[$];
  longint unsigned pool[$];
  test_name = "sp_random";
  $display("tb_l2_slice: running %s", test_name);
  spaces = '{
      sp_space(0, 1, 0, 0, 0),
      sp_space(0, 2, 0, 0, 0),
      sp_space(0, 1, 0, 0, 1),
      sp_space(1, 1, 3, 0, 0),
      sp_space(1, 2, 4, 0, 0),
      sp_space(1, 0, 3, 1, 0)
  };
  pool = '{
      SP_TOP,
      64'h0,
      64'h1 << 46,
      (64'h1 << 46) - 1,
      64'h0010_0000_0000,
      64'h000F_FFFF_FFFF,
      64'h7FF0_0000_0000,
      64'h3FF_FFFF_F000
  };
  sp_clear();
  for (int n = 0; n < ops; n++) begin
    int op = $urandom_range(99);
    sp_space_t k = spaces[$urandom_range(spaces.size()-1)];
    longint unsigned vpn = pool[$urandom_range(pool.size()-1)];
    if ($urandom_range(3) == 0) vpn = {$urandom(), $urandom()} & SP_VPN_MASK;
    else vpn = vpn ^ ({$urandom(), $urandom()} & sp_offset($urandom_range(SP_256T)));
    vpn &= SP_VPN_MASK;
    if (op < 40) begin
      int size = $urandom_range(SP_64K, SP_256T);
      int s1_size = (k.virt && !k.s1bare) ? $urandom_range(size, SP_256T) : size;
      if (sp_model.size() == SP_ENTRIES) sp_clear();
      sp_fill(k, vpn, size, {$urandom(), $urandom()}, $urandom_range(7) == 0, s1_size);
    end else if (op < 55) begin
      int ftype = $urandom_range(2);
      sp_fence(ftype, vpn, $urandom_range(5) == 0, $urandom_range(1, 16), k.asid, $urandom_range(3
               ) == 0, k.vmid, $urandom_range(3) == 0);
    end else begin
      sp_lookup(k, vpn, "random lookup");
    end
  end
  sp_check_all(spaces, "random end");
  sp_idle();
endtask

// Enter one address SFENCE.VMA of a page range into the fence history alone
task automatic hist_enter(longint unsigned vpn, int pages, int asid, bit asid_all);
  longint unsigned last = (vpn + pages - 1) & SP_VPN_MASK;
  @(negedge clk);
  hist_enter_valid = 1'b1;
  hist_enter_type = FENCE_SFENCE;
  hist_enter_asid = `DZ_ASID_W'(asid);
  hist_enter_asid_all = asid_all;
  hist_enter_first = (`DZ_VPN_W - 4)'(vpn >> 4);
  hist_enter_last = (`DZ_VPN_W - 4)'(last >> 4);
  @(negedge clk);
  hist_enter_valid = 1'b0;
endtask

// Judge a completion's leaf against the newest fence; the model asks whether a fenced page
// lies in the leaf page, and an ASID-specific fence never covers a global leaf
task automatic hist_judge(longint unsigned fence_vpn, int pages, bit asid_all,
                          longint unsigned leaf_vpn, int size, bit global_page, string what);
  bit expected = 1'b0;
  for (int p = 0; p < pages; p++) begin
    if (((((fence_vpn + p) & SP_VPN_MASK) ^ leaf_vpn) & ~sp_offset(size) & SP_VPN_MASK) == 0)
      expected = !global_page || asid_all;
  end
  hist_leaf_block  = (`DZ_VPN_W - 4)'(leaf_vpn >> 4);
  hist_leaf_size   = `DZ_SIZE_W'(size);
  hist_leaf_global = global_page;
  #1;
  pass_check(hist_leaf_stale == expected, $sformatf(
             "%s: leaf %h of size %0d after a fence of %0d pages at %h is %s",
             what,
             leaf_vpn,
             size,
             pages,
             fence_vpn,
             expected ? "stale" : "kept"
             ));
endtask

// Completions of 256 TiB and smaller leaves judged by fences at the top of the space, at the last
// page of a 256 TiB page and on the new high VPN bits
task automatic test_history_256t(int rounds);
  longint unsigned top_base = SP_TOP & ~sp_offset(SP_256T);
  longint unsigned pool[$];
  test_name = "history_256t";
  $display("tb_l2_slice: running %s", test_name);
  hist_enter(SP_TOP, 1, 5, 1'b0);
  hist_judge(SP_TOP, 1, 1'b0, top_base, SP_256T, 1'b0, "top page");
  hist_judge(SP_TOP, 1, 1'b0, top_base, SP_512G, 1'b0, "top page");
  hist_judge(SP_TOP, 1, 1'b0, SP_TOP, SP_512G, 1'b0, "top page");
  hist_judge(SP_TOP, 1, 1'b0, top_base - 1, SP_256T, 1'b0, "top page");
  hist_judge(SP_TOP, 1, 1'b0, SP_TOP ^ (64'h1 << 46), SP_256T, 1'b0, "top page");
  hist_judge(SP_TOP, 1, 1'b0, top_base, SP_256T, 1'b1, "top page");
  hist_enter(64'h000F_FFFF_FFFF, 2, 5, 1'b0);
  hist_judge(64'h000F_FFFF_FFFF, 2, 1'b0, 64'h0, SP_256T, 1'b0, "range across 256T pages");
  hist_judge(64'h000F_FFFF_FFFF, 2, 1'b0, 64'h0010_0000_0000, SP_256T, 1'b0,
             "range across 256T pages");
  hist_judge(64'h000F_FFFF_FFFF, 2, 1'b0, 64'h0020_0000_0000, SP_256T, 1'b0,
             "range across 256T pages");
  hist_judge(64'h000F_FFFF_FFFF, 2, 1'b0, 64'h000F_F800_0000, SP_512G, 1'b0,
             "range across 256T pages");
  hist_judge(64'h000F_FFFF_FFFF, 2, 1'b0, 64'h0010_0800_0000, SP_512G, 1'b0,
             "range across 256T pages");
  pool = '{SP_TOP, 64'h0, 64'h1 << 46, 64'h000F_FFFF_FFFF, 64'h7FF0_0000_0000, 64'h0010_0000_0000};
  for (int n = 0; n < rounds; n++) begin
    longint unsigned fence_vpn = pool[$urandom_range(
        pool.size()-1
    )] ^ ({$urandom(), $urandom()} & sp_offset(
        $urandom_range(SP_256T)
    ));
    int pages = $urandom_range(1, 16);
    bit asid_all = $urandom_range(1);
    fence_vpn &= SP_VPN_MASK;
    hist_enter(fence_vpn, pages, 5, asid_all);
    for (int j = 0; j < 8; j++) begin
      int size = $urandom_range(SP_2M, SP_256T);
      longint unsigned leaf_vpn = (fence_vpn ^ ({$urandom(), $urandom()} & sp_offset(
          $urandom_range(SP_256T)
      ) & ~64'hF)) & SP_VPN_MASK;
      if ($urandom_range(3) == 0) leaf_vpn ^= 64'h1 << $urandom_range(36, `DZ_VPN_W - 1);
      hist_judge(fence_vpn, pages, asid_all, leaf_vpn, size, $urandom_range(3) == 0, "random");
    end
  end
endtask
