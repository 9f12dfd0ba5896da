// Request network checker

`include "dz_defs.vh"

// Integer indices into the reference arrays use their low bits only
/* verilator lint_off UNUSEDSIGNAL */

module dz_req_net_chk #(
    parameter integer NUM_PORTS = 16,
    parameter integer NUM_SLICES = 4,
    parameter integer DEPTH = 2
) (
    input wire clk,
    input wire rst,

    input wire [            NUM_PORTS-1:0] s_miss_valid,
    input wire [NUM_PORTS*`DZ_SLICE_W-1:0] s_miss_slice,
    input wire [ NUM_PORTS*NUM_SLICES-1:0] s_miss_credit,
    input wire [            NUM_PORTS-1:0] s_miss_probe,

    input wire [               NUM_SLICES-1:0] m_req_valid,
    input wire [               NUM_SLICES-1:0] m_req_ready,
    input wire [NUM_SLICES*(`DZ_PORT_W+1)-1:0] m_req_entry,
    input wire [    NUM_SLICES*`DZ_PORT_W-1:0] m_req_port,
    input wire [               NUM_SLICES-1:0] m_req_probe,

    input wire [               NUM_SLICES-1:0] s_release_valid,
    input wire [NUM_SLICES*(`DZ_PORT_W+1)-1:0] s_release_entry,
    input wire [               NUM_SLICES-1:0] s_retry_valid,
    input wire [NUM_SLICES*(`DZ_PORT_W+1)-1:0] s_retry_entry,
    input wire [               NUM_SLICES-1:0] s_mshr_freed,

    input wire [           NUM_SLICES-1:0] s_ret_valid,
    input wire [NUM_SLICES*`DZ_PORT_W-1:0] s_ret_port,
    input wire [ NUM_PORTS*NUM_SLICES-1:0] m_ret_valid
);

  localparam integer ENTRIES = NUM_PORTS * DEPTH;
  localparam integer ENTRY_W = `DZ_PORT_W + 1;

  // Reference entry state, one set per slice
  // An entry takes the lowest free index of its port. Age is the enqueue cycle, ties broken by
  // the lower port.
  bit     ref_valid   [NUM_SLICES][ENTRIES];
  bit     ref_inflight[NUM_SLICES][ENTRIES];
  bit     ref_waiting [NUM_SLICES][ENTRIES];
  bit     ref_probe   [NUM_SLICES][ENTRIES];
  longint ref_age     [NUM_SLICES][ENTRIES];
  longint cycle;

  logic   enqueue_ok;
  logic   credit_ok;
  logic   pick_ok;
  logic   release_ok;
  logic   retry_ok;
  logic   return_ok;
  logic   probe_ok;
  logic   probe_kept;

  function automatic integer entry_of(input logic [ENTRY_W-1:0] id);
    return int'(id[ENTRY_W-1:1]) * DEPTH + int'(id[0]);
  endfunction

  // Each rule takes what it reads as arguments, so the block that calls it wakes on all of them
  function automatic int slice_of(input logic [NUM_PORTS*`DZ_SLICE_W-1:0] slices, input int port);
    return int'(slices[port*`DZ_SLICE_W+:`DZ_SLICE_W]);
  endfunction

  function automatic int occupancy(input bit valid[ENTRIES], input int port);
    int count = 0;
    for (int index = 0; index < DEPTH; index++) count += int'(valid[port*DEPTH+index]);
    return count;
  endfunction

  function automatic bit eligible(input bit valid, input bit inflight, input bit waiting);
    return valid && !inflight && !waiting;
  endfunction

  function automatic bit any_eligible(input bit valid[ENTRIES], input bit inflight[ENTRIES],
                                      input bit waiting[ENTRIES]);
    bit found = 0;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      found |= eligible(valid[entry], inflight[entry], waiting[entry]);
    end
    return found;
  endfunction

  function automatic longint oldest_age(input bit valid[ENTRIES], input bit inflight[ENTRIES],
                                        input bit waiting[ENTRIES], input longint age[ENTRIES]);
    longint oldest = -1;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (eligible(
              valid[entry], inflight[entry], waiting[entry]
          ) && (oldest < 0 || age[entry] < oldest)) begin
        oldest = age[entry];
      end
    end
    return oldest;
  endfunction

  function automatic bit pick_matches(input bit req_valid, input logic [ENTRY_W-1:0] req_entry,
                                      input logic [`DZ_PORT_W-1:0] req_port,
                                      input bit valid[ENTRIES], input bit inflight[ENTRIES],
                                      input bit waiting[ENTRIES], input longint age[ENTRIES]);
    int picked = entry_of(req_entry);
    if (req_valid != any_eligible(valid, inflight, waiting)) return 0;
    if (!req_valid) return 1;
    if (picked >= ENTRIES || !eligible(valid[picked], inflight[picked], waiting[picked])) return 0;
    if (age[picked] != oldest_age(valid, inflight, waiting, age)) return 0;
    return req_port == req_entry[1+:`DZ_PORT_W];
  endfunction

  function automatic bit disposition_ok(input bit valid, input logic [ENTRY_W-1:0] id,
                                        input bit inflight[ENTRIES]);
    int entry = entry_of(id);
    return !valid || (entry < ENTRIES && inflight[entry]);
  endfunction

  // A pick carries its entry's probe bit, and the slice never refuses a probe an MSHR
  function automatic bit probe_matches(input bit req_valid, input logic [ENTRY_W-1:0] req_entry,
                                       input bit req_probe, input bit probe[ENTRIES]);
    int picked = entry_of(req_entry);
    return !req_valid || picked >= ENTRIES || req_probe == probe[picked];
  endfunction

  function automatic bit probe_not_retried(
      input bit retry_valid, input logic [ENTRY_W-1:0] retry_entry, input bit probe[ENTRIES]);
    int entry = entry_of(retry_entry);
    return !retry_valid || entry >= ENTRIES || !probe[entry];
  endfunction

  // Evaluate the probe rules against the reference
  always_comb begin
    probe_ok   = 1'b1;
    probe_kept = 1'b1;
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      if (!probe_matches(
              m_req_valid[slice],
              m_req_entry[slice*ENTRY_W+:ENTRY_W],
              m_req_probe[slice],
              ref_probe[slice]
          )) begin
        probe_ok = 1'b0;
      end
      if (!probe_not_retried(
              s_retry_valid[slice], s_retry_entry[slice*ENTRY_W+:ENTRY_W], ref_probe[slice]
          )) begin
        probe_kept = 1'b0;
      end
    end
  end

  // Evaluate the rules against the reference
  always_comb begin
    enqueue_ok = 1'b1;
    credit_ok  = 1'b1;
    pick_ok    = 1'b1;
    release_ok = 1'b1;
    retry_ok   = 1'b1;
    return_ok  = 1'b1;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (s_miss_valid[port] && (slice_of(
              s_miss_slice, port
          ) >= NUM_SLICES || !s_miss_credit[port*NUM_SLICES+slice_of(
              s_miss_slice, port
          )])) begin
        enqueue_ok = 1'b0;
      end
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        if (occupancy(
                ref_valid[slice], port
            ) > DEPTH || s_miss_credit[port*NUM_SLICES+slice] != (occupancy(
                ref_valid[slice], port
            ) < DEPTH)) begin
          credit_ok = 1'b0;
        end
        if (m_ret_valid[port*NUM_SLICES+slice] != (s_ret_valid[slice] &&
            s_ret_port[slice*`DZ_PORT_W+:`DZ_PORT_W] == port[`DZ_PORT_W-1:0])) begin
          return_ok = 1'b0;
        end
      end
    end
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      if (!pick_matches(
              m_req_valid[slice],
              m_req_entry[slice*ENTRY_W+:ENTRY_W],
              m_req_port[slice*`DZ_PORT_W+:`DZ_PORT_W],
              ref_valid[slice],
              ref_inflight[slice],
              ref_waiting[slice],
              ref_age[slice]
          )) begin
        pick_ok = 1'b0;
      end
      if (!disposition_ok(
              s_release_valid[slice], s_release_entry[slice*ENTRY_W+:ENTRY_W], ref_inflight[slice]
          )) begin
        release_ok = 1'b0;
      end
      if (!disposition_ok(
              s_retry_valid[slice], s_retry_entry[slice*ENTRY_W+:ENTRY_W], ref_inflight[slice]
          )) begin
        retry_ok = 1'b0;
      end
      if (s_retry_valid[slice] && s_release_valid[slice] &&
          s_release_entry[slice*ENTRY_W+:ENTRY_W] == s_retry_entry[slice*ENTRY_W+:ENTRY_W]) begin
        retry_ok = 1'b0;
      end
    end
  end

  // Advance the reference
  always @(posedge clk) begin
    if (rst) begin
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        for (int entry = 0; entry < ENTRIES; entry++) begin
          ref_valid[slice][entry] <= 0;
          ref_inflight[slice][entry] <= 0;
          ref_waiting[slice][entry] <= 0;
        end
      end
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        automatic int released = entry_of(s_release_entry[slice*ENTRY_W+:ENTRY_W]);
        automatic int retried = entry_of(s_retry_entry[slice*ENTRY_W+:ENTRY_W]);
        automatic int picked = entry_of(m_req_entry[slice*ENTRY_W+:ENTRY_W]);
        for (int entry = 0; entry < ENTRIES; entry++) begin
          if (s_mshr_freed[slice]) ref_waiting[slice][entry] <= 0;
        end
        if (m_req_valid[slice] && m_req_ready[slice] && picked < ENTRIES) begin
          ref_inflight[slice][picked] <= 1;
        end
        if (s_retry_valid[slice] && retried < ENTRIES) begin
          ref_inflight[slice][retried] <= 0;
          ref_waiting[slice][retried]  <= !s_mshr_freed[slice];
        end
        if (s_release_valid[slice] && released < ENTRIES) begin
          ref_valid[slice][released] <= 0;
          ref_inflight[slice][released] <= 0;
          ref_waiting[slice][released] <= 0;
        end
      end
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (s_miss_valid[port]) begin
          automatic int slice = slice_of(s_miss_slice, port);
          automatic bit placed = 0;
          for (int index = 0; index < DEPTH; index++) begin
            if (!placed && !ref_valid[slice][port*DEPTH+index]) begin
              ref_valid[slice][port*DEPTH+index] <= 1;
              ref_age[slice][port*DEPTH+index]   <= cycle * NUM_PORTS + longint'(port);
              ref_probe[slice][port*DEPTH+index] <= s_miss_probe[port];
              placed = 1;
            end
          end
        end
      end
    end
  end

  // Reset
  a_reset_quiet :
  assert property (@(posedge clk) rst |-> !(|m_req_valid) && !(|s_miss_credit) && !(|m_ret_valid));

  // Miss side
  a_enqueue_has_credit :
  assert property (@(posedge clk) disable iff (rst) enqueue_ok);
  a_credit_matches_occupancy :
  assert property (@(posedge clk) disable iff (rst) credit_ok);

  // Slice side
  a_pick_is_oldest_eligible :
  assert property (@(posedge clk) disable iff (rst) pick_ok);
  a_release_in_flight :
  assert property (@(posedge clk) disable iff (rst) release_ok);
  a_retry_in_flight :
  assert property (@(posedge clk) disable iff (rst) retry_ok);
  a_return_decode :
  assert property (@(posedge clk) disable iff (rst) return_ok);

  // Probes
  a_pick_carries_probe :
  assert property (@(posedge clk) disable iff (rst) probe_ok);
  a_probe_never_retried :
  assert property (@(posedge clk) disable iff (rst) probe_kept);

  initial begin
    a_depth_fits_entry_id : assert (DEPTH >= 1 && DEPTH <= 2);
  end

endmodule

/* verilator lint_on UNUSEDSIGNAL */

bind dz_req_net dz_req_net_chk #(
    .NUM_PORTS(NUM_PORTS),
    .NUM_SLICES(NUM_SLICES),
    .DEPTH(DEPTH)
) u_req_net_chk (.*);
