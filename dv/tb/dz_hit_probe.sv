// L2-hit latency probes

`timescale 1ns / 1ps

`include "dz_defs.vh"

package dz_hit_probe_pkg;

  localparam int PORTS = 1 << `DZ_PORT_W;
  localparam int SLOTS = 1 << `DZ_SLOT_W;
  localparam int SLICES = 4;
  localparam int RING = 65536;

  // What a slice pipeline took in one cycle
  localparam byte TOOK_NOTHING = 0;
  localparam byte TOOK_REQUEST = 1;
  localparam byte TOOK_FENCE = 2;
  localparam byte TOOK_FILL = 3;
  localparam byte TOOK_REPLAY = 4;
  localparam byte TOOK_SWEEP = 5;
  localparam byte TOOK_WRITE = 6;
  localparam int TOOK_KINDS = 7;

  // Slice side of the latest send of each slot
  typedef struct {
    longint take_first;
    longint take_last;
    int takes;
    int retries;
    longint slice_return;
    bit from_walk;
  } slice_side_t;

  // One miss slot's life, from the cycle it is taken to the response
  typedef struct {
    int port;
    int slot;
    int tag;
    int slice;
    longint alloc;
    longint first_send;
    longint last_send;
    int sends;
    int restarts;
    int fence_restarts;
    longint l1_return;
    longint answer;
    longint response;
    slice_side_t side;
  } episode_t;

  bit enabled = 1'b0;
  bit enabled_read = 1'b0;

  episode_t episodes[$];
  int episode_at[longint];
  slice_side_t slice_side[PORTS][SLOTS];
  byte took[SLICES][RING];
  int mismatches = 0;

  // Request presented with ready low: cycles waited, by port and acceptance cycle
  int present_wait[longint];

  function automatic bit on();
    if (!enabled_read) begin
      enabled_read = 1'b1;
      enabled = $test$plusargs("hit_probe");
    end
    return enabled;
  endfunction

  function automatic longint key(int port, int tag, longint cycle);
    return (longint'(port) << 56) | (longint'(tag) << 48) | cycle;
  endfunction

  // Port of an L1 instance from its path: the core index, then the side index (I 0, D 1)
  function automatic int port_of(string path);
    int index[$];
    for (int i = 0; i < path.len(); i++) begin
      if (path[i] == "[") begin
        int value = 0;
        int j = i + 1;
        while (j < path.len() && path[j] >= "0" && path[j] <= "9") begin
          value = value * 10 + (path[j] - "0");
          j++;
        end
        index.push_back(value);
      end
    end
    if (index.size() < 2) return -1;
    return 2 * index[index.size()-2] + index[index.size()-1];
  endfunction

endpackage

// Miss slots of one L1
module dz_hit_l1_probe #(
    parameter int NUM_SLICES = 4,
    parameter int TAG_W = 6
) (
    input logic                                        clk,
    input logic                                        rst,
    input longint unsigned                             cycle,
    input logic                                        s_req_valid,
    input logic                                        s_req_ready,
    input logic            [                TAG_W-1:0] s_req_tag,
    input logic                                        m_rsp_valid,
    input logic            [                TAG_W-1:0] m_rsp_tag,
    input logic                                        m_miss_valid,
    input logic            [          `DZ_SLICE_W-1:0] m_miss_slice,
    input logic            [           `DZ_SLOT_W-1:0] m_miss_slot,
    input logic            [           NUM_SLICES-1:0] s_ret_valid,
    input logic            [NUM_SLICES*`DZ_SLOT_W-1:0] s_ret_slot,
    input logic                                        answer_valid,
    input logic            [                      1:0] answer_slot,
    input logic            [                      1:0] slot_state_reg [4],
    input logic            [                      1:0] slot_state_next[4],
    input logic                                        fence_valid
);

  import dz_hit_probe_pkg::*;

  localparam logic [1:0] SLOT_FREE = 2'd0;
  localparam logic [1:0] SLOT_WAIT = 2'd1;

  int port = -1;
  episode_t open[SLOTS];
  episode_t closing;
  bit answered_reg = 1'b0;
  int waited = 0;

  initial begin
    port = port_of($sformatf("%m"));
    if (on()) $display("hit_probe: %m is port %0d", port);
  end

  always @(posedge clk) begin
    if (rst || !on() || port < 0) begin
      answered_reg <= 1'b0;
      waited <= 0;
    end else begin

      // Count the cycles a presented request waits for ready
      if (s_req_valid && s_req_ready) begin
        present_wait[key(port, int'(s_req_tag), longint'(cycle))] = waited;
        waited <= 0;
      end else if (s_req_valid) begin
        waited <= waited + 1;
      end

      // Close the episode answered in the cycle before, under the tag of its response
      if (answered_reg) begin
        automatic episode_t e = closing;
        if (!m_rsp_valid) mismatches++;
        e.tag = int'(m_rsp_tag);
        e.response = longint'(cycle);
        episode_at[key(port, e.tag, e.response)] = episodes.size();
        episodes.push_back(e);
      end
      answered_reg <= answer_valid;
      if (answer_valid) begin
        closing = open[int'(answer_slot)];
        closing.answer = longint'(cycle);
      end

      for (int k = 0; k < SLOTS; k++) begin
        automatic bit answered = answer_valid && int'(answer_slot) == k;

        // Open an episode when a slot is taken, also straight after its answer
        if (slot_state_next[k] != SLOT_FREE && (slot_state_reg[k] == SLOT_FREE || answered)) begin
          open[k] = '{port: port, slot: k, alloc: longint'(cycle) + 1, default: 0};
        end

        // Count restarts, from an answer or from a fence that finds the answer held
        if (!answered && slot_state_reg[k] != SLOT_FREE && slot_state_reg[k] != SLOT_WAIT &&
            slot_state_next[k] == SLOT_WAIT) begin
          open[k].restarts++;
          if (fence_valid) open[k].fence_restarts++;
        end
      end

      // Record sends and clear the slice side of the slot
      if (m_miss_valid) begin
        automatic int k = int'(m_miss_slot);
        if (open[k].sends == 0) open[k].first_send = longint'(cycle);
        open[k].last_send = longint'(cycle);
        open[k].sends++;
        open[k].slice = int'(m_miss_slice);
        slice_side[port][k] = '{default: 0};
      end

      // Record returns with the slice side of their send
      for (int s = 0; s < NUM_SLICES; s++) begin
        if (s_ret_valid[s]) begin
          automatic int k = int'(s_ret_slot[s*`DZ_SLOT_W+:`DZ_SLOT_W]);
          automatic slice_side_t side = slice_side[port][k];
          if (side.slice_return == 0 || side.slice_return > longint'(cycle)) mismatches++;
          open[k].l1_return = longint'(cycle);
          open[k].side = side;
        end
      end
    end
  end

endmodule

// Requests and pipeline of one slice
module dz_hit_slice_probe #(
    parameter int DEPTH = 2
) (
    input logic                             clk,
    input logic                             rst,
    input longint unsigned                  cycle,
    input int                               slice_id,
    input logic                             s_req_valid,
    input logic                             s_req_ready,
    input logic            [  `DZ_PORT_W:0] s_req_entry,
    input logic            [`DZ_PORT_W-1:0] s_req_port,
    input logic            [`DZ_SLOT_W-1:0] s_req_slot,
    input logic                             s_retry_valid,
    input logic            [  `DZ_PORT_W:0] s_retry_entry,
    input logic                             m_ret_valid,
    input logic            [`DZ_PORT_W-1:0] m_ret_port,
    input logic            [`DZ_SLOT_W-1:0] m_ret_slot,
    input logic                             done_answer,
    input logic                             sel_fence,
    input logic                             done_take,
    input logic                             replay_take,
    input logic                             sweep_take,
    input logic                             write_cycle
);

  import dz_hit_probe_pkg::*;

  // Slot of each ingress entry as it was taken
  int entry_port[1<<(`DZ_PORT_W+1)];
  int entry_slot[1<<(`DZ_PORT_W+1)];
  logic done_answer_reg;

  always @(posedge clk) begin
    done_answer_reg <= done_answer;
    if (!rst && on() && slice_id < SLICES) begin
      byte code;

      // Note what the pipeline took
      if (sel_fence) code = TOOK_FENCE;
      else if (done_take) code = TOOK_FILL;
      else if (replay_take) code = TOOK_REPLAY;
      else if (s_req_valid && s_req_ready) code = TOOK_REQUEST;
      else if (sweep_take) code = TOOK_SWEEP;
      else if (write_cycle) code = TOOK_WRITE;
      else code = TOOK_NOTHING;
      took[slice_id][cycle%RING] = code;

      // Follow each request through the pipeline
      if (s_req_valid && s_req_ready) begin
        automatic int p = int'(s_req_port);
        automatic int k = int'(s_req_slot);
        if (slice_side[p][k].takes == 0) slice_side[p][k].take_first = longint'(cycle);
        slice_side[p][k].take_last = longint'(cycle);
        slice_side[p][k].takes++;
        entry_port[s_req_entry] = p;
        entry_slot[s_req_entry] = k;
      end
      if (s_retry_valid) slice_side[entry_port[s_retry_entry]][entry_slot[s_retry_entry]].retries++;
      if (m_ret_valid) begin
        slice_side[m_ret_port][m_ret_slot].slice_return = longint'(cycle);
        slice_side[m_ret_port][m_ret_slot].from_walk = done_answer_reg;
      end
    end
  end

endmodule

bind dz_l1_tlb dz_hit_l1_probe #(
    .NUM_SLICES(NUM_SLICES),
    .TAG_W(TAG_W)
) u_hit_probe (
    .clk(clk),
    .rst(rst),
    .cycle(tb_top.cycle),
    .s_req_valid(s_req_valid),
    .s_req_ready(s_req_ready),
    .s_req_tag(s_req_tag),
    .m_rsp_valid(m_rsp_valid),
    .m_rsp_tag(m_rsp_tag),
    .m_miss_valid(m_miss_valid),
    .m_miss_slice(m_miss_slice),
    .m_miss_slot(m_miss_slot),
    .s_ret_valid(s_ret_valid),
    .s_ret_slot(s_ret_slot),
    .answer_valid(answer_valid),
    .answer_slot(slots.answer_slot),
    .slot_state_reg(slots.slot_state_reg),
    .slot_state_next(slots.slot_state_next),
    .fence_valid(fence_valid)
);

bind dz_l2_slice dz_hit_slice_probe u_hit_probe (
    .clk(clk),
    .rst(rst),
    .cycle(tb_top.cycle),
    .slice_id(u_pipe.SLICE_ID),
    .s_req_valid(s_req_valid),
    .s_req_ready(s_req_ready),
    .s_req_entry(s_req_entry),
    .s_req_port(s_req_port),
    .s_req_slot(s_req_slot),
    .s_retry_valid(s_retry_valid),
    .s_retry_entry(s_retry_entry),
    .m_ret_valid(m_ret_valid),
    .m_ret_port(m_ret_port),
    .m_ret_slot(m_ret_slot),
    .done_answer(u_pipe.u_compare.is_done),
    .sel_fence(u_pipe.u_issue.sel_fence),
    .done_take(u_pipe.s_done_valid && u_pipe.s_done_ready),
    .replay_take(u_pipe.s_replay_valid && u_pipe.s_replay_ready),
    .sweep_take(u_pipe.s_sweep_valid && u_pipe.s_sweep_ready),
    .write_cycle(u_pipe.write_valid)
);
