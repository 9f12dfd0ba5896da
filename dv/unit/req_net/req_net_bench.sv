// Request network bench for one build

`include "dz_defs.vh"

module req_net_bench #(
    parameter integer NUM_PORTS = 16,
    parameter integer NUM_SLICES = 4,
    parameter integer DEPTH = 2,
    parameter string NAME = "default",
    parameter integer SEED_OFFSET = 0
) (
    input logic clk
);

  localparam integer ENTRY_W = `DZ_PORT_W + 1;
  localparam integer ENTRY_IDS = 1 << ENTRY_W;
  localparam integer MAX_TXN = 1 << 17;
  localparam integer TRAFFIC_CYCLES = 24000;
  localparam integer RESET_CYCLE = 9000;
  localparam integer WATCHDOG_CYCLES = 60000;

  // Transaction states
  localparam integer QUEUED = 0;
  localparam integer IN_FLIGHT = 1;
  localparam integer WAITING = 2;
  localparam integer DONE = 3;
  localparam integer DROPPED = 4;

  reg                               rst = 1'b1;

  reg  [             NUM_PORTS-1:0] s_miss_valid;
  reg  [ NUM_PORTS*`DZ_SLICE_W-1:0] s_miss_slice;
  reg  [  NUM_PORTS*`DZ_SLOT_W-1:0] s_miss_slot;
  reg  [   NUM_PORTS*`DZ_VPN_W-1:0] s_miss_vpn;
  reg  [   NUM_PORTS*`DZ_ACC_W-1:0] s_miss_access;
  reg  [  NUM_PORTS*`DZ_PRIV_W-1:0] s_miss_priv;
  reg  [             NUM_PORTS-1:0] s_miss_virt;
  reg  [  NUM_PORTS*`DZ_SNAP_W-1:0] s_miss_ctx;
  reg  [             NUM_PORTS-1:0] s_miss_nofill;
  reg  [ NUM_PORTS*`DZ_EPOCH_W-1:0] s_miss_epoch;
  reg  [             NUM_PORTS-1:0] s_miss_probe;
  wire [  NUM_PORTS*NUM_SLICES-1:0] s_miss_credit;
  wire [            NUM_SLICES-1:0] m_req_valid;
  reg  [            NUM_SLICES-1:0] m_req_ready;
  wire [    NUM_SLICES*ENTRY_W-1:0] m_req_entry;
  wire [ NUM_SLICES*`DZ_PORT_W-1:0] m_req_port;
  wire [ NUM_SLICES*`DZ_SLOT_W-1:0] m_req_slot;
  wire [  NUM_SLICES*`DZ_VPN_W-1:0] m_req_vpn;
  wire [  NUM_SLICES*`DZ_ACC_W-1:0] m_req_access;
  wire [ NUM_SLICES*`DZ_PRIV_W-1:0] m_req_priv;
  wire [            NUM_SLICES-1:0] m_req_virt;
  wire [ NUM_SLICES*`DZ_SNAP_W-1:0] m_req_ctx;
  wire [            NUM_SLICES-1:0] m_req_nofill;
  wire [NUM_SLICES*`DZ_EPOCH_W-1:0] m_req_epoch;
  wire [            NUM_SLICES-1:0] m_req_probe;
  reg  [            NUM_SLICES-1:0] s_release_valid;
  reg  [    NUM_SLICES*ENTRY_W-1:0] s_release_entry;
  reg  [            NUM_SLICES-1:0] s_retry_valid;
  reg  [    NUM_SLICES*ENTRY_W-1:0] s_retry_entry;
  reg  [            NUM_SLICES-1:0] s_mshr_freed;
  reg  [            NUM_SLICES-1:0] s_ret_valid;
  reg  [ NUM_SLICES*`DZ_PORT_W-1:0] s_ret_port;
  wire [  NUM_PORTS*NUM_SLICES-1:0] m_ret_valid;

  dz_req_net #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_SLICES(NUM_SLICES),
      .DEPTH(DEPTH)
  ) dut (
      .clk(clk),
      .rst(rst),
      .s_miss_valid(s_miss_valid),
      .s_miss_slice(s_miss_slice),
      .s_miss_slot(s_miss_slot),
      .s_miss_vpn(s_miss_vpn),
      .s_miss_access(s_miss_access),
      .s_miss_priv(s_miss_priv),
      .s_miss_virt(s_miss_virt),
      .s_miss_ctx(s_miss_ctx),
      .s_miss_nofill(s_miss_nofill),
      .s_miss_epoch(s_miss_epoch),
      .s_miss_probe(s_miss_probe),
      .s_miss_credit(s_miss_credit),
      .m_req_valid(m_req_valid),
      .m_req_ready(m_req_ready),
      .m_req_entry(m_req_entry),
      .m_req_port(m_req_port),
      .m_req_slot(m_req_slot),
      .m_req_vpn(m_req_vpn),
      .m_req_access(m_req_access),
      .m_req_priv(m_req_priv),
      .m_req_virt(m_req_virt),
      .m_req_ctx(m_req_ctx),
      .m_req_nofill(m_req_nofill),
      .m_req_epoch(m_req_epoch),
      .m_req_probe(m_req_probe),
      .s_release_valid(s_release_valid),
      .s_release_entry(s_release_entry),
      .s_retry_valid(s_retry_valid),
      .s_retry_entry(s_retry_entry),
      .s_mshr_freed(s_mshr_freed),
      .s_ret_valid(s_ret_valid),
      .s_ret_port(s_ret_port),
      .m_ret_valid(m_ret_valid)
  );

  // Transactions
  int txn_count;
  int txn_state[MAX_TXN];
  int txn_port[MAX_TXN];
  int txn_slice[MAX_TXN];
  longint txn_age[MAX_TXN];
  bit [`DZ_SLOT_W-1:0] txn_slot[MAX_TXN];
  bit [`DZ_VPN_W-1:0] txn_vpn[MAX_TXN];
  bit [`DZ_ACC_W-1:0] txn_access[MAX_TXN];
  bit [`DZ_PRIV_W-1:0] txn_priv[MAX_TXN];
  bit txn_virt[MAX_TXN];
  bit [`DZ_SNAP_W-1:0] txn_ctx[MAX_TXN];
  bit txn_nofill[MAX_TXN];
  bit [`DZ_EPOCH_W-1:0] txn_epoch[MAX_TXN];
  bit txn_probe[MAX_TXN];

  // Reference model: resident transactions per slice, entry owners
  int resident[NUM_SLICES][$];
  int owner[NUM_SLICES][ENTRY_IDS];

  // Behavioural slices: pending dispositions
  typedef struct {
    longint due;
    int entry;
    bit retry;
  } disposition_t;
  disposition_t pending[NUM_SLICES][$];

  longint cycle;
  int passed;
  int failed;
  int sent;
  int released;
  int retried;
  int picks;
  int probe_picks;
  int probe_released;
  int send_percent;
  int ready_percent;
  int retry_percent;
  int freed_percent;
  int probe_percent;
  longint directed_at = -1;
  int directed_id[2];
  bit traffic_on;
  bit first_after_reset;

  task automatic check(input bit condition, input string what);
    if (condition) passed++;
    else begin
      failed++;
      if (failed <= 20) $display("tb_req_net %s: FAIL cycle %0d: %s", NAME, cycle, what);
    end
  endtask

  function automatic int occupancy(input int slice, input int port);
    int count = 0;
    foreach (resident[slice][i]) if (txn_port[resident[slice][i]] == port) count++;
    return count;
  endfunction

  // Oldest eligible transaction of a slice, or -1
  function automatic int oldest(input int slice);
    int best = -1;
    foreach (resident[slice][i]) begin
      int id = resident[slice][i];
      if (txn_state[id] == QUEUED && (best < 0 || txn_age[id] < txn_age[best])) best = id;
    end
    return best;
  endfunction

  function automatic void remove_resident(input int slice, input int id);
    foreach (resident[slice][i]) begin
      if (resident[slice][i] == id) begin
        resident[slice].delete(i);
        return;
      end
    end
  endfunction

  // Drive one cycle's inputs
  task automatic drive();
    s_miss_valid = '0;
    s_release_valid = '0;
    s_retry_valid = '0;
    s_mshr_freed = '0;
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      m_req_ready[slice] = ($urandom_range(99) < ready_percent);
      s_ret_valid[slice] = $urandom_range(1);
      s_ret_port[slice*`DZ_PORT_W+:`DZ_PORT_W] = $urandom_range(15);
      s_mshr_freed[slice] = ($urandom_range(99) < freed_percent);
    end
    if (rst) return;

    // Send misses where the chosen slice offers a credit
    for (int port = 0; port < NUM_PORTS; port++) begin
      int slice = $urandom_range(NUM_SLICES - 1);
      bit want = traffic_on && ($urandom_range(99) < send_percent);
      bit directed_send = (cycle == directed_at) && (port < 2);
      if (first_after_reset) want = 1;
      if (directed_send) begin
        slice = 0;
        want  = 1;
      end
      if (want && s_miss_credit[port*NUM_SLICES+slice] && txn_count < MAX_TXN) begin
        int id = txn_count++;
        txn_state[id] = QUEUED;
        txn_port[id] = port;
        txn_slice[id] = slice;
        txn_age[id] = cycle * NUM_PORTS + port;
        txn_slot[id] = $urandom;
        txn_vpn[id] = {9'($urandom), port[3:0], id[17:0], 16'($urandom)};
        txn_access[id] = $urandom;
        txn_priv[id] = $urandom;
        txn_virt[id] = $urandom;
        for (int word = 0; word < `DZ_SNAP_W; word += 32) begin
          txn_ctx[id][word+:32] = $urandom;
        end
        txn_nofill[id] = $urandom;
        txn_epoch[id]  = $urandom;
        txn_probe[id]  = directed_send ? (port == 1) : ($urandom_range(99) < probe_percent);
        if (directed_send) directed_id[port] = id;
        s_miss_valid[port] = 1'b1;
        s_miss_slice[port*`DZ_SLICE_W+:`DZ_SLICE_W] = slice[`DZ_SLICE_W-1:0];
        s_miss_slot[port*`DZ_SLOT_W+:`DZ_SLOT_W] = txn_slot[id];
        s_miss_vpn[port*`DZ_VPN_W+:`DZ_VPN_W] = txn_vpn[id];
        s_miss_access[port*`DZ_ACC_W+:`DZ_ACC_W] = txn_access[id];
        s_miss_priv[port*`DZ_PRIV_W+:`DZ_PRIV_W] = txn_priv[id];
        s_miss_virt[port] = txn_virt[id];
        s_miss_ctx[port*`DZ_SNAP_W+:`DZ_SNAP_W] = txn_ctx[id];
        s_miss_nofill[port] = txn_nofill[id];
        s_miss_epoch[port*`DZ_EPOCH_W+:`DZ_EPOCH_W] = txn_epoch[id];
        s_miss_probe[port] = txn_probe[id];
        sent++;
      end else begin
        s_miss_slice[port*`DZ_SLICE_W+:`DZ_SLICE_W] = $urandom;
        s_miss_vpn[port*`DZ_VPN_W+:`DZ_VPN_W] = {$urandom, $urandom};
        s_miss_epoch[port*`DZ_EPOCH_W+:`DZ_EPOCH_W] = $urandom;
        s_miss_probe[port] = $urandom;
      end
    end

    // Hold the directed pair until both are in, then pick every cycle
    if (directed_at >= 0) m_req_ready = (cycle >= directed_at + 2) ? '1 : '0;

    // Report due dispositions, at most one release and one retry per slice
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      for (int i = 0; i < pending[slice].size(); i++) begin
        if (pending[slice][i].due <= cycle) begin
          if (pending[slice][i].retry && !s_retry_valid[slice]) begin
            s_retry_valid[slice] = 1'b1;
            s_retry_entry[slice*ENTRY_W+:ENTRY_W] = pending[slice][i].entry[ENTRY_W-1:0];
            pending[slice].delete(i);
            i--;
          end else if (!pending[slice][i].retry && !s_release_valid[slice]) begin
            s_release_valid[slice] = 1'b1;
            s_release_entry[slice*ENTRY_W+:ENTRY_W] = pending[slice][i].entry[ENTRY_W-1:0];
            pending[slice].delete(i);
            i--;
          end
        end
      end
    end
  endtask

  // Compare outputs with the model, then advance it
  task automatic check_and_update();
    if (rst) begin
      check(m_req_valid == '0 && s_miss_credit == '0 && m_ret_valid == '0,
            "outputs quiet in reset");
      return;
    end

    // Credits
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        check(s_miss_credit[port*NUM_SLICES+slice] == (occupancy(slice, port) < DEPTH), $sformatf(
              "credit port %0d slice %0d", port, slice));
        check(
            m_ret_valid[port*NUM_SLICES+slice] == (s_ret_valid[slice] &&
              s_ret_port[slice*`DZ_PORT_W+:`DZ_PORT_W] == port[`DZ_PORT_W-1:0]),
            $sformatf("return valid port %0d slice %0d", port, slice));
      end
    end

    // Picks against the reference age order
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      int expected = oldest(slice);
      check(m_req_valid[slice] == (expected >= 0), $sformatf("pick valid slice %0d", slice));
      if (m_req_valid[slice] && expected >= 0) begin
        int entry = int'(m_req_entry[slice*ENTRY_W+:ENTRY_W]);
        check(
            m_req_vpn[slice*`DZ_VPN_W+:`DZ_VPN_W] == txn_vpn[expected] &&
              m_req_slot[slice*`DZ_SLOT_W+:`DZ_SLOT_W] == txn_slot[expected] &&
              m_req_access[slice*`DZ_ACC_W+:`DZ_ACC_W] == txn_access[expected] &&
              m_req_priv[slice*`DZ_PRIV_W+:`DZ_PRIV_W] == txn_priv[expected] &&
              m_req_virt[slice] == txn_virt[expected] &&
              m_req_ctx[slice*`DZ_SNAP_W+:`DZ_SNAP_W] == txn_ctx[expected] &&
              m_req_nofill[slice] == txn_nofill[expected] &&
              m_req_epoch[slice*`DZ_EPOCH_W+:`DZ_EPOCH_W] == txn_epoch[expected] &&
              m_req_probe[slice] == txn_probe[expected],
            $sformatf(
            "slice %0d picks oldest (expected port %0d vpn %h, got port %0d vpn %h)",
            slice,
            txn_port[expected],
            txn_vpn[expected],
            m_req_port[slice*`DZ_PORT_W+:`DZ_PORT_W],
            m_req_vpn[slice*`DZ_VPN_W+:`DZ_VPN_W]
            ));
        check(
            int'(m_req_port[slice*`DZ_PORT_W+:`DZ_PORT_W]) == txn_port[expected] &&
              (entry >> 1) == txn_port[expected],
            "pick port and entry id");
        check(owner[slice][entry] < 0 || owner[slice][entry] == expected,
              "entry id not shared by two transactions");
        // A slice answers and releases a probe like a hit, and never refuses it an MSHR
        if (m_req_ready[slice]) begin
          txn_state[expected] = IN_FLIGHT;
          owner[slice][entry] = expected;
          picks++;
          if (txn_probe[expected]) probe_picks++;
          pending[slice].push_back('{cycle + 1 + $urandom_range(1, 2), entry,
                                   !txn_probe[expected] && $urandom_range(99) < retry_percent});
        end
      end
    end

    // Dispositions
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      if (s_retry_valid[slice]) begin
        int entry = int'(s_retry_entry[slice*ENTRY_W+:ENTRY_W]);
        int id = owner[slice][entry];
        check(id >= 0 && txn_state[id] == IN_FLIGHT, "retry of an in-flight entry");
        if (id >= 0) txn_state[id] = s_mshr_freed[slice] ? QUEUED : WAITING;
        retried++;
      end
      if (s_mshr_freed[slice]) begin
        foreach (resident[slice][i]) begin
          if (txn_state[resident[slice][i]] == WAITING) txn_state[resident[slice][i]] = QUEUED;
        end
      end
      if (s_release_valid[slice]) begin
        int entry = int'(s_release_entry[slice*ENTRY_W+:ENTRY_W]);
        int id = owner[slice][entry];
        check(id >= 0 && txn_state[id] == IN_FLIGHT, "release of an in-flight entry");
        if (id >= 0) begin
          txn_state[id] = DONE;
          if (txn_probe[id]) probe_released++;
          remove_resident(slice, id);
          owner[slice][entry] = -1;
          released++;
        end
      end
    end

    // Enqueues
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (s_miss_valid[port]) begin
        int id = txn_count - 1;
        while (id >= 0 && txn_port[id] != port) id--;
        resident[int'(s_miss_slice[port*`DZ_SLICE_W+:`DZ_SLICE_W])].push_back(id);
      end
    end
  endtask

  // Reset the model with the design
  task automatic reset_model();
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      foreach (resident[slice][i]) txn_state[resident[slice][i]] = DROPPED;
      resident[slice].delete();
      pending[slice].delete();
      for (int entry = 0; entry < ENTRY_IDS; entry++) owner[slice][entry] = -1;
    end
  endtask

  function automatic int resident_total();
    int total = 0;
    for (int slice = 0; slice < NUM_SLICES; slice++) total += resident[slice].size();
    return total;
  endfunction

  // Pick a traffic phase
  task automatic new_phase();
    send_percent  = $urandom_range(5, 90);
    ready_percent = $urandom_range(20, 100);
    retry_percent = $urandom_range(0, 50);
    freed_percent = $urandom_range(2, 30);
    probe_percent = $urandom_range(0, 40);
    $display(
        "tb_req_net %s: cycle %0d phase send %0d%% ready %0d%% retry %0d%% freed %0d%% probe %0d%%",
        NAME, cycle, send_percent, ready_percent, retry_percent, freed_percent, probe_percent);
  endtask

  // Whole test of this build
  task automatic run(input int seed);
    int dropped_at_reset;
    void'($urandom(seed + SEED_OFFSET));
    $display("tb_req_net %s: %0d ports, %0d slices, depth %0d, seed %0d", NAME, NUM_PORTS,
             NUM_SLICES, DEPTH, seed);
    cycle = 0;
    traffic_on = 1;
    first_after_reset = 0;
    s_miss_valid = '0;
    m_req_ready = '0;
    s_release_valid = '0;
    s_retry_valid = '0;
    s_mshr_freed = '0;
    s_ret_valid = '0;
    s_miss_probe = '0;
    reset_model();
    new_phase();

    // Reset, then traffic with a reset in the middle
    repeat (4) begin
      @(negedge clk);
      drive();
      #2 check_and_update();
      cycle++;
    end
    rst = 1'b0;
    first_after_reset = 1;

    while (cycle < TRAFFIC_CYCLES) begin
      @(negedge clk);
      if (cycle % 2000 == 0) new_phase();
      if (cycle == RESET_CYCLE) begin
        $display("tb_req_net %s: cycle %0d reset in mid-traffic, %0d resident", NAME, cycle,
                 resident_total());
        rst = 1'b1;
      end
      if (cycle == RESET_CYCLE + 3) begin
        rst = 1'b0;
        reset_model();
        first_after_reset = 1;
      end
      #1 drive();
      if (first_after_reset && !rst) begin
        check(s_miss_valid == '1, "every port sends in the first cycle after reset");
        first_after_reset = 0;
      end
      #2 check_and_update();
      cycle++;
      if (cycle % 4000 == 0) begin
        $display("tb_req_net %s: cycle %0d sent %0d released %0d retried %0d resident %0d", NAME,
                 cycle, sent, released, retried, resident_total());
      end
    end

    // Drain: stop sending and wait for every entry to leave
    $display("tb_req_net %s: cycle %0d draining %0d resident", NAME, cycle, resident_total());
    traffic_on = 0;
    ready_percent = 60;
    freed_percent = 20;
    while (resident_total() != 0 && cycle < WATCHDOG_CYCLES) begin
      @(negedge clk);
      drive();
      #2 check_and_update();
      cycle++;
    end
    check(resident_total() == 0, "every entry released (watchdog)");

    // Send a miss of port 0 and a probe of port 1 to slice 0 in one cycle, with every miss refused
    // and no MSHR freed. The miss is older and picked first, then waits; the probe is picked next
    // and leaves at its first pick.
    $display("tb_req_net %s: cycle %0d directed miss and probe", NAME, cycle);
    retry_percent = 100;
    freed_percent = 0;
    directed_at   = cycle + 1;
    repeat (10) begin
      @(negedge clk);
      drive();
      #2 check_and_update();
      cycle++;
    end
    check(txn_state[directed_id[0]] == WAITING, "directed miss refused and waiting");
    check(txn_state[directed_id[1]] == DONE, "directed probe released at its first pick");
    check(s_miss_credit[1*NUM_SLICES] && (DEPTH > 1 || !s_miss_credit[0]),
          "the probe's credit returned, the waiting miss keeps its own");
    directed_at   = -1;
    retry_percent = 20;
    freed_percent = 20;
    while (resident_total() != 0 && cycle < WATCHDOG_CYCLES) begin
      @(negedge clk);
      drive();
      #2 check_and_update();
      cycle++;
    end
    check(resident_total() == 0, "directed pair released (watchdog)");

    // Leave the inputs idle while other builds run on
    @(negedge clk);
    s_miss_valid = '0;
    m_req_ready = '0;
    s_release_valid = '0;
    s_retry_valid = '0;
    s_mshr_freed = '0;
    s_ret_valid = '0;

    // Every sent transaction was released once or dropped by the reset
    dropped_at_reset = 0;
    for (int id = 0; id < txn_count; id++) begin
      if (txn_state[id] == DROPPED) dropped_at_reset++;
      else check(txn_state[id] == DONE, $sformatf("transaction %0d released", id));
    end
    check(released + dropped_at_reset == sent, "no transaction lost or duplicated");
    check(picks > 1000 && retried > 100, "traffic exercised picks and retries");
    check(probe_picks > 100 && probe_released > 100, "traffic exercised probes");
    $display("tb_req_net %s: sent %0d released %0d dropped at reset %0d picks %0d retries %0d",
             NAME, sent, released, dropped_at_reset, picks, retried);
    $display("tb_req_net %s: probes picked %0d released %0d", NAME, probe_picks, probe_released);
    $display("tb_req_net %s: %0d passed, %0d failed", NAME, passed, failed);
  endtask

endmodule
