// Testbench memory store

`include "dz_defs.vh"

package dz_tb_mem_pkg;

  // Page-table formats
  typedef enum int {
    PT_SV39   = 0,
    PT_SV48   = 1,
    PT_SV39X4 = 2,
    PT_SV48X4 = 3,
    PT_SV57   = 4,
    PT_SV57X4 = 5
  } pt_mode_e;

  // PTE bits
  // Tests use the constants that this package itself does not.
  /* verilator lint_off UNUSEDPARAM */
  localparam longint unsigned PTE_V = 64'h1 << `DZ_PTE_V;
  localparam longint unsigned PTE_R = 64'h1 << `DZ_PTE_R;
  localparam longint unsigned PTE_W = 64'h1 << `DZ_PTE_W;
  localparam longint unsigned PTE_X = 64'h1 << `DZ_PTE_X;
  localparam longint unsigned PTE_U = 64'h1 << `DZ_PTE_U;
  localparam longint unsigned PTE_G = 64'h1 << `DZ_PTE_G;
  localparam longint unsigned PTE_A = 64'h1 << `DZ_PTE_A;
  localparam longint unsigned PTE_D = 64'h1 << `DZ_PTE_D;
  localparam longint unsigned PTE_N = 64'h1 << `DZ_PTE_N;
  localparam longint unsigned PTE_PBMT_NC = 64'h1 << `DZ_PTE_PBMT_LO;
  localparam longint unsigned PTE_PBMT_IO = 64'h2 << `DZ_PTE_PBMT_LO;
  localparam longint unsigned PTE_PPN_MASK = ((64'h1 << 44) - 1) << `DZ_PTE_PPN_LO;
  localparam longint unsigned PTE_RWX = PTE_R | PTE_W | PTE_X;

  // Common leaf bit sets
  localparam longint unsigned PTE_LEAF_RWX = PTE_V | PTE_R | PTE_W | PTE_X | PTE_A | PTE_D;
  localparam longint unsigned PTE_LEAF_URWX = PTE_LEAF_RWX | PTE_U;
  localparam longint unsigned PTE_GSTAGE = PTE_LEAF_URWX;

  // AXI error codes per word
  localparam int unsigned MEM_RESP_OKAY = 0;
  localparam int unsigned MEM_RESP_SLVERR = 2;
  localparam int unsigned MEM_RESP_DECERR = 3;
  /* verilator lint_on UNUSEDPARAM */

  // One edit of a word
  typedef struct {
    longint unsigned cycle;
    longint unsigned data;
  } mem_edit_t;

  typedef longint unsigned cycle_q_t[$];

  // Error response of a word from a cycle on
  typedef struct {
    longint unsigned cycle;
    int unsigned resp;
  } mem_error_edit_t;

  // Error that starts on one word when another word is read
  typedef struct {
    longint unsigned trigger;
    longint unsigned target;
    int unsigned resp;
  } mem_error_arm_t;

  // Store state, keyed by word address (byte address / 8)
  longint unsigned mem_words[longint unsigned];
  mem_edit_t mem_history[longint unsigned][$];
  int unsigned mem_errors[longint unsigned];
  mem_error_edit_t mem_error_history[longint unsigned][$];
  mem_error_arm_t mem_error_armed[$];

  // Errors of the AtomicCompare alone, with the channel that carries them
  int unsigned mem_compare_errors[longint unsigned];
  bit mem_compare_error_on_r[longint unsigned];

  // Bump allocators for host-physical and guest-physical table pages
  longint unsigned pt_next_pa = 64'h0000_0000_8000_0000;
  longint unsigned pt_next_gpa = 64'h0000_0000_4000_0000;

  function automatic longint unsigned mem_word_index(longint unsigned addr);
    return addr >> 3;
  endfunction

  // Write one word, recording the edit
  function automatic void mem_write(longint unsigned addr, longint unsigned data,
                                    longint unsigned cycle);
    longint unsigned index = mem_word_index(addr);
    mem_edit_t edit;
    int position;
    edit.cycle = cycle;
    edit.data  = data;

    // Keep the history sorted by cycle, later writes of one cycle last
    position   = mem_history[index].size();
    while (position > 0 && mem_history[index][position-1].cycle > cycle) position--;
    mem_history[index].insert(position, edit);
    mem_words[index] = mem_history[index][mem_history[index].size()-1].data;
  endfunction

  // Write the bytes of a word selected by an 8-bit strobe
  function automatic void mem_write_strobe(longint unsigned addr, longint unsigned data,
                                           byte unsigned strobe, longint unsigned cycle);
    longint unsigned mask = 0;
    longint unsigned old_data = mem_read(addr);
    for (int b = 0; b < 8; b++) if (strobe[b]) mask |= 64'hff << (8 * b);
    mem_write(addr, (old_data & ~mask) | (data & mask), cycle);
  endfunction

  function automatic longint unsigned mem_read(longint unsigned addr);
    longint unsigned index = mem_word_index(addr);
    if (mem_words.exists(index)) return mem_words[index];
    return 0;
  endfunction

  // Value at the end of the given cycle
  function automatic longint unsigned mem_read_at(longint unsigned addr, longint unsigned cycle);
    longint unsigned index = mem_word_index(addr);
    if (!mem_history.exists(index)) return 0;
    for (int i = mem_history[index].size() - 1; i >= 0; i--)
    if (mem_history[index][i].cycle <= cycle) return mem_history[index][i].data;
    return 0;
  endfunction

  function automatic void mem_clear();
    mem_words.delete();
    mem_history.delete();
    mem_errors.delete();
    mem_error_history.delete();
    mem_error_armed.delete();
    mem_compare_errors.delete();
    mem_compare_error_on_r.delete();
    pt_next_pa  = 64'h0000_0000_8000_0000;
    pt_next_gpa = 64'h0000_0000_4000_0000;
  endfunction

  // Error response of a word: 0 none, 2 SLVERR, 3 DECERR
  function automatic void mem_set_error(longint unsigned addr, int unsigned resp);
    longint unsigned index = mem_word_index(addr);
    if (resp == MEM_RESP_OKAY) begin
      if (mem_errors.exists(index)) mem_errors.delete(index);
    end else begin
      mem_errors[index] = resp;
    end
  endfunction

  // An error set by mem_set_error holds at every cycle, so it takes precedence over timed ones
  function automatic int unsigned mem_error(longint unsigned addr);
    longint unsigned index = mem_word_index(addr);
    if (mem_errors.exists(index)) return mem_errors[index];
    if (mem_error_history.exists(index))
      return mem_error_history[index][mem_error_history[index].size()-1].resp;
    return MEM_RESP_OKAY;
  endfunction

  // Error response of a word from the end of a cycle on, as an edit of the word
  function automatic void mem_set_error_at(longint unsigned addr, int unsigned resp,
                                           longint unsigned cycle);
    longint unsigned index = mem_word_index(addr);
    mem_error_edit_t edit;
    int position;
    edit.cycle = cycle;
    edit.resp  = resp;
    position   = mem_error_history[index].size();
    while (position > 0 && mem_error_history[index][position-1].cycle > cycle) position--;
    mem_error_history[index].insert(position, edit);
  endfunction

  // Error response of a word at the end of a cycle
  function automatic int unsigned mem_error_at(longint unsigned addr, longint unsigned cycle);
    longint unsigned index = mem_word_index(addr);
    if (mem_errors.exists(index)) return mem_errors[index];
    if (!mem_error_history.exists(index)) return MEM_RESP_OKAY;
    for (int i = mem_error_history[index].size() - 1; i >= 0; i--)
    if (mem_error_history[index][i].cycle <= cycle) return mem_error_history[index][i].resp;
    return MEM_RESP_OKAY;
  endfunction

  // Give the target word an error from the cycle a memory model next reads the trigger word
  function automatic void mem_arm_error(longint unsigned trigger, longint unsigned target,
                                        int unsigned resp);
    mem_error_arm_t arm;
    arm.trigger = trigger & ~64'h7;
    arm.target = target & ~64'h7;
    arm.resp = resp;
    mem_error_armed.push_back(arm);
  endfunction

  // Called by a memory model in the cycle it reads a word
  function automatic void mem_note_read(longint unsigned addr, longint unsigned cycle);
    for (int i = 0; i < mem_error_armed.size(); i++) begin
      if (mem_error_armed[i].trigger == (addr & ~64'h7)) begin
        mem_set_error_at(mem_error_armed[i].target, mem_error_armed[i].resp, cycle);
        mem_error_armed.delete(i);
        i--;
      end
    end
  endfunction

  function automatic int mem_armed_errors();
    return mem_error_armed.size();
  endfunction

  // Error of the AtomicCompare of a word alone, on its B response or else on its R beat
  function automatic void mem_set_compare_error(longint unsigned addr, int unsigned resp,
                                                bit on_r = 1'b0);
    longint unsigned index = mem_word_index(addr);
    if (resp == MEM_RESP_OKAY) begin
      if (mem_compare_errors.exists(index)) mem_compare_errors.delete(index);
      if (mem_compare_error_on_r.exists(index)) mem_compare_error_on_r.delete(index);
    end else begin
      mem_compare_errors[index] = resp;
      mem_compare_error_on_r[index] = on_r;
    end
  endfunction

  // Response of an AtomicCompare of a word on one channel
  function automatic int unsigned mem_compare_resp(longint unsigned addr, bit r_channel);
    longint unsigned index = mem_word_index(addr);
    int unsigned word_error = mem_error(addr);
    if (word_error != MEM_RESP_OKAY) return word_error;
    if (!mem_compare_errors.exists(index)) return MEM_RESP_OKAY;
    return mem_compare_error_on_r[index] == r_channel ? mem_compare_errors[index] : MEM_RESP_OKAY;
  endfunction

  // Error that an AtomicCompare of a word alone gets, on either channel
  function automatic int unsigned mem_compare_error(longint unsigned addr);
    longint unsigned index = mem_word_index(addr);
    if (mem_compare_errors.exists(index)) return mem_compare_errors[index];
    return MEM_RESP_OKAY;
  endfunction

  function automatic int unsigned mem_edit_count(longint unsigned addr);
    longint unsigned index = mem_word_index(addr);
    if (!mem_history.exists(index)) return 0;
    return mem_history[index].size();
  endfunction

  // List the edit cycles of a word in [first, last], ascending, without repeats
  function automatic void mem_edit_cycles(longint unsigned addr, longint unsigned first,
                                          longint unsigned last, ref cycle_q_t cycles);
    longint unsigned index = mem_word_index(addr);
    cycles.delete();
    if (!mem_history.exists(index)) return;
    foreach (mem_history[index][i]) begin
      longint unsigned cycle = mem_history[index][i].cycle;
      if (cycle >= first && cycle <= last)
        if (cycles.size() == 0 || cycles[cycles.size()-1] != cycle) cycles.push_back(cycle);
    end
  endfunction

  // List the cycles in [first, last] at which a word's value or timed error changes, ascending
  function automatic void mem_state_cycles(longint unsigned addr, longint unsigned first,
                                           longint unsigned last, ref cycle_q_t cycles);
    longint unsigned index = mem_word_index(addr);
    mem_edit_cycles(addr, first, last, cycles);
    if (!mem_error_history.exists(index)) return;
    foreach (mem_error_history[index][i]) begin
      longint unsigned cycle = mem_error_history[index][i].cycle;
      int position = cycles.size();
      if (cycle < first || cycle > last) continue;
      while (position > 0 && cycles[position-1] > cycle) position--;
      if (position > 0 && cycles[position-1] == cycle) continue;
      cycles.insert(position, cycle);
    end
  endfunction

  // Cycle of the last edit at or before a cycle, or 0 when there is none
  function automatic longint unsigned mem_last_edit(longint unsigned addr, longint unsigned cycle);
    longint unsigned index = mem_word_index(addr);
    if (!mem_history.exists(index)) return 0;
    for (int i = mem_history[index].size() - 1; i >= 0; i--)
    if (mem_history[index][i].cycle <= cycle) return mem_history[index][i].cycle;
    return 0;
  endfunction

  // Allocation

  // Move the allocators
  function automatic void pt_alloc_init(longint unsigned pa_base, longint unsigned gpa_base);
    pt_next_pa  = pa_base;
    pt_next_gpa = gpa_base;
  endfunction

  // Take an aligned host-physical block
  function automatic longint unsigned pt_alloc(longint unsigned bytes, longint unsigned align);
    longint unsigned base = (pt_next_pa + align - 1) & ~(align - 1);
    pt_next_pa = base + bytes;
    return base;
  endfunction

  // Take an aligned guest-physical block
  function automatic longint unsigned pt_alloc_guest(longint unsigned bytes,
                                                     longint unsigned align);
    longint unsigned base = (pt_next_gpa + align - 1) & ~(align - 1);
    pt_next_gpa = base + bytes;
    return base;
  endfunction

  // Format geometry

  function automatic int pt_levels(pt_mode_e mode);
    case (mode)
      PT_SV39, PT_SV39X4: return 3;
      PT_SV57, PT_SV57X4: return 5;
      default: return 4;
    endcase
  endfunction

  function automatic bit pt_is_x4(pt_mode_e mode);
    return mode == PT_SV39X4 || mode == PT_SV48X4 || mode == PT_SV57X4;
  endfunction

  // Guest-physical bits of an x4 format, or virtual bits of a single-stage format
  function automatic int pt_input_bits(pt_mode_e mode);
    return 12 + 9 * pt_levels(mode) + (pt_is_x4(mode) ? 2 : 0);
  endfunction

  // Root table size: 16 KiB for the x4 formats
  function automatic longint unsigned pt_root_bytes(pt_mode_e mode);
    return pt_is_x4(mode) ? 64'h4000 : 64'h1000;
  endfunction

  // Index of an address at a level; the x4 root index has two more bits
  function automatic longint unsigned pt_index(pt_mode_e mode, longint unsigned va, int level);
    longint unsigned mask = (level == pt_levels(mode) - 1 && pt_is_x4(mode)) ? 64'h7ff : 64'h1ff;
    return (va >> (12 + 9 * level)) & mask;
  endfunction

  // satp, vsatp or hgatp value for a root
  function automatic longint unsigned pt_atp(pt_mode_e mode, longint unsigned root,
                                             longint unsigned id);
    longint unsigned atp_mode = 64'(pt_levels(mode) + 5);
    return (atp_mode << `DZ_ATP_MODE_LO) | (id << `DZ_ATP_ASID_LO) | (root >> 12);
  endfunction

  function automatic longint unsigned pt_pte_pa(longint unsigned pte);
    return ((pte & PTE_PPN_MASK) >> `DZ_PTE_PPN_LO) << 12;
  endfunction

  function automatic longint unsigned pt_make_pte(longint unsigned pa, longint unsigned bits);
    return (((pa >> 12) << `DZ_PTE_PPN_LO) & PTE_PPN_MASK) | (bits & ~PTE_PPN_MASK);
  endfunction

  // Host-physical tables

  function automatic longint unsigned pt_new_root(pt_mode_e mode);
    return pt_alloc(pt_root_bytes(mode), pt_root_bytes(mode));
  endfunction

  // Address of the PTE for va at a level, making tables on the way
  function automatic longint unsigned pt_walk_make(pt_mode_e mode, longint unsigned root,
                                                   longint unsigned va, int level,
                                                   longint unsigned cycle);
    longint unsigned table_base = root;
    for (int i = pt_levels(mode) - 1; i > level; i--) begin
      longint unsigned pte_addr = table_base + 8 * pt_index(mode, va, i);
      longint unsigned pte = mem_read(pte_addr);

      // Replace an absent or leaf PTE by a new table
      if ((pte & PTE_V) == 0 || (pte & PTE_RWX) != 0) begin
        longint unsigned next = pt_alloc(64'h1000, 64'h1000);
        mem_write(pte_addr, pt_make_pte(next, PTE_V), cycle);
        table_base = next;
      end else begin
        table_base = pt_pte_pa(pte);
      end
    end
    return table_base + 8 * pt_index(mode, va, level);
  endfunction

  // Map va to pa with a leaf at a level (0 4K, 1 2M, 2 1G, 3 512G, 4 256T); return the PTE address
  function automatic longint unsigned pt_map(pt_mode_e mode, longint unsigned root,
                                             longint unsigned va, longint unsigned pa, int level,
                                             longint unsigned bits, longint unsigned cycle);
    longint unsigned pte_addr = pt_walk_make(mode, root, va, level, cycle);
    mem_write(pte_addr, pt_make_pte(pa, bits), cycle);
    return pte_addr;
  endfunction

  // Map a 64 KiB NAPOT page as sixteen level-0 PTEs; return the first PTE address
  function automatic longint unsigned pt_map_napot(pt_mode_e mode, longint unsigned root,
                                                   longint unsigned va, longint unsigned pa,
                                                   longint unsigned bits, longint unsigned cycle);
    longint unsigned base_va = va & ~64'hffff;
    longint unsigned ppn = ((pa >> 12) & ~64'hf) | 64'h8;
    longint unsigned first = 0;
    for (int i = 0; i < 16; i++) begin
      longint unsigned pte_addr = pt_walk_make(mode, root, base_va + 64'h1000 * i, 0, cycle);
      mem_write(pte_addr, pt_make_pte(ppn << 12, bits | PTE_N), cycle);
      if (i == 0) first = pte_addr;
    end
    return first;
  endfunction

  // Find the PTE address for va at a level without changing anything (0 when absent)
  function automatic longint unsigned pt_find(pt_mode_e mode, longint unsigned root,
                                              longint unsigned va, int level);
    longint unsigned table_base = root;
    for (int i = pt_levels(mode) - 1; i > level; i--) begin
      longint unsigned pte = mem_read(table_base + 8 * pt_index(mode, va, i));
      if ((pte & PTE_V) == 0 || (pte & PTE_RWX) != 0) return 0;
      table_base = pt_pte_pa(pte);
    end
    return table_base + 8 * pt_index(mode, va, level);
  endfunction

  // Guest tables

  // Translate a GPA through G-stage tables as they stand now (~0 when unmapped)
  function automatic longint unsigned pt_gpa_to_pa(pt_mode_e gmode, longint unsigned groot,
                                                   longint unsigned gpa);
    longint unsigned table_base = groot;
    for (int i = pt_levels(gmode) - 1; i >= 0; i--) begin
      longint unsigned pte = mem_read(table_base + 8 * pt_index(gmode, gpa, i));
      if ((pte & PTE_V) == 0) return ~64'h0;
      if ((pte & PTE_RWX) != 0) begin
        longint unsigned span = 64'h1 << (12 + 9 * i);
        if ((pte & PTE_N) != 0 && i == 0) span = 64'h10000;
        return (pt_pte_pa(pte) & ~(span - 1)) | (gpa & (span - 1));
      end
      table_base = pt_pte_pa(pte);
    end
    return ~64'h0;
  endfunction

  // Back a guest page with a fresh host page when the G stage does not map it yet
  function automatic void pt_back_guest_page(pt_mode_e gmode, longint unsigned groot,
                                             longint unsigned gpa, longint unsigned cycle);
    longint unsigned page;
    if (pt_gpa_to_pa(gmode, groot, gpa) != ~64'h0) return;
    page = pt_alloc(64'h1000, 64'h1000);
    void'(pt_map(gmode, groot, gpa & ~64'hfff, page, 0, PTE_GSTAGE, cycle));
  endfunction

  // Allocate a VS-stage root table in guest memory, backed through the G stage
  function automatic longint unsigned pt_new_guest_root(pt_mode_e gmode, longint unsigned groot,
                                                        longint unsigned cycle);
    longint unsigned gpa = pt_alloc_guest(64'h1000, 64'h1000);
    pt_back_guest_page(gmode, groot, gpa, cycle);
    return gpa;
  endfunction

  // Write a guest-physical word through the G stage
  function automatic void pt_guest_write(pt_mode_e gmode, longint unsigned groot,
                                         longint unsigned gpa, longint unsigned data,
                                         longint unsigned cycle);
    pt_back_guest_page(gmode, groot, gpa, cycle);
    mem_write(pt_gpa_to_pa(gmode, groot, gpa), data, cycle);
  endfunction

  function automatic longint unsigned pt_guest_read(pt_mode_e gmode, longint unsigned groot,
                                                    longint unsigned gpa);
    longint unsigned pa = pt_gpa_to_pa(gmode, groot, gpa);
    if (pa == ~64'h0) return 0;
    return mem_read(pa);
  endfunction

  // Find the GPA of the VS-stage PTE for va at a level without changing anything (0 when absent)
  function automatic longint unsigned pt_find_guest(pt_mode_e vsmode, longint unsigned vsroot,
                                                    pt_mode_e gmode, longint unsigned groot,
                                                    longint unsigned va, int level);
    longint unsigned table_base = vsroot;
    for (int i = pt_levels(vsmode) - 1; i > level; i--) begin
      longint unsigned pte = pt_guest_read(gmode, groot, table_base + 8 * pt_index(vsmode, va, i));
      if ((pte & PTE_V) == 0 || (pte & PTE_RWX) != 0) return 0;
      table_base = pt_pte_pa(pte);
    end
    return table_base + 8 * pt_index(vsmode, va, level);
  endfunction

  // Map va to gpa in VS-stage tables held in guest memory; return the leaf PTE's GPA
  function automatic longint unsigned pt_map_guest(
      pt_mode_e vsmode, longint unsigned vsroot, pt_mode_e gmode, longint unsigned groot,
      longint unsigned va, longint unsigned gpa, int level, longint unsigned bits,
      longint unsigned cycle);
    longint unsigned table_base = vsroot;
    longint unsigned pte_gpa;
    for (int i = pt_levels(vsmode) - 1; i > level; i--) begin
      longint unsigned entry_gpa = table_base + 8 * pt_index(vsmode, va, i);
      longint unsigned pte = pt_guest_read(gmode, groot, entry_gpa);

      // Replace an absent or leaf PTE by a new guest table
      if ((pte & PTE_V) == 0 || (pte & PTE_RWX) != 0) begin
        longint unsigned next = pt_alloc_guest(64'h1000, 64'h1000);
        pt_back_guest_page(gmode, groot, next, cycle);
        pt_guest_write(gmode, groot, entry_gpa, pt_make_pte(next, PTE_V), cycle);
        table_base = next;
      end else begin
        table_base = pt_pte_pa(pte);
      end
    end
    pte_gpa = table_base + 8 * pt_index(vsmode, va, level);
    pt_guest_write(gmode, groot, pte_gpa, pt_make_pte(gpa, bits), cycle);
    return pte_gpa;
  endfunction

endpackage
