// L2-hit probe of one L1

`timescale 1ns / 1ps

`include "dz_defs.vh"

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
    input logic                                        m_miss_probe,
    input logic            [           NUM_SLICES-1:0] s_ret_valid,
    input logic            [NUM_SLICES*`DZ_SLOT_W-1:0] s_ret_slot,
    input logic            [           NUM_SLICES-1:0] s_ret_probe,
    input logic                                        answer_valid,
    input logic                                        answer_hold,
    input logic                                        hold_full,
    input logic            [                      1:0] answer_slot,
    input logic            [                      1:0] slot_state_reg [4],
    input logic            [                      1:0] slot_state_next[4],
    input logic                                        fence_valid
);

  import dz_hit_probe_pkg::*;

  localparam logic [1:0] SLOT_FREE = 2'd0;
  localparam logic [1:0] SLOT_WAIT = 2'd1;

  int port = -1;
  episode_t open[SLOTS+1];
  episode_t closing;
  bit answered_reg = 1'b0;
  int waited = 0;
  int why[WAIT_KINDS];
  int return_index[$];

  initial begin
    port = port_of($sformatf("%m"));
    if (on()) $display("hit_probe: %m is port %0d", port);
  end

  always @(posedge clk) begin
    if (rst || !on() || port < 0) begin
      answered_reg <= 1'b0;
      waited <= 0;
      return_index.delete();
      for (int w = 0; w < WAIT_KINDS; w++) why[w] = 0;
    end else begin

      // Take the slice side of last cycle's returns
      // The slice probe writes that side at the same clock edge, so reading it in the return cycle
      // would depend on the order in which the two blocks run.
      foreach (return_index[j]) begin
        automatic int k = return_index[j];
        automatic slice_side_t side = slice_side[port][k];
        if (side.slice_return == 0 || side.slice_return > open[k].l1_return) mismatches++;
        open[k].side = side;
      end
      return_index.delete();

      // Count the cycles a presented request waits for ready, by what held ready low
      if (s_req_valid && s_req_ready) begin
        present_wait[key(port, int'(s_req_tag), longint'(cycle))] = waited;
        present_why[key(port, int'(s_req_tag), longint'(cycle))]  = why;
        waited <= 0;
        for (int w = 0; w < WAIT_KINDS; w++) why[w] = 0;
      end else if (s_req_valid) begin
        waited <= waited + 1;
        if (hold_full) why[WAIT_HOLD]++;
        else if (answer_valid) why[WAIT_ANSWER]++;
        else if (fence_valid) why[WAIT_FENCE]++;
        else why[WAIT_OTHER]++;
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
        closing = answer_hold ? open[HOLD] : open[int'(answer_slot)];
        closing.answer = longint'(cycle);
      end

      for (int k = 0; k < SLOTS; k++) begin
        automatic bit answered = answer_valid && !answer_hold && int'(answer_slot) == k;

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

      // Open the holding register's record at its probe, which it sends once
      if (m_miss_valid && m_miss_probe) begin
        open[HOLD] = '{port: port, slot: HOLD, alloc: longint'(cycle), default: 0};
      end

      // Record sends and clear the slice side of the slot
      if (m_miss_valid) begin
        automatic int k = m_miss_probe ? HOLD : int'(m_miss_slot);
        if (open[k].sends == 0) open[k].first_send = longint'(cycle);
        open[k].last_send = longint'(cycle);
        open[k].sends++;
        open[k].slice = int'(m_miss_slice);
        slice_side[port][k] = '{default: 0};
      end

      // Record returns
      for (int s = 0; s < NUM_SLICES; s++) begin
        if (s_ret_valid[s]) begin
          automatic int k = s_ret_probe[s] ? HOLD : int'(s_ret_slot[s*`DZ_SLOT_W+:`DZ_SLOT_W]);
          open[k].l1_return = longint'(cycle);
          return_index.push_back(k);
        end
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
    .m_miss_probe(m_miss_probe),
    .s_ret_valid(s_ret_valid),
    .s_ret_slot(s_ret_slot),
    .s_ret_probe(s_ret_probe),
    .answer_valid(answer_valid),
    .answer_hold(slots.answer_hold),
    .hold_full(hold_full),
    .answer_slot(slots.answer_slot),
    .slot_state_reg(slots.slot_state_reg),
    .slot_state_next(slots.slot_state_next),
    .fence_valid(fence_valid)
);
