// Context and control unit test

`include "dz_defs.vh"

module tb_ctrl;

  localparam integer NUM_CORES = 8;
  localparam integer NUM_SLICES = 4;
  localparam integer ITLB_ENTRIES = 32;
  localparam integer DTLB_ENTRIES = 48;
  localparam integer SP_ENTRIES = 32;
  localparam integer MSHR_ENTRIES = 16;
  localparam integer XLEN = `DZ_XLEN;
  localparam integer CTX_W = `DZ_CTX_W;
  localparam integer MAX_DRAINS = 16;
  localparam integer WATCHDOG_CYCLES = 200000;

  reg                        clk = 1'b0;
  reg                        rst = 1'b1;

  reg  [      NUM_CORES-1:0] s_ctx_valid;
  wire [      NUM_CORES-1:0] s_ctx_ready;
  reg  [ NUM_CORES*XLEN-1:0] s_ctx_satp;
  reg  [ NUM_CORES*XLEN-1:0] s_ctx_vsatp;
  reg  [ NUM_CORES*XLEN-1:0] s_ctx_hgatp;
  reg  [      NUM_CORES-1:0] s_ctx_sum;
  reg  [      NUM_CORES-1:0] s_ctx_mxr;
  reg  [      NUM_CORES-1:0] s_ctx_vsum;
  reg  [      NUM_CORES-1:0] s_ctx_vmxr;
  reg  [      NUM_CORES-1:0] s_ctx_madue;
  reg  [      NUM_CORES-1:0] s_ctx_mpbmte;
  reg  [      NUM_CORES-1:0] s_ctx_hadue;
  reg  [      NUM_CORES-1:0] s_ctx_hpbmte;
  wire [NUM_CORES*CTX_W-1:0] ctx;
  reg                        drain_start;
  wire                       drain_done;
  wire [      NUM_CORES-1:0] m_drain_req;
  reg  [      NUM_CORES-1:0] m_drain_ack;
  reg                        s_apb_psel;
  reg                        s_apb_penable;
  reg                        s_apb_pwrite;
  reg  [ `DZ_APB_ADDR_W-1:0] s_apb_paddr;
  reg  [ `DZ_APB_DATA_W-1:0] s_apb_pwdata;
  reg  [                3:0] s_apb_pstrb;
  reg  [                2:0] s_apb_pprot;
  wire [ `DZ_APB_DATA_W-1:0] s_apb_prdata;
  wire                       s_apb_pready;
  wire                       s_apb_pslverr;
  reg  [    2*NUM_CORES-1:0] event_lookup;
  reg  [    2*NUM_CORES-1:0] event_hit;
  reg  [     NUM_SLICES-1:0] event_walk;
  reg  [     NUM_SLICES-1:0] event_pte_read;
  reg  [     NUM_SLICES-1:0] event_ad_retry;
  reg  [     NUM_SLICES-1:0] event_sweep;
  reg                        event_fence;
  reg  [     NUM_SLICES-1:0] event_parity;
  reg  [   NUM_SLICES*3-1:0] event_way_errors;
  reg  [   NUM_SLICES*8-1:0] event_parity_set;
  reg  [   NUM_SLICES*2-1:0] event_parity_way;
  reg                        fence_busy;
  reg  [     NUM_SLICES-1:0] sweep_active;

  dz_ctrl #(
      .NUM_CORES(NUM_CORES),
      .NUM_SLICES(NUM_SLICES),
      .ITLB_ENTRIES(ITLB_ENTRIES),
      .DTLB_ENTRIES(DTLB_ENTRIES),
      .SP_ENTRIES(SP_ENTRIES),
      .MSHR_ENTRIES(MSHR_ENTRIES)
  ) dut (
      .clk(clk),
      .rst(rst),
      .s_ctx_valid(s_ctx_valid),
      .s_ctx_ready(s_ctx_ready),
      .s_ctx_satp(s_ctx_satp),
      .s_ctx_vsatp(s_ctx_vsatp),
      .s_ctx_hgatp(s_ctx_hgatp),
      .s_ctx_sum(s_ctx_sum),
      .s_ctx_mxr(s_ctx_mxr),
      .s_ctx_vsum(s_ctx_vsum),
      .s_ctx_vmxr(s_ctx_vmxr),
      .s_ctx_madue(s_ctx_madue),
      .s_ctx_mpbmte(s_ctx_mpbmte),
      .s_ctx_hadue(s_ctx_hadue),
      .s_ctx_hpbmte(s_ctx_hpbmte),
      .ctx(ctx),
      .drain_start(drain_start),
      .drain_done(drain_done),
      .m_drain_req(m_drain_req),
      .m_drain_ack(m_drain_ack),
      .s_apb_psel(s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite(s_apb_pwrite),
      .s_apb_paddr(s_apb_paddr),
      .s_apb_pwdata(s_apb_pwdata),
      .s_apb_pstrb(s_apb_pstrb),
      .s_apb_pprot(s_apb_pprot),
      .s_apb_prdata(s_apb_prdata),
      .s_apb_pready(s_apb_pready),
      .s_apb_pslverr(s_apb_pslverr),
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

  // Reduced build: two cores, two slices, every option off
  localparam integer SMALL_CORES = 2;
  localparam integer SMALL_SLICES = 2;

  reg  [      SMALL_CORES-1:0] small_ctx_valid;
  wire [      SMALL_CORES-1:0] small_ctx_ready;
  reg  [      SMALL_CORES-1:0] small_bits;
  wire [SMALL_CORES*CTX_W-1:0] small_ctx;
  reg                          small_drain_start;
  wire                         small_drain_done;
  wire [      SMALL_CORES-1:0] small_drain_req;
  reg  [      SMALL_CORES-1:0] small_drain_ack;
  reg                          small_psel;
  reg                          small_penable;
  reg                          small_pwrite;
  reg  [   `DZ_APB_ADDR_W-1:0] small_paddr;
  reg  [   `DZ_APB_DATA_W-1:0] small_pwdata;
  reg  [                  3:0] small_pstrb;
  wire [   `DZ_APB_DATA_W-1:0] small_prdata;
  wire                         small_pready;
  wire                         small_pslverr;
  reg                          small_events;
  reg  [     SMALL_SLICES-1:0] small_sweep_active;

  dz_ctrl #(
      .NUM_CORES(SMALL_CORES),
      .NUM_SLICES(SMALL_SLICES),
      .HYP_EN(0),
      .SVADU_EN(0),
      .SVNAPOT_EN(0),
      .PARITY_EN(0),
      .ITLB_ENTRIES(16),
      .DTLB_ENTRIES(24),
      .SP_ENTRIES(8),
      .MSHR_ENTRIES(4),
      .SET_BITS(6)
  ) dut_small (
      .clk(clk),
      .rst(rst),
      .s_ctx_valid(small_ctx_valid),
      .s_ctx_ready(small_ctx_ready),
      .s_ctx_satp({SMALL_CORES * XLEN{small_bits[0]}}),
      .s_ctx_vsatp({SMALL_CORES * XLEN{small_bits[0]}}),
      .s_ctx_hgatp({SMALL_CORES * XLEN{small_bits[0]}}),
      .s_ctx_sum(small_bits),
      .s_ctx_mxr(small_bits),
      .s_ctx_vsum(small_bits),
      .s_ctx_vmxr(small_bits),
      .s_ctx_madue(small_bits),
      .s_ctx_mpbmte(small_bits),
      .s_ctx_hadue(small_bits),
      .s_ctx_hpbmte(small_bits),
      .ctx(small_ctx),
      .drain_start(small_drain_start),
      .drain_done(small_drain_done),
      .m_drain_req(small_drain_req),
      .m_drain_ack(small_drain_ack),
      .s_apb_psel(small_psel),
      .s_apb_penable(small_penable),
      .s_apb_pwrite(small_pwrite),
      .s_apb_paddr(small_paddr),
      .s_apb_pwdata(small_pwdata),
      .s_apb_pstrb(small_pstrb),
      .s_apb_pprot(3'd0),
      .s_apb_prdata(small_prdata),
      .s_apb_pready(small_pready),
      .s_apb_pslverr(small_pslverr),
      .event_lookup({2 * SMALL_CORES{small_events}}),
      .event_hit({2 * SMALL_CORES{small_events}}),
      .event_walk({SMALL_SLICES{small_events}}),
      .event_pte_read({SMALL_SLICES{small_events}}),
      .event_ad_retry({SMALL_SLICES{small_events}}),
      .event_sweep({SMALL_SLICES{small_events}}),
      .event_fence(small_events),
      .event_parity({SMALL_SLICES{small_events}}),
      .event_way_errors({SMALL_SLICES{{2'b00, small_events}}}),
      .event_parity_set({SMALL_SLICES * 8{small_events}}),
      .event_parity_way({SMALL_SLICES * 2{small_events}}),
      .fence_busy(1'b1),
      .sweep_active(small_sweep_active)
  );

  always #5 clk = ~clk;

  longint cycle;
  int passed;
  int failed;

  // Stimulus switches
  bit ctx_on;
  bit drain_on;
  bit events_on;
  bit parity_on;
  bit [NUM_SLICES-1:0] directed_parity;
  int ack_delay_max[NUM_CORES];

  // Reference state
  bit [CTX_W-1:0] ctx_model[NUM_CORES];
  bit [2:0] domain_model[NUM_CORES];
  bit count_enable_model;
  longint counter_model[`DZ_CNT_NUM];
  longint parity_count_model;
  bit [31:0] parity_log_model;
  bit [NUM_SLICES-1:0] parity_seen;
  bit [NUM_SLICES*10-1:0] parity_where;

  // Drain reference: one record per started drain
  longint drain_ack_cycle[$];
  int drain_acks_left[$];
  int drains_started;
  int drains_done;
  bit last_start;
  longint ack_due[NUM_CORES][$];
  int acks_sent[NUM_CORES];

  task automatic check(input bit condition, input string what);
    if (condition) passed++;
    else begin
      failed++;
      if (failed <= 30) $display("tb_ctrl: FAIL cycle %0d: %s", cycle, what);
    end
  endtask

  function automatic int popcount(input bit [31:0] value);
    int count = 0;
    for (int i = 0; i < 32; i++) count += int'(value[i]);
    return count;
  endfunction

  // Register map from the specification
  function automatic bit is_mapped(input int address);
    if (address inside {12'h000, 12'h004, 12'h008, 12'h00C}) return 1;
    if (address inside {12'h010, 12'h014, 12'h040, 12'h044}) return 1;
    if (address >= 12'h020 && address < 12'h020 + 4 * NUM_CORES && address % 4 == 0) return 1;
    if (address >= 12'h100 && address < 12'h100 + 8 * `DZ_CNT_NUM && address % 4 == 0) return 1;
    return 0;
  endfunction

  function automatic bit is_writable(input int address);
    if (address == 12'h010 || address == 12'h044) return 1;
    return address >= 12'h020 && address < 12'h020 + 4 * NUM_CORES && address % 4 == 0;
  endfunction

  function automatic bit [31:0] expected_read(input int address);
    bit [31:0] build = 0;
    build[3:0]   = NUM_CORES;
    build[7:4]   = NUM_SLICES;
    build[11:8]  = 4'b1111;
    build[14:12] = 3'b111;
    build[18:16] = 3'b111;
    if (address == 12'h000) return 32'h445A544C;
    if (address == 12'h004) return 32'h00010000;
    if (address == 12'h008) return build;
    if (address == 12'h00C)
      return {8'(MSHR_ENTRIES), 8'(SP_ENTRIES), 8'(ITLB_ENTRIES), 8'(DTLB_ENTRIES)};
    if (address == 12'h010) return {31'd0, count_enable_model};
    if (address == 12'h014) return {24'd0, 4'(sweep_active), 3'd0, fence_busy};
    if (address == 12'h040) return 32'(parity_count_model);
    if (address == 12'h044) return parity_log_model;
    if (address >= 12'h020 && address < 12'h020 + 4 * NUM_CORES) begin
      return {29'd0, domain_model[(address-12'h020)/4]};
    end
    if (address >= 12'h100 && address < 12'h100 + 8 * `DZ_CNT_NUM) begin
      int k = (address - 12'h100) / 8;
      return (address % 8 == 0) ? counter_model[k][31:0] : counter_model[k][63:32];
    end
    return 0;
  endfunction

  // APB master, no wait states expected
  task automatic apb_access(input bit write, input int address, input bit [31:0] data,
                            input bit [3:0] strobe, output bit [31:0] read_data, output bit error);
    @(negedge clk);
    s_apb_psel = 1;
    s_apb_penable = 0;
    s_apb_pwrite = write;
    s_apb_paddr = address[11:0];
    s_apb_pwdata = data;
    s_apb_pstrb = strobe;
    s_apb_pprot = $urandom;
    @(negedge clk);
    s_apb_penable = 1;
    #1;
    check(s_apb_pready, "PREADY high outside reset");
    read_data = s_apb_prdata;
    error = s_apb_pslverr;
    @(negedge clk);
    s_apb_psel = 0;
    s_apb_penable = 0;
    s_apb_pwdata = $urandom;
    s_apb_paddr = $urandom;
  endtask

  task automatic apb_read_check(input int address);
    bit [31:0] data;
    bit error;
    bit [31:0] expected;
    bit mapped = is_mapped(address);
    apb_access(0, address, $urandom, 4'hF, data, error);
    expected = mapped ? expected_read(address) : 32'd0;
    check(error == !mapped, $sformatf("read %03h PSLVERR %0d", address, error));
    check(data == expected, $sformatf("read %03h = %08h, expected %08h", address, data, expected));
  endtask

  task automatic apb_write(input int address, input bit [31:0] data, input bit [3:0] strobe);
    bit [31:0] unused;
    bit error;
    apb_access(1, address, data, strobe, unused, error);
    check(error == !is_writable(address), $sformatf("write %03h PSLVERR %0d", address, error));
  endtask

  // Back-to-back transfers: each setup phase follows the previous access phase directly
  task automatic apb_back_to_back(input int count);
    bit [31:0] expected;
    bit write;
    int address;
    @(negedge clk);
    for (int i = 0; i < count; i++) begin
      write = $urandom_range(1);
      address = write ? 12'h020 + 4 * $urandom_range(NUM_CORES - 1) : 4 * $urandom_range(20);
      s_apb_psel = 1;
      s_apb_penable = 0;
      s_apb_pwrite = write;
      s_apb_paddr = address[11:0];
      s_apb_pwdata = $urandom;
      s_apb_pstrb = 4'hF;
      @(negedge clk);
      s_apb_penable = 1;
      expected = is_mapped(address) ? expected_read(address) : 32'd0;
      #1;
      check(s_apb_pslverr == (write ? !is_writable(address) : !is_mapped(address)), $sformatf(
            "back-to-back %s %03h PSLVERR", write ? "write" : "read", address));
      if (!write) begin
        check(s_apb_prdata == expected, $sformatf(
              "back-to-back read %03h = %08h, expected %08h", address, s_apb_prdata, expected));
      end
      @(negedge clk);
    end
    s_apb_psel = 0;
    s_apb_penable = 0;
  endtask

  // Read every mapped register against the model
  task automatic read_all();
    for (int address = 0; address < 12'h140; address += 4) begin
      if (is_mapped(address)) apb_read_check(address);
    end
  endtask

  // Stop events and let the counter pipeline settle
  task automatic quiesce();
    events_on = 0;
    parity_on = 0;
    repeat (4) @(negedge clk);
  endtask

  // Sample outputs just before each rising edge
  wire [NUM_CORES*CTX_W-1:0] ctx_seen;
  wire [NUM_CORES-1:0] ctx_ready_seen;
  wire [NUM_CORES-1:0] drain_req_seen;
  wire drain_done_seen;
  wire pready_seen;
  reg [NUM_CORES*CTX_W+2*NUM_CORES+2:0] outputs_seen;
  bit outputs_sampled = 0;

  always @(negedge clk) begin
    #4 outputs_seen = {ctx, s_ctx_ready, m_drain_req, drain_done, s_apb_pready};
    outputs_sampled = 1;
  end

  assign {ctx_seen, ctx_ready_seen, drain_req_seen, drain_done_seen, pready_seen} = outputs_seen;

  // Reference model, evaluated on each rising edge
  always @(posedge clk) begin
    bit write_access;
    write_access = s_apb_psel && s_apb_penable && s_apb_pwrite && !rst;
    if (rst) begin
      for (int core = 0; core < NUM_CORES; core++) begin
        ctx_model[core] = '0;
        domain_model[core] = 3'(core);
        ack_due[core].delete();
        acks_sent[core] = 0;
      end
      count_enable_model = 1;
      for (int k = 0; k < `DZ_CNT_NUM; k++) counter_model[k] = 0;
      parity_count_model = 0;
      parity_log_model = 0;
      parity_seen = 0;
      drain_ack_cycle.delete();
      drain_acks_left.delete();
      drains_started = 0;
      drains_done = 0;
      last_start = 0;
      if (outputs_sampled) begin
        check(ctx_ready_seen == '0 && !pready_seen && drain_req_seen == '0 && !drain_done_seen,
              "outputs quiet in reset");
      end
    end else begin
      // Context, checked before this edge's update
      for (int core = 0; core < NUM_CORES; core++) begin
        automatic bit [CTX_W-1:0] expected = ctx_model[core];
        expected[`DZ_CTX_DOMAIN_HI:`DZ_CTX_DOMAIN_LO] = domain_model[core];
        check(ctx_seen[core*CTX_W+:CTX_W] == expected, $sformatf(
              "ctx of core %0d: %h expected %h", core, ctx_seen[core*CTX_W+:CTX_W], expected));
        check(ctx_ready_seen[core], "context ready outside reset");
        if (s_ctx_valid[core]) begin
          ctx_model[core][`DZ_CTX_SATP_HI:`DZ_CTX_SATP_LO] = s_ctx_satp[core*XLEN+:XLEN];
          ctx_model[core][`DZ_CTX_VSATP_HI:`DZ_CTX_VSATP_LO] = s_ctx_vsatp[core*XLEN+:XLEN];
          ctx_model[core][`DZ_CTX_HGATP_HI:`DZ_CTX_HGATP_LO] = s_ctx_hgatp[core*XLEN+:XLEN];
          ctx_model[core][`DZ_CTX_SUM] = s_ctx_sum[core];
          ctx_model[core][`DZ_CTX_MXR] = s_ctx_mxr[core];
          ctx_model[core][`DZ_CTX_VSUM] = s_ctx_vsum[core];
          ctx_model[core][`DZ_CTX_VMXR] = s_ctx_vmxr[core];
          ctx_model[core][`DZ_CTX_MADUE] = s_ctx_madue[core];
          ctx_model[core][`DZ_CTX_MPBMTE] = s_ctx_mpbmte[core];
          ctx_model[core][`DZ_CTX_HADUE] = s_ctx_hadue[core];
          ctx_model[core][`DZ_CTX_HPBMTE] = s_ctx_hpbmte[core];
        end
      end

      // Drain: each request reaches every core the cycle after its start
      check(drain_req_seen == {NUM_CORES{last_start}}, "drain request the cycle after its start");
      check(drain_done_seen == (drain_acks_left.size() > 0 && drain_acks_left[0] == 0),
            "drain done exactly when every core has acknowledged the oldest drain");
      if (drain_done_seen && drain_acks_left.size() > 0) begin
        check(drain_ack_cycle[0] == cycle - 1,
              "drain done the cycle after the last acknowledgement");
        drain_acks_left.pop_front();
        drain_ack_cycle.pop_front();
        drains_done++;
      end
      for (int core = 0; core < NUM_CORES; core++) begin
        if (m_drain_ack[core]) begin
          automatic int drain = acks_sent[core] - drains_done;
          acks_sent[core]++;
          check(drain >= 0 && drain < drain_acks_left.size(), "acknowledgement has a drain");
          if (drain >= 0 && drain < drain_acks_left.size()) begin
            drain_acks_left[drain]--;
            if (drain_acks_left[drain] == 0) drain_ack_cycle[drain] = cycle;
          end
        end
      end
      last_start = drain_start;
      if (drain_start) begin
        drains_started++;
        drain_acks_left.push_back(NUM_CORES);
        drain_ack_cycle.push_back(-1);
        for (int core = 0; core < NUM_CORES; core++) begin
          ack_due[core].push_back(cycle + 1 + $urandom_range(0, ack_delay_max[core]));
        end
      end

      // Counters and parity
      if (count_enable_model) begin
        counter_model[`DZ_CNT_LOOKUPS] += popcount(32'(event_lookup));
        counter_model[`DZ_CNT_HITS] += popcount(32'(event_hit));
        counter_model[`DZ_CNT_WALKS] += popcount(32'(event_walk));
        counter_model[`DZ_CNT_PTE_READS] += popcount(32'(event_pte_read));
        counter_model[`DZ_CNT_AD_RETRIES] += popcount(32'(event_ad_retry));
        counter_model[`DZ_CNT_FENCES] += popcount(32'(event_fence));
        counter_model[`DZ_CNT_SWEEPS] += popcount(32'(event_sweep));
      end
      for (int slice = 0; slice < NUM_SLICES; slice++)
      parity_count_model += event_way_errors[slice*3+:3];
      if (parity_count_model > 64'hFFFF_FFFF) parity_count_model = 64'hFFFF_FFFF;
      if (write_access && s_apb_paddr == 12'h044 && s_apb_pstrb[3] && s_apb_pwdata[31]) begin
        parity_log_model = 0;
      end
      if (parity_seen != 0 && !parity_log_model[31]) begin
        for (int slice = NUM_SLICES - 1; slice >= 0; slice--) begin
          if (parity_seen[slice]) begin
            parity_log_model = 0;
            parity_log_model[31] = 1;
            parity_log_model[13:12] = 2'(slice);
            parity_log_model[9:0] = parity_where[slice*10+:10];
          end
        end
      end
      parity_seen = event_parity;
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        parity_where[slice*10+:10] = {event_parity_way[slice*2+:2], event_parity_set[slice*8+:8]};
      end
      if (write_access && s_apb_paddr == 12'h010 && s_apb_pstrb[0]) begin
        if (s_apb_pwdata[1]) begin
          for (int k = 0; k < `DZ_CNT_NUM; k++) counter_model[k] = 0;
          parity_count_model = 0;
        end
        count_enable_model = s_apb_pwdata[0];
      end
      for (int core = 0; core < NUM_CORES; core++) begin
        if (write_access && s_apb_paddr == 12'h020 + 4 * core && s_apb_pstrb[0]) begin
          domain_model[core] = s_apb_pwdata[2:0];
        end
      end
    end
    cycle = cycle + 1;
  end

  // Background stimulus, driven on falling edges
  always @(negedge clk) begin
    s_ctx_valid = '0;
    drain_start = 0;
    m_drain_ack = '0;
    if (ctx_on && !rst) begin
      for (int core = 0; core < NUM_CORES; core++) begin
        s_ctx_valid[core] = ($urandom_range(99) < 20);
        s_ctx_satp[core*XLEN+:XLEN] = {$urandom, $urandom};
        s_ctx_vsatp[core*XLEN+:XLEN] = {$urandom, $urandom};
        s_ctx_hgatp[core*XLEN+:XLEN] = {$urandom, $urandom};
      end
      {s_ctx_sum, s_ctx_mxr, s_ctx_vsum, s_ctx_vmxr} = {$urandom};
      {s_ctx_madue, s_ctx_mpbmte, s_ctx_hadue, s_ctx_hpbmte} = {$urandom};
    end
    if (drain_on && !rst && drain_ack_cycle.size() < MAX_DRAINS - 1) begin
      drain_start = ($urandom_range(99) < 25);
    end
    if (!rst) begin
      for (int core = 0; core < NUM_CORES; core++) begin
        if (ack_due[core].size() > 0 && ack_due[core][0] <= cycle) begin
          m_drain_ack[core] = 1;
          ack_due[core].pop_front();
        end
      end
    end
    event_lookup = '0;
    event_hit = '0;
    event_walk = '0;
    event_pte_read = '0;
    event_ad_retry = '0;
    event_sweep = '0;
    event_fence = 0;
    event_parity = '0;
    if (events_on) begin
      event_lookup = $urandom;
      event_hit = $urandom & $urandom;
      event_walk = $urandom;
      event_pte_read = $urandom;
      event_ad_retry = $urandom & $urandom;
      event_sweep = $urandom & $urandom;
      event_fence = $urandom;
    end
    if (parity_on) begin
      event_parity = ($urandom_range(99) < 30) ? 4'($urandom) : '0;
      event_parity_set = {$urandom};
      event_parity_way = $urandom;
    end else if (directed_parity != 0) begin
      event_parity = directed_parity;
      event_parity_set = {8'h11, 8'h22, 8'h33, 8'h44};
      event_parity_way = 8'b10_01_11_00;
    end

    // Draw one to four failing ways for each slice that reports an error
    for (int slice = 0; slice < NUM_SLICES; slice++)
    event_way_errors[slice*3+:3] = event_parity[slice] ? 3'($urandom_range(4, 1)) : 3'd0;
  end

  // Watchdog
  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) begin
      $display("tb_ctrl: FAIL watchdog at cycle %0d", cycle);
      $display("tb_ctrl: %0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "tb_ctrl: watchdog");
    end
  end

  // Force a counter's low half near its wrap, with events stopped
  task automatic preload_low(input int k, input bit [31:0] value);
    @(negedge clk);
    case (k)
      `DZ_CNT_LOOKUPS: force dut.u_regs.u_lookups.low_reg = value;
      `DZ_CNT_WALKS: force dut.u_regs.u_walks.low_reg = value;
      default: force dut.u_regs.u_sweeps.low_reg = value;
    endcase
    @(negedge clk);
    case (k)
      `DZ_CNT_LOOKUPS: release dut.u_regs.u_lookups.low_reg;
      `DZ_CNT_WALKS: release dut.u_regs.u_walks.low_reg;
      default: release dut.u_regs.u_sweeps.low_reg;
    endcase
    counter_model[k] = {counter_model[k][63:32], value};
  endtask

  // APB access to the reduced build
  task automatic small_access(input bit write, input int address, input bit [31:0] data,
                              output bit [31:0] read_data, output bit error);
    @(negedge clk);
    small_psel = 1;
    small_penable = 0;
    small_pwrite = write;
    small_paddr = address[11:0];
    small_pwdata = data;
    small_pstrb = 4'hF;
    @(negedge clk);
    small_penable = 1;
    #1;
    check(small_pready, "reduced build: PREADY high");
    read_data = small_prdata;
    error = small_pslverr;
    @(negedge clk);
    small_psel = 0;
    small_penable = 0;
  endtask

  task automatic small_read(input int address, input bit [31:0] expected, input bit error);
    bit [31:0] data;
    bit seen_error;
    small_access(0, address, 0, data, seen_error);
    check(data == expected && seen_error == error, $sformatf(
          "reduced build: read %03h = %08h error %0d, expected %08h error %0d",
          address,
          data,
          seen_error,
          expected,
          error
          ));
  endtask

  // Reduced build: options off, two cores, two slices
  task automatic test_small();
    bit [31:0] data;
    bit error;
    int drains;
    $display("tb_ctrl: cycle %0d reduced build", cycle);
    small_read(12'h008, 32'h0000_7022, 0);
    small_read(12'h00C, {8'd4, 8'd8, 8'd16, 8'd24}, 0);
    small_read(12'h020, 32'd0, 0);
    small_read(12'h024, 32'd1, 0);
    small_read(12'h028, 32'd0, 1);
    small_read(12'h03C, 32'd0, 1);
    small_sweep_active = 2'b10;
    small_read(12'h014, 32'h0000_0021, 0);

    // Parity registers read zero whatever the events
    small_events = 1;
    repeat (20) @(negedge clk);
    small_events = 0;
    repeat (4) @(negedge clk);
    small_read(12'h040, 32'd0, 0);
    small_read(12'h044, 32'd0, 0);
    small_access(1, 12'h044, 32'h8000_0000, data, error);
    check(!error, "reduced build: PARITY_LOG is writable");
    small_read(12'h100, 32'd80, 0);
    small_read(12'h108, 32'd80, 0);
    small_read(12'h110, 32'd40, 0);
    small_read(12'h128, 32'd20, 0);
    small_read(12'h130, 32'd40, 0);

    // Guest and ADUE fields stay zero
    @(negedge clk);
    small_ctx_valid = '1;
    small_bits = '1;
    @(negedge clk);
    small_ctx_valid = '0;
    #1;
    for (int core = 0; core < SMALL_CORES; core++) begin
      bit [CTX_W-1:0] expected = '0;
      expected[`DZ_CTX_SATP_HI:`DZ_CTX_SATP_LO] = '1;
      expected[`DZ_CTX_SUM] = 1;
      expected[`DZ_CTX_MXR] = 1;
      expected[`DZ_CTX_MPBMTE] = 1;
      expected[`DZ_CTX_DOMAIN_HI:`DZ_CTX_DOMAIN_LO] = 3'(core);
      check(small_ctx[core*CTX_W+:CTX_W] == expected, $sformatf(
            "reduced build: ctx of core %0d keeps guest and ADUE fields zero", core));
    end

    // Drains with two cores, the second one slower
    drains = 0;
    for (int i = 0; i < 6; i++) begin
      @(negedge clk);
      small_drain_start = 1;
      @(negedge clk);
      small_drain_start = 0;
    end
    for (int step = 0; step < 40; step++) begin
      @(negedge clk);
      small_drain_ack = '0;
      if (step < 6) small_drain_ack[0] = 1;
      if (step >= 10 && step < 16) small_drain_ack[1] = 1;
      #1;
      if (small_drain_done) drains++;
    end
    check(drains == 6, $sformatf("reduced build: %0d of 6 drains done", drains));
  endtask

  initial begin
    int seed;
    bit [31:0] data;
    bit error;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_ctrl: seed %0d", seed);
    cycle = 0;
    s_apb_psel = 0;
    s_apb_penable = 0;
    s_apb_pwrite = 0;
    s_apb_paddr = 0;
    s_apb_pwdata = 0;
    s_apb_pstrb = 0;
    s_apb_pprot = 0;
    fence_busy = 0;
    sweep_active = 0;
    directed_parity = '0;
    small_ctx_valid = '0;
    small_bits = '0;
    small_drain_start = 0;
    small_drain_ack = '0;
    small_psel = 0;
    small_penable = 0;
    small_pwrite = 0;
    small_paddr = 0;
    small_pwdata = 0;
    small_pstrb = 0;
    small_events = 0;
    small_sweep_active = '0;
    event_way_errors = 0;
    event_parity_set = 0;
    event_parity_way = 0;
    for (int core = 0; core < NUM_CORES; core++) ack_delay_max[core] = 1 + core * 3;
    ctx_on = 1;
    drain_on = 0;
    events_on = 0;
    parity_on = 0;
    repeat (3) @(negedge clk);
    rst = 0;

    // Reset values and the whole address space
    $display("tb_ctrl: cycle %0d reset values", cycle);
    read_all();
    $display("tb_ctrl: cycle %0d address sweep", cycle);
    for (int address = 0; address < 4096; address += 4) apb_read_check(address);
    for (int i = 0; i < 64; i++) apb_read_check(($urandom_range(1023) << 2) | $urandom_range(1, 3));

    // Writes everywhere, then nothing but RW fields may have moved
    $display("tb_ctrl: cycle %0d writes to read-only and unmapped addresses", cycle);
    for (int address = 0; address < 12'h200; address += 4) begin
      if (!is_writable(address)) apb_write(address, $urandom, 4'hF);
    end
    for (int i = 0; i < 64; i++)
    apb_write(($urandom_range(1023) << 2) | $urandom_range(1, 3), $urandom, 4'hF);
    read_all();

    // Status follows its inputs
    $display("tb_ctrl: cycle %0d status", cycle);
    for (int i = 0; i < 16; i++) begin
      fence_busy   = $urandom;
      sweep_active = $urandom;
      apb_read_check(12'h014);
    end

    // Domains with random strobes
    $display("tb_ctrl: cycle %0d domains and strobes", cycle);
    for (int i = 0; i < 64; i++) begin
      automatic int core = $urandom_range(NUM_CORES - 1);
      apb_write(12'h020 + 4 * core, $urandom, 4'($urandom));
      apb_read_check(12'h020 + 4 * core);
    end
    apb_write(12'h010, 32'h0000_0002, 4'b1110);
    apb_read_check(12'h010);
    apb_write(12'h010, 32'h0000_0000, 4'b0001);
    apb_read_check(12'h010);
    apb_write(12'h010, 32'hFFFF_FFFF, 4'b0001);
    apb_read_check(12'h010);
    read_all();
    apb_back_to_back(200);
    read_all();

    // Context updates keep running from here on; ctx is checked every cycle
    // Drains with several outstanding and acknowledgements out of step
    $display("tb_ctrl: cycle %0d drains", cycle);
    drain_on = 1;
    repeat (3000) @(negedge clk);
    for (int core = 0; core < NUM_CORES; core++) ack_delay_max[core] = $urandom_range(0, 40);
    repeat (3000) @(negedge clk);
    drain_on = 0;
    repeat (200) @(negedge clk);
    check(drains_started > 500 && drains_done == drains_started, $sformatf(
          "every drain done (%0d started, %0d done)", drains_started, drains_done));

    // Counters under traffic, with enable toggles and clears
    $display("tb_ctrl: cycle %0d counters", cycle);
    for (int round = 0; round < 40; round++) begin
      events_on = 1;
      parity_on = 1;
      repeat ($urandom_range(1, 60)) @(negedge clk);
      case ($urandom_range(
          3
      ))
        0: apb_write(12'h010, {30'd0, 1'b0, 1'($urandom)}, 4'h1);
        1: apb_write(12'h010, {30'd0, 1'b1, 1'b1}, 4'h1);
        2: apb_write(12'h044, $urandom, 4'($urandom));
        default: ;
      endcase
      repeat ($urandom_range(1, 30)) @(negedge clk);
      quiesce();
      read_all();
    end

    // Parity log: keep, clear only with bit 31 and its strobe, then log the next error
    $display("tb_ctrl: cycle %0d parity log", cycle);
    parity_on = 1;
    repeat (40) @(negedge clk);
    quiesce();
    apb_read_check(12'h044);
    apb_write(12'h044, 32'h7FFF_FFFF, 4'hF);
    apb_read_check(12'h044);
    apb_write(12'h044, 32'hFFFF_FFFF, 4'h7);
    apb_read_check(12'h044);
    apb_write(12'h044, 32'h8000_0000, 4'h8);
    apb_read_check(12'h044);
    @(negedge clk);
    #2 directed_parity = 4'b1100;
    @(negedge clk);
    #2 directed_parity = 4'b0001;
    @(negedge clk);
    #2 directed_parity = '0;
    repeat (4) @(negedge clk);
    apb_read_check(12'h044);
    check(parity_log_model == 32'h8000_2122, "parity log holds slice 2, way 1, set 0x22");

    // Carry into the high half
    $display("tb_ctrl: cycle %0d counter carries", cycle);
    apb_write(12'h010, 32'h1, 4'h1);
    preload_low(`DZ_CNT_LOOKUPS, 32'hFFFF_FF00);
    preload_low(`DZ_CNT_WALKS, 32'hFFFF_FFFE);
    preload_low(`DZ_CNT_SWEEPS, 32'hFFFF_FFFF);
    events_on = 1;
    repeat (100) @(negedge clk);
    quiesce();
    read_all();
    check(counter_model[`DZ_CNT_LOOKUPS] > 64'hFFFF_FFFF, "lookup counter carried");

    // Parity count saturates
    $display("tb_ctrl: cycle %0d parity saturation", cycle);
    @(negedge clk);
    force dut.u_regs.g_parity.count_reg = 32'hFFFF_FFFD;
    @(negedge clk);
    release dut.u_regs.g_parity.count_reg;
    parity_count_model = 64'hFFFF_FFFD;
    parity_on = 1;
    repeat (50) @(negedge clk);
    quiesce();
    apb_read_check(12'h040);
    check(parity_count_model == 64'hFFFF_FFFF, "parity count reached saturation");

    // Reset in mid-traffic, then an access in the first cycle after it
    $display("tb_ctrl: cycle %0d reset in mid-traffic", cycle);
    drain_on  = 1;
    events_on = 1;
    parity_on = 1;
    repeat (50) @(negedge clk);
    rst = 1;
    repeat (3) @(negedge clk);
    events_on = 0;
    parity_on = 0;
    rst = 0;
    s_apb_psel = 1;
    s_apb_penable = 0;
    s_apb_pwrite = 0;
    s_apb_paddr = 12'h024;
    @(negedge clk);
    s_apb_penable = 1;
    #1;
    check(s_apb_pready && !s_apb_pslverr && s_apb_prdata == 32'd1,
          "read of DOMAIN[1] in the first cycle after reset");
    @(negedge clk);
    s_apb_psel = 0;
    s_apb_penable = 0;
    quiesce();
    repeat (400) @(negedge clk);
    drain_on = 0;
    repeat (200) @(negedge clk);
    read_all();
    check(drains_done == drains_started, "every drain after reset done");

    test_small();

    $display("tb_ctrl: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_ctrl: failed");
    $finish;
  end

endmodule
