// Walk cache

`include "dz_defs.vh"

module dz_walk_cache #(
    parameter integer ENTRIES  = 32,
    parameter integer TAG_W    = 8,
    parameter integer DATA_W   = 44,
    parameter integer RANGE_EN = 0,
    parameter integer GROUPS = 1,
    parameter [GROUPS*TAG_W-1:0] GROUP_BITS = {(GROUPS * TAG_W) {1'b1}}
) (
    input wire clk,
    input wire rst,

    // Tag of the step, shared by its lookup and its fill
    input wire [TAG_W-1:0] s_tag,

    // Lookup, deepest level first
    input  wire [  `DZ_VPN_W-1:0] s_lookup_page,
    output wire                   m_lookup_hit,
    output wire [`DZ_LEVEL_W-1:0] m_lookup_level,
    output wire [     DATA_W-1:0] m_lookup_data,
    output wire [ `DZ_SIZE_W-1:0] m_lookup_size,

    // Fill, and its late cancel
    input wire                   s_fill_valid,
    input wire                   s_fill_cancel,
    input wire [`DZ_LEVEL_W-1:0] s_fill_level,
    input wire [  `DZ_VPN_W-1:0] s_fill_page,
    input wire [     DATA_W-1:0] s_fill_data,
    input wire [ `DZ_SIZE_W-1:0] s_fill_size,

    // Invalidate every entry whose tag matches in each group of tag bits named by its care bit,
    // and with a range only the entries whose page at their own size overlaps one of the two
    // 16-page blocks. The invalidation given in one cycle takes effect in the next.
    input wire                 s_invalidate_valid,
    input wire [   GROUPS-1:0] s_invalidate_care,
    input wire [    TAG_W-1:0] s_invalidate_tag,
    input wire                 s_invalidate_range,
    input wire [`DZ_VPN_W-1:4] s_invalidate_first,
    input wire [`DZ_VPN_W-1:4] s_invalidate_last
);

  localparam integer INDEX_W = (ENTRIES > 1) ? $clog2(ENTRIES) : 1;
  localparam integer LEVELS = 5;
  localparam integer LAST_ENTRY = ENTRIES - 1;
  localparam [INDEX_W-1:0] LAST_INDEX = LAST_ENTRY[INDEX_W-1:0];

  // The shared functions read only some of their inputs
  /* verilator lint_off UNUSEDSIGNAL */
  `include "dz_func.vh"
  /* verilator lint_on UNUSEDSIGNAL */

  // Page bits above a level's offset
  function automatic [`DZ_VPN_W-1:0] level_mask;
    input [`DZ_LEVEL_W-1:0] level;
    begin
      level_mask = {`DZ_VPN_W{1'b1}} << (9 * level);
    end
  endfunction

  // Return 1 when a key matches the invalidation in every group it must match
  // Each group is compared whole before its care bit gates it, so the care bits fan out to one
  // gate per entry.
  function automatic key_matches;
    input [TAG_W-1:0] key;
    input [TAG_W-1:0] invalidate_tag;
    input [GROUPS-1:0] care;
    integer group;
    begin
      key_matches = 1'b1;
      for (group = 0; group < GROUPS; group = group + 1) begin
        if (care[group] &&
            (((key ^ invalidate_tag) & GROUP_BITS[group*TAG_W+:TAG_W]) != {TAG_W{1'b0}}))
          key_matches = 1'b0;
      end
    end
  endfunction

  // Return 1 when the invalidation covers a key, and with a range a page at its size
  function automatic fence_covers;
    input valid;
    input [TAG_W-1:0] key;
    input [`DZ_VPN_W-1:0] page;
    input [`DZ_SIZE_W-1:0] size;
    input [TAG_W-1:0] invalidate_tag;
    input [GROUPS-1:0] care;
    input range;
    input [`DZ_VPN_W-1:4] first;
    input [`DZ_VPN_W-1:4] last;
    begin
      fence_covers = valid && key_matches(key, invalidate_tag, care) &&
          ((RANGE_EN == 0) || !range || dz_block_meets(page, dz_block_span(size), first, last));
    end
  endfunction

  reg [ENTRIES-1:0] valid_reg;
  reg [ENTRIES-1:0] valid_next;
  reg [INDEX_W-1:0] victim_reg;
  reg [INDEX_W-1:0] victim_next;
  reg [TAG_W-1:0] tag_reg[0:ENTRIES-1];
  reg [`DZ_LEVEL_W-1:0] level_reg[0:ENTRIES-1];
  reg [`DZ_VPN_W-1:0] page_reg[0:ENTRIES-1];
  reg [DATA_W-1:0] data_reg[0:ENTRIES-1];

  integer entry;
  integer depth;

  // Sizes of the entries, zero where no range clears
  wire [ENTRIES*`DZ_SIZE_W-1:0] entry_sizes;

  // Hide entries that the previous cycle's invalidation clears
  // The invalidation takes effect one cycle after its fence marked the walks, so a walk that the
  // fence left unmarked must not use an entry in that cycle. The entries are matched a cycle
  // early into one registered bit each, which keeps the fence decode and the key compares off
  // the lookup path.
  reg [ENTRIES-1:0] hide_reg;
  wire [ENTRIES-1:0] live = valid_reg & ~hide_reg;

  // Compare the step's tag once for its lookup and its fill
  reg [ENTRIES-1:0] tag_hits;
  always @* begin
    for (entry = 0; entry < ENTRIES; entry = entry + 1) tag_hits[entry] = (tag_reg[entry] == s_tag);
  end

  // Match lookup per level
  reg [ENTRIES-1:0] level_hits[0:LEVELS-1];
  always @* begin
    for (depth = 0; depth < LEVELS; depth = depth + 1) level_hits[depth] = {ENTRIES{1'b0}};
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      if (live[entry] && tag_hits[entry] && (((page_reg[entry] ^ s_lookup_page) & level_mask(
              level_reg[entry]
          )) == {`DZ_VPN_W{1'b0}}))
        level_hits[level_reg[entry]][entry] = 1'b1;
    end
  end

  // Pick deepest level
  // A fill replaces the entry with its key, so one level holds at most one match and the data
  // can be ORed without a priority pick.
  reg [ENTRIES-1:0] chosen_hits;
  reg [`DZ_LEVEL_W-1:0] chosen_level;
  reg [DATA_W-1:0] chosen_data;
  always @* begin
    chosen_hits  = {ENTRIES{1'b0}};
    chosen_level = 3'd0;
    for (depth = LEVELS - 1; depth >= 0; depth = depth - 1) begin
      if (|level_hits[depth]) begin
        chosen_hits  = level_hits[depth];
        chosen_level = depth[`DZ_LEVEL_W-1:0];
      end
    end
    chosen_data = {DATA_W{1'b0}};
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      if (chosen_hits[entry]) chosen_data = chosen_data | data_reg[entry];
    end
  end

  // Read the hit entry's size through its match line
  reg [`DZ_SIZE_W-1:0] chosen_size;
  always @* begin
    chosen_size = {`DZ_SIZE_W{1'b0}};
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      if (chosen_hits[entry]) chosen_size = chosen_size | entry_sizes[entry*`DZ_SIZE_W+:`DZ_SIZE_W];
    end
  end

  assign m_lookup_hit   = |chosen_hits;
  assign m_lookup_level = chosen_level;
  assign m_lookup_data  = chosen_data;
  assign m_lookup_size  = chosen_size;

  // Match fill against held entries
  // A fill replaces the entry with its key, so at most one entry matches and its
  // match line is its write select without a priority pick.
  wire [`DZ_VPN_W-1:0] fill_page = s_fill_page & level_mask(s_fill_level);
  reg  [  ENTRIES-1:0] fill_hits;
  always @* begin
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      fill_hits[entry] = valid_reg[entry] && tag_hits[entry] &&
          (level_reg[entry] == s_fill_level) && (page_reg[entry] == fill_page);
    end
  end
  wire fill_hit_any = |fill_hits;

  // Find the lowest free entry
  // The doubling steps build a prefix OR as a tree of two-input gates, log2(ENTRIES)
  // deep. It reads only the valid bits, so it settles while the fill key compares.
  reg [ENTRIES-1:0] free_upto;
  reg [ENTRIES-1:0] free_first;
  integer span;
  always @* begin
    free_upto = ~valid_reg;
    for (span = 1; span < ENTRIES; span = span * 2) begin
      free_upto = free_upto | (free_upto << span);
    end
    free_first = ~valid_reg & ~(free_upto << 1);
  end
  wire free_any = free_upto[LAST_ENTRY];

  // Decode the round-robin victim
  reg [ENTRIES-1:0] victim_select;
  always @* begin
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      victim_select[entry] = (victim_reg == entry[INDEX_W-1:0]);
    end
  end

  // Choose fill slot: same key, else lowest free, else round robin
  wire [  ENTRIES-1:0] spare_select = free_any ? free_first : victim_select;
  wire [  ENTRIES-1:0] fill_select = fill_hit_any ? fill_hits : spare_select;
  wire                 fill_uses_victim = !fill_hit_any && !free_any;

  // Register the invalidation for the fills of the next cycle
  reg                  invalidate_valid_reg;
  reg  [   GROUPS-1:0] invalidate_care_reg;
  reg  [    TAG_W-1:0] invalidate_tag_reg;
  reg                  invalidate_range_reg;
  reg  [`DZ_VPN_W-1:4] invalidate_first_reg;
  reg  [`DZ_VPN_W-1:4] invalidate_last_reg;

  always @(posedge clk) begin
    if (rst) begin
      invalidate_valid_reg <= 1'b0;
    end else begin
      invalidate_valid_reg <= s_invalidate_valid;
    end
    invalidate_care_reg  <= s_invalidate_care;
    invalidate_tag_reg   <= s_invalidate_tag;
    invalidate_range_reg <= s_invalidate_range;
    invalidate_first_reg <= s_invalidate_first;
    invalidate_last_reg  <= s_invalidate_last;
  end

  // Match entries against the invalidation, as they stand after this cycle's fill
  // A fill writes its payload whether or not it is dropped, so the slot it selects is matched
  // on the fill's key.
  wire fill_covered = fence_covers(
      s_invalidate_valid,
      s_tag,
      fill_page,
      s_fill_size,
      s_invalidate_tag,
      s_invalidate_care,
      s_invalidate_range,
      s_invalidate_first,
      s_invalidate_last
  );
  reg [ENTRIES-1:0] entry_covered;
  reg [ENTRIES-1:0] hide_next;
  always @* begin
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      entry_covered[entry] = fence_covers(
        s_invalidate_valid,
        tag_reg[entry],
        page_reg[entry],
        entry_sizes[entry*`DZ_SIZE_W+:`DZ_SIZE_W],
        s_invalidate_tag,
        s_invalidate_care,
        s_invalidate_range,
        s_invalidate_first,
        s_invalidate_last
      );
      hide_next[entry] = (s_fill_valid && fill_select[entry]) ? fill_covered : entry_covered[entry];
    end
  end

  // Drop a fill that is cancelled or that the invalidation of this cycle covers
  wire fill_killed = fence_covers(
      invalidate_valid_reg,
      s_tag,
      fill_page,
      s_fill_size,
      invalidate_tag_reg,
      invalidate_care_reg,
      invalidate_range_reg,
      invalidate_first_reg,
      invalidate_last_reg
  );
  wire fill_write = s_fill_valid && !s_fill_cancel && !fill_killed;

  // Update valid bits
  always @* begin
    valid_next = live;

    // Set the filled entry after the clears, since a surviving fill is outside the fence
    // A dropped fill has still written the payload, so its entry is cleared instead.
    if (s_fill_valid) begin
      for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
        if (fill_select[entry]) valid_next[entry] = fill_write;
      end
    end
  end

  // Advance the victim past every fill it took
  // A dropped fill has overwritten the victim too, so the pointer moves without
  // waiting for the late cancel.
  always @* begin
    victim_next = victim_reg;
    if (s_fill_valid && fill_uses_victim) begin
      victim_next = (victim_reg == LAST_INDEX) ? {INDEX_W{1'b0}} : victim_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      valid_reg  <= {ENTRIES{1'b0}};
      hide_reg   <= {ENTRIES{1'b0}};
      victim_reg <= {INDEX_W{1'b0}};
    end else begin
      valid_reg  <= valid_next;
      hide_reg   <= hide_next;
      victim_reg <= victim_next;
    end
  end

  // Write entry payload, whether or not the fill is dropped
  // The cancel and the invalidation arrive late in the cycle, and keeping them
  // out of the write enables keeps them off the payload's wide fanout.
  always @(posedge clk) begin : write_payload
    integer slot;
    for (slot = 0; slot < ENTRIES; slot = slot + 1) begin
      if (s_fill_valid && fill_select[slot]) begin
        tag_reg[slot]   <= s_tag;
        level_reg[slot] <= s_fill_level;
        page_reg[slot]  <= fill_page;
        data_reg[slot]  <= s_fill_data;
      end
    end
  end

  // Hold entry sizes only where a range can clear
  genvar slot_index;
  generate
    if (RANGE_EN != 0) begin : g_sizes
      reg [`DZ_SIZE_W-1:0] size_reg[0:ENTRIES-1];
      for (slot_index = 0; slot_index < ENTRIES; slot_index = slot_index + 1) begin : g_slot
        always @(posedge clk) begin
          if (s_fill_valid && fill_select[slot_index]) size_reg[slot_index] <= s_fill_size;
        end
        assign entry_sizes[slot_index*`DZ_SIZE_W+:`DZ_SIZE_W] = size_reg[slot_index];
      end
    end else begin : g_no_sizes
      assign entry_sizes = {(ENTRIES * `DZ_SIZE_W) {1'b0}};
    end
  endgenerate

endmodule
