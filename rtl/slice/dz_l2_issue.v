// L2 stage-1 issue

`include "dz_defs.vh"

module dz_l2_issue #(
    parameter integer NUM_SLICES = 4,
    parameter integer SET_BITS = 8,
    parameter integer MSHR_W = 4,
    parameter integer HISTORY = 32
) (
    input wire clk,
    input wire rst,

    // Registered fence step and the fill written this cycle
    input wire                 step_valid,
    input wire                 step_read,
    input wire [ SET_BITS-1:0] step_set,
    input wire [`DZ_VPN_W-1:0] step_vpn,
    input wire                 step_mark,
    input wire                 write_cycle,

    // Requests from the network
    input  wire                   s_req_valid,
    output wire                   s_req_ready,
    input  wire [   `DZ_PORT_W:0] s_req_entry,
    input  wire [ `DZ_PORT_W-1:0] s_req_port,
    input  wire [ `DZ_SLOT_W-1:0] s_req_slot,
    input  wire [  `DZ_VPN_W-1:0] s_req_vpn,
    input  wire [  `DZ_ACC_W-1:0] s_req_access,
    input  wire [ `DZ_PRIV_W-1:0] s_req_priv,
    input  wire                   s_req_virt,
    input  wire [ `DZ_SNAP_W-1:0] s_req_ctx,
    input  wire                   s_req_nofill,
    input  wire [`DZ_EPOCH_W-1:0] s_req_epoch,
    input  wire                   s_req_probe,

    // Walk completions
    input  wire                   s_done_valid,
    output wire                   s_done_ready,
    input  wire [     MSHR_W-1:0] s_done_mshr,
    input  wire                   s_done_marked,
    input  wire [`DZ_FAULT_W-1:0] s_done_fault,
    input  wire [  `DZ_GPA_W-1:0] s_done_gpa,
    input  wire                   s_done_implicit,
    input  wire                   s_done_fill,
    input  wire [  `DZ_PPN_W-1:0] s_done_ppn,
    input  wire [ `DZ_SIZE_W-1:0] s_done_size,
    input  wire [ `DZ_PBMT_W-1:0] s_done_pbmt,
    input  wire                   s_done_global,
    input  wire [ `DZ_PERM_W-1:0] s_done_perm,
    input  wire [`DZ_GPERM_W-1:0] s_done_gperm,
    input  wire [ `DZ_SIZE_W-1:0] s_done_s1_size,

    // Miss handler: replays
    input  wire                  s_replay_valid,
    output wire                  s_replay_ready,
    input  wire [    MSHR_W-1:0] s_replay_index,
    input  wire [`DZ_PORT_W-1:0] s_replay_port,
    input  wire [`DZ_SLOT_W-1:0] s_replay_slot,
    input  wire [ `DZ_VPN_W-1:0] s_replay_vpn,
    input  wire [ `DZ_ACC_W-1:0] s_replay_access,
    input  wire [`DZ_PRIV_W-1:0] s_replay_priv,
    input  wire                  s_replay_virt,
    input  wire [`DZ_SNAP_W-1:0] s_replay_ctx,
    input  wire                  s_replay_nofill,

    // Miss handler: entry of a walk completion
    output wire [    MSHR_W-1:0] done_index,
    input  wire [`DZ_PORT_W-1:0] done_port,
    input  wire [`DZ_SLOT_W-1:0] done_slot,
    input  wire [ `DZ_VPN_W-1:0] done_vpn,
    input  wire [ `DZ_ACC_W-1:0] done_access,
    input  wire [`DZ_PRIV_W-1:0] done_priv,
    input  wire                  done_virt,
    input  wire [`DZ_SNAP_W-1:0] done_ctx,
    input  wire                  done_nofill,
    input  wire                  done_stale,
    input  wire [   HISTORY-1:0] done_cover,

    // Sweep engine
    input  wire                s_sweep_valid,
    output wire                s_sweep_ready,
    input  wire [SET_BITS-1:0] s_sweep_set,

    // Stage-1 read and fence count
    output wire                   sram_read,
    output reg  [   SET_BITS-1:0] s1_set,
    output wire [`DZ_EPOCH_W-1:0] epoch,

    // Stage-2 registers
    output reg p2_valid_reg,
    output reg [`DZ_L2_OP_W-1:0] p2_op_reg,
    output reg [SET_BITS-1:0] p2_set_reg,
    output reg p2_sram_reg,
    output reg [`DZ_VPN_W-1:0] p2_vpn_reg,
    output reg [`DZ_PORT_W:0] p2_entry_reg,
    output reg [`DZ_PORT_W-1:0] p2_port_reg,
    output reg [`DZ_SLOT_W-1:0] p2_slot_reg,
    output reg [`DZ_ACC_W-1:0] p2_access_reg,
    output reg [`DZ_PRIV_W-1:0] p2_priv_reg,
    output reg p2_virt_reg,
    output reg [`DZ_SNAP_W-1:0] p2_ctx_reg,
    output reg p2_nofill_reg,
    output reg [`DZ_EPOCH_W-1:0] p2_epoch_reg,
    output reg p2_probe_reg,
    output reg [`DZ_EPOCH_W-1:0] p2_stamp_reg,
    output reg [MSHR_W-1:0] p2_mshr_reg,
    output reg p2_marked_reg,
    output reg [`DZ_FAULT_W-1:0] p2_fault_reg,
    output reg [`DZ_GPA_W-1:0] p2_gpa_reg,
    output reg p2_implicit_reg,
    output reg p2_fill_reg,
    output reg [`DZ_PPN_W-1:0] p2_ppn_reg,
    output reg [`DZ_SIZE_W-1:0] p2_size_reg,
    output reg [`DZ_PBMT_W-1:0] p2_pbmt_reg,
    output reg p2_global_reg,
    output reg [`DZ_PERM_W-1:0] p2_perm_reg,
    output reg [`DZ_GPERM_W-1:0] p2_gperm_reg,
    output reg [`DZ_SIZE_W-1:0] p2_s1_size_reg,
    output reg [HISTORY-1:0] p2_cover_reg
);

  // The shared hash functions read only some VPN bits
  /* verilator lint_off UNUSEDSIGNAL */
  `include "dz_func.vh"
  /* verilator lint_on UNUSEDSIGNAL */

  // Operations
  localparam integer OP_W = `DZ_L2_OP_W;
  localparam [OP_W-1:0] OP_FENCE = `DZ_L2_OP_FENCE;
  localparam [OP_W-1:0] OP_DONE = `DZ_L2_OP_DONE;
  localparam [OP_W-1:0] OP_REPLAY = `DZ_L2_OP_REPLAY;
  localparam [OP_W-1:0] OP_REQ = `DZ_L2_OP_REQ;
  localparam [OP_W-1:0] OP_SWEEP = `DZ_L2_OP_SWEEP;

  localparam [1:0] SWEEP_WAIT_MAX = 2'd3;

  // Reads that passed a waiting sweep
  reg [1:0] sweep_wait_reg;
  reg [1:0] sweep_wait_next;

  // Phase-1 fence operations entered, counted modulo the epoch width
  reg [`DZ_EPOCH_W-1:0] epoch_reg;
  reg [`DZ_EPOCH_W-1:0] epoch_next;

  // Fill nothing from a completion whose miss a fence of all addresses made stale
  // Address fences are judged against its leaf page in stage 2.
  wire done_skip = done_nofill || done_stale;

  // Arbitrate stage 1
  // Every 4 KiB completion counts as a set read, filled or not, which keeps its
  // mark and fill flags out of the arbitration and the set index early enough for
  // the valid-bit read. A completion that fills nothing then reads the macros for
  // nothing or waits out a write cycle.
  // A registered fence step holds stage 1 for itself, so in a fill's write cycle
  // stage 1 idles rather than let a younger operation pass the fence.
  wire sweep_forced = s_sweep_valid && (sweep_wait_reg == SWEEP_WAIT_MAX);
  wire done_read = s_done_size == `DZ_SIZE_4K;
  wire done_sram = done_read && s_done_fill && !s_done_marked && !done_skip;
  wire sel_fence = !rst && step_valid && !write_cycle;
  wire sel_sweep_forced = !rst && !step_valid && !write_cycle && sweep_forced;
  wire op_open = !rst && !step_valid && !sel_sweep_forced;
  wire done_open = op_open && (!write_cycle || !done_read);
  wire sel_done = done_open && s_done_valid;
  wire lookup_open = op_open && !s_done_valid && !write_cycle;
  wire sel_replay = lookup_open && s_replay_valid;
  wire req_open = lookup_open && !s_replay_valid;
  wire sel_req = req_open && s_req_valid;
  wire sel_sweep = sel_sweep_forced || (req_open && !s_req_valid && s_sweep_valid);
  wire fence_read = sel_fence && step_read;
  assign sram_read = fence_read || (sel_done && done_read) || sel_replay || sel_req || sel_sweep;
  wire sram_use = fence_read || (sel_done && done_sram) || sel_replay || sel_req || sel_sweep;
  wire sel_any = sel_fence || sel_done || sel_replay || sel_req || sel_sweep;

  assign s_req_ready = req_open;
  assign s_done_ready = done_open;
  assign s_replay_ready = lookup_open;
  assign s_sweep_ready = sel_sweep;
  assign done_index = s_done_mshr;

  // Select stage-1 operation
  reg [OP_W-1:0] s1_op;
  reg [`DZ_VPN_W-1:0] s1_vpn;
  reg [`DZ_PORT_W-1:0] s1_port;
  reg [`DZ_SLOT_W-1:0] s1_slot;
  reg [`DZ_ACC_W-1:0] s1_access;
  reg [`DZ_PRIV_W-1:0] s1_priv;
  reg s1_virt;
  reg [`DZ_SNAP_W-1:0] s1_ctx;
  reg s1_nofill;
  always @(*) begin
    s1_op = OP_REQ;
    s1_vpn = s_req_vpn;
    s1_port = s_req_port;
    s1_slot = s_req_slot;
    s1_access = s_req_access;
    s1_priv = s_req_priv;
    s1_virt = s_req_virt;
    s1_ctx = s_req_ctx;
    s1_nofill = s_req_nofill;
    if (sel_done) begin
      s1_op = OP_DONE;
      s1_vpn = done_vpn;
      s1_port = done_port;
      s1_slot = done_slot;
      s1_access = done_access;
      s1_priv = done_priv;
      s1_virt = done_virt;
      s1_ctx = done_ctx;
      s1_nofill = done_skip;
    end else if (sel_replay) begin
      s1_op = OP_REPLAY;
      s1_vpn = s_replay_vpn;
      s1_port = s_replay_port;
      s1_slot = s_replay_slot;
      s1_access = s_replay_access;
      s1_priv = s_replay_priv;
      s1_virt = s_replay_virt;
      s1_ctx = s_replay_ctx;
      s1_nofill = s_replay_nofill;
    end
    if (sel_fence) begin
      s1_op  = OP_FENCE;
      s1_vpn = step_vpn;
    end else if (sel_sweep) begin
      s1_op = OP_SWEEP;
    end
    if (sel_fence) s1_set = step_set;
    else if (sel_sweep) s1_set = s_sweep_set;
    else s1_set = dz_set_of(s1_vpn, NUM_SLICES, SET_BITS);
  end

  // Count fence operations as they enter
  always @(*) begin
    epoch_next = epoch_reg + {{(`DZ_EPOCH_W - 1) {1'b0}}, step_mark};
  end

  // Count reads that pass a waiting sweep
  always @(*) begin
    sweep_wait_next = sweep_wait_reg;
    if (sel_sweep) sweep_wait_next = 2'd0;
    else if (sram_read && s_sweep_valid && sweep_wait_reg != SWEEP_WAIT_MAX) begin
      sweep_wait_next = sweep_wait_reg + 1'b1;
    end
  end

  assign epoch = epoch_reg;

  // Control registers
  always @(posedge clk) begin
    if (rst) begin
      p2_valid_reg <= 1'b0;
      sweep_wait_reg <= 2'd0;
      epoch_reg <= {`DZ_EPOCH_W{1'b0}};
    end else begin
      p2_valid_reg <= sel_any;
      sweep_wait_reg <= sweep_wait_next;
      epoch_reg <= epoch_next;
    end
  end

  // Capture the ingress entry, its epoch and probe bit only when a request is taken
  // The enable also keeps a gate between the slice's input ports and these flops.
  always @(posedge clk) begin
    if (sel_req) begin
      p2_entry_reg <= s_req_entry;
      p2_epoch_reg <= s_req_epoch;
      p2_probe_reg <= s_req_probe;
    end
  end

  // Stamp every operation with the fences that entered ahead of it
  // A fence takes stage 1 alone and marks walks there, so a completion taken here can no longer
  // be marked, and a fence entering later clears nothing that this lookup reads.
  always @(posedge clk) begin
    p2_stamp_reg <= epoch_reg;
  end

  // Stage-2 payload
  always @(posedge clk) begin
    p2_op_reg <= s1_op;
    p2_set_reg <= s1_set;
    p2_sram_reg <= sram_use;
    p2_vpn_reg <= s1_vpn;
    p2_port_reg <= s1_port;
    p2_slot_reg <= s1_slot;
    p2_access_reg <= s1_access;
    p2_priv_reg <= s1_priv;
    p2_virt_reg <= s1_virt;
    p2_ctx_reg <= s1_ctx;
    p2_nofill_reg <= s1_nofill;
    p2_mshr_reg <= sel_done ? s_done_mshr : s_replay_index;
    p2_marked_reg <= s_done_marked;
    p2_fault_reg <= s_done_fault;
    p2_gpa_reg <= s_done_gpa;
    p2_implicit_reg <= s_done_implicit;
    p2_fill_reg <= s_done_fill;
    p2_ppn_reg <= s_done_ppn;
    p2_size_reg <= s_done_size;
    p2_pbmt_reg <= s_done_pbmt;
    p2_global_reg <= s_done_global;
    p2_perm_reg <= s_done_perm;
    p2_gperm_reg <= s_done_gperm;
    p2_s1_size_reg <= s_done_s1_size;
  end

  // Capture the address fences of a completion's miss only when a completion is taken
  always @(posedge clk) begin
    if (sel_done) p2_cover_reg <= done_cover;
  end

endmodule
