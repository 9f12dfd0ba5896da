// APB register file

`include "dz_defs.vh"

module dz_apb_regs #(
    parameter integer NUM_CORES = 8,
    parameter integer NUM_SLICES = 4,
    parameter integer HYP_EN = 1,
    parameter integer SVADU_EN = 1,
    parameter integer SVNAPOT_EN = 1,
    parameter integer PARITY_EN = 1,
    parameter integer ITLB_ENTRIES = 32,
    parameter integer DTLB_ENTRIES = 48,
    parameter integer SP_ENTRIES = 32,
    parameter integer MSHR_ENTRIES = 16
) (
    input wire clk,
    input wire rst,

    // APB4 slave
    input  wire                      s_apb_psel,
    input  wire                      s_apb_penable,
    input  wire                      s_apb_pwrite,
    input  wire [`DZ_APB_ADDR_W-1:0] s_apb_paddr,
    input  wire [`DZ_APB_DATA_W-1:0] s_apb_pwdata,
    input  wire [               3:0] s_apb_pstrb,
    output wire [`DZ_APB_DATA_W-1:0] s_apb_prdata,
    output wire                      s_apb_pready,
    output wire                      s_apb_pslverr,

    // ASID domain per core
    output wire [NUM_CORES*`DZ_DOMAIN_W-1:0] domain,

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

  localparam integer DATA_W = `DZ_APB_DATA_W;
  localparam integer ADDR_W = `DZ_APB_ADDR_W;
  localparam integer DOMAIN_W = `DZ_DOMAIN_W;
  localparam integer LOG_W = 14;
  localparam integer PARITY_POP_W = $clog2(4 * NUM_SLICES + 1);

  // Register fields
  localparam integer CTRL_COUNT_EN = 0;
  localparam integer CTRL_COUNT_CLEAR = 1;
  localparam integer LOG_VALID = 31;

  // Build and size words
  // Sv39, Sv48 and Sv57 are built on every configuration, their G-stage modes only with HYP_EN.
  localparam [2:0] STAGE1_MODES = 3'b111;
  localparam [2:0] G_STAGE_MODES = (HYP_EN != 0) ? 3'b111 : 3'b000;
  localparam [DATA_W-1:0] BUILD_VALUE = {
    13'd0,
    G_STAGE_MODES,
    1'b0,
    STAGE1_MODES,
    PARITY_EN != 0,
    SVNAPOT_EN != 0,
    SVADU_EN != 0,
    HYP_EN != 0,
    NUM_SLICES[3:0],
    NUM_CORES[3:0]
  };
  localparam [DATA_W-1:0] SIZES_VALUE = {
    MSHR_ENTRIES[7:0], SP_ENTRIES[7:0], ITLB_ENTRIES[7:0], DTLB_ENTRIES[7:0]
  };

  // Register addresses of a core and a counter
  // Only the low bits of the constant index reach the address.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic [ADDR_W-1:0] domain_address;
    input integer core;
    begin
      domain_address = `DZ_REG_DOMAIN_BASE + core[ADDR_W-1:0] * 4;
    end
  endfunction

  function automatic [ADDR_W-1:0] counter_address;
    input integer counter;
    begin
      counter_address = `DZ_REG_COUNTER_BASE + counter[ADDR_W-1:0] * 8;
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  reg count_enable_reg;
  reg count_enable_next;
  reg [NUM_CORES*DOMAIN_W-1:0] domain_reg;
  reg [NUM_CORES*DOMAIN_W-1:0] domain_next;
  reg [DATA_W-1:0] read_data_reg;
  reg [DATA_W-1:0] read_data_next;
  reg error_reg;
  reg error_next;
  reg mapped;
  reg writable;
  wire [31:0] parity_count;
  wire [LOG_W-1:0] parity_log;
  wire parity_log_valid;

  wire setup = s_apb_psel && !s_apb_penable && !rst;
  wire access = s_apb_psel && s_apb_penable && !rst;
  wire write_access = access && s_apb_pwrite;
  wire count_clear;
  wire log_clear;
  wire [`DZ_CNT_NUM*64-1:0] counter_value;

  // Bytes 1 and 2 hold no writable field
  wire unused_strobes = |s_apb_pstrb[2:1];

  integer core;
  integer counter;
  integer reset_core;

  // Decode writes
  assign count_clear = write_access && s_apb_paddr == `DZ_REG_CTRL && s_apb_pstrb[0] &&
      s_apb_pwdata[CTRL_COUNT_CLEAR];
  assign log_clear = write_access && s_apb_paddr == `DZ_REG_PARITY_LOG && s_apb_pstrb[3] &&
      s_apb_pwdata[LOG_VALID];

  always @(*) begin
    count_enable_next = count_enable_reg;
    if (write_access && s_apb_paddr == `DZ_REG_CTRL && s_apb_pstrb[0]) begin
      count_enable_next = s_apb_pwdata[CTRL_COUNT_EN];
    end
    domain_next = domain_reg;
    for (core = 0; core < NUM_CORES; core = core + 1) begin
      if (write_access && s_apb_paddr == domain_address(core) && s_apb_pstrb[0]) begin
        domain_next[core*DOMAIN_W+:DOMAIN_W] = s_apb_pwdata[DOMAIN_W-1:0];
      end
    end
  end

  // Decode reads in the setup phase
  // Read data and the error are registered in the setup phase and driven in the access phase,
  // so no path runs from PADDR to PRDATA.
  always @(*) begin
    mapped = 1'b1;
    writable = 1'b0;
    read_data_next = {DATA_W{1'b0}};
    case (s_apb_paddr)
      `DZ_REG_ID: read_data_next = `DZ_ID_VALUE;
      `DZ_REG_VERSION: read_data_next = `DZ_VERSION_VALUE;
      `DZ_REG_BUILD: read_data_next = BUILD_VALUE;
      `DZ_REG_SIZES: read_data_next = SIZES_VALUE;
      `DZ_REG_CTRL: begin
        read_data_next[CTRL_COUNT_EN] = count_enable_reg;
        writable = 1'b1;
      end
      `DZ_REG_STATUS: begin
        read_data_next[0] = fence_busy;
        read_data_next[4+:NUM_SLICES] = sweep_active;
      end
      `DZ_REG_PARITY_COUNT: read_data_next = parity_count;
      `DZ_REG_PARITY_LOG: begin
        read_data_next[LOG_W-1:0] = parity_log;
        read_data_next[LOG_VALID] = parity_log_valid;
        writable = 1'b1;
      end
      default: mapped = 1'b0;
    endcase
    for (core = 0; core < NUM_CORES; core = core + 1) begin
      if (s_apb_paddr == domain_address(core)) begin
        read_data_next[DOMAIN_W-1:0] = domain_reg[core*DOMAIN_W+:DOMAIN_W];
        mapped = 1'b1;
        writable = 1'b1;
      end
    end
    for (counter = 0; counter < `DZ_CNT_NUM; counter = counter + 1) begin
      if (s_apb_paddr == counter_address(counter)) begin
        read_data_next = counter_value[counter*64+:32];
        mapped = 1'b1;
      end
      if (s_apb_paddr == counter_address(counter) + 12'd4) begin
        read_data_next = counter_value[counter*64+32+:32];
        mapped = 1'b1;
      end
    end
    error_next = !mapped || (s_apb_pwrite && !writable);
    if (s_apb_pwrite || !mapped) read_data_next = {DATA_W{1'b0}};
  end

  always @(posedge clk) begin
    if (rst) begin
      count_enable_reg <= 1'b1;
      error_reg <= 1'b0;
      read_data_reg <= {DATA_W{1'b0}};
    end else begin
      count_enable_reg <= count_enable_next;
      if (setup) begin
        error_reg <= error_next;
        read_data_reg <= read_data_next;
      end
    end
  end

  // Reset each domain to its core index
  always @(posedge clk) begin
    for (reset_core = 0; reset_core < NUM_CORES; reset_core = reset_core + 1) begin
      if (rst) begin
        domain_reg[reset_core*DOMAIN_W+:DOMAIN_W] <= reset_core[DOMAIN_W-1:0];
      end else begin
        domain_reg[reset_core*DOMAIN_W+:DOMAIN_W] <= domain_next[reset_core*DOMAIN_W+:DOMAIN_W];
      end
    end
  end

  // Performance counters
  dz_event_counter #(
      .EVENTS(2 * NUM_CORES)
  ) u_lookups (
      .clk(clk),
      .rst(rst),
      .enable(count_enable_reg),
      .clear(count_clear),
      .event_pulse(event_lookup),
      .count(counter_value[`DZ_CNT_LOOKUPS*64+:64])
  );

  dz_event_counter #(
      .EVENTS(2 * NUM_CORES)
  ) u_hits (
      .clk(clk),
      .rst(rst),
      .enable(count_enable_reg),
      .clear(count_clear),
      .event_pulse(event_hit),
      .count(counter_value[`DZ_CNT_HITS*64+:64])
  );

  dz_event_counter #(
      .EVENTS(NUM_SLICES)
  ) u_walks (
      .clk(clk),
      .rst(rst),
      .enable(count_enable_reg),
      .clear(count_clear),
      .event_pulse(event_walk),
      .count(counter_value[`DZ_CNT_WALKS*64+:64])
  );

  dz_event_counter #(
      .EVENTS(NUM_SLICES)
  ) u_pte_reads (
      .clk(clk),
      .rst(rst),
      .enable(count_enable_reg),
      .clear(count_clear),
      .event_pulse(event_pte_read),
      .count(counter_value[`DZ_CNT_PTE_READS*64+:64])
  );

  dz_event_counter #(
      .EVENTS(NUM_SLICES)
  ) u_ad_retries (
      .clk(clk),
      .rst(rst),
      .enable(count_enable_reg),
      .clear(count_clear),
      .event_pulse(event_ad_retry),
      .count(counter_value[`DZ_CNT_AD_RETRIES*64+:64])
  );

  dz_event_counter #(
      .EVENTS(1)
  ) u_fences (
      .clk(clk),
      .rst(rst),
      .enable(count_enable_reg),
      .clear(count_clear),
      .event_pulse(event_fence),
      .count(counter_value[`DZ_CNT_FENCES*64+:64])
  );

  dz_event_counter #(
      .EVENTS(NUM_SLICES)
  ) u_sweeps (
      .clk(clk),
      .rst(rst),
      .enable(count_enable_reg),
      .clear(count_clear),
      .event_pulse(event_sweep),
      .count(counter_value[`DZ_CNT_SWEEPS*64+:64])
  );

  // Parity error count and log
  generate
    if (PARITY_EN != 0) begin : g_parity
      reg [PARITY_POP_W-1:0] pop_reg;
      reg [PARITY_POP_W-1:0] pop_next;
      reg [NUM_SLICES-1:0] error_valid_reg;
      reg [NUM_SLICES*8-1:0] error_set_reg;
      reg [NUM_SLICES*2-1:0] error_way_reg;
      reg [31:0] count_reg;
      reg [31:0] count_next;
      reg [LOG_W-1:0] log_reg;
      reg [LOG_W-1:0] log_next;
      reg log_valid_reg;
      reg log_valid_next;
      reg [PARITY_POP_W-1:0] slice_ways;
      reg [32:0] sum;
      integer slice;

      // Count failing ways, saturating
      always @(*) begin
        pop_next = {PARITY_POP_W{1'b0}};
        for (slice = 0; slice < NUM_SLICES; slice = slice + 1) begin
          slice_ways = {PARITY_POP_W{1'b0}};
          slice_ways[2:0] = event_way_errors[slice*3+:3];
          pop_next = pop_next + slice_ways;
        end
        if (count_clear) pop_next = {PARITY_POP_W{1'b0}};
        sum = {1'b0, count_reg} + {{(33 - PARITY_POP_W) {1'b0}}, pop_reg};
        count_next = sum[32] ? 32'hFFFF_FFFF : sum[31:0];
        if (count_clear) count_next = 32'd0;
      end

      // Log the first error, lowest slice first
      // An error arriving with the clear is logged, so none is lost.
      always @(*) begin
        log_next = log_reg;
        log_valid_next = log_valid_reg;
        if (log_clear) begin
          log_next = {LOG_W{1'b0}};
          log_valid_next = 1'b0;
        end
        for (slice = NUM_SLICES - 1; slice >= 0; slice = slice - 1) begin
          if (error_valid_reg[slice] && (!log_valid_reg || log_clear)) begin
            log_next = {slice[1:0], 2'b00, error_way_reg[slice*2+:2], error_set_reg[slice*8+:8]};
            log_valid_next = 1'b1;
          end
        end
      end

      always @(posedge clk) begin
        if (rst) begin
          pop_reg <= {PARITY_POP_W{1'b0}};
          error_valid_reg <= {NUM_SLICES{1'b0}};
          count_reg <= 32'd0;
          log_reg <= {LOG_W{1'b0}};
          log_valid_reg <= 1'b0;
        end else begin
          pop_reg <= pop_next;
          error_valid_reg <= event_parity;
          count_reg <= count_next;
          log_reg <= log_next;
          log_valid_reg <= log_valid_next;
        end
      end

      // Capture error positions
      always @(posedge clk) begin
        error_set_reg <= event_parity_set;
        error_way_reg <= event_parity_way;
      end

      assign parity_count = count_reg;
      assign parity_log = log_reg;
      assign parity_log_valid = log_valid_reg;
    end else begin : g_no_parity
      // Read the parity registers as zero
      wire unused_parity = |{event_parity, event_way_errors, event_parity_set, event_parity_way,
          log_clear};

      assign parity_count = 32'd0;
      assign parity_log = {LOG_W{1'b0}};
      assign parity_log_valid = 1'b0;
    end
  endgenerate

  assign domain = domain_reg;
  assign s_apb_pready = !rst;
  assign s_apb_prdata = read_data_reg & {DATA_W{!rst}};
  assign s_apb_pslverr = error_reg && access;

endmodule
