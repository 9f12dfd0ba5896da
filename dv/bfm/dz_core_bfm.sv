// Core model for one core's TLB ports

`include "dz_defs.vh"

module dz_core_bfm
  import dz_bfm_pkg::*;
#(
    parameter int CORE  = 0,
    parameter int TAG_W = 6
) (
    input logic clk,
    input logic rst,
    input logic rst_next,
    input longint unsigned cycle,

    // I side
    output logic                     ireq_valid,
    input  logic                     ireq_ready,
    output logic [     `DZ_VA_W-1:0] ireq_va,
    output logic [    `DZ_ACC_W-1:0] ireq_access,
    output logic [   `DZ_PRIV_W-1:0] ireq_priv,
    output logic                     ireq_virt,
    output logic [        TAG_W-1:0] ireq_tag,
    input  logic                     irsp_valid,
    input  logic [        TAG_W-1:0] irsp_tag,
    input  logic [  `DZ_FAULT_W-1:0] irsp_fault,
    input  logic [    `DZ_PPN_W-1:0] irsp_ppn,
    input  logic [   `DZ_SIZE_W-1:0] irsp_size,
    input  logic [   `DZ_PBMT_W-1:0] irsp_pbmt,
    input  logic [`DZ_RSP_GPA_W-1:0] irsp_gpa,
    input  logic                     irsp_implicit,

    // D side
    output logic                     dreq_valid,
    input  logic                     dreq_ready,
    output logic [     `DZ_VA_W-1:0] dreq_va,
    output logic [    `DZ_ACC_W-1:0] dreq_access,
    output logic [   `DZ_PRIV_W-1:0] dreq_priv,
    output logic                     dreq_virt,
    output logic [        TAG_W-1:0] dreq_tag,
    input  logic                     drsp_valid,
    input  logic [        TAG_W-1:0] drsp_tag,
    input  logic [  `DZ_FAULT_W-1:0] drsp_fault,
    input  logic [    `DZ_PPN_W-1:0] drsp_ppn,
    input  logic [   `DZ_SIZE_W-1:0] drsp_size,
    input  logic [   `DZ_PBMT_W-1:0] drsp_pbmt,
    input  logic [`DZ_RSP_GPA_W-1:0] drsp_gpa,
    input  logic                     drsp_implicit,

    // Context
    output logic                ctx_valid,
    input  logic                ctx_ready,
    output logic [`DZ_XLEN-1:0] ctx_satp,
    output logic [`DZ_XLEN-1:0] ctx_vsatp,
    output logic [`DZ_XLEN-1:0] ctx_hgatp,
    output logic                ctx_sum,
    output logic                ctx_mxr,
    output logic                ctx_vsum,
    output logic                ctx_vmxr,
    output logic                ctx_madue,
    output logic                ctx_mpbmte,
    output logic                ctx_hadue,
    output logic                ctx_hpbmte,

    // Fence
    output logic                         fence_valid,
    input  logic                         fence_ready,
    output logic [ `DZ_FENCE_TYPE_W-1:0] fence_type,
    output logic [         `DZ_VA_W-1:0] fence_addr,
    output logic                         fence_addr_all,
    output logic [`DZ_FENCE_PAGES_W-1:0] fence_pages,
    output logic [       `DZ_ASID_W-1:0] fence_asid,
    output logic                         fence_asid_all,
    output logic [       `DZ_VMID_W-1:0] fence_vmid,
    output logic                         fence_vmid_all,
    input  logic                         fence_done,

    // Drain
    input  logic drain_req,
    output logic drain_ack
);

  // Presented operations (-1 when none)
  int cur_req[2];
  int gap_left[2];
  bit cur_ctx;
  ctx_t cur_ctx_value;
  int cur_fence;
  int fence_wait[$];
  longint unsigned drain_due[$];

  // Drive one side's request signals from the next cycle on
  task automatic drive_req(int side, int id);
    req_rec_t rec = reqs[id];
    reqs[id].present_cycle = cycle + 1;
    if (side == SIDE_I) begin
      ireq_valid  <= 1'b1;
      ireq_va     <= rec.va;
      ireq_access <= rec.access[`DZ_ACC_W-1:0];
      ireq_priv   <= rec.priv[`DZ_PRIV_W-1:0];
      ireq_virt   <= rec.virt;
      ireq_tag    <= rec.tag[TAG_W-1:0];
    end else begin
      dreq_valid  <= 1'b1;
      dreq_va     <= rec.va;
      dreq_access <= rec.access[`DZ_ACC_W-1:0];
      dreq_priv   <= rec.priv[`DZ_PRIV_W-1:0];
      dreq_virt   <= rec.virt;
      dreq_tag    <= rec.tag[TAG_W-1:0];
    end
  endtask

  // Record the acceptance of the presented request of one side
  task automatic accept_req(int side);
    int id = cur_req[side];
    if (reqs[id].present_cycle == 0 || reqs[id].present_cycle > cycle)
      bfm_error($sformatf(
                "core %0d side %0d: request %0d accepted at %0d, presented at %0d",
                CORE,
                side,
                id,
                cycle,
                reqs[id].present_cycle
                ));
    reqs[id].accepted = 1'b1;
    reqs[id].accept_cycle = cycle;
    reqs[id].ctx = ctx_now[CORE];
    cur_req[side] = -1;
    if (side == SIDE_I) ireq_valid <= 1'b0;
    else dreq_valid <= 1'b0;
  endtask

  // Record one response
  task automatic take_response(int side, int tag, int fault, longint unsigned ppn, int size,
                               int pbmt, longint unsigned gpa, bit implicit);
    int id = tag_owner[CORE][side][tag];
    if (id < 0 || !reqs.exists(id)) begin
      bfm_error($sformatf(
                "core %0d side %0d: response with tag %0d not outstanding", CORE, side, tag));
    end else if (!reqs[id].accepted) begin
      bfm_error($sformatf(
                "core %0d side %0d: response with tag %0d before its request", CORE, side, tag));
    end else begin
      reqs[id].answered = 1'b1;
      reqs[id].rsp_cycle = cycle;
      reqs[id].fault = fault;
      reqs[id].ppn = ppn;
      reqs[id].size = size;
      reqs[id].pbmt = pbmt;
      reqs[id].gpa = gpa;
      reqs[id].implicit = implicit;
      tag_owner[CORE][side][tag] = -1;
    end
  endtask

  // Present the next queued operations
  task automatic present_next();
    int found[2];
    found[0] = -1;
    found[1] = -1;
    if (cur_ctx) return;

    // Take a context update only once every earlier request is accepted
    if (core_q[CORE].size() > 0 && core_q[CORE][0].is_ctx) begin
      if (cur_req[SIDE_I] < 0 && cur_req[SIDE_D] < 0) begin
        cur_ctx = 1'b1;
        cur_ctx_value = core_q[CORE][0].ctx;
        core_q[CORE].delete(0);
        ctx_valid  <= 1'b1;
        ctx_satp   <= cur_ctx_value.satp;
        ctx_vsatp  <= cur_ctx_value.vsatp;
        ctx_hgatp  <= cur_ctx_value.hgatp;
        ctx_sum    <= cur_ctx_value.sum;
        ctx_mxr    <= cur_ctx_value.mxr;
        ctx_vsum   <= cur_ctx_value.vsum;
        ctx_vmxr   <= cur_ctx_value.vmxr;
        ctx_madue  <= cur_ctx_value.madue;
        ctx_mpbmte <= cur_ctx_value.mpbmte;
        ctx_hadue  <= cur_ctx_value.hadue;
        ctx_hpbmte <= cur_ctx_value.hpbmte;
        if (ctx_with_req[CORE]) present_with_ctx();
      end
      return;
    end

    // Find the oldest request of each side ahead of any context update
    for (int i = 0; i < core_q[CORE].size(); i++) begin
      if (core_q[CORE][i].is_ctx) break;
      if (found[core_q[CORE][i].side] < 0) found[core_q[CORE][i].side] = i;
    end
    for (int side = 1; side >= 0; side--) begin
      if (cur_req[side] < 0 && found[side] >= 0) begin
        int index = found[side];
        if (gap_left[side] < 0) gap_left[side] = core_q[CORE][index].gap;
        if (gap_left[side] > 0) begin
          gap_left[side]--;
        end else begin
          gap_left[side] = -1;
          cur_req[side]  = core_q[CORE][index].id;
          drive_req(side, cur_req[side]);
          core_q[CORE].delete(index);
          if (side == SIDE_D && found[SIDE_I] > index) found[SIDE_I]--;
        end
      end
    end
  endtask

  // Present the first request of each side queued behind a context update, in its cycle
  task automatic present_with_ctx();
    int found[2];
    found[0] = -1;
    found[1] = -1;
    for (int i = 0; i < core_q[CORE].size(); i++) begin
      if (core_q[CORE][i].is_ctx) break;
      if (found[core_q[CORE][i].side] < 0) found[core_q[CORE][i].side] = i;
    end
    for (int side = 1; side >= 0; side--) begin
      if (found[side] >= 0) begin
        cur_req[side] = core_q[CORE][found[side]].id;
        drive_req(side, cur_req[side]);
      end
    end

    // Remove the later entry first so the earlier index stays valid
    if (found[0] > found[1]) begin
      core_q[CORE].delete(found[0]);
      if (found[1] >= 0) core_q[CORE].delete(found[1]);
    end else begin
      if (found[1] >= 0) core_q[CORE].delete(found[1]);
      if (found[0] >= 0) core_q[CORE].delete(found[0]);
    end
  endtask

  // Present the next fence
  task automatic present_fence();
    fence_t fence;
    if (cur_fence >= 0 || fence_q[CORE].size() == 0) return;
    cur_fence = fence_q[CORE].pop_front();
    fences[cur_fence].present_cycle = cycle + 1;
    fence = fences[cur_fence].fence;
    fence_valid    <= 1'b1;
    fence_type     <= fence.ftype[`DZ_FENCE_TYPE_W-1:0];
    fence_addr     <= fence.addr;
    fence_addr_all <= fence.addr_all;
    fence_pages    <= fence.pages[`DZ_FENCE_PAGES_W-1:0];
    fence_asid     <= fence.asid[`DZ_ASID_W-1:0];
    fence_asid_all <= fence.asid_all;
    fence_vmid     <= fence.vmid[`DZ_VMID_W-1:0];
    fence_vmid_all <= fence.vmid_all;
  endtask

  // Present random transfers on every channel; in reset the block must take none of them
  task automatic present_refused();
    ireq_valid     <= 1'b1;
    ireq_va        <= {$urandom(), $urandom()};
    ireq_access    <= $urandom_range(3);
    ireq_priv      <= $urandom_range(3);
    ireq_virt      <= $urandom_range(1);
    ireq_tag       <= $urandom_range((1 << TAG_W) - 1);
    dreq_valid     <= 1'b1;
    dreq_va        <= {$urandom(), $urandom()};
    dreq_access    <= $urandom_range(3);
    dreq_priv      <= $urandom_range(3);
    dreq_virt      <= $urandom_range(1);
    dreq_tag       <= $urandom_range((1 << TAG_W) - 1);

    // Give a paged context, so that a context taken in reset would show in later answers
    ctx_valid      <= 1'b1;
    ctx_satp       <= {4'h9, 28'($urandom()), 32'($urandom())};
    ctx_vsatp      <= {4'h9, 28'($urandom()), 32'($urandom())};
    ctx_hgatp      <= {4'h9, 28'($urandom()), 32'($urandom())};
    ctx_sum        <= $urandom_range(1);
    ctx_mxr        <= $urandom_range(1);
    ctx_vsum       <= $urandom_range(1);
    ctx_vmxr       <= $urandom_range(1);
    ctx_madue      <= 1'b1;
    ctx_mpbmte     <= 1'b1;
    ctx_hadue      <= 1'b1;
    ctx_hpbmte     <= 1'b1;
    fence_valid    <= 1'b1;
    fence_type     <= $urandom_range(2);
    fence_addr     <= {$urandom(), $urandom()};
    fence_addr_all <= $urandom_range(1);
    fence_pages    <= $urandom_range(16'hffff);
    fence_asid     <= $urandom_range(16'hffff);
    fence_asid_all <= $urandom_range(1);
    fence_vmid     <= $urandom_range(14'h3fff);
    fence_vmid_all <= $urandom_range(1);
    drain_ack      <= $urandom_range(1);
  endtask

  // Clear every channel
  task automatic clear_all();
    ireq_valid  <= 1'b0;
    dreq_valid  <= 1'b0;
    ctx_valid   <= 1'b0;
    fence_valid <= 1'b0;
    drain_ack   <= 1'b0;
    cur_req[0] = -1;
    cur_req[1] = -1;
    gap_left[0] = -1;
    gap_left[1] = -1;
    cur_ctx = 1'b0;
    cur_fence = -1;
    fence_wait.delete();
    drain_due.delete();
  endtask


  // Advance one cycle
  task automatic step();
    if (rst) begin
      clear_all();

      // Present the first operations in the first cycle after reset
      if (!rst_next) begin
        present_next();
        present_fence();
      end else if (reset_stimulus) begin
        present_refused();
      end
    end else begin

      // Complete request handshakes
      if (ireq_valid && ireq_ready) accept_req(SIDE_I);
      if (dreq_valid && dreq_ready) accept_req(SIDE_D);

      // Complete the context handshake
      if (ctx_valid && ctx_ready) begin
        ctx_now[CORE] = cur_ctx_value;
        ctx_accept_log[CORE].push_back(cycle);
        cur_ctx = 1'b0;
        ctx_valid <= 1'b0;
      end

      // Record responses
      if (irsp_valid)
        take_response(SIDE_I, irsp_tag, irsp_fault, irsp_ppn, irsp_size, irsp_pbmt, irsp_gpa,
                      irsp_implicit);
      if (drsp_valid)
        take_response(SIDE_D, drsp_tag, drsp_fault, drsp_ppn, drsp_size, drsp_pbmt, drsp_gpa,
                      drsp_implicit);

      // Track fences
      if (fence_valid && fence_ready) begin
        fences[cur_fence].accepted = 1'b1;
        fences[cur_fence].accept_cycle = cycle;
        fence_wait.push_back(cur_fence);
        cur_fence = -1;
        fence_valid <= 1'b0;
      end
      if (fence_done) begin
        if (fence_wait.size() == 0) begin
          bfm_error($sformatf("core %0d: fence done with no fence outstanding", CORE));
        end else begin
          int id = fence_wait.pop_front();
          fences[id].done = 1'b1;
          fences[id].done_cycle = cycle;
        end
      end

      // Acknowledge drains in order after the drain time
      if (drain_req) begin
        int delay = drain_delay[CORE] < 1 ? 1 : drain_delay[CORE];
        drain_due.push_back(cycle + delay);
        drain_req_log[CORE].push_back(cycle);
      end
      drain_ack <= 1'b0;
      if (drain_due.size() > 0 && drain_due[0] <= cycle + 1) begin
        drain_ack <= 1'b1;
        drain_ack_log[CORE].push_back(cycle + 1);
        void'(drain_due.pop_front());
      end

      // Acknowledge with no drain request at the cycles the test asked for
      if (drain_ack_unrequested[CORE].size() > 0 &&
          drain_ack_unrequested[CORE][0] <= cycle + 1) begin
        drain_ack <= 1'b1;
        void'(drain_ack_unrequested[CORE].pop_front());
      end

      present_next();
      present_fence();
    end
  endtask

  always @(posedge clk) step();

endmodule
