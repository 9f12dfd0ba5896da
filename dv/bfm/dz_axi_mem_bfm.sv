// AXI4 memory model for one slice

`include "dz_defs.vh"

module dz_axi_mem_bfm
  import dz_bfm_pkg::*;
  import dz_tb_mem_pkg::*;
#(
    parameter int SLICE = 0
) (
    input logic clk,
    input logic rst,
    input longint unsigned cycle,

    // Write address
    input  logic                    awvalid,
    output logic                    awready,
    input  logic [`DZ_AXI_ID_W-1:0] awid,
    input  logic [    `DZ_PA_W-1:0] awaddr,
    input  logic [             7:0] awlen,
    input  logic [             2:0] awsize,
    input  logic [             1:0] awburst,
    input  logic [             3:0] awcache,
    input  logic [             2:0] awprot,
    input  logic [             5:0] awatop,

    // Write data
    input  logic                        wvalid,
    output logic                        wready,
    input  logic [  `DZ_AXI_DATA_W-1:0] wdata,
    input  logic [`DZ_AXI_DATA_W/8-1:0] wstrb,
    input  logic                        wlast,

    // Write response
    output logic                    bvalid,
    input  logic                    bready,
    output logic [`DZ_AXI_ID_W-1:0] bid,
    output logic [             1:0] bresp,

    // Read address
    input  logic                    arvalid,
    output logic                    arready,
    input  logic [`DZ_AXI_ID_W-1:0] arid,
    input  logic [    `DZ_PA_W-1:0] araddr,
    input  logic [             7:0] arlen,
    input  logic [             2:0] arsize,
    input  logic [             1:0] arburst,
    input  logic [             3:0] arcache,
    input  logic [             2:0] arprot,

    // Read data
    output logic                      rvalid,
    input  logic                      rready,
    output logic [  `DZ_AXI_ID_W-1:0] rid,
    output logic [`DZ_AXI_DATA_W-1:0] rdata,
    output logic [               1:0] rresp,
    output logic                      rlast
);

  localparam int NUM_IDS = 1 << `DZ_AXI_ID_W;

  // Pending work
  typedef struct {
    int id;
    longint unsigned addr;
    longint unsigned due;
    longint unsigned start;
    bit atomic;
    bit early;
    longint unsigned data;
    int resp;
    int log_index;
  } pending_t;

  typedef struct {
    longint unsigned data;
    logic [7:0] strb;
    bit last;
  } beat_t;

  pending_t read_q[$];
  pending_t aw_q[$];
  beat_t w_q[$];
  pending_t exec_q[$];
  pending_t rsp_r_q[$];
  pending_t rsp_b_q[$];
  longint unsigned exec_swap[$];
  int outstanding[NUM_IDS];

  // Held master payloads for the stability checks
  bit ar_wait;
  bit aw_wait;
  bit w_wait;
  logic [`DZ_AXI_ID_W+`DZ_PA_W+8+3+2+4+3-1:0] ar_held;
  logic [`DZ_AXI_ID_W+`DZ_PA_W+8+3+2+4+3+6-1:0] aw_held;
  logic [`DZ_AXI_DATA_W+`DZ_AXI_DATA_W/8+1-1:0] w_held;
  bit rst_seen;
  int r_cur;
  int b_cur;

  function automatic string name();
    return $sformatf("axi%0d", SLICE);
  endfunction

  function automatic int pick_latency(int low, int high);
    if (high <= low) return low;
    return $urandom_range(high, low);
  endfunction

  // Pick the index of a due response, oldest first unless reordering
  function automatic int pick_due(ref pending_t q[$], input bit reorder);
    int due[$];
    foreach (q[i]) if (q[i].due <= cycle) due.push_back(i);
    if (due.size() == 0) return -1;
    if (!reorder) return due[0];
    return due[$urandom_range(due.size()-1)];
  endfunction

  // Check the master's signals
  task automatic check_master();
    logic [  `DZ_AXI_ID_W+`DZ_PA_W+8+3+2+4+3-1:0] ar_now;
    logic [`DZ_AXI_ID_W+`DZ_PA_W+8+3+2+4+3+6-1:0] aw_now;
    logic [`DZ_AXI_DATA_W+`DZ_AXI_DATA_W/8+1-1:0] w_now;
    ar_now = {arid, araddr, arlen, arsize, arburst, arcache, arprot};
    aw_now = {awid, awaddr, awlen, awsize, awburst, awcache, awprot, awatop};
    w_now  = {wdata, wstrb, wlast};
    if ($isunknown({arvalid, awvalid, wvalid, rready, bready}))
      bfm_error({name(), ": X on a valid or ready"});
    if (ar_wait && !arvalid) bfm_error({name(), ": ARVALID dropped before ARREADY"});
    if (ar_wait && arvalid && ar_now != ar_held) bfm_error({name(), ": AR payload changed"});
    if (aw_wait && !awvalid) bfm_error({name(), ": AWVALID dropped before AWREADY"});
    if (aw_wait && awvalid && aw_now != aw_held) bfm_error({name(), ": AW payload changed"});
    if (w_wait && !wvalid) bfm_error({name(), ": WVALID dropped before WREADY"});
    if (w_wait && wvalid && w_now != w_held) bfm_error({name(), ": W payload changed"});
    if (!rready) bfm_error({name(), ": RREADY low"});
    if (!bready) bfm_error({name(), ": BREADY low"});
    ar_wait = arvalid && !arready;
    aw_wait = awvalid && !awready;
    w_wait  = wvalid && !wready;
    ar_held = ar_now;
    aw_held = aw_now;
    w_held  = w_now;
  endtask

  // Accept a read
  task automatic accept_read();
    pending_t p;
    axi_rec_t rec;
    if (arlen != 8'd0) bfm_error($sformatf("%s: ARLEN %0d", name(), arlen));
    if (arsize != 3'd3) bfm_error($sformatf("%s: ARSIZE %0d", name(), arsize));
    if (arburst != `DZ_AXI_BURST_INCR) bfm_error($sformatf("%s: ARBURST %0d", name(), arburst));
    if (araddr[2:0] != 3'd0) bfm_error($sformatf("%s: ARADDR %h unaligned", name(), araddr));
    if (outstanding[arid] != 0)
      bfm_error($sformatf("%s: read ID %0d already outstanding", name(), arid));
    outstanding[arid]++;
    p.id = arid;
    p.addr = araddr;
    p.start = cycle;
    p.due = cycle + pick_latency(axi_cfg[SLICE].r_latency_min, axi_cfg[SLICE].r_latency_max);
    p.atomic = 1'b0;
    p.log_index = -1;

    // Read the store now when asked, as a memory whose read passed an older store would
    p.resp = mem_error(araddr);
    p.data = p.resp == 0 ? mem_read(araddr) : 64'hdead_beef_dead_beef;
    p.early = axi_cfg[SLICE].read_early;
    if (p.early) mem_note_read(araddr, cycle);
    if (axi_log_on) begin
      rec.atomic = 1'b0;
      rec.id = arid;
      rec.addr = araddr;
      rec.start_cycle = cycle;
      rec.end_cycle = 0;
      axi_log[SLICE].push_back(rec);
      p.log_index = axi_log[SLICE].size() - 1;
    end
    read_q.push_back(p);
  endtask

  // Accept an AtomicCompare address
  task automatic accept_write_address();
    pending_t p;
    logic [1:0] burst_expected;
    if (awatop != `DZ_AXI_ATOP_COMPARE)
      bfm_error($sformatf("%s: AWATOP %b is not AtomicCompare", name(), awatop));
    if (awlen != 8'd1) bfm_error($sformatf("%s: AWLEN %0d", name(), awlen));
    if (awsize != 3'd3) bfm_error($sformatf("%s: AWSIZE %0d", name(), awsize));
    if (awaddr[2:0] != 3'd0) bfm_error($sformatf("%s: AWADDR %h unaligned", name(), awaddr));

    // Use INCR when aligned to the 16 outbound bytes, else WRAP
    burst_expected = awaddr[3] ? `DZ_AXI_BURST_WRAP : `DZ_AXI_BURST_INCR;
    if (awburst != burst_expected)
      bfm_error($sformatf("%s: AWBURST %0d for address %h", name(), awburst, awaddr));
    if (outstanding[awid] != 0)
      bfm_error($sformatf("%s: atomic ID %0d already outstanding", name(), awid));
    outstanding[awid] += 2;
    p.id = awid;
    p.addr = awaddr;
    p.start = cycle;
    p.atomic = 1'b1;
    p.log_index = -1;
    aw_q.push_back(p);
  endtask

  // Pair addresses with their two data beats and schedule the compare and swap
  task automatic pair_writes();
    pending_t p;
    beat_t compare_beat;
    beat_t swap_beat;
    axi_rec_t rec;
    if (aw_q.size() == 0 || w_q.size() < 2) return;
    p = aw_q.pop_front();
    compare_beat = w_q.pop_front();
    swap_beat = w_q.pop_front();
    if (compare_beat.last) bfm_error({name(), ": WLAST on the first beat"});
    if (!swap_beat.last) bfm_error({name(), ": WLAST missing on the second beat"});
    if (compare_beat.strb != 8'hff || swap_beat.strb != 8'hff)
      bfm_error($sformatf("%s: WSTRB %h %h", name(), compare_beat.strb, swap_beat.strb));

    // The first beat holds the compare value at AWADDR, the second the swap value
    p.data = compare_beat.data;
    p.due  = cycle + 1 + axi_cfg[SLICE].atomic_delay;
    if (axi_log_on) begin
      rec.atomic = 1'b1;
      rec.id = p.id;
      rec.addr = p.addr;
      rec.start_cycle = p.start;
      rec.end_cycle = 0;
      rec.b_cycle = 0;
      rec.b_resp = 0;
      rec.compare = compare_beat.data;
      rec.swap = swap_beat.data;
      axi_log[SLICE].push_back(rec);
      p.log_index = axi_log[SLICE].size() - 1;
    end
    exec_q.push_back(p);
    exec_swap.push_back(swap_beat.data);
  endtask

  // Run due compare-and-swaps on the store in this cycle
  task automatic execute_atomics();
    while (exec_q.size() > 0 && exec_q[0].due <= cycle) begin
      pending_t p = exec_q.pop_front();
      longint unsigned swap = exec_swap.pop_front();
      longint unsigned compare = p.data;
      int resp_r = mem_compare_resp(p.addr, 1'b1);
      int resp_b = mem_compare_resp(p.addr, 1'b0);
      longint unsigned original = mem_read(p.addr);

      // Swap only when neither channel reports an error
      if (resp_r == 0 && resp_b == 0 && original == compare) mem_write(p.addr, swap, cycle);
      atomic_count[SLICE]++;

      // Count a lost compare unless either response carries an error
      if (original != compare && resp_r < MEM_RESP_SLVERR && resp_b < MEM_RESP_SLVERR)
        atomic_lost[SLICE]++;
      p.data = resp_r == 0 ? original : 64'd0;
      p.resp = resp_r;
      p.due  = cycle + pick_latency(axi_cfg[SLICE].r_latency_min, axi_cfg[SLICE].r_latency_max);
      rsp_r_q.push_back(p);
      p.resp = resp_b;
      p.due  = cycle + pick_latency(axi_cfg[SLICE].b_latency_min, axi_cfg[SLICE].b_latency_max);
      rsp_b_q.push_back(p);
      if (p.log_index >= 0) axi_log[SLICE][p.log_index].data = original;
    end
  endtask

  // Move due reads to the response list, reading the store now
  task automatic finish_reads();
    for (int i = 0; i < read_q.size(); i++) begin
      if (read_q[i].due <= cycle) begin
        pending_t p = read_q[i];
        if (!p.early) begin
          p.resp = mem_error(p.addr);
          p.data = p.resp == 0 ? mem_read(p.addr) : 64'hdead_beef_dead_beef;
          mem_note_read(p.addr, cycle);
        end
        rsp_r_q.push_back(p);
        read_q.delete(i);
        i--;
      end
    end
  endtask

  task automatic clear_all();
    arready <= 1'b0;
    awready <= 1'b0;
    wready <= 1'b0;
    rvalid <= 1'b0;
    bvalid <= 1'b0;
    rid <= '0;
    rdata <= '0;
    rresp <= '0;
    rlast <= 1'b0;
    bid <= '0;
    bresp <= '0;
    read_q.delete();
    aw_q.delete();
    w_q.delete();
    exec_q.delete();
    exec_swap.delete();
    rsp_r_q.delete();
    rsp_b_q.delete();
    for (int i = 0; i < NUM_IDS; i++) outstanding[i] = 0;
    ar_wait = 1'b0;
    aw_wait = 1'b0;
    w_wait  = 1'b0;
    r_cur   = -1;
    b_cur   = -1;
  endtask


  // Advance one cycle
  task automatic step();
    if (rst) begin
      // Outputs must be quiet from the second reset cycle on
      if (rst_seen && (arvalid || awvalid || wvalid))
        bfm_error({name(), ": valid high during reset"});
      rst_seen = 1'b1;
      clear_all();
    end else begin
      rst_seen = 1'b0;
      check_master();

      // Complete responses taken by the master
      if (rvalid && rready) begin
        pending_t p = rsp_r_q[r_cur];
        if (p.log_index >= 0) begin
          axi_log[SLICE][p.log_index].end_cycle = cycle;
          if (!p.atomic) axi_log[SLICE][p.log_index].data = p.data;
          axi_log[SLICE][p.log_index].resp = p.resp;
        end
        rsp_r_q.delete(r_cur);
        outstanding[p.id]--;
        r_cur = -1;
        rvalid <= 1'b0;
      end
      if (bvalid && bready) begin
        pending_t p = rsp_b_q[b_cur];
        if (p.log_index >= 0) begin
          axi_log[SLICE][p.log_index].b_cycle = cycle;
          axi_log[SLICE][p.log_index].b_resp  = p.resp;
        end
        rsp_b_q.delete(b_cur);
        outstanding[p.id]--;
        b_cur = -1;
        bvalid <= 1'b0;
      end

      // Take requests
      if (arvalid && arready) accept_read();
      if (awvalid && awready) accept_write_address();
      if (wvalid && wready) begin
        beat_t beat;
        beat.data = wdata;
        beat.strb = wstrb;
        beat.last = wlast;
        w_q.push_back(beat);
      end
      pair_writes();
      execute_atomics();
      finish_reads();

      // Offer the next responses
      if (r_cur < 0) begin
        r_cur = pick_due(rsp_r_q, axi_cfg[SLICE].reorder);
        if (r_cur >= 0) begin
          rvalid <= 1'b1;
          rid <= rsp_r_q[r_cur].id[`DZ_AXI_ID_W-1:0];
          rdata <= rsp_r_q[r_cur].data;
          rresp <= rsp_r_q[r_cur].resp[1:0];
          rlast <= 1'b1;
        end
      end
      if (b_cur < 0) begin
        b_cur = pick_due(rsp_b_q, axi_cfg[SLICE].reorder);
        if (b_cur >= 0) begin
          bvalid <= 1'b1;
          bid <= rsp_b_q[b_cur].id[`DZ_AXI_ID_W-1:0];
          bresp <= rsp_b_q[b_cur].resp[1:0];
        end
      end

      // Random backpressure
      arready <= $urandom_range(99) < axi_cfg[SLICE].ar_ready_pct;
      awready <= $urandom_range(99) < axi_cfg[SLICE].aw_ready_pct;
      wready  <= $urandom_range(99) < axi_cfg[SLICE].w_ready_pct;
    end
  endtask

  always @(posedge clk) step();

endmodule
