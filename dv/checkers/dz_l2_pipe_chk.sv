// L2 pipeline checker

`include "dz_defs.vh"

module dz_l2_pipe_chk #(
    parameter integer SLICE_ID   = 0,
    parameter integer NUM_SLICES = 4,
    parameter integer NUM_CORES  = 8,
    parameter integer HYP_EN     = 1,
    parameter integer PARITY_EN  = 1,
    parameter integer SET_BITS   = 8,
    parameter integer TAG_W      = 37,
    parameter integer RAM_W      = 133,
    parameter integer STEP_W     = 1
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
    input logic                        m_flush,

    input logic [ `DZ_FENCE_TYPE_W-1:0] s_fence_type,
    input logic [        `DZ_VPN_W-1:0] s_fence_vpn,
    input logic                         s_fence_addr_all,
    input logic [`DZ_FENCE_RANGE_W-1:0] s_fence_range,
    input logic [       `DZ_ASID_W-1:0] s_fence_asid,
    input logic                         s_fence_asid_all,
    input logic [       `DZ_VMID_W-1:0] s_fence_vmid,
    input logic                         s_fence_vmid_all,
    input logic                         step_valid,
    input logic                         step_side,
    input logic [           STEP_W-1:0] step_word,
    input logic                         sel_fence,
    input logic                         sel_fence_read,
    input logic                         sel_req,
    input logic                         alloc_write,
    input logic [         `DZ_PORT_W:0] alloc_entry,
    input logic                         alloc_stale,
    input logic [      `DZ_EPOCH_W-1:0] miss_distance,
    input logic                         history_enter,
    input logic [         SET_BITS-1:0] p2_set,
    input logic                         p2_sram,
    input logic [         SET_BITS-1:0] ram_addr,
    input logic [            RAM_W-1:0] ram_wdata,
    input logic [          4*RAM_W-1:0] ram_rdata,
    input logic [    (4<<SET_BITS)-1:0] valid_array,
    input logic [    (4<<SET_BITS)-1:0] splinter_array,
    input logic [                  3:0] set_valid,
    input logic                         event_parity,
    input logic [                  2:0] event_way_errors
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
      else if (sram_read && !sel_fence_read) sweep_wait <= sweep_wait + 1;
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
      lookup_hit || (is_done && !p2_marked_reg) || u_compare.probe_answer
  ));

  // Answer epoch taken in stage 1, so at most the side step beside it and the fence right behind
  // it have entered since
  logic [`DZ_EPOCH_W-1:0] epoch_lag;
  assign epoch_lag = epoch - m_ret_epoch;
  a_answer_epoch_lag :
  assert property (@(posedge clk) disable iff (rst) m_ret_valid |-> epoch_lag <= 2);
  a_answer_epoch_stage :
  assert property (@(posedge clk) disable iff (rst) m_ret_valid |-> m_ret_epoch == $past(epoch, 2));

  // Answer epoch equals the acknowledgements sent before the answer
  a_answer_epoch_acks :
  assert property (@(posedge clk) disable iff (rst) m_ret_valid |->
      m_ret_epoch == `DZ_EPOCH_W'(fences_acked));

  // Count fences per ingress entry since its release
  // A miss enters an entry only after the entry's release, and it is sent at most NUM_CORES
  // fences behind the slice count. A 5-bit distance that wraps to zero therefore needs at least
  // INGRESS_LIMIT fences since the release.
  localparam integer EPOCHS = 1 << `DZ_EPOCH_W;
  localparam integer INGRESS_LIMIT = EPOCHS - NUM_CORES;
  localparam integer ENTRY_IDS = 2 << `DZ_PORT_W;
  int entry_fences[ENTRY_IDS];
  int side_misses_wrapped;
  always @(posedge clk) begin
    for (int e = 0; e < ENTRY_IDS; e++) begin
      if (rst || (s_release_valid && int'(s_release_entry) == e)) begin
        entry_fences[e] <= rst ? 0 : int'(m_mark_valid);
      end else begin
        entry_fences[e] <= entry_fences[e] + int'(m_mark_valid);
      end
    end
    if (!rst && is_fence && alloc_write && miss_distance == '0) side_misses_wrapped++;
  end

  // Request beside a side step is ordered before it
  // Its answer leaves with the acknowledgement and its epoch does not count the fence, and a
  // miss it leaves counts the fence among those after its request epoch. Only a miss whose entry
  // has waited long enough for its distance to wrap may read distance 0, and it must then be
  // marked stale, so that its walk fills nothing.
  a_side_answer_excludes_fence :
  assert property (@(posedge clk) disable iff (rst) is_fence && lookup_hit |=>
      m_ret_valid && s_fence_ack && (m_ret_epoch + 1'b1 == $past(
      epoch
  )));
  a_side_miss_counts_fence :
  assert property (@(posedge clk) disable iff (rst) is_fence && alloc_write |->
      miss_distance != '0 || (entry_fences[alloc_entry] >= INGRESS_LIMIT && alloc_stale));

  // Fences acknowledged in order, never ahead
  a_ack_after_fence :
  assert property (@(posedge clk) disable iff (rst) fences_acked <= fences_in);
  // Fence reads have top priority and pass a waiting sweep uncounted, at most one per queued fence
  a_sweep_share :
  assert property (@(posedge clk) disable iff (rst) sweep_wait <= 3);

  // HFENCE types touch no L2 entry or filter slot without two-stage translation
  a_no_hyp_hfence_inert :
  assert property (@(posedge clk) disable iff (rst)
      HYP_EN == 0 && is_fence && fence_type != `DZ_FENCE_SFENCE |->
      !clear_range && !fence_read && !clear_all && !clear_splinter && !m_install_valid && !m_flush);

  // Fence step from the head register
  // Only a side step enters a write cycle, and only a side step lets a new request in beside it.
  a_fence_outside_write_cycle :
  assert property (@(posedge clk) disable iff (rst) sel_fence && !step_side |-> !write_valid_reg);
  a_fence_enters_when_free :
  assert property (@(posedge clk) disable iff (rst) step_valid && (step_side || !write_valid_reg)
      |-> sel_fence);
  a_fence_step_alone :
  assert property (@(posedge clk) disable iff (rst) step_valid && !step_side |->
      !s_req_ready && !s_done_ready && !s_replay_ready && !s_sweep_ready);
  a_side_step_request_only :
  assert property (@(posedge clk) disable iff (rst) step_valid && step_side |->
      !s_done_ready && !s_replay_ready && !s_sweep_ready);
  a_side_step_shared_with_request :
  assert property (@(posedge clk) disable iff (rst) sel_fence && sel_req |-> step_side &&
      s_req_valid && s_req_ready && !write_valid_reg);
  a_head_held_in_write_cycle :
  assert property (@(posedge clk) disable iff (rst) step_valid && !step_side && write_valid_reg
      |=> step_valid && $stable(
      step_word
  ));
  a_no_completion_in_mark_cycle :
  assert property (@(posedge clk) disable iff (rst) m_mark_valid |-> !(s_done_valid && s_done_ready));

  // Marks, history entry and fence count only in the step's stage-1 cycle
  a_mark_is_stage1 :
  assert property (@(posedge clk) disable iff (rst) m_mark_valid == sel_fence);
  a_history_is_stage1 :
  assert property (@(posedge clk) disable iff (rst) history_enter == sel_fence);
  a_epoch_counts_stage1 :
  assert property (@(posedge clk) disable iff (rst) !$past(
      rst
  ) |-> epoch == $past(
      epoch + `DZ_EPOCH_W'(sel_fence)
  ));
  a_fence_stage2_follows :
  assert property (@(posedge clk) disable iff (rst) !$past(rst) |-> is_fence == $past(sel_fence));

  // Each fence is one operation and one acknowledgement
  a_fence_acked_next :
  assert property (@(posedge clk) disable iff (rst) !$past(rst) |-> s_fence_ack == $past(is_fence));

  // Fence word layout, from the field widths
  localparam integer SLICE_BITS = (NUM_SLICES == 4) ? 2 : (NUM_SLICES == 2) ? 1 : 0;
  localparam integer TAG_LO = SLICE_BITS + SET_BITS;
  localparam integer SETS = 1 << SET_BITS;
  localparam integer W_ASID = TAG_W;
  localparam integer W_VMID = W_ASID + `DZ_ASID_W;
  localparam integer W_VIRT = W_VMID + `DZ_VMID_W;
  localparam integer W_GLOBAL = W_VIRT + 2 + `DZ_DOMAIN_W;
  localparam integer W_TAG_HALF = W_GLOBAL + 1;
  localparam integer W_DATA_HALF = `DZ_PPN_W + `DZ_PBMT_W + `DZ_PERM_W + `DZ_GPERM_W + `DZ_SIZE_W;

  typedef struct {
    logic [`DZ_FENCE_TYPE_W-1:0]  kind;
    logic [`DZ_VPN_W-1:0]         vpn;
    logic                         addr_all;
    logic [`DZ_FENCE_RANGE_W-1:0] range;
    logic [`DZ_ASID_W-1:0]        asid;
    logic                         asid_all;
    logic [`DZ_VMID_W-1:0]        vmid;
    logic                         vmid_all;
  } desc_t;

  // Slice of a page, by the hash of the request network
  function automatic int slice_of(logic [`DZ_VPN_W-1:0] vpn);
    logic [1:0] hash = vpn[1:0] ^ vpn[11:10] ^ vpn[13:12];
    return (NUM_SLICES == 4) ? int'(hash) : (NUM_SLICES == 2) ? int'(hash[0]) : 0;
  endfunction

  function automatic int set_of(logic [`DZ_VPN_W-1:0] vpn);
    return int'((vpn >> SLICE_BITS) & (SETS - 1));
  endfunction

  // Parity of both halves of a word
  function automatic logic word_parity_bad(logic [RAM_W-1:0] word);
    logic tag_bad = ^word[W_TAG_HALF-1:0] != word[W_TAG_HALF+W_DATA_HALF];
    logic data_bad = ^word[W_TAG_HALF+:W_DATA_HALF] != word[W_TAG_HALF+W_DATA_HALF+1];
    return (PARITY_EN != 0) && (tag_bad || data_bad);
  endfunction

  // Entry of a word covered by a single-page fence
  function automatic logic word_covered(desc_t d, logic [RAM_W-1:0] word);
    logic virt = word[W_VIRT];
    logic glob = word[W_GLOBAL];
    logic asid_ok = d.asid_all || (!glob && (word[W_ASID+:`DZ_ASID_W] == d.asid));
    if (word[TAG_W-1:0] != d.vpn[`DZ_VPN_W-1:TAG_LO]) return 1'b0;
    if (d.kind == `DZ_FENCE_SFENCE) return !virt && asid_ok;
    if (d.kind == `DZ_FENCE_HVVMA) return virt && (word[W_VMID+:`DZ_VMID_W] == d.vmid) && asid_ok;
    return 1'b0;
  endfunction

  // Descriptors in arrival order, and the valid bits each fence operation must leave
  desc_t descs[$];
  logic expect_valid;
  logic [4*SETS-1:0] expect_array;
  logic expect_event;
  logic [2:0] expect_errors;
  logic fence_extra;
  logic fence_set_wrong;
  logic fence_read_wrong;
  logic fence_valid_wrong;
  logic fence_share_wrong;
  int fence_reads;
  int fence_shared;
  int fence_ranges;
  int fence_ways_kept;

  always @(posedge clk) begin
    if (rst) begin
      descs.delete();
      expect_valid <= 1'b0;
      fence_extra <= 1'b0;
      fence_set_wrong <= 1'b0;
      fence_read_wrong <= 1'b0;
      fence_valid_wrong <= 1'b0;
      fence_share_wrong <= 1'b0;
    end else begin
      expect_valid <= 1'b0;
      fence_extra <= 1'b0;
      fence_set_wrong <= 1'b0;
      fence_read_wrong <= 1'b0;
      fence_valid_wrong <= 1'b0;
      fence_share_wrong <= 1'b0;
      if (is_fence) begin
        if (descs.size() == 0) begin
          fence_extra <= 1'b1;
        end else begin
          automatic desc_t d = descs.pop_front();
          automatic logic [4*SETS-1:0] next = valid_array;
          automatic logic acts = (HYP_EN != 0) || (d.kind == `DZ_FENCE_SFENCE);
          automatic
          logic
          flush = (d.kind == `DZ_FENCE_SFENCE && d.addr_all && d.asid_all) ||
              (d.kind == `DZ_FENCE_HGVMA && d.vmid_all);
          automatic logic sweep = !flush && (d.addr_all || d.kind == `DZ_FENCE_HGVMA);
          automatic logic single = d.range <= 1;
          automatic logic own = slice_of(d.vpn) == SLICE_ID;
          automatic logic read = acts && !flush && !sweep && single && own;
          automatic logic [3:0] parity_bad = 4'd0;
          automatic int set = set_of(d.vpn);
          automatic int shared_set = int'(p2_set);
          fence_read_wrong  <= is_lookup ? fence_read : (p2_sram != read);
          fence_share_wrong <= is_lookup && !(acts && !flush && !sweep && single && !own);
          if (acts && (flush || (sweep && m_flush))) next = '0;

          // Judge each way of a single page from the word the fence sees this cycle
          if (read) begin
            fence_reads++;
            fence_set_wrong   <= int'(p2_set) != set;
            fence_valid_wrong <= set_valid != valid_array[set*4+:4];
            for (int w = 0; w < 4; w++) begin
              automatic
              logic [RAM_W-1:0]
              word = (ram_we[w] && (int'(ram_addr) == set)) ? ram_wdata : ram_rdata[w*RAM_W+:RAM_W];
              if (valid_array[set*4+w] && word_parity_bad(word)) parity_bad[w] = 1'b1;
              if (valid_array[set*4+w] && (word_parity_bad(word) || word_covered(d, word))) begin
                next[set*4+w] = 1'b0;
              end else if (valid_array[set*4+w]) begin
                fence_ways_kept++;
              end
            end
          end

          // Clear the ways that fail parity in the read of the request beside a side step
          if (is_lookup) begin
            fence_shared++;
            fence_valid_wrong <= set_valid != valid_array[shared_set*4+:4];
            for (int w = 0; w < 4; w++) begin
              automatic
              logic [RAM_W-1:0]
              word = (ram_we[w] && (int'(ram_addr) == shared_set)) ?
                  ram_wdata : ram_rdata[w*RAM_W+:RAM_W];
              if (p2_sram && valid_array[shared_set*4+w] && word_parity_bad(word)) begin
                parity_bad[w] = 1'b1;
                next[shared_set*4+w] = 1'b0;
              end
            end
          end

          // Clear every way of the sets of this slice's pages in the two 16-page blocks
          if (acts && !flush && !sweep && !single) begin
            automatic logic [`DZ_VPN_W-1:0] last = d.vpn + `DZ_VPN_W'(d.range) - 1'b1;
            fence_ranges++;
            for (int b = 0; b < 2; b++) begin
              for (int p = 0; p < 16; p++) begin
                automatic
                logic [`DZ_VPN_W-1:0]
                page = {
                  (b == 0) ? d.vpn[`DZ_VPN_W-1:4] : last[`DZ_VPN_W-1:4], 4'(p)
                };
                if (slice_of(page) == SLICE_ID) next[set_of(page)*4+:4] = 4'd0;
              end
            end
          end

          // Clear every splintered way for an address HFENCE.VVMA
          if ((HYP_EN != 0) && !flush && !sweep && d.kind == `DZ_FENCE_HVVMA) begin
            next = next & ~splinter_array;
          end
          expect_valid <= 1'b1;
          expect_array <= next;
          expect_event <= |parity_bad;
          expect_errors <= 3'(parity_bad[0]) + 3'(parity_bad[1]) + 3'(parity_bad[2]) +
              3'(parity_bad[3]);
        end
      end
      if (s_fence_valid) begin
        desc_t d;
        d.kind = s_fence_type;
        d.vpn = s_fence_vpn;
        d.addr_all = s_fence_addr_all;
        d.range = s_fence_range;
        d.asid = s_fence_asid;
        d.asid_all = s_fence_asid_all;
        d.vmid = s_fence_vmid;
        d.vmid_all = s_fence_vmid_all;
        descs.push_back(d);
      end
    end
  end

  final begin
    $display(
        "dz_l2_pipe_chk: %m %0d single-page fence reads, %0d range steps, %0d ways kept, %0d side steps beside a request, %0d misses beside a side step at distance 0",
        fence_reads, fence_ranges, fence_ways_kept, fence_shared, side_misses_wrapped);
  end

  // Tag halves of the set-array words, shadowed from the macro write port
  // The macros are not reset, so a shadow word is read only where its valid bit is set, and
  // every valid way was written since reset.
  logic [W_TAG_HALF-1:0] shadow_tag[4*SETS];
  logic [3:0] write_duplicates;
  int way_writes;
  int ways_compared;

  // Entries that one lookup can hit together: same tag, V, stage-1 Bare bit and ASID domain,
  // the same VMID at V=1, and the same ASID or a global bit on either
  function automatic logic same_translation(logic [W_TAG_HALF-1:0] a, logic [W_TAG_HALF-1:0] b);
    logic virt = a[W_VIRT];
    if (a[TAG_W-1:0] != b[TAG_W-1:0]) return 1'b0;
    if (a[W_VIRT+:2+`DZ_DOMAIN_W] != b[W_VIRT+:2+`DZ_DOMAIN_W]) return 1'b0;
    if (virt && (a[W_VMID+:`DZ_VMID_W] != b[W_VMID+:`DZ_VMID_W])) return 1'b0;
    return a[W_GLOBAL] || b[W_GLOBAL] || (a[W_ASID+:`DZ_ASID_W] == b[W_ASID+:`DZ_ASID_W]);
  endfunction

  // Compare the written word with the other valid ways of its set, in write cycles only
  // The valid bits of this cycle already hold the fill's stage-2 update, in which it set its own
  // way and cleared the ways it replaces.
  always_comb begin
    write_duplicates = 4'd0;
    if (|ram_we) begin
      for (int w = 0; w < 4; w++) begin
        write_duplicates[w] = !ram_we[w] && valid_array[int'(ram_addr)*4+w] &&
            same_translation(shadow_tag[int'(ram_addr)*4+w], ram_wdata[W_TAG_HALF-1:0]);
      end
    end
  end

  always @(posedge clk) begin
    if (!rst && |ram_we) begin
      way_writes++;
      for (int w = 0; w < 4; w++) begin
        if (ram_we[w]) shadow_tag[int'(ram_addr)*4+w] <= ram_wdata[W_TAG_HALF-1:0];
        else if (valid_array[int'(ram_addr)*4+w]) ways_compared++;
      end
    end
  end

  final begin
    $display("dz_l2_pipe_chk: %m %0d way writes checked against %0d valid ways", way_writes,
             ways_compared);
  end

  // No translation is held twice in a set
  a_no_duplicate_fill :
  assert property (@(posedge clk) disable iff (rst) |ram_we |-> write_duplicates == 4'd0);

  // A fence clears exactly what it covers, plus the ways that fail parity in its read
  a_fence_has_descriptor :
  assert property (@(posedge clk) disable iff (rst) !fence_extra);
  a_fence_reads_own_page :
  assert property (@(posedge clk) disable iff (rst) !fence_read_wrong);
  a_fence_shares_as_side_step :
  assert property (@(posedge clk) disable iff (rst) !fence_share_wrong);
  a_fence_read_set :
  assert property (@(posedge clk) disable iff (rst) !fence_set_wrong);
  a_fence_read_valid_bits :
  assert property (@(posedge clk) disable iff (rst) !fence_valid_wrong);
  a_fence_clears_exactly :
  assert property (@(posedge clk) disable iff (rst) expect_valid |-> valid_array == expect_array);
  a_fence_parity_logged :
  assert property (@(posedge clk) disable iff (rst) expect_valid |->
      event_parity == expect_event && event_way_errors == expect_errors);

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
    .SLICE_ID  (SLICE_ID),
    .NUM_SLICES(NUM_SLICES),
    .NUM_CORES (NUM_CORES),
    .HYP_EN    (HYP_EN),
    .PARITY_EN (PARITY_EN),
    .SET_BITS  (SET_BITS),
    .TAG_W     (TAG_W),
    .RAM_W     (RAM_W),
    .STEP_W    (SET_BITS + 2 * `DZ_VPN_W + `DZ_FENCE_TYPE_W + `DZ_ASID_W + `DZ_VMID_W + 5)
) u_l2_pipe_chk (
    .write_valid_reg(write_valid),
    .is_lookup(u_compare.is_lookup),
    .is_done(u_compare.is_done),
    .p2_marked_reg(p2_marked),
    .fill_set(u_compare.fill_set),
    .way_live(u_compare.u_lookup.way_live),
    .way_hit(u_compare.u_lookup.way_hit),
    .set_fill(u_compare.u_lookup.u_valid.set_fill),
    .lookup_hit(u_compare.lookup_hit),
    .is_fence(u_compare.is_fence),
    .fence_type(u_compare.fence_type),
    .clear_range(u_compare.clear_range),
    .fence_read(u_compare.fence_read),
    .clear_all(u_compare.clear_all),
    .clear_splinter(u_compare.clear_splinter),
    .step_side(u_compare.u_fence_op.u_fence_queue.step_side_reg),
    .sel_fence_read(u_issue.fence_read),
    .sel_req(u_issue.sel_req),
    .alloc_write(u_compare.alloc_write),
    .miss_distance(u_compare.u_history.distance),
    .step_word({
      u_compare.u_fence_op.u_fence_queue.step_read_reg,
      u_compare.u_fence_op.u_fence_queue.step_side_reg,
      u_compare.u_fence_op.u_fence_queue.step_range_reg,
      u_compare.u_fence_op.u_fence_queue.step_flush_all_reg,
      u_compare.u_fence_op.u_fence_queue.step_sweep_reg,
      u_compare.u_fence_op.u_fence_queue.step_splinter_reg,
      u_compare.u_fence_op.u_fence_queue.step_set_reg,
      u_compare.u_fence_op.u_fence_queue.step_vpn_reg,
      u_compare.u_fence_op.u_fence_queue.step_type_reg,
      u_compare.u_fence_op.u_fence_queue.step_addr_all_reg,
      u_compare.u_fence_op.u_fence_queue.step_block_last_reg,
      u_compare.u_fence_op.u_fence_queue.step_asid_reg,
      u_compare.u_fence_op.u_fence_queue.step_asid_all_reg,
      u_compare.u_fence_op.u_fence_queue.step_vmid_reg,
      u_compare.u_fence_op.u_fence_queue.step_vmid_all_reg
    }),
    .sel_fence(u_issue.sel_fence),
    .history_enter(u_compare.u_history.s_enter_valid),
    .valid_array(u_compare.u_lookup.u_valid.valid_reg),
    .splinter_array(u_compare.u_lookup.u_valid.splinter_reg),
    .set_valid(u_compare.u_lookup.set_valid),
    .*
);
