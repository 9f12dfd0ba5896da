// Walker cover points

`include "dz_defs.vh"

module dz_walker_cov (
    input logic clk,
    input logic rst,

    input logic                   step_valid,
    input logic                   step_marked,
    input logic [            2:0] step_action,
    input logic [            1:0] step_purpose,
    input logic                   step_virt,
    input logic [`DZ_FAULT_W-1:0] step_fault,
    input logic                   step_implicit,
    input logic [`DZ_LEVEL_W-1:0] step_s1_level,
    input logic                   step_s1_present,
    input logic [ `DZ_SIZE_W-1:0] step_s1_size,
    input logic                   step_g_present,
    input logic [ `DZ_SIZE_W-1:0] step_g_size,
    input logic [  `DZ_ACC_W-1:0] step_access,

    input logic                   s1wc_use,
    input logic [`DZ_LEVEL_W-1:0] s1wc_level,
    input logic                   gwc_use,
    input logic [`DZ_LEVEL_W-1:0] gwc_level,
    input logic                   ntlb_use,

    input logic       start_fire,
    input logic [1:0] start_index,
    input logic       read_fire,
    input logic [1:0] read_index,
    input logic       done_fire,
    input logic [1:0] done_index,

    input logic       s_rdrsp_valid,
    input logic       s_rdrsp_err,
    input logic       rd_gstage,
    input logic [1:0] rd_purpose,
    input logic       rd_virt,
    input logic       s_amorsp_valid,
    input logic       s_amorsp_err,
    input logic       event_ad_retry,

    input logic [`DZ_FENCE_TYPE_W-1:0] s_mark_type,
    input logic                        s_mark_valid,
    input logic                        s_mark_address,
    input logic [                 1:0] step_ctx,
    input logic [                 3:0] space_hit,
    input logic [                 3:0] fence_hit,
    input logic [                 3:0] leaf_record,
    input logic [                 3:0] leaf_return,
    input logic                        held          [4]
);

  localparam logic [2:0] ACTION_DONE = 3'd2;
  localparam logic [2:0] ACTION_TRANSLATE = 3'd3;
  localparam logic [2:0] ACTION_S1_START = 3'd4;
  localparam logic [1:0] PURPOSE_PTE = 2'd0;
  localparam logic [1:0] PURPOSE_UPDATE = 2'd1;
  localparam logic [1:0] STAGE_S = 2'd0;
  localparam logic [1:0] STAGE_VS = 2'd1;
  localparam logic [1:0] STAGE_G = 2'd2;

  // Leaf page size by stage by access
  covergroup cg_walk_leaf with function sample (
      logic [1:0] stage, logic [2:0] size, logic [1:0] access
  );
    cp_stage: coverpoint stage {bins s = {STAGE_S}; bins vs = {STAGE_VS}; bins g = {STAGE_G};}
    cp_size: coverpoint size {
      bins size_4k = {`DZ_SIZE_4K};
      bins size_64k = {`DZ_SIZE_64K};
      bins size_2m = {`DZ_SIZE_2M};
      bins size_1g = {`DZ_SIZE_1G};
      bins size_512g = {`DZ_SIZE_512G};
      bins size_256t = {`DZ_SIZE_256T};
    }
    cp_access: coverpoint access {
      bins fetch = {`DZ_ACC_FETCH};
      bins load = {`DZ_ACC_LOAD};
      bins store = {`DZ_ACC_STORE, `DZ_ACC_AMO};
    }
    size_by_stage_by_access: cross cp_stage, cp_size, cp_access;
  endgroup

  // Walk cache hits that a walk used
  covergroup cg_walk_cache with function sample (logic [1:0] cache);
    hit: coverpoint cache {bins s1_nonleaf = {0}; bins g_nonleaf = {1}; bins nested_tlb = {2};}
  endgroup

  // Level-4 entries of the non-leaf caches that a walk used
  covergroup cg_walk_cache_level with function sample (logic [1:0] cache);
    level4: coverpoint cache {bins s1_nonleaf = {0}; bins g_nonleaf = {1};}
  endgroup

  // PTE reads of a completed walk, up to the full Sv57x4 nested walk
  covergroup cg_walk_reads with function sample (int reads);
    reads: coverpoint reads {bins full_nested_sv57x4 = {35};}
  endgroup

  // G-stage fault on a VS-stage PTE read, by the level of that PTE
  covergroup cg_walk_vs_guest_fault with function sample (logic [`DZ_LEVEL_W-1:0] level);
    level: coverpoint level {
      bins level0 = {0}; bins level1 = {1}; bins level2 = {2}; bins level3 = {3}; bins level4 = {4};
    }
  endgroup

  // AXI errors by read purpose, and on the A/D update
  covergroup cg_walk_axi_error with function sample (logic [2:0] purpose);
    purpose: coverpoint purpose {
      bins s_pte = {0};
      bins vs_pte = {1};
      bins g_pte_for_vs_pte = {2};
      bins g_pte_for_update = {3};
      bins g_pte_for_final = {4};
      bins ad_update = {5};
    }
  endgroup

  // A/D update retried after a lost compare
  covergroup cg_walk_ad_retry with function sample ();
    retry: coverpoint 1'b1 {bins lost_compare = {1};}
  endgroup

  // Address fences against walks: held during a stage-1 read, then marked or dropped
  covergroup cg_walk_fence_mark with function sample (logic [2:0] outcome);
    outcome: coverpoint outcome {
      bins leaf_held = {0};
      bins held_marked_at_leaf = {1};
      bins held_dropped_at_table = {2};
      bins gvma_marked_by_page = {3};
      bins gvma_spared = {4};
    }
  endgroup

  cg_walk_leaf leaf_cg = new;
  cg_walk_cache cache_cg = new;
  cg_walk_axi_error axi_error_cg = new;
  cg_walk_ad_retry ad_retry_cg = new;
  cg_walk_fence_mark fence_mark_cg = new;
  cg_walk_cache_level cache_level_cg = new;
  cg_walk_reads reads_cg = new;
  cg_walk_vs_guest_fault vs_guest_fault_cg = new;

  // Count each walk's PTE reads
  int walk_reads[4];

  wire step_used = !rst && step_valid && !step_marked;
  wire step_done = step_used && (step_action == ACTION_DONE);

  always @(posedge clk) begin
    // Sample leaves of completed walks
    if (step_done && step_fault == `DZ_FAULT_NONE) begin
      if (!step_virt && step_s1_present) leaf_cg.sample(STAGE_S, step_s1_size, step_access);
      if (step_virt && step_s1_present) leaf_cg.sample(STAGE_VS, step_s1_size, step_access);
      if (step_virt && step_g_present) leaf_cg.sample(STAGE_G, step_g_size, step_access);
    end

    // Sample walk cache use
    if (step_used && step_action == ACTION_S1_START && s1wc_use) cache_cg.sample(2'd0);
    if (step_used && step_action == ACTION_TRANSLATE && !ntlb_use && gwc_use) cache_cg.sample(2'd1);
    if (step_used && step_action == ACTION_TRANSLATE && ntlb_use) cache_cg.sample(2'd2);

    // Sample level-4 walk cache use
    if (step_used && step_action == ACTION_S1_START && s1wc_use && s1wc_level == 3'd4)
      cache_level_cg.sample(2'd0);
    if (step_used && step_action == ACTION_TRANSLATE && !ntlb_use && gwc_use && gwc_level == 3'd4)
      cache_level_cg.sample(2'd1);

    // Sample G-stage faults on VS-stage PTE reads
    if (step_done && step_fault == `DZ_FAULT_GUEST && step_implicit && step_purpose == PURPOSE_PTE)
      vs_guest_fault_cg.sample(step_s1_level);

    // Sample the read count of each completed walk
    if (!rst && done_fire) reads_cg.sample(walk_reads[done_index]);
    for (int id = 0; id < 4; id++) begin
      if (rst || (start_fire && start_index == id[1:0])) walk_reads[id] <= 0;
      else if (read_fire && read_index == id[1:0]) walk_reads[id] <= walk_reads[id] + 1;
    end

    // Sample AXI errors by purpose
    if (!rst && s_rdrsp_valid && s_rdrsp_err) begin
      if (!rd_gstage) axi_error_cg.sample(rd_virt ? 3'd1 : 3'd0);
      else if (rd_purpose == PURPOSE_PTE) axi_error_cg.sample(3'd2);
      else if (rd_purpose == PURPOSE_UPDATE) axi_error_cg.sample(3'd3);
      else axi_error_cg.sample(3'd4);
    end
    if (!rst && s_amorsp_valid && s_amorsp_err) axi_error_cg.sample(3'd5);

    // Sample A/D retries
    if (!rst && event_ad_retry) ad_retry_cg.sample();

    // Sample address fence outcomes per walk
    for (int id = 0; id < 4; id++) begin
      if (!rst && leaf_record[id]) fence_mark_cg.sample(3'd0);
      if (!rst && leaf_return[id] && held[id]) fence_mark_cg.sample(3'd1);
      if (!rst && step_valid && (step_ctx == id[1:0]) && held[id] && !leaf_return[id])
        fence_mark_cg.sample(3'd2);
      if (!rst && s_mark_valid && s_mark_address && (s_mark_type == `DZ_FENCE_HGVMA) &&
          space_hit[id])
        fence_mark_cg.sample(fence_hit[id] ? 3'd3 : 3'd4);
    end
  end

endmodule

bind dz_walker dz_walker_cov u_walker_cov (
    .clk            (clk),
    .rst            (rst),
    .step_valid     (step_valid),
    .step_marked    (step_marked),
    .step_action    (step_action),
    .step_purpose   (step_purpose),
    .step_virt      (u_context.virt_reg[step_ctx]),
    .step_fault     (step_fault),
    .step_implicit  (step_implicit),
    .step_s1_level  (step_s1_level),
    .step_s1_present(step_s1_present),
    .step_s1_size   (step_s1_size),
    .step_g_present (step_g_present),
    .step_g_size    (step_g_size),
    .step_access    (step_access),
    .s1wc_use       (walk_lookup.s1wc_use),
    .s1wc_level     (walk_lookup.s1wc_level),
    .gwc_use        (walk_lookup.gwc_use),
    .gwc_level      (walk_lookup.gwc_level),
    .ntlb_use       (ntlb_use),
    .start_fire     (start_fire),
    .start_index    (start_index),
    .read_fire      (read_fire),
    .read_index     (read_index),
    .done_fire      (done_fire),
    .done_index     (done_index),
    .s_rdrsp_valid  (s_rdrsp_valid),
    .s_rdrsp_err    (s_rdrsp_err),
    .rd_gstage      (u_context.gstage_reg[s_rdrsp_id[1:0]]),
    .rd_purpose     (u_context.g_purpose_reg[s_rdrsp_id[1:0]]),
    .rd_virt        (u_context.virt_reg[s_rdrsp_id[1:0]]),
    .s_amorsp_valid (s_amorsp_valid),
    .s_amorsp_err   (s_amorsp_err),
    .event_ad_retry (event_ad_retry),
    .s_mark_type    (s_mark_type),
    .s_mark_valid   (s_mark_valid),
    .s_mark_address (s_mark_address),
    .step_ctx       (step_ctx),
    .space_hit      (u_context.space_hit),
    .fence_hit      (u_context.fence_hit),
    .leaf_record    (u_context.leaf_record),
    .leaf_return    (u_context.leaf_return),
    .held           (u_context.leaf_hit_reg)
);
