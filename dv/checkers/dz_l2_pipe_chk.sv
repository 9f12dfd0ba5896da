// L2 pipeline checker

`include "dz_defs.vh"

module dz_l2_pipe_chk #(
    parameter integer HYP_EN   = 1,
    parameter integer SET_BITS = 8
) (
    input logic clk,
    input logic rst,

    input logic                   s_req_valid,
    input logic                   s_req_ready,
    input logic [   `DZ_PORT_W:0] s_req_entry,
    input logic                   s_release_valid,
    input logic [   `DZ_PORT_W:0] s_release_entry,
    input logic                   s_retry_valid,
    input logic [   `DZ_PORT_W:0] s_retry_entry,
    input logic                   m_ret_valid,
    input logic [`DZ_EPOCH_W-1:0] m_ret_epoch,
    input logic [`DZ_EPOCH_W-1:0] epoch,
    input logic                   s_fence_valid,
    input logic                   s_fence_ack,
    input logic                   m_mark_valid,
    input logic                   s_done_valid,
    input logic                   s_done_ready,
    input logic                   s_sweep_valid,
    input logic                   s_sweep_ready,
    input logic                   s_replay_ready,

    input logic [3:0] ram_en,
    input logic [3:0] ram_we,
    input logic       sram_read,
    input logic       write_valid_reg,
    input logic       is_lookup,
    input logic       is_done,
    input logic       p2_marked_reg,
    input logic       fill_set,
    input logic [3:0] way_live,
    input logic [3:0] way_hit,
    input logic [3:0] set_fill,
    input logic       lookup_hit,

    input logic                        is_fence,
    input logic [`DZ_FENCE_TYPE_W-1:0] fence_type,
    input logic                        clear_range,
    input logic                        fence_read,
    input logic                        clear_all,
    input logic                        clear_splinter,
    input logic                        m_install_valid,
    input logic                        m_flush
);

  // Count fence descriptors against acknowledgements
  int fences_in;
  int fences_acked;
  int sweep_wait;
  always @(posedge clk) begin
    if (rst) begin
      fences_in <= 0;
      fences_acked <= 0;
      sweep_wait <= 0;
    end else begin
      fences_in <= fences_in + int'(s_fence_valid);
      fences_acked <= fences_acked + int'(s_fence_ack);
      if (!s_sweep_valid || s_sweep_ready) sweep_wait <= 0;
      else if (sram_read) sweep_wait <= sweep_wait + 1;
    end
  end

  // No macro read and written in one cycle
  a_no_read_in_write_cycle :
  assert property (@(posedge clk) disable iff (rst) |ram_we |-> !sram_read);
  a_write_one_way :
  assert property (@(posedge clk) disable iff (rst) $onehot0(ram_we));
  a_write_enabled :
  assert property (@(posedge clk) disable iff (rst) (ram_we & ~ram_en) == 4'd0);
  a_write_from_fill :
  assert property (@(posedge clk) disable iff (rst) |ram_we |-> write_valid_reg);

  // No two valid ways match one lookup or one fill
  a_one_way_hits :
  assert property (@(posedge clk) disable iff (rst) is_lookup |-> $onehot0(way_live & way_hit));
  a_fill_one_way :
  assert property (@(posedge clk) disable iff (rst) fill_set |-> $onehot(set_fill));

  // Every taken request reported once, two cycles later
  a_report_taken :
  assert property (@(posedge clk) disable iff (rst) s_req_valid && s_req_ready |->
      ##2 (s_release_valid ^ s_retry_valid));
  a_report_only_taken :
  assert property (@(posedge clk) disable iff (rst) s_release_valid || s_retry_valid |-> $past(
      s_req_valid && s_req_ready, 2
  ));
  a_report_entry :
  assert property (@(posedge clk) disable iff (rst) s_release_valid || s_retry_valid |->
      (s_release_valid ? s_release_entry : s_retry_entry) == $past(
      s_req_entry, 2
  ));

  // Unmarked completions and hits answer, marked completions answer nobody
  a_done_answers :
  assert property (@(posedge clk) disable iff (rst) is_done && !p2_marked_reg |=> m_ret_valid);
  a_marked_silent :
  assert property (@(posedge clk) disable iff (rst) is_done && p2_marked_reg |=> !m_ret_valid);
  a_hit_answers :
  assert property (@(posedge clk) disable iff (rst) lookup_hit |=> m_ret_valid);
  a_answer_source :
  assert property (@(posedge clk) disable iff (rst) m_ret_valid |-> $past(
      lookup_hit || (is_done && !p2_marked_reg)
  ));

  // Answer epoch taken in stage 1, so at most the fence right behind it has entered since
  logic [`DZ_EPOCH_W-1:0] epoch_lag;
  assign epoch_lag = epoch - m_ret_epoch;
  a_answer_epoch_lag :
  assert property (@(posedge clk) disable iff (rst) m_ret_valid |-> epoch_lag <= 1);
  a_answer_epoch_stage :
  assert property (@(posedge clk) disable iff (rst) m_ret_valid |-> m_ret_epoch == $past(epoch, 2));

  // Fences acknowledged in order, never ahead
  a_ack_after_fence :
  assert property (@(posedge clk) disable iff (rst) fences_acked <= fences_in);
  a_sweep_share :
  assert property (@(posedge clk) disable iff (rst) sweep_wait <= 3);

  // HFENCE types touch no L2 entry or filter slot without two-stage translation
  a_no_hyp_hfence_inert :
  assert property (@(posedge clk) disable iff (rst)
      HYP_EN == 0 && is_fence && fence_type != `DZ_FENCE_SFENCE |->
      !clear_range && !fence_read && !clear_all && !clear_splinter && !m_install_valid && !m_flush);

  // Quiet outputs in reset
  a_reset_quiet :
  assert property (@(posedge clk) rst |-> !s_req_ready && !m_ret_valid && !s_release_valid &&
      !s_retry_valid && !s_fence_ack && !m_mark_valid && !s_done_ready && !s_sweep_ready &&
      !s_replay_ready);

  // Handshakes hold
  a_done_held :
  assert property (@(posedge clk) disable iff (rst) s_done_valid && !s_done_ready |=> s_done_valid);

endmodule

bind dz_l2_pipe dz_l2_pipe_chk #(
    .HYP_EN  (HYP_EN),
    .SET_BITS(SET_BITS)
) u_l2_pipe_chk (
    .write_valid_reg(write_valid),
    .is_lookup      (u_compare.is_lookup),
    .is_done        (u_compare.is_done),
    .p2_marked_reg  (p2_marked),
    .fill_set       (u_compare.fill_set),
    .way_live       (u_compare.u_lookup.way_live),
    .way_hit        (u_compare.u_lookup.way_hit),
    .set_fill       (u_compare.u_lookup.u_valid.set_fill),
    .lookup_hit     (u_compare.lookup_hit),
    .is_fence       (u_compare.is_fence),
    .fence_type     (u_compare.fence_type),
    .clear_range    (u_compare.clear_range),
    .fence_read     (u_compare.fence_read),
    .clear_all      (u_compare.clear_all),
    .clear_splinter (u_compare.clear_splinter),
    .*
);
