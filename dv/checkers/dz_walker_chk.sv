// Walker checker

`include "dz_defs.vh"

module dz_walker_chk #(
    parameter integer MSHR_W = 4,
    parameter integer IDS = 4
) (
    input wire clk,
    input wire rst,

    input wire s_start_valid,
    input wire s_start_ready,
    input wire [MSHR_W-1:0] s_start_mshr,

    input wire m_done_valid,
    input wire m_done_ready,
    input wire [MSHR_W-1:0] m_done_mshr,
    input wire m_done_marked,
    input wire [`DZ_FAULT_W-1:0] m_done_fault,
    input wire [`DZ_GPA_W-1:0] m_done_gpa,
    input wire m_done_implicit,
    input wire m_done_fill,
    input wire [`DZ_PPN_W-1:0] m_done_ppn,
    input wire [`DZ_SIZE_W-1:0] m_done_size,

    input wire s_mark_valid,
    input wire s_mark_settle,

    input wire m_rd_valid,
    input wire m_rd_ready,
    input wire [`DZ_AXI_ID_W-1:0] m_rd_id,
    input wire [`DZ_PA_W-1:0] m_rd_addr,
    input wire s_rdrsp_valid,
    input wire [`DZ_AXI_ID_W-1:0] s_rdrsp_id,

    input wire m_amo_valid,
    input wire m_amo_ready,
    input wire [`DZ_AXI_ID_W-1:0] m_amo_id,
    input wire [`DZ_PA_W-1:0] m_amo_addr,
    input wire [`DZ_XLEN-1:0] m_amo_compare,
    input wire [`DZ_XLEN-1:0] m_amo_swap,
    input wire s_amorsp_valid,
    input wire [`DZ_AXI_ID_W-1:0] s_amorsp_id,

    input wire event_walk,
    input wire event_pte_read,

    // Walk starts, step results and fence marks inside the walker
    input wire [`DZ_VPN_W-1:0] s_start_vpn,
    input wire s_start_virt,
    input wire [`DZ_SNAP_W-1:0] s_start_ctx,
    input wire start_fire,
    input wire [1:0] start_index,
    input wire step_valid,
    input wire [1:0] step_ctx,
    input wire step_marked,
    input wire [`DZ_WALK_ACTION_W-1:0] step_action,
    input wire step_gstage,
    input wire [`DZ_WALK_PURPOSE_W-1:0] step_purpose,
    input wire [1:0] step_s1_level,
    input wire step_s1_leaf,
    input wire step_g_table,
    input wire [`DZ_FAULT_W-1:0] step_fault,
    input wire step_g_paged,
    input wire [`DZ_PA_W-1:0] step_gpa,
    input wire ntlb_use,
    input wire [1:0] start_level,
    input wire [`DZ_FENCE_TYPE_W-1:0] s_mark_type,
    input wire [`DZ_ASID_W-1:0] s_mark_asid,
    input wire s_mark_asid_all,
    input wire [`DZ_VMID_W-1:0] s_mark_vmid,
    input wire s_mark_vmid_all,
    input wire s_mark_address,
    input wire [`DZ_VPN_W-1:4] s_mark_first,
    input wire [`DZ_VPN_W-1:4] s_mark_last,
    input wire [IDS-1:0] idle,
    input wire [IDS-1:0] finished,
    input wire [IDS-1:0] mark_hit,
    input wire [IDS-1:0] marked
);


  // Track transactions per ID, walks in flight and unsettled fences
  logic [IDS-1:0] outstanding;
  logic [MSHR_W:0] walks;
  logic [7:0] unsettled;
  logic [(1<<MSHR_W)-1:0] walking;

  always @(posedge clk) begin
    if (rst) begin
      outstanding <= '0;
      walks <= '0;
      unsettled <= '0;
      walking <= '0;
    end else begin
      for (int id = 0; id < IDS; id++) begin
        if ((m_rd_valid && m_rd_ready && (m_rd_id == id)) ||
            (m_amo_valid && m_amo_ready && (m_amo_id == id)))
          outstanding[id] <= 1'b1;
        else if ((s_rdrsp_valid && (s_rdrsp_id == id)) || (s_amorsp_valid && (s_amorsp_id == id)))
          outstanding[id] <= 1'b0;
      end
      walks <= walks + (MSHR_W + 1)'(s_start_valid && s_start_ready) -
          (MSHR_W + 1)'(m_done_valid && m_done_ready);
      unsettled <= unsettled + 8'(s_mark_valid) - 8'(s_mark_settle);
      if (s_start_valid && s_start_ready) walking[s_start_mshr] <= 1'b1;
      if (m_done_valid && m_done_ready) walking[m_done_mshr] <= 1'b0;
    end
  end

  // Reset holds every valid and ready low
  assert property (@(posedge clk) rst |-> !s_start_ready && !m_done_valid && !m_rd_valid &&
                   !m_amo_valid && !s_mark_settle)
  else $error("walker: valid or ready high in reset");

  // Requests hold until accepted
  assert property (@(posedge clk) disable iff (rst) m_rd_valid && !m_rd_ready |=>
                   m_rd_valid && $stable(
      m_rd_id
  ) && $stable(
      m_rd_addr
  ))
  else $error("walker: read request changed before acceptance");

  assert property (@(posedge clk) disable iff (rst) m_amo_valid && !m_amo_ready |=>
                   m_amo_valid && $stable(
      m_amo_id
  ) && $stable(
      m_amo_addr
  ) && $stable(
      m_amo_compare
  ) && $stable(
      m_amo_swap
  ))
  else $error("walker: atomic request changed before acceptance");

  // A marked walk presents no new atomic, first or retry
  assert property (@(posedge clk) disable iff (rst) m_amo_valid && !$past(
      m_amo_valid && !m_amo_ready
  ) |-> !marked[m_amo_id])
  else $error("walker: marked context %0d presented a new atomic", m_amo_id);

  // The slice takes no completion in a mark cycle, so a completion's mark is always registered
  assert property (@(posedge clk) disable iff (rst) s_mark_valid |-> !(m_done_valid && m_done_ready))
  else $error("walker: completion taken in a fence mark cycle");

  // A completion may only gain its mark while it waits
  assert property (@(posedge clk) disable iff (rst) m_done_valid && !m_done_ready |=>
                   m_done_valid && $stable(
      m_done_mshr
  ) && $stable(
      m_done_fault
  ) && $stable(
      m_done_gpa
  ) && $stable(
      m_done_implicit
  ) && $stable(
      m_done_ppn
  ) && $stable(
      m_done_size
  ) && ($past(
      m_done_marked
  ) -> m_done_marked))
  else $error("walker: completion changed before acceptance");

  assert property (@(posedge clk) disable iff (rst) m_done_valid && m_done_marked |-> !m_done_fill)
  else $error("walker: marked completion asks for a fill");

  // One transaction per ID, and responses only to outstanding IDs
  assert property (@(posedge clk) disable iff (rst) m_rd_valid |-> !outstanding[m_rd_id])
  else $error("walker: read on an ID with a transaction outstanding");

  assert property (@(posedge clk) disable iff (rst) m_amo_valid |-> !outstanding[m_amo_id])
  else $error("walker: atomic on an ID with a transaction outstanding");

  assert property (@(posedge clk) disable iff (rst) m_rd_valid && m_amo_valid |-> m_rd_id != m_amo_id)
  else $error("walker: read and atomic on one ID");

  assert property (@(posedge clk) disable iff (rst) s_rdrsp_valid |-> outstanding[s_rdrsp_id])
  else $error("walker: read response to an idle ID");

  assert property (@(posedge clk) disable iff (rst) s_amorsp_valid |-> outstanding[s_amorsp_id])
  else $error("walker: atomic response to an idle ID");

  // Walks in flight, each completed once
  assert property (@(posedge clk) disable iff (rst) walks <= (MSHR_W + 1)'(IDS))
  else $error("walker: more walks than contexts");

  assert property (@(posedge clk) disable iff (rst) s_start_valid && s_start_ready |->
                   !walking[s_start_mshr])
  else $error("walker: MSHR started twice");

  assert property (@(posedge clk) disable iff (rst) m_done_valid |-> walking[m_done_mshr])
  else $error("walker: completion for an MSHR that is not walking");

  assert property (@(posedge clk) disable iff (rst) s_start_ready |-> (walks < (MSHR_W + 1)'(IDS)) ||
                   (m_done_valid && m_done_ready))
  else $error("walker: start ready with every context busy");

  // Settle pulses follow marks in order
  assert property (@(posedge clk) disable iff (rst) s_mark_settle |-> unsettled != 0)
  else $error("walker: settle without an unsettled fence");

  assert property (@(posedge clk) disable iff (rst) unsettled < 8'd16)
  else $error("walker: too many unsettled fences");

  // Events
  assert property (@(posedge clk) disable iff (rst) event_pte_read == (m_rd_valid && m_rd_ready))
  else $error("walker: PTE read event mismatch");

  assert property (@(posedge clk) disable iff (rst) event_walk == (s_start_valid && s_start_ready))
  else $error("walker: walk event mismatch");

  // Control outputs are known out of reset
  assert property (@(posedge clk) disable iff (rst) !$isunknown(
      {s_start_ready, m_done_valid, m_rd_valid, m_amo_valid, s_mark_settle}
  ))
  else $error("walker: unknown control output");

  // Fence marking rule, checked against a shadow of each walk's stage-1 and G-stage progress
  logic [`DZ_VPN_W-1:0] shadow_vpn[IDS];
  logic [1:0] shadow_level[IDS];
  logic shadow_virt[IDS];
  logic shadow_s1_paged[IDS];
  logic shadow_g_paged[IDS];
  logic [`DZ_ASID_W-1:0] shadow_asid[IDS];
  logic [`DZ_VMID_W-1:0] shadow_vmid[IDS];
  logic [IDS-1:0] shadow_s1_wait;
  logic [IDS-1:0] shadow_leaf;
  logic [IDS-1:0] shadow_held;
  logic [IDS-1:0] shadow_g_started;
  logic [IDS-1:0] shadow_g_walk;
  logic [`DZ_VPN_W-1:4] shadow_g_block[IDS];

  wire [`DZ_MODE_W-1:0] start_s1_mode =
      s_start_ctx[`DZ_SNAP_S1_ATP_LO+`DZ_ATP_MODE_HI:`DZ_SNAP_S1_ATP_LO+`DZ_ATP_MODE_LO];
  wire [`DZ_MODE_W-1:0] start_g_mode = s_start_ctx[`DZ_SNAP_G_MODE_HI:`DZ_SNAP_G_MODE_LO];
  wire address_leaf_fence = s_mark_valid && s_mark_address && (s_mark_type != `DZ_FENCE_HGVMA);
  wire address_gpa_fence = s_mark_valid && s_mark_address && (s_mark_type == `DZ_FENCE_HGVMA);

  // Return 1 when a fence block lies in the page at a stage-1 level around a VPN
  function automatic logic page_meets(logic [`DZ_VPN_W-1:0] vpn, logic [1:0] level);
    logic [`DZ_VPN_W-1:0] span;
    span = (level == 2'd0) ? `DZ_VPN_W'('hF) : (level == 2'd1) ? `DZ_VPN_W'('h1FF) :
        (level == 2'd2) ? `DZ_VPN_W'('h3_FFFF) : `DZ_VPN_W'('h7FF_FFFF);
    return (((vpn ^ {s_mark_first, 4'd0}) & ~span) == '0) ||
        (((vpn ^ {s_mark_last, 4'd0}) & ~span) == '0);
  endfunction

  function automatic logic space_meets(int id);
    case (s_mark_type)
      `DZ_FENCE_SFENCE:
      return !shadow_virt[id] && (s_mark_asid_all || (s_mark_asid == shadow_asid[id]));
      `DZ_FENCE_HVVMA:
      return shadow_virt[id] && (s_mark_vmid == shadow_vmid[id]) &&
          (s_mark_asid_all || (s_mark_asid == shadow_asid[id]));
      default: return shadow_virt[id] && (s_mark_vmid_all || (s_mark_vmid == shadow_vmid[id]));
    endcase
  endfunction

  // Step result for a context
  function automatic logic step_for(int id);
    return step_valid && (step_ctx == id[1:0]);
  endfunction

  function automatic logic starts_stage1_read();
    return !step_marked && (((step_action == `DZ_WALK_ACTION_READ) && !step_gstage) ||
                            ((step_action == `DZ_WALK_ACTION_S1_START) && !step_g_paged) ||
                            ((step_action == `DZ_WALK_ACTION_TRANSLATE) && ntlb_use &&
                             (step_purpose == `DZ_WALK_PURPOSE_PTE)));
  endfunction

  always @(posedge clk) begin
    if (rst) begin
      shadow_s1_wait <= '0;
      shadow_leaf <= '0;
      shadow_held <= '0;
      shadow_g_started <= '0;
      shadow_g_walk <= '0;
    end else begin
      for (int id = 0; id < IDS; id++) begin
        if (start_fire && (start_index == id[1:0])) begin
          shadow_vpn[id] <= s_start_vpn;
          shadow_virt[id] <= s_start_virt;
          shadow_asid[id] <=
              s_start_ctx[`DZ_SNAP_S1_ATP_LO+`DZ_ATP_ASID_HI:`DZ_SNAP_S1_ATP_LO+`DZ_ATP_ASID_LO];
          shadow_vmid[id] <= s_start_ctx[`DZ_SNAP_G_VMID_HI:`DZ_SNAP_G_VMID_LO];
          shadow_s1_paged[id] <= (start_s1_mode == `DZ_MODE_SV39) ||
              (start_s1_mode == `DZ_MODE_SV48);
          shadow_g_paged[id] <= s_start_virt &&
              ((start_g_mode == `DZ_MODE_SV39) || (start_g_mode == `DZ_MODE_SV48));
          shadow_s1_wait[id] <= 1'b0;
          shadow_leaf[id] <= 1'b0;
          shadow_held[id] <= 1'b0;
          shadow_g_started[id] <= 1'b0;
          shadow_g_walk[id] <= 1'b0;
        end else if (step_for(id)) begin
          shadow_level[id] <= (step_action == `DZ_WALK_ACTION_S1_START) ? start_level :
              step_s1_level;
          shadow_s1_wait[id] <= starts_stage1_read();
          shadow_held[id] <= 1'b0;
          if (starts_stage1_read()) shadow_leaf[id] <= 1'b0;
          else if (step_s1_leaf) shadow_leaf[id] <= 1'b1;
          if ((step_action == `DZ_WALK_ACTION_TRANSLATE) ||
              ((step_action == `DZ_WALK_ACTION_S1_START) && step_g_paged))
            shadow_g_started[id] <= 1'b1;
          if ((step_action == `DZ_WALK_ACTION_TRANSLATE) && !ntlb_use) begin
            shadow_g_walk[id]  <= 1'b1;
            shadow_g_block[id] <= step_gpa[`DZ_GPA_W-1:`DZ_OFFSET_W+4];
          end else if (!step_g_table) begin
            shadow_g_walk[id] <= 1'b0;
          end
        end else if (address_leaf_fence && space_meets(
                id
            ) && shadow_s1_wait[id] && page_meets(
                shadow_vpn[id], shadow_level[id]
            )) begin
          shadow_held[id] <= 1'b1;
        end
      end
    end
  end

  for (genvar id = 0; id < IDS; id++) begin : gen_mark_rule
    // An address SFENCE.VMA or HFENCE.VVMA marks no walk that has no stage-1 read out and no leaf
    assert property (@(posedge clk) disable iff (rst)
                     address_leaf_fence && !idle[id] && !finished[id] && shadow_s1_paged[id] &&
                     !shadow_s1_wait[id] && !shadow_leaf[id] |-> !mark_hit[id])
    else $error("walker: address fence marked context %0d before its stage-1 leaf", id);

    // A fence held during a stage-1 read marks the walk when the read returns a leaf
    assert property (@(posedge clk) disable iff (rst) step_for(
        id
    ) && shadow_s1_wait[id] && step_s1_leaf &&
        (shadow_held[id] || (address_leaf_fence && space_meets(
        id
    ) && page_meets(
        shadow_vpn[id], shadow_level[id]
    ))) |-> mark_hit[id])
    else $error("walker: held fence did not mark context %0d at its leaf", id);

    // A stage-1 read that returns a table drops the fences held during it
    assert property (@(posedge clk) disable iff (rst) step_for(
        id
    ) && shadow_s1_wait[id] && !step_s1_leaf && (step_fault == `DZ_FAULT_NONE) &&
        !s_mark_valid |-> !mark_hit[id])
    else $error("walker: context %0d marked at a table PTE", id);

    // An address HFENCE.GVMA marks no nested walk that has started no G-stage translation
    assert property (@(posedge clk) disable iff (rst)
                     address_gpa_fence && shadow_g_paged[id] && !shadow_g_started[id] &&
                     !step_for(
        id
    ) |-> !mark_hit[id])
    else $error("walker: HFENCE.GVMA marked context %0d before any G-stage translation", id);

    // An address HFENCE.GVMA marks a walk whose G-stage walk for a page in its blocks is in flight
    assert property (@(posedge clk) disable iff (rst) address_gpa_fence && !idle[id] && space_meets(
        id
    ) && shadow_g_walk[id] && ((shadow_g_block[id] == s_mark_first) ||
                               (shadow_g_block[id] == s_mark_last)) |-> mark_hit[id] || marked[id])
    else $error("walker: HFENCE.GVMA left context %0d unmarked during its G-stage walk", id);
  end

endmodule

bind dz_walker dz_walker_chk #(
    .MSHR_W(MSHR_W)
) walker_chk (
    .clk            (clk),
    .rst            (rst),
    .s_start_valid  (s_start_valid),
    .s_start_ready  (s_start_ready),
    .s_start_mshr   (s_start_mshr),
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
    .s_mark_valid   (s_mark_valid),
    .s_mark_settle  (s_mark_settle),
    .m_rd_valid     (m_rd_valid),
    .m_rd_ready     (m_rd_ready),
    .m_rd_id        (m_rd_id),
    .m_rd_addr      (m_rd_addr),
    .s_rdrsp_valid  (s_rdrsp_valid),
    .s_rdrsp_id     (s_rdrsp_id),
    .m_amo_valid    (m_amo_valid),
    .m_amo_ready    (m_amo_ready),
    .m_amo_id       (m_amo_id),
    .m_amo_addr     (m_amo_addr),
    .m_amo_compare  (m_amo_compare),
    .m_amo_swap     (m_amo_swap),
    .s_amorsp_valid (s_amorsp_valid),
    .s_amorsp_id    (s_amorsp_id),
    .event_walk     (event_walk),
    .event_pte_read (event_pte_read),
    .s_start_vpn    (s_start_vpn),
    .s_start_virt   (s_start_virt),
    .s_start_ctx    (s_start_ctx),
    .start_fire     (start_fire),
    .start_index    (start_index),
    .step_valid     (step_valid),
    .step_ctx       (step_ctx),
    .step_marked    (step_marked),
    .step_action    (step_action),
    .step_gstage    (step_gstage),
    .step_purpose   (step_purpose),
    .step_s1_level  (step_s1_level),
    .step_s1_leaf   (step_s1_leaf),
    .step_g_table   (step_g_table),
    .step_fault     (step_fault),
    .step_g_paged   (step_g_paged),
    .step_gpa       (step_gpa),
    .ntlb_use       (ntlb_use),
    .start_level    (start_level),
    .s_mark_type    (s_mark_type),
    .s_mark_asid    (s_mark_asid),
    .s_mark_asid_all(s_mark_asid_all),
    .s_mark_vmid    (s_mark_vmid),
    .s_mark_vmid_all(s_mark_vmid_all),
    .s_mark_address (s_mark_address),
    .s_mark_first   (s_mark_first),
    .s_mark_last    (s_mark_last),
    .idle           (idle),
    .finished       (finished),
    .mark_hit       (mark_hit),
    .marked         (marked)
);
