// Shootdown sequencer unit testbench

`include "dz_defs.vh"

module tb_shootdown #(
    parameter integer NUM_CORES  = 8,
    parameter integer NUM_SLICES = 4,
    parameter integer HUB_CORES  = 2,
    parameter integer HUB_SLICES = 2
);

  localparam integer NUM_PORTS = 2 * NUM_CORES;
  localparam integer TYPE_W = `DZ_FENCE_TYPE_W;
  localparam integer DESC_W = `DZ_FENCE_TYPE_W + `DZ_VPN_W + 1 + `DZ_FENCE_RANGE_W +
      `DZ_ASID_W + 1 + `DZ_VMID_W + 1;
  localparam integer MAX_STREAM = 1 << 16;
  localparam integer WATCHDOG = 400000;
  localparam integer FENCE_TIMEOUT = 4000;

  // Latency budgets of the plan, measured with one-cycle responders
  localparam integer SINGLE_BUDGET = 21;
  localparam integer WIDE_BUDGET = 300;
  localparam integer QUEUE_WAIT = NUM_CORES - 1;
  localparam integer MIN_FENCES = 20 * NUM_CORES;

  logic                                   clk = 1'b0;
  logic                                   rst = 1'b1;

  logic [                  NUM_CORES-1:0] s_fence_valid;
  wire  [                  NUM_CORES-1:0] s_fence_ready;
  logic [           NUM_CORES*TYPE_W-1:0] s_fence_type;
  logic [         NUM_CORES*`DZ_VA_W-1:0] s_fence_addr;
  logic [                  NUM_CORES-1:0] s_fence_addr_all;
  logic [NUM_CORES*`DZ_FENCE_PAGES_W-1:0] s_fence_pages;
  logic [       NUM_CORES*`DZ_ASID_W-1:0] s_fence_asid;
  logic [                  NUM_CORES-1:0] s_fence_asid_all;
  logic [       NUM_CORES*`DZ_VMID_W-1:0] s_fence_vmid;
  logic [                  NUM_CORES-1:0] s_fence_vmid_all;
  wire  [                  NUM_CORES-1:0] s_fence_done;

  localparam integer RANGE_W = `DZ_FENCE_RANGE_W;

  wire  [           NUM_SLICES-1:0] m_slice_valid;
  wire  [    NUM_SLICES*TYPE_W-1:0] m_slice_type;
  wire  [ NUM_SLICES*`DZ_VPN_W-1:0] m_slice_vpn;
  wire  [           NUM_SLICES-1:0] m_slice_addr_all;
  wire  [   NUM_SLICES*RANGE_W-1:0] m_slice_range;
  wire  [NUM_SLICES*`DZ_ASID_W-1:0] m_slice_asid;
  wire  [           NUM_SLICES-1:0] m_slice_asid_all;
  wire  [NUM_SLICES*`DZ_VMID_W-1:0] m_slice_vmid;
  wire  [           NUM_SLICES-1:0] m_slice_vmid_all;
  logic [           NUM_SLICES-1:0] m_slice_ack;
  logic [           NUM_SLICES-1:0] m_slice_settle;

  wire  [            NUM_PORTS-1:0] m_l1_valid;
  wire  [     NUM_PORTS*TYPE_W-1:0] m_l1_type;
  wire  [  NUM_PORTS*`DZ_VPN_W-1:0] m_l1_vpn;
  wire  [            NUM_PORTS-1:0] m_l1_addr_all;
  wire  [    NUM_PORTS*RANGE_W-1:0] m_l1_range;
  wire  [ NUM_PORTS*`DZ_ASID_W-1:0] m_l1_asid;
  wire  [            NUM_PORTS-1:0] m_l1_asid_all;
  wire  [ NUM_PORTS*`DZ_VMID_W-1:0] m_l1_vmid;
  wire  [            NUM_PORTS-1:0] m_l1_vmid_all;
  logic [            NUM_PORTS-1:0] m_l1_ack;
  logic [            NUM_PORTS-1:0] m_l1_starve;
  logic [           NUM_SLICES-1:0] m_slice_starve;

  wire                              m_drain_start;
  logic                             m_drain_done;
  wire                              busy;
  wire                              event_fence;

  dz_fence_tree #(
      .NUM_CORES (NUM_CORES),
      .NUM_SLICES(NUM_SLICES),
      .HYP_EN    (1),
      .HUB_CORES (HUB_CORES),
      .HUB_SLICES(HUB_SLICES)
  ) dut (
      .clk             (clk),
      .rst             (rst),
      .s_fence_valid   (s_fence_valid),
      .s_fence_ready   (s_fence_ready),
      .s_fence_type    (s_fence_type),
      .s_fence_addr    (s_fence_addr),
      .s_fence_addr_all(s_fence_addr_all),
      .s_fence_pages   (s_fence_pages),
      .s_fence_asid    (s_fence_asid),
      .s_fence_asid_all(s_fence_asid_all),
      .s_fence_vmid    (s_fence_vmid),
      .s_fence_vmid_all(s_fence_vmid_all),
      .s_fence_done    (s_fence_done),
      .m_slice_valid   (m_slice_valid),
      .m_slice_type    (m_slice_type),
      .m_slice_vpn     (m_slice_vpn),
      .m_slice_addr_all(m_slice_addr_all),
      .m_slice_range   (m_slice_range),
      .m_slice_asid    (m_slice_asid),
      .m_slice_asid_all(m_slice_asid_all),
      .m_slice_vmid    (m_slice_vmid),
      .m_slice_vmid_all(m_slice_vmid_all),
      .m_slice_ack     (m_slice_ack),
      .m_slice_settle  (m_slice_settle),
      .m_slice_starve  (m_slice_starve),
      .m_l1_valid      (m_l1_valid),
      .m_l1_type       (m_l1_type),
      .m_l1_vpn        (m_l1_vpn),
      .m_l1_addr_all   (m_l1_addr_all),
      .m_l1_range      (m_l1_range),
      .m_l1_asid       (m_l1_asid),
      .m_l1_asid_all   (m_l1_asid_all),
      .m_l1_vmid       (m_l1_vmid),
      .m_l1_vmid_all   (m_l1_vmid_all),
      .m_l1_ack        (m_l1_ack),
      .m_l1_starve     (m_l1_starve),
      .m_drain_start   (m_drain_start),
      .m_drain_done    (m_drain_done),
      .busy            (busy),
      .event_fence     (event_fence)
  );

  always #5 clk = ~clk;

  // Results
  int passed = 0;
  int failed = 0;
  longint cycle = 0;

  task automatic check(input bit condition, input string what);
    if (condition) passed++;
    else begin
      failed++;
      $display("tb_shootdown: FAIL at cycle %0d: %s", cycle, what);
    end
  endtask

  // Reference normalization, written from the fence descriptor rules
  function automatic logic [DESC_W-1:0] normalize(
      input logic [TYPE_W-1:0] kind, input logic [`DZ_VA_W-1:0] addr, input logic addr_all,
      input logic [`DZ_FENCE_PAGES_W-1:0] pages, input logic [`DZ_ASID_W-1:0] asid,
      input logic asid_all, input logic [`DZ_VMID_W-1:0] vmid, input logic vmid_all);
    logic                         all_pages;
    logic [`DZ_FENCE_RANGE_W-1:0] range;
    logic                         any_asid;
    logic                         any_vmid;
    all_pages = addr_all || pages > 16;
    if (all_pages) range = 5'd16;
    else if (pages == 0) range = 5'd1;
    else range = pages[4:0];
    any_asid = asid_all || kind == `DZ_FENCE_HGVMA;
    any_vmid = vmid_all && kind != `DZ_FENCE_HVVMA;
    return {kind, addr[49:12], all_pages, range, asid, any_asid, vmid, any_vmid};
  endfunction

  // Core side: one fence per core
  logic   [DESC_W-1:0] expected          [ NUM_CORES];
  bit                  pending           [ NUM_CORES];
  bit                  streamed          [ NUM_CORES];
  longint              accepted_at       [ NUM_CORES];
  int                  latency           [ NUM_CORES];
  int                  fences_done;
  int                  accepts;
  int                  fresh_accepts;
  int                  events;

  // Stream as seen at the ports
  int                  order             [MAX_STREAM];
  int                  slice_sent;
  int                  l1_sent;
  int                  drain_sent;
  int                  drain_done;
  int                  done_count;
  int                  slice_recv        [NUM_SLICES];
  int                  slice_acks        [NUM_SLICES];
  int                  slice_settles     [NUM_SLICES];
  int                  l1_recv           [ NUM_PORTS];
  int                  l1_acks           [ NUM_PORTS];
  bit                  starve_before;

  // Responder behaviour
  int                  ack_percent;
  int                  drain_percent;
  int                  issue_percent;
  int                  lag_percent;
  bit                  random_traffic;
  bit                  starve_traffic;
  bit                  starve_hold;
  bit                  starve_hold_slice;
  bit                  settle_hold;

  task automatic clear_model();
    fresh_accepts = 0;
    events = 0;
    for (int c = 0; c < NUM_CORES; c++) begin
      pending[c]  = 0;
      streamed[c] = 0;
    end
    slice_sent = 0;
    l1_sent = 0;
    drain_sent = 0;
    drain_done = 0;
    done_count = 0;
    for (int s = 0; s < NUM_SLICES; s++) begin
      slice_recv[s] = 0;
      slice_acks[s] = 0;
      slice_settles[s] = 0;
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      l1_recv[p] = 0;
      l1_acks[p] = 0;
    end
    starve_before = 0;
  endtask

  // Descriptor as one destination sees it
  function automatic logic [DESC_W-1:0] slice_desc(input int s);
    return {
      m_slice_type[s*TYPE_W+:TYPE_W],
      m_slice_vpn[s*`DZ_VPN_W+:`DZ_VPN_W],
      m_slice_addr_all[s],
      m_slice_range[s*RANGE_W+:RANGE_W],
      m_slice_asid[s*`DZ_ASID_W+:`DZ_ASID_W],
      m_slice_asid_all[s],
      m_slice_vmid[s*`DZ_VMID_W+:`DZ_VMID_W],
      m_slice_vmid_all[s]
    };
  endfunction

  function automatic logic [DESC_W-1:0] l1_desc(input int p);
    return {
      m_l1_type[p*TYPE_W+:TYPE_W],
      m_l1_vpn[p*`DZ_VPN_W+:`DZ_VPN_W],
      m_l1_addr_all[p],
      m_l1_range[p*RANGE_W+:RANGE_W],
      m_l1_asid[p*`DZ_ASID_W+:`DZ_ASID_W],
      m_l1_asid_all[p],
      m_l1_vmid[p*`DZ_VMID_W+:`DZ_VMID_W],
      m_l1_vmid_all[p]
    };
  endfunction

  // Present one fence on a core's channel
  task automatic drive_fence(input int c, input logic [TYPE_W-1:0] kind,
                             input logic [`DZ_VA_W-1:0] addr, input logic addr_all,
                             input logic [`DZ_FENCE_PAGES_W-1:0] pages,
                             input logic [`DZ_ASID_W-1:0] asid, input logic asid_all,
                             input logic [`DZ_VMID_W-1:0] vmid, input logic vmid_all);
    s_fence_type[c*TYPE_W+:TYPE_W] <= kind;
    s_fence_addr[c*`DZ_VA_W+:`DZ_VA_W] <= addr;
    s_fence_addr_all[c] <= addr_all;
    s_fence_pages[c*`DZ_FENCE_PAGES_W+:`DZ_FENCE_PAGES_W] <= pages;
    s_fence_asid[c*`DZ_ASID_W+:`DZ_ASID_W] <= asid;
    s_fence_asid_all[c] <= asid_all;
    s_fence_vmid[c*`DZ_VMID_W+:`DZ_VMID_W] <= vmid;
    s_fence_vmid_all[c] <= vmid_all;
    s_fence_valid[c] <= 1'b1;
  endtask

  // Random fence with a unique page number, biased to the range edges
  task automatic drive_random_fence(input int c);
    logic [`DZ_FENCE_PAGES_W-1:0] pages;
    logic [           TYPE_W-1:0] kind;
    logic [         `DZ_VA_W-1:0] addr;
    case ($urandom_range(
        0, 5
    ))
      0: pages = 0;
      1: pages = 16;
      2: pages = 17;
      3: pages = 16'($urandom_range(1, 16));
      4: pages = 16'($urandom);
      default: pages = 1;
    endcase
    kind = TYPE_W'($urandom_range(0, 2));
    addr = {$urandom, $urandom};
    addr[49:42] = 8'(accepts + c);
    drive_fence(c, kind, addr, $urandom_range(0, 7) == 0, pages, 16'($urandom), $urandom_range(0, 3
                ) == 0, 14'($urandom), $urandom_range(0, 3) == 0);
  endtask

  // Single-address SFENCE.VMA
  task automatic drive_address_fence(input int c, input logic [`DZ_VA_W-1:0] addr);
    drive_fence(c, `DZ_FENCE_SFENCE, addr, 1'b0, 16'd1, 16'h0042, 1'b0, 14'd0, 1'b1);
  endtask

  // ASID-wide SFENCE.VMA
  task automatic drive_asid_fence(input int c, input logic [`DZ_VA_W-1:0] addr);
    drive_fence(c, `DZ_FENCE_SFENCE, addr, 1'b1, 16'd0, 16'h0042, 1'b0, 14'd0, 1'b1);
  endtask

  // Acknowledge rate of one child, even-numbered children lag when asked
  function automatic int child_percent(input int index);
    return (index % 2 == 0) ? lag_percent : ack_percent;
  endfunction

  // Behavioural slices, L1s and cores: acknowledge what each has received, in order, after random
  // delays of their own, so that siblings under one hub run ahead of each other
  task automatic respond();
    if (rst) begin
      m_slice_ack <= '0;
      m_slice_settle <= '0;
      m_l1_ack <= '0;
      m_drain_done <= 1'b0;
    end else begin
      for (int s = 0; s < NUM_SLICES; s++) begin
        m_slice_ack[s] <= 1'b0;
        m_slice_settle[s] <= 1'b0;
        if (slice_acks[s] < slice_recv[s] && $urandom_range(1, 100) <= child_percent(s)) begin
          m_slice_ack[s] <= 1'b1;
          slice_acks[s]++;
        end
        if (!(settle_hold && s == 0) && slice_settles[s] < slice_recv[s] && $urandom_range(
                1, 100
            ) <= child_percent(
                s
            )) begin
          m_slice_settle[s] <= 1'b1;
          slice_settles[s]++;
        end
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        m_l1_ack[p] <= 1'b0;
        if (l1_acks[p] < l1_recv[p] && $urandom_range(1, 100) <= child_percent(p)) begin
          m_l1_ack[p] <= 1'b1;
          l1_acks[p]++;
        end
      end
      m_drain_done <= 1'b0;
      if (drain_done < drain_sent && $urandom_range(1, 100) <= drain_percent) begin
        m_drain_done <= 1'b1;
        drain_done++;
      end
    end
  endtask

  // Random fence traffic and starvation pulses
  task automatic generate_traffic();
    if (!rst && random_traffic) begin
      for (int c = 0; c < NUM_CORES; c++) begin
        if (!s_fence_valid[c] && !pending[c] && !(s_fence_valid[c] && s_fence_ready[c]) &&
            $urandom_range(
                1, 100
            ) <= issue_percent)
          drive_random_fence(c);
      end
    end
    if (starve_hold) m_l1_starve <= NUM_PORTS'(1) << (NUM_PORTS - 1);
    else if (rst || !starve_traffic) m_l1_starve <= '0;
    else if ($urandom_range(1, 100) <= 3)
      m_l1_starve <= NUM_PORTS'(1) << $urandom_range(0, NUM_PORTS - 1);
    else if ($urandom_range(1, 100) <= 10) m_l1_starve <= '0;
    if (starve_hold_slice) m_slice_starve <= NUM_SLICES'(1) << (NUM_SLICES - 1);
    else if (rst || !starve_traffic) m_slice_starve <= '0;
    else if ($urandom_range(1, 100) <= 2)
      m_slice_starve <= NUM_SLICES'(1) << $urandom_range(0, NUM_SLICES - 1);
    else if ($urandom_range(1, 100) <= 10) m_slice_starve <= '0;
  endtask

  // Monitor and scoreboard
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst) begin
      check(
          s_fence_ready == '0 && !m_slice_valid && !m_l1_valid && !m_drain_start &&
            s_fence_done == '0,
          "ready or valid high in reset");
    end else begin
      // Fences accepted
      for (int c = 0; c < NUM_CORES; c++) begin
        if (pending[c] && !s_fence_done[c]) check(!s_fence_ready[c], "ready while a fence is held");
        if (s_fence_valid[c] && s_fence_ready[c]) begin
          check(!pending[c], $sformatf("core %0d accepted a second fence", c));
          check(!starve_before, "fence accepted the cycle after an L1 or a slice starved");
          expected[c] = normalize(
            s_fence_type[c*TYPE_W+:TYPE_W],
            s_fence_addr[c*`DZ_VA_W+:`DZ_VA_W],
            s_fence_addr_all[c],
            s_fence_pages[c*`DZ_FENCE_PAGES_W+:`DZ_FENCE_PAGES_W],
            s_fence_asid[c*`DZ_ASID_W+:`DZ_ASID_W],
            s_fence_asid_all[c],
            s_fence_vmid[c*`DZ_VMID_W+:`DZ_VMID_W],
            s_fence_vmid_all[c]
          );
          pending[c] = 1;
          streamed[c] = 0;
          accepted_at[c] = cycle;
          accepts++;
          fresh_accepts++;
          s_fence_valid[c] <= 1'b0;
        end
      end

      if (event_fence) events++;

      // Phase 1 reaches every slice, each in stream order
      for (int s = 0; s < NUM_SLICES; s++) begin
        if (m_slice_valid[s]) begin
          if (slice_recv[s] == slice_sent) begin
            int owner;
            owner = -1;
            for (int c = 0; c < NUM_CORES; c++) begin
              if (owner < 0 && pending[c] && !streamed[c] && expected[c] == slice_desc(s))
                owner = c;
            end
            check(owner >= 0, $sformatf("phase 1 descriptor at slice %0d matches no held fence", s
                  ));
            if (owner >= 0) begin
              streamed[owner] = 1;
              order[slice_sent%MAX_STREAM] = owner;
            end
            slice_sent++;
          end else begin
            check(expected[order[slice_recv[s]%MAX_STREAM]] == slice_desc(s), $sformatf(
                  "phase 1 descriptor out of order at slice %0d", s));
          end
          slice_recv[s]++;
        end
      end

      // Phase 2 reaches every L1 in stream order, after every slice acknowledged it
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (m_l1_valid[p]) begin
          bit all_acked;
          all_acked = 1;
          for (int s = 0; s < NUM_SLICES; s++) if (slice_acks[s] <= l1_recv[p]) all_acked = 0;
          check(all_acked, $sformatf("phase 2 at L1 %0d before every slice acknowledged", p));
          check(l1_recv[p] < slice_sent, $sformatf("phase 2 at L1 %0d ahead of phase 1", p));
          if (l1_recv[p] < slice_sent)
            check(expected[order[l1_recv[p]%MAX_STREAM]] == l1_desc(p), $sformatf(
                  "phase 2 descriptor out of order at L1 %0d", p));
          if (l1_recv[p] == l1_sent) l1_sent++;
          l1_recv[p]++;
        end
      end

      // Drain after every L1 acknowledged
      if (m_drain_start) begin
        bit all_acked;
        all_acked = 1;
        for (int p = 0; p < NUM_PORTS; p++) if (l1_acks[p] <= drain_sent) all_acked = 0;
        check(all_acked, "drain before every L1 acknowledged");
        drain_sent++;
      end

      // Done in stream order, after its drain and every settle
      for (int c = 0; c < NUM_CORES; c++) begin
        if (s_fence_done[c]) begin
          bit settled;
          settled = 1;
          for (int s = 0; s < NUM_SLICES; s++) if (slice_settles[s] <= done_count) settled = 0;
          check(pending[c], $sformatf("done to core %0d without a fence", c));
          check(done_count < slice_sent && order[done_count%MAX_STREAM] == c, $sformatf(
                "done to core %0d out of stream order", c));
          check(drain_done > done_count, "done before its drain completed");
          check(settled, "done before every slice settled");
          latency[c]  = int'(cycle - accepted_at[c]);
          pending[c]  = 0;
          streamed[c] = 0;
          done_count++;
          fences_done++;
        end
        if (pending[c])
          check(cycle - accepted_at[c] < longint'(FENCE_TIMEOUT), $sformatf("core %0d fence hung", c
                ));
      end
    end
    starve_before = !rst && (m_l1_starve != '0 || m_slice_starve != '0);
    respond();
    generate_traffic();
  end

  // Wait until every held fence is done
  task automatic wait_idle(input int limit);
    int waited;
    bit idle;
    waited = 0;
    idle   = 0;
    while (!idle && waited < limit) begin
      @(posedge clk);
      #1;
      waited++;
      idle = s_fence_valid == '0;
      for (int c = 0; c < NUM_CORES; c++) if (pending[c]) idle = 0;
    end
    check(idle, "fences did not finish");
    for (int s = 0; s < NUM_SLICES; s++)
      check(slice_recv[s] == slice_sent, $sformatf("slice %0d missed a descriptor", s));
    for (int p = 0; p < NUM_PORTS; p++)
      check(l1_recv[p] == l1_sent, $sformatf("L1 %0d missed a descriptor", p));
    repeat (3) @(posedge clk);
  endtask

  task automatic reset_block(input int cycles);
    rst <= 1'b1;
    s_fence_valid <= '0;
    repeat (cycles) @(posedge clk);
    clear_model();
    rst <= 1'b0;
  endtask

  // Measure one fence alone with one-cycle responders
  task automatic measure_alone(input bit wide, input int budget, input string name);
    ack_percent   = 100;
    lag_percent   = 100;
    drain_percent = 100;
    @(posedge clk);
    if (wide) drive_asid_fence(NUM_CORES - 1, 64'h0000_1234_5678_9000);
    else drive_address_fence(NUM_CORES - 1, 64'h0000_1234_5678_9000);
    wait_idle(1000);
    $display("tb_shootdown: %s fence alone took %0d cycles (budget %0d plus drain)", name,
             latency[NUM_CORES-1], budget);
    check(latency[NUM_CORES-1] <= budget, $sformatf("%s fence over budget", name));
  endtask

  integer seed;
  int     worst;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_shootdown: seed %0d", seed);
    s_fence_valid = '0;
    s_fence_type = '0;
    s_fence_addr = '0;
    s_fence_addr_all = '0;
    s_fence_pages = '0;
    s_fence_asid = '0;
    s_fence_asid_all = '0;
    s_fence_vmid = '0;
    s_fence_vmid_all = '0;
    m_l1_starve = '0;
    m_slice_starve = '0;
    random_traffic = 0;
    starve_traffic = 0;
    starve_hold = 0;
    starve_hold_slice = 0;
    settle_hold = 0;
    issue_percent = 0;
    ack_percent = 100;
    lag_percent = 100;
    drain_percent = 100;
    fences_done = 0;
    accepts = 0;
    clear_model();
    reset_block(4);

    // Latency alone
    $display("tb_shootdown: latency with one-cycle responders");
    measure_alone(0, SINGLE_BUDGET, "single-address");
    measure_alone(1, WIDE_BUDGET, "ASID-wide");

    // Every core at once
    $display("tb_shootdown: fences from every core in one cycle");
    @(posedge clk);
    for (int c = 0; c < NUM_CORES; c++) drive_address_fence(c, 64'(c) << 12);
    wait_idle(1000);
    worst = 0;
    for (int c = 0; c < NUM_CORES; c++) if (latency[c] > worst) worst = latency[c];
    $display("tb_shootdown: slowest of %0d simultaneous fences took %0d cycles (budget %0d)",
             NUM_CORES, worst, SINGLE_BUDGET + QUEUE_WAIT);
    check(worst <= SINGLE_BUDGET + QUEUE_WAIT, "simultaneous fences over budget");

    // A slice that holds its settle holds only the done pulses
    begin
      int first_core;
      int second_core;
      int done_before;
      longint released;
      first_core  = NUM_CORES - 1;
      second_core = 0;
      done_before = done_count;
      $display("tb_shootdown: settle held at slice 0 while phase 2 and drain go ahead");
      settle_hold = 1;
      @(posedge clk);
      drive_address_fence(first_core, 64'h0000_0abc_d000);
      repeat (3) @(posedge clk);
      if (NUM_CORES > 1) drive_address_fence(second_core, 64'h0000_0abc_e000);
      repeat (80) @(posedge clk);
      #1;
      check(slice_sent == done_before + ((NUM_CORES > 1) ? 2 : 1), "both fences reached phase 1");
      check(l1_sent == slice_sent, $sformatf(
            "phase 2 sent for %0d of %0d fences while settle is held",
            l1_sent - done_before,
            slice_sent - done_before
            ));
      check(drain_done == slice_sent, $sformatf(
            "drain completed for %0d of %0d fences while settle is held",
            drain_done - done_before,
            slice_sent - done_before
            ));
      check(done_count == done_before && pending[first_core], "no done while settle is held");
      released = cycle;
      settle_hold = 0;
      wait_idle(1000);
      $display("tb_shootdown: done %0d cycles after the held settle was released",
               accepted_at[first_core] + latency[first_core] - released);
      check(accepted_at[first_core] + latency[first_core] > released,
            "done follows the held settle");
      check(accepted_at[first_core] + latency[first_core] <= released + 8,
            "done within 8 cycles of the held settle");
    end

    // Random delays
    $display("tb_shootdown: random traffic with random acknowledge delays");
    ack_percent = 30;
    lag_percent = 30;
    drain_percent = 20;
    issue_percent = 20;
    random_traffic = 1;
    repeat (4000) @(posedge clk);
    random_traffic = 0;
    wait_idle(FENCE_TIMEOUT);

    // Siblings far apart, so hubs bank acknowledgements
    $display("tb_shootdown: random traffic with lagging children under every hub");
    ack_percent = 100;
    lag_percent = 4;
    issue_percent = 40;
    random_traffic = 1;
    repeat (4000) @(posedge clk);
    random_traffic = 0;
    wait_idle(FENCE_TIMEOUT);
    ack_percent   = 30;
    lag_percent   = 30;
    issue_percent = 20;

    // Starvation guard
    $display("tb_shootdown: random traffic with starving L1s and slices");
    starve_traffic = 1;
    random_traffic = 1;
    repeat (4000) @(posedge clk);
    random_traffic = 0;
    starve_traffic = 0;
    wait_idle(FENCE_TIMEOUT);

    // Starve held high blocks every new fence
    $display("tb_shootdown: starve held high");
    starve_hold = 1;
    repeat (2) @(posedge clk);
    drive_address_fence(0, 64'h5000);
    repeat (50) @(posedge clk);
    #1;
    check(s_fence_valid[0] && !pending[0], "fence accepted while starve was high");
    starve_hold = 0;
    wait_idle(1000);

    // A starving slice blocks every new fence the same way
    $display("tb_shootdown: slice starve held high");
    starve_hold_slice = 1;
    repeat (2) @(posedge clk);
    drive_address_fence(1 % NUM_CORES, 64'h6000);
    repeat (50) @(posedge clk);
    #1;
    check(s_fence_valid[1%NUM_CORES] && !pending[1%NUM_CORES],
          "fence accepted while a slice starved");
    starve_hold_slice = 0;
    wait_idle(1000);

    // Reset in mid-traffic, then a fence in the first cycle after it
    $display("tb_shootdown: reset in mid-traffic");
    random_traffic = 1;
    repeat (777) @(posedge clk);
    random_traffic = 0;
    reset_block(3);
    drive_address_fence(NUM_CORES - 1, 64'h2000);
    @(posedge clk);
    #1;
    check(s_fence_valid[NUM_CORES-1] == 1'b0 && pending[NUM_CORES-1],
          "fence in the first cycle after reset");
    wait_idle(FENCE_TIMEOUT);
    random_traffic = 1;
    repeat (2000) @(posedge clk);
    random_traffic = 0;
    wait_idle(FENCE_TIMEOUT);

    $display("tb_shootdown: %0d fences accepted, %0d completed, the rest dropped by reset",
             accepts, fences_done);
    check(fences_done > MIN_FENCES, "too few fences completed");
    check(events == fresh_accepts, $sformatf(
          "%0d fence events for %0d fences", events, fresh_accepts));
    $display("tb_shootdown: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_shootdown: failures");
    $finish;
  end

  // Watchdog
  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("tb_shootdown: watchdog expired");
    $display("tb_shootdown: %0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "tb_shootdown: watchdog");
  end

endmodule
