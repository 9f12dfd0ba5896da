// Context and control

`include "dz_defs.vh"

module dz_ctrl #(
    parameter integer NUM_CORES = 8,
    parameter integer NUM_SLICES = 4,
    parameter integer HYP_EN = 1,
    parameter integer SVADU_EN = 1,
    parameter integer SVNAPOT_EN = 1,
    parameter integer PARITY_EN = 1,
    parameter integer ITLB_ENTRIES = 32,
    parameter integer DTLB_ENTRIES = 48,
    parameter integer SP_ENTRIES = 32,
    parameter integer MSHR_ENTRIES = 16,
    // SET_BITS is shared with the other units and shown in no register
    /* verilator lint_off UNUSEDPARAM */
    parameter integer SET_BITS = 8
    /* verilator lint_on UNUSEDPARAM */
) (
    input wire clk,
    input wire rst,

    // Context channels
    input  wire [         NUM_CORES-1:0] s_ctx_valid,
    output wire [         NUM_CORES-1:0] s_ctx_ready,
    input  wire [NUM_CORES*`DZ_XLEN-1:0] s_ctx_satp,
    input  wire [NUM_CORES*`DZ_XLEN-1:0] s_ctx_vsatp,
    input  wire [NUM_CORES*`DZ_XLEN-1:0] s_ctx_hgatp,
    input  wire [         NUM_CORES-1:0] s_ctx_sum,
    input  wire [         NUM_CORES-1:0] s_ctx_mxr,
    input  wire [         NUM_CORES-1:0] s_ctx_vsum,
    input  wire [         NUM_CORES-1:0] s_ctx_vmxr,
    input  wire [         NUM_CORES-1:0] s_ctx_madue,
    input  wire [         NUM_CORES-1:0] s_ctx_mpbmte,
    input  wire [         NUM_CORES-1:0] s_ctx_hadue,
    input  wire [         NUM_CORES-1:0] s_ctx_hpbmte,

    // Current context per core, domain included
    output wire [NUM_CORES*`DZ_CTX_W-1:0] ctx,

    // Drain handshake
    input  wire                 drain_start,
    output wire                 drain_done,
    output wire [NUM_CORES-1:0] m_drain_req,
    input  wire [NUM_CORES-1:0] m_drain_ack,

    // APB4 slave
    input  wire                      s_apb_psel,
    input  wire                      s_apb_penable,
    input  wire                      s_apb_pwrite,
    input  wire [`DZ_APB_ADDR_W-1:0] s_apb_paddr,
    input  wire [`DZ_APB_DATA_W-1:0] s_apb_pwdata,
    input  wire [               3:0] s_apb_pstrb,
    input  wire [               2:0] s_apb_pprot,
    output wire [`DZ_APB_DATA_W-1:0] s_apb_prdata,
    output wire                      s_apb_pready,
    output wire                      s_apb_pslverr,

    // Events
    input wire [ 2*NUM_CORES-1:0] event_lookup,
    input wire [ 2*NUM_CORES-1:0] event_hit,
    input wire [  NUM_SLICES-1:0] event_walk,
    input wire [  NUM_SLICES-1:0] event_pte_read,
    input wire [  NUM_SLICES-1:0] event_ad_retry,
    input wire [  NUM_SLICES-1:0] event_sweep,
    input wire                    event_fence,
    input wire [  NUM_SLICES-1:0] event_parity,
    input wire [NUM_SLICES*3-1:0] event_way_errors,
    input wire [NUM_SLICES*8-1:0] event_parity_set,
    input wire [NUM_SLICES*2-1:0] event_parity_way,

    // Status
    input wire                  fence_busy,
    input wire [NUM_SLICES-1:0] sweep_active
);

  localparam integer XLEN = `DZ_XLEN;
  localparam integer CTX_W = `DZ_CTX_W;
  localparam integer DOMAIN_W = `DZ_DOMAIN_W;
  localparam integer STATE_W = 3 * XLEN + 8;

  wire [NUM_CORES*DOMAIN_W-1:0] domain;

  // Ignore PPROT, every access is allowed
  wire unused_pprot = |s_apb_pprot;

  genvar core;

  // Context registers per core
  // A build without two-stage translation holds the guest fields at zero, and one without Svadu
  // holds both ADUE bits at zero.
  generate
    for (core = 0; core < NUM_CORES; core = core + 1) begin : g_core
      reg  [STATE_W-1:0] state_reg;
      reg  [STATE_W-1:0] state_next;
      wire [STATE_W-1:0] update;
      wire [STATE_W-1:0] keep_mask;

      assign update = {
        s_ctx_hpbmte[core],
        s_ctx_hadue[core],
        s_ctx_mpbmte[core],
        s_ctx_madue[core],
        s_ctx_vmxr[core],
        s_ctx_vsum[core],
        s_ctx_mxr[core],
        s_ctx_sum[core],
        s_ctx_hgatp[core*XLEN+:XLEN],
        s_ctx_vsatp[core*XLEN+:XLEN],
        s_ctx_satp[core*XLEN+:XLEN]
      };

      assign keep_mask = {
        HYP_EN != 0,
        (HYP_EN != 0) && (SVADU_EN != 0),
        1'b1,
        SVADU_EN != 0,
        HYP_EN != 0,
        HYP_EN != 0,
        1'b1,
        1'b1,
        {XLEN{HYP_EN != 0}},
        {XLEN{HYP_EN != 0}},
        {XLEN{1'b1}}
      };

      // Take an update while ready
      always @(*) begin
        state_next = state_reg;
        if (s_ctx_valid[core]) state_next = update & keep_mask;
      end

      always @(posedge clk) begin
        if (rst) state_reg <= {STATE_W{1'b0}};
        else state_reg <= state_next;
      end

      assign ctx[core*CTX_W+:CTX_W] = {domain[core*DOMAIN_W+:DOMAIN_W], state_reg};
    end
  endgenerate

  assign s_ctx_ready = {NUM_CORES{!rst}};

  // Drain handshake
  dz_drain #(
      .NUM_CORES(NUM_CORES)
  ) u_drain (
      .clk(clk),
      .rst(rst),
      .drain_start(drain_start),
      .drain_done(drain_done),
      .m_drain_req(m_drain_req),
      .m_drain_ack(m_drain_ack)
  );

  // Registers and counters
  dz_apb_regs #(
      .NUM_CORES(NUM_CORES),
      .NUM_SLICES(NUM_SLICES),
      .HYP_EN(HYP_EN),
      .SVADU_EN(SVADU_EN),
      .SVNAPOT_EN(SVNAPOT_EN),
      .PARITY_EN(PARITY_EN),
      .ITLB_ENTRIES(ITLB_ENTRIES),
      .DTLB_ENTRIES(DTLB_ENTRIES),
      .SP_ENTRIES(SP_ENTRIES),
      .MSHR_ENTRIES(MSHR_ENTRIES)
  ) u_regs (
      .clk(clk),
      .rst(rst),
      .s_apb_psel(s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite(s_apb_pwrite),
      .s_apb_paddr(s_apb_paddr),
      .s_apb_pwdata(s_apb_pwdata),
      .s_apb_pstrb(s_apb_pstrb),
      .s_apb_prdata(s_apb_prdata),
      .s_apb_pready(s_apb_pready),
      .s_apb_pslverr(s_apb_pslverr),
      .domain(domain),
      .event_lookup(event_lookup),
      .event_hit(event_hit),
      .event_walk(event_walk),
      .event_pte_read(event_pte_read),
      .event_ad_retry(event_ad_retry),
      .event_sweep(event_sweep),
      .event_fence(event_fence),
      .event_parity(event_parity),
      .event_way_errors(event_way_errors),
      .event_parity_set(event_parity_set),
      .event_parity_way(event_parity_way),
      .fence_busy(fence_busy),
      .sweep_active(sweep_active)
  );

endmodule
