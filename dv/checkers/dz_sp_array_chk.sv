// Superpage array checker

`include "dz_defs.vh"

module dz_sp_array_chk #(
    parameter integer ENTRIES = 32
) (
    input logic clk,
    input logic rst,

    input logic [ENTRIES-1:0] hit_match,
    input logic [ENTRIES-1:0] overlap,
    input logic [ENTRIES-1:0] fill_select,
    input logic               fill_valid,
    input logic               fence_valid,

    // Written entry
    input logic [   `DZ_VPN_W-1:0] key_vpn,
    input logic                    key_virt,
    input logic [  `DZ_ASID_W-1:0] key_asid,
    input logic [  `DZ_VMID_W-1:0] key_vmid,
    input logic                    key_s1bare,
    input logic [`DZ_DOMAIN_W-1:0] key_domain,
    input logic [  `DZ_SIZE_W-1:0] fill_size,
    input logic                    fill_global,

    // Held entries
    input logic                    valid_next[ENTRIES],
    input logic [   `DZ_VPN_W-1:0] vpn_reg   [ENTRIES],
    input logic                    virt_reg  [ENTRIES],
    input logic [  `DZ_ASID_W-1:0] asid_reg  [ENTRIES],
    input logic [  `DZ_VMID_W-1:0] vmid_reg  [ENTRIES],
    input logic                    s1bare_reg[ENTRIES],
    input logic [`DZ_DOMAIN_W-1:0] domain_reg[ENTRIES],
    input logic                    global_reg[ENTRIES],
    input logic [  `DZ_SIZE_W-1:0] size_reg  [ENTRIES]
);

  // VPN bits inside a page of each size
  function automatic logic [`DZ_VPN_W-1:0] offset_of(logic [`DZ_SIZE_W-1:0] size);
    case (size)
      `DZ_SIZE_64K: return `DZ_VPN_W'(16'h000F);
      `DZ_SIZE_2M: return `DZ_VPN_W'(16'h01FF);
      `DZ_SIZE_1G: return `DZ_VPN_W'(32'h3_FFFF);
      `DZ_SIZE_512G: return `DZ_VPN_W'(32'h7FF_FFFF);
      `DZ_SIZE_256T: return `DZ_VPN_W'(36'hF_FFFF_FFFF);
      default: return '0;
    endcase
  endfunction

  // Entries that stay valid beside the fill and that one lookup could hit together with it
  // Two entries meet when they have the same V, stage-1 Bare bit and ASID domain, the same VMID
  // at V=1, the same ASID or a global bit on either, and pages that overlap at the larger size.
  logic [ENTRIES-1:0] fill_duplicates;
  always_comb begin
    fill_duplicates = '0;
    if (fill_valid) begin
      for (int e = 0; e < ENTRIES; e++) begin
        automatic logic [`DZ_VPN_W-1:0] offset = offset_of(size_reg[e]) | offset_of(fill_size);
        fill_duplicates[e] = valid_next[e] && !fill_select[e] && (virt_reg[e] == key_virt) &&
            (!key_virt || (vmid_reg[e] == key_vmid)) && (s1bare_reg[e] == key_s1bare) &&
            (domain_reg[e] == key_domain) &&
            (global_reg[e] || fill_global || (asid_reg[e] == key_asid)) &&
            (((vpn_reg[e] ^ key_vpn) & ~offset) == '0);
      end
    end
  end

  // No two valid entries match any address
  a_one_entry_hits :
  assert property (@(posedge clk) disable iff (rst) $onehot0(hit_match));

  // A fill writes exactly one slot
  a_one_fill_slot :
  assert property (@(posedge clk) disable iff (rst) fill_valid |-> $onehot(fill_select));

  // A fill never meets a fence in one cycle
  a_fill_or_fence :
  assert property (@(posedge clk) disable iff (rst) !(fill_valid && fence_valid));

  // No translation is held twice in the array
  a_no_duplicate_fill :
  assert property (@(posedge clk) disable iff (rst) fill_valid |-> fill_duplicates == '0);

  /* verilator lint_off UNUSEDSIGNAL */
  wire unused = ^overlap;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule

bind dz_sp_array dz_sp_array_chk #(.ENTRIES(ENTRIES)) u_sp_array_chk (.*);
