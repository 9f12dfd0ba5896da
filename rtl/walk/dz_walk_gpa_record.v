// Guest-physical pages translated by each walk

`include "dz_defs.vh"

module dz_walk_gpa_record (
    input wire clk,
    input wire rst,

    // Walk start
    input wire       start_fire,
    input wire [1:0] start_index,

    // Step result
    input wire                              step_valid,
    input wire [                       1:0] step_ctx,
    input wire [     `DZ_WALK_ACTION_W-1:0] step_action,
    input wire [    `DZ_WALK_PURPOSE_W-1:0] step_purpose,
    input wire [`DZ_GPA_W-1:`DZ_OFFSET_W+4] step_block,
    input wire [                       3:0] step_offset,
    input wire [                       1:0] step_s1_level,
    input wire                              step_g_sv48,
    input wire                              step_g_paged,
    input wire                              step_g_table,
    input wire                              step_g_leaf,
    input wire [                       1:0] step_g_level,
    input wire [            `DZ_SIZE_W-1:0] step_g_size,

    // Walk cache results
    input wire [                       1:0] start_level,
    input wire [`DZ_GPA_W-1:`DZ_OFFSET_W+4] start_block,
    input wire [                       3:0] start_offset,
    input wire                              ntlb_use,
    input wire [            `DZ_SIZE_W-1:0] ntlb_size,
    input wire [                       1:0] g_walk_level,

    // Fence blocks and pages of the entering fence
    input  wire [`DZ_VPN_W-1:4] s_mark_first,
    input  wire [`DZ_VPN_W-1:4] s_mark_last,
    input  wire [         31:0] s_mark_pages,
    output reg  [          3:0] gpa_hit,
    output reg  [          3:0] gpa_cover
);

  localparam integer CONTEXTS = 4;

  // One slot per VS-stage table level and one for the final address
  localparam integer SLOTS = 5;
  localparam [2:0] SLOT_FINAL = 3'd4;
  localparam integer BLOCK_W = `DZ_VPN_W - 4;

  // Spans: the G-stage leaf levels, with 4 KiB and 64 KiB pages inside one 16-page block
  localparam [1:0] SPAN_BLOCK = 2'd0;
  localparam [1:0] SPAN_2M = 2'd1;
  localparam [1:0] SPAN_1G = 2'd2;
  localparam [1:0] SPAN_512G = 2'd3;

  // The shared functions read only some of their inputs
  /* verilator lint_off UNUSEDSIGNAL */
  `include "dz_func.vh"
  /* verilator lint_on UNUSEDSIGNAL */

  integer i;
  integer s;

  // Slot state by context and slot
  reg slot_valid_reg[0:CONTEXTS-1][0:SLOTS-1];
  reg slot_valid_next[0:CONTEXTS-1][0:SLOTS-1];
  reg slot_done_reg[0:CONTEXTS-1][0:SLOTS-1];
  reg slot_done_next[0:CONTEXTS-1][0:SLOTS-1];
  reg [BLOCK_W-1:0] slot_block_reg[0:CONTEXTS-1][0:SLOTS-1];
  reg [BLOCK_W-1:0] slot_block_next[0:CONTEXTS-1][0:SLOTS-1];
  reg [1:0] slot_span_reg[0:CONTEXTS-1][0:SLOTS-1];
  reg [1:0] slot_span_next[0:CONTEXTS-1][0:SLOTS-1];
  reg [1:0] slot_floor_reg[0:CONTEXTS-1][0:SLOTS-1];
  reg [1:0] slot_floor_next[0:CONTEXTS-1][0:SLOTS-1];
  reg [2:0] current_reg[0:CONTEXTS-1];
  reg [2:0] current_next[0:CONTEXTS-1];

  // Page offset in its block, and whether the page ended in a 4 KiB leaf
  reg [3:0] slot_offset_reg[0:CONTEXTS-1][0:SLOTS-1];
  reg [3:0] slot_offset_next[0:CONTEXTS-1][0:SLOTS-1];
  reg slot_exact_reg[0:CONTEXTS-1][0:SLOTS-1];
  reg slot_exact_next[0:CONTEXTS-1][0:SLOTS-1];
  reg slot_floor_exact_reg[0:CONTEXTS-1][0:SLOTS-1];
  reg slot_floor_exact_next[0:CONTEXTS-1][0:SLOTS-1];

  // Take the larger of two spans
  function automatic [1:0] wider;
    input [1:0] first;
    input [1:0] second;
    begin
      wider = (first > second) ? first : second;
    end
  endfunction

  function automatic [1:0] size_span;
    input [`DZ_SIZE_W-1:0] size;
    begin
      case (size)
        `DZ_SIZE_2M: size_span = SPAN_2M;
        `DZ_SIZE_1G: size_span = SPAN_1G;
        `DZ_SIZE_512G: size_span = SPAN_512G;
        default: size_span = SPAN_BLOCK;
      endcase
    end
  endfunction

  // Return 1 when either fence block lies in the span around a block
  function automatic overlaps;
    input [BLOCK_W-1:0] block;
    input [1:0] span;
    input [BLOCK_W-1:0] first;
    input [BLOCK_W-1:0] last;
    begin
      overlaps =
          dz_block_meets({block, 4'd0}, dz_block_span(dz_level_size(span, 1'b0)), first, last);
    end
  endfunction

  // Return 1 when a fence page meets a 4 KiB page, or a page at its span
  function automatic page_covers;
    input [BLOCK_W-1:0] block;
    input [3:0] offset;
    input exact;
    input [1:0] span;
    input [BLOCK_W-1:0] first;
    input [BLOCK_W-1:0] last;
    input [31:0] pages;
    begin
      if (exact)
        page_covers = ((block == first) && pages[{1'b0, offset}]) ||
            ((block == last) && pages[{1'b1, offset}]);
      else page_covers = overlaps(block, span, first, last);
    end
  endfunction

  // Largest G-stage leaf of the walk's mode
  wire [1:0] mode_span = step_g_sv48 ? SPAN_512G : SPAN_1G;
  wire translate_step = step_valid && (step_action == `DZ_WALK_ACTION_TRANSLATE);
  wire [2:0] start_slot = {1'b0, start_level};
  wire [2:0] translate_slot = (step_purpose == `DZ_WALK_PURPOSE_FINAL) ? SLOT_FINAL :
      {1'b0, step_s1_level};

  // Compare the fence with every recorded page
  // A translation starting in this cycle used the caches as they were before the fence, so its
  // page is compared at once, at the largest G-stage leaf.
  always @* begin
    for (i = 0; i < CONTEXTS; i = i + 1) begin
      gpa_hit[i] = translate_step && (step_ctx == i[1:0]) &&
          overlaps(step_block, mode_span, s_mark_first, s_mark_last);
      for (s = 0; s < SLOTS; s = s + 1) begin
        if (slot_valid_reg[i][s] && overlaps(
                slot_block_reg[i][s], slot_span_reg[i][s], s_mark_first, s_mark_last
            ))
          gpa_hit[i] = 1'b1;
      end
    end
  end

  // Find the walks whose translated pages the fence covers at their G-stage leaf size
  // A slot holds its 4 KiB page exactly once a 4 KiB leaf ends its translation.
  always @* begin
    for (i = 0; i < CONTEXTS; i = i + 1) begin
      gpa_cover[i] = translate_step && (step_ctx == i[1:0]) &&
          overlaps(step_block, mode_span, s_mark_first, s_mark_last);
      for (s = 0; s < SLOTS; s = s + 1) begin
        if (slot_valid_reg[i][s] && page_covers(
                slot_block_reg[i][s],
                slot_offset_reg[i][s],
                slot_exact_reg[i][s],
                slot_span_reg[i][s],
                s_mark_first,
                s_mark_last,
                s_mark_pages
            ))
          gpa_cover[i] = 1'b1;
      end
    end
  end

  // Next slot state
  reg [1:0] floor;
  always @* begin
    floor = SPAN_BLOCK;
    for (i = 0; i < CONTEXTS; i = i + 1) begin
      current_next[i] = current_reg[i];
      for (s = 0; s < SLOTS; s = s + 1) begin
        slot_valid_next[i][s] = slot_valid_reg[i][s];
        slot_done_next[i][s]  = slot_done_reg[i][s];
        slot_block_next[i][s] = slot_block_reg[i][s];
        slot_span_next[i][s]  = slot_span_reg[i][s];
        slot_floor_next[i][s] = slot_floor_reg[i][s];
      end

      // Forget the pages of the previous walk
      if (start_fire && (start_index == i[1:0])) begin
        for (s = 0; s < SLOTS; s = s + 1) slot_valid_next[i][s] = 1'b0;
      end

      if (step_valid && (step_ctx == i[1:0])) begin
        // Record a VS-stage table taken from the stage-1 walk cache or the root
        if ((step_action == `DZ_WALK_ACTION_S1_START) && step_g_paged) begin
          slot_valid_next[i][start_slot] = 1'b1;
          slot_done_next[i][start_slot]  = 1'b0;
          slot_block_next[i][start_slot] = start_block;
          slot_span_next[i][start_slot]  = mode_span;
          slot_floor_next[i][start_slot] = SPAN_BLOCK;
        end

        // Record a page when its G-stage translation starts
        // A slot translated again for an A/D update keeps its earlier leaf size as a floor,
        // because the walk has used both translations.
        if (step_action == `DZ_WALK_ACTION_TRANSLATE) begin
          floor = (slot_valid_reg[i][translate_slot] && slot_done_reg[i][translate_slot]) ? wider(
              slot_floor_reg[i][translate_slot], slot_span_reg[i][translate_slot]) : SPAN_BLOCK;
          current_next[i] = translate_slot;
          slot_valid_next[i][translate_slot] = 1'b1;
          slot_done_next[i][translate_slot] = ntlb_use;
          slot_block_next[i][translate_slot] = step_block;
          slot_floor_next[i][translate_slot] = floor;
          slot_span_next[i][translate_slot] = ntlb_use ? wider(floor, size_span(ntlb_size)) :
              wider(floor, g_walk_level);
        end

        // Narrow the span as G-stage PTEs return
        if (step_g_table) begin
          slot_span_next[i][current_reg[i]] =
              wider(slot_floor_reg[i][current_reg[i]], step_g_level);
        end
        if (step_g_leaf) begin
          slot_span_next[i][current_reg[i]] =
              wider(slot_floor_reg[i][current_reg[i]], size_span(step_g_size));
          slot_done_next[i][current_reg[i]] = 1'b1;
        end
      end
    end
  end

  // Next page offsets and 4 KiB flags
  // A slot translated again for an A/D update stays exact only if its earlier leaf was 4 KiB.
  reg prior_done;
  always @* begin
    prior_done = 1'b0;
    for (i = 0; i < CONTEXTS; i = i + 1) begin
      for (s = 0; s < SLOTS; s = s + 1) begin
        slot_offset_next[i][s] = slot_offset_reg[i][s];
        slot_exact_next[i][s] = slot_exact_reg[i][s];
        slot_floor_exact_next[i][s] = slot_floor_exact_reg[i][s];
      end

      if (step_valid && (step_ctx == i[1:0])) begin
        // Take a VS-stage table from the stage-1 walk cache or the root
        if ((step_action == `DZ_WALK_ACTION_S1_START) && step_g_paged) begin
          slot_offset_next[i][start_slot] = start_offset;
          slot_exact_next[i][start_slot] = 1'b0;
          slot_floor_exact_next[i][start_slot] = 1'b1;
        end

        // Start a translation
        if (step_action == `DZ_WALK_ACTION_TRANSLATE) begin
          prior_done = slot_valid_reg[i][translate_slot] && slot_done_reg[i][translate_slot];
          slot_offset_next[i][translate_slot] = step_offset;
          slot_floor_exact_next[i][translate_slot] = !prior_done || slot_exact_reg[i][translate_slot];
          slot_exact_next[i][translate_slot] = ntlb_use && (ntlb_size == `DZ_SIZE_4K) &&
              (!prior_done || slot_exact_reg[i][translate_slot]);
        end

        // End a translation at its G-stage leaf
        if (step_g_leaf) begin
          slot_exact_next[i][current_reg[i]] = (step_g_size == `DZ_SIZE_4K) &&
              slot_floor_exact_reg[i][current_reg[i]];
        end
      end
    end
  end

  // Registers
  always @(posedge clk) begin
    for (i = 0; i < CONTEXTS; i = i + 1) begin
      for (s = 0; s < SLOTS; s = s + 1) begin
        if (rst) begin
          slot_valid_reg[i][s] <= 1'b0;
          slot_done_reg[i][s]  <= 1'b0;
        end else begin
          slot_valid_reg[i][s] <= slot_valid_next[i][s];
          slot_done_reg[i][s]  <= slot_done_next[i][s];
        end
        slot_block_reg[i][s] <= slot_block_next[i][s];
        slot_span_reg[i][s]  <= slot_span_next[i][s];
        slot_floor_reg[i][s] <= slot_floor_next[i][s];
      end
      if (rst) current_reg[i] <= 3'd0;
      else current_reg[i] <= current_next[i];
    end
  end

  // Offsets and flags, read only behind the slot's valid bit
  always @(posedge clk) begin
    for (i = 0; i < CONTEXTS; i = i + 1) begin
      for (s = 0; s < SLOTS; s = s + 1) begin
        slot_offset_reg[i][s] <= slot_offset_next[i][s];
        slot_exact_reg[i][s] <= slot_exact_next[i][s];
        slot_floor_exact_reg[i][s] <= slot_floor_exact_next[i][s];
      end
    end
  end

endmodule
