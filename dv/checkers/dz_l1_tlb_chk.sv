// L1 TLB checker

`include "dz_defs.vh"

module dz_l1_tlb_chk #(
    parameter integer ENTRIES = 48,
    parameter integer TAG_W = 6,
    parameter integer NUM_SLICES = 4,
    parameter integer SVNAPOT_EN = 1
) (
    input wire clk,
    input wire rst,

    input wire             s_req_valid,
    input wire             s_req_ready,
    input wire [TAG_W-1:0] s_req_tag,
    input wire             m_rsp_valid,
    input wire [TAG_W-1:0] m_rsp_tag,

    input wire                   m_miss_valid,
    input wire [`DZ_SLICE_W-1:0] m_miss_slice,
    input wire [ `DZ_SLOT_W-1:0] m_miss_slot,
    input wire [ NUM_SLICES-1:0] m_miss_credit,

    input wire [           NUM_SLICES-1:0] s_ret_valid,
    input wire [NUM_SLICES*`DZ_SLOT_W-1:0] s_ret_slot,

    input wire fence_valid,
    input wire fence_ack,
    input wire fence_starve,
    input wire event_lookup,
    input wire event_hit,

    // Internal state
    input wire               req_accept,
    input wire               req_lookup,
    input wire [ENTRIES-1:0] lookup_match,
    input wire               answer_valid,
    input wire               fill_valid,
    input wire               hold_full,
    input wire               hold_valid_reg,
    input wire [        1:0] slot_state_reg[4],
    input wire               pend_miss_reg,
    input wire               pend_hold_reg,
    input wire [        1:0] pend_slot_reg,

    // Entry array
    input wire [   ENTRIES-1:0] entry_valid,
    input wire [   ENTRIES-1:0] entry_virt,
    input wire [   ENTRIES-1:0] entry_global,
    input wire [   ENTRIES-1:0] entry_s1bare,
    input wire [ `DZ_VPN_W-1:0] entry_vpn   [ENTRIES],
    input wire [`DZ_SIZE_W-1:0] entry_size  [ENTRIES],
    input wire [`DZ_ASID_W-1:0] entry_asid  [ENTRIES],
    input wire [`DZ_VMID_W-1:0] entry_vmid  [ENTRIES]
);

  localparam logic [1:0] SLOT_FREE = 2'd0;
  localparam logic [1:0] SLOT_SENT = 2'd2;
  localparam integer TAGS = 1 << TAG_W;

  bit   [TAGS-1:0] tag_open;
  logic [     3:0] credit_any;
  logic            returns_ok;
  logic            entries_ok;

  // VPN bits inside a page of the given size
  function automatic logic [26:0] page_mask(input logic [`DZ_SIZE_W-1:0] size);
    case (size)
      `DZ_SIZE_64K: return (SVNAPOT_EN != 0) ? 27'h000_000F : 27'h0;
      `DZ_SIZE_2M: return 27'h000_01FF;
      `DZ_SIZE_1G: return 27'h003_FFFF;
      `DZ_SIZE_512G: return 27'h7FF_FFFF;
      default: return 27'h0;
    endcase
  endfunction

  assign credit_any = 4'(m_miss_credit);

  // Track open tags
  always @(posedge clk) begin
    if (rst) begin
      tag_open <= '0;
    end else begin
      if (m_rsp_valid) tag_open[m_rsp_tag] <= 1'b0;
      if (s_req_valid && s_req_ready) tag_open[s_req_tag] <= 1'b1;
    end
  end

  // Check returns against sent slots
  always_comb begin
    returns_ok = 1'b1;
    for (int s = 0; s < NUM_SLICES; s++) begin
      if (s_ret_valid[s]) begin
        if (slot_state_reg[s_ret_slot[s*`DZ_SLOT_W+:`DZ_SLOT_W]] != SLOT_SENT) returns_ok = 1'b0;
        for (int t = s + 1; t < NUM_SLICES; t++) begin
          if (s_ret_valid[t] && (s_ret_slot[t*`DZ_SLOT_W+:`DZ_SLOT_W] ==
                                 s_ret_slot[s*`DZ_SLOT_W+:`DZ_SLOT_W])) begin
            returns_ok = 1'b0;
          end
        end
      end
    end
  end

  // Check that no two valid entries can match one lookup
  always_comb begin
    entries_ok = 1'b1;
    for (int a = 0; a < ENTRIES; a++) begin
      for (int b = a + 1; b < ENTRIES; b++) begin
        if (entry_valid[a] && entry_valid[b] && (entry_virt[a] == entry_virt[b]) &&
            (entry_global[a] || entry_global[b] || (entry_asid[a] == entry_asid[b])) &&
            (!entry_virt[a] || ((entry_vmid[a] == entry_vmid[b]) &&
                                (entry_s1bare[a] == entry_s1bare[b]))) &&
            (((entry_vpn[a] ^ entry_vpn[b]) &
              ~{11'h0, page_mask(
                entry_size[a]
            ) | page_mask(
                entry_size[b]
            )}) == '0)) begin
          entries_ok = 1'b0;
        end
      end
    end
  end

  // Reset
  a_quiet_in_reset :
  assert property (@(posedge clk) rst |-> !s_req_ready && !m_rsp_valid && !m_miss_valid &&
                   !fence_ack && !fence_starve && !event_lookup && !event_hit);

  // Requests and responses
  a_tag_not_reused :
  assert property (@(posedge clk) disable iff (rst)
                   s_req_valid && s_req_ready |-> !tag_open[s_req_tag] ||
                   (m_rsp_valid && m_rsp_tag == s_req_tag));
  a_response_has_request :
  assert property (@(posedge clk) disable iff (rst) m_rsp_valid |-> tag_open[m_rsp_tag]);
  a_one_response_source :
  assert property (@(posedge clk) disable iff (rst) !(answer_valid && req_accept));
  a_ready_low_while_held :
  assert property (@(posedge clk) disable iff (rst) hold_full |-> !s_req_ready);

  // Lookup results applied one cycle late
  a_claimed_slot_free :
  assert property (@(posedge clk) disable iff (rst)
                   pend_miss_reg && !pend_hold_reg |-> slot_state_reg[pend_slot_reg] == SLOT_FREE);
  a_claimed_hold_empty :
  assert property (@(posedge clk) disable iff (rst)
                   pend_miss_reg && pend_hold_reg |-> !hold_valid_reg);
  a_single_match :
  assert property (@(posedge clk) disable iff (rst) req_lookup |-> $onehot0(lookup_match));
  a_no_overlapping_entries :
  assert property (@(posedge clk) disable iff (rst) entries_ok);
  a_hit_counted :
  assert property (@(posedge clk) disable iff (rst) event_hit |-> event_lookup);

  // Misses and returns
  a_miss_has_credit :
  assert property (@(posedge clk) disable iff (rst) m_miss_valid |-> credit_any[m_miss_slice]);
  a_miss_slot_sent :
  assert property (@(posedge clk) disable iff (rst)
                   m_miss_valid |-> slot_state_reg[m_miss_slot] == SLOT_SENT);
  a_return_to_sent_slot :
  assert property (@(posedge clk) disable iff (rst) returns_ok);

  // Fences
  a_fence_acked :
  assert property (@(posedge clk) disable iff (rst) fence_valid |=> fence_ack);
  a_ack_has_fence :
  assert property (@(posedge clk) disable iff (rst) fence_ack |-> $past(fence_valid));
  a_fence_beats_fill :
  assert property (@(posedge clk) disable iff (rst) !(fill_valid && fence_valid));

endmodule

bind dz_l1_tlb dz_l1_tlb_chk #(
    .ENTRIES(ENTRIES),
    .TAG_W(TAG_W),
    .NUM_SLICES(NUM_SLICES),
    .SVNAPOT_EN(SVNAPOT_EN)
) checker_l1 (
    .clk(clk),
    .rst(rst),
    .s_req_valid(s_req_valid),
    .s_req_ready(s_req_ready),
    .s_req_tag(s_req_tag),
    .m_rsp_valid(m_rsp_valid),
    .m_rsp_tag(m_rsp_tag),
    .m_miss_valid(m_miss_valid),
    .m_miss_slice(m_miss_slice),
    .m_miss_slot(m_miss_slot),
    .m_miss_credit(m_miss_credit),
    .s_ret_valid(s_ret_valid),
    .s_ret_slot(s_ret_slot),
    .fence_valid(fence_valid),
    .fence_ack(fence_ack),
    .fence_starve(fence_starve),
    .event_lookup(event_lookup),
    .event_hit(event_hit),
    .req_accept(req_accept),
    .req_lookup(req_lookup),
    .lookup_match(lookup_match),
    .answer_valid(answer_valid),
    .fill_valid(fill_valid),
    .hold_full(hold_full),
    .hold_valid_reg(slots.hold_valid_reg),
    .slot_state_reg(slots.slot_state_reg),
    .pend_miss_reg(slots.pend_miss_reg),
    .pend_hold_reg(slots.pend_hold_reg),
    .pend_slot_reg(slots.pend_slot_reg),
    .entry_valid(array.valid_reg),
    .entry_virt(array.virt_reg),
    .entry_global(array.global_reg),
    .entry_s1bare(array.s1bare_reg),
    .entry_vpn(array.vpn_reg),
    .entry_size(array.size_reg),
    .entry_asid(array.asid_reg),
    .entry_vmid(array.vmid_reg)
);
