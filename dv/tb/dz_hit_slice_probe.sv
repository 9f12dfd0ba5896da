// L2-hit probe of one slice

`timescale 1ns / 1ps

`include "dz_defs.vh"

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
    input logic                             s_req_probe,
    input logic                             s_retry_valid,
    input logic            [  `DZ_PORT_W:0] s_retry_entry,
    input logic                             m_ret_valid,
    input logic            [`DZ_PORT_W-1:0] m_ret_port,
    input logic            [`DZ_SLOT_W-1:0] m_ret_slot,
    input logic                             m_ret_probe,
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

      // Note what the pipeline took, a request beside a side step as a request
      if (s_req_valid && s_req_ready) code = TOOK_REQUEST;
      else if (sel_fence) code = TOOK_FENCE;
      else if (done_take) code = TOOK_FILL;
      else if (replay_take) code = TOOK_REPLAY;
      else if (sweep_take) code = TOOK_SWEEP;
      else if (write_cycle) code = TOOK_WRITE;
      else code = TOOK_NOTHING;
      took[slice_id][cycle%RING] = code;

      // Follow each request through the pipeline
      if (s_req_valid && s_req_ready) begin
        automatic int p = int'(s_req_port);
        automatic int k = s_req_probe ? HOLD : int'(s_req_slot);
        if (slice_side[p][k].takes == 0) slice_side[p][k].take_first = longint'(cycle);
        slice_side[p][k].take_last = longint'(cycle);
        slice_side[p][k].takes++;
        entry_port[s_req_entry] = p;
        entry_slot[s_req_entry] = k;
      end
      if (s_retry_valid) slice_side[entry_port[s_retry_entry]][entry_slot[s_retry_entry]].retries++;
      if (m_ret_valid) begin
        automatic int k = m_ret_probe ? HOLD : int'(m_ret_slot);
        slice_side[m_ret_port][k].slice_return = longint'(cycle);
        slice_side[m_ret_port][k].from_walk = done_answer_reg;
      end
    end
  end

endmodule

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
    .s_req_probe(s_req_probe),
    .s_retry_valid(s_retry_valid),
    .s_retry_entry(s_retry_entry),
    .m_ret_valid(m_ret_valid),
    .m_ret_port(m_ret_port),
    .m_ret_slot(m_ret_slot),
    .m_ret_probe(m_ret_probe),
    .done_answer(u_pipe.u_compare.is_done),
    .sel_fence(u_pipe.u_issue.sel_fence),
    .done_take(u_pipe.s_done_valid && u_pipe.s_done_ready),
    .replay_take(u_pipe.s_replay_valid && u_pipe.s_replay_ready),
    .sweep_take(u_pipe.s_sweep_valid && u_pipe.s_sweep_ready),
    .write_cycle(u_pipe.write_valid)
);
