// Walk cache checker

`include "dz_defs.vh"

module dz_walk_cache_chk #(
    parameter integer ENTRIES  = 32,
    parameter integer TAG_W    = 8,
    parameter integer RANGE_EN = 0,
    parameter integer GROUPS = 1,
    parameter [GROUPS*TAG_W-1:0] GROUP_BITS = {(GROUPS * TAG_W) {1'b1}}
) (
    input wire clk,
    input wire rst,
    input wire [ENTRIES-1:0] valid_reg,
    input wire [ENTRIES-1:0] hide_reg,
    input wire [ENTRIES-1:0] level_hits_0,
    input wire [ENTRIES-1:0] level_hits_1,
    input wire [ENTRIES-1:0] level_hits_2,
    input wire [ENTRIES-1:0] level_hits_3,
    input wire [ENTRIES-1:0] level_hits_4,
    input wire [ENTRIES-1:0] fill_hits,
    input wire [ENTRIES-1:0] fill_select,
    input wire s_fill_valid,
    input wire s_fill_cancel,
    input wire s_mark_valid,
    input wire [GROUPS-1:0] s_mark_care,
    input wire [TAG_W-1:0] s_mark_tag,
    input wire s_mark_range,
    input wire [`DZ_VPN_W-1:4] s_mark_first,
    input wire [`DZ_VPN_W-1:4] s_mark_last,
    input wire s_invalidate_valid,
    input wire [TAG_W-1:0] s_fill_tag,
    input wire [GROUPS-1:0] s_invalidate_care,
    input wire [TAG_W-1:0] s_invalidate_tag,
    input wire s_invalidate_range,
    input wire [`DZ_VPN_W-1:4] s_invalidate_first,
    input wire [`DZ_VPN_W-1:4] s_invalidate_last,
    input wire [TAG_W-1:0] tag_reg[ENTRIES],
    input wire [`DZ_VPN_W-1:0] page_reg[ENTRIES],
    input wire [ENTRIES*`DZ_SIZE_W-1:0] entry_sizes,
    input wire fill_write,
    input wire [`DZ_VPN_W-1:0] s_fill_page,
    input wire [`DZ_SIZE_W-1:0] s_fill_size,
    input wire [`DZ_LEVEL_W-1:0] s_fill_level,
    input wire [`DZ_LEVEL_W-1:0] level_reg[ENTRIES],
    input wire [ENTRIES-1:0] valid_next
);

  // Expand care bits into a mask of the tag bits compared
  function automatic logic [TAG_W-1:0] mask_of(logic [GROUPS-1:0] care);
    mask_of = '0;
    for (int g = 0; g < GROUPS; g++) begin
      if (care[g]) mask_of = mask_of | GROUP_BITS[g*TAG_W+:TAG_W];
    end
  endfunction

  wire [TAG_W-1:0] s_invalidate_mask = mask_of(s_invalidate_care);
  wire [TAG_W-1:0] s_mark_mask = mask_of(s_mark_care);

  // Pages of an entry size, with 4 KiB and 64 KiB pages taken as a 16-page block
  function automatic longint unsigned pages_of(logic [`DZ_SIZE_W-1:0] size);
    case (size)
      `DZ_SIZE_2M: return 64'd512;
      `DZ_SIZE_1G: return 64'd262144;
      `DZ_SIZE_512G: return 64'd134217728;
      `DZ_SIZE_256T: return 64'd68719476736;
      default: return 64'd16;
    endcase
  endfunction

  // Expected clears, from the entry's page range against the range of the fence's two blocks
  logic [ENTRIES-1:0] expect_clear;
  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      longint unsigned span;
      longint unsigned low;
      longint unsigned range_low;
      longint unsigned range_high;
      bit in_range;
      span = pages_of(entry_sizes[e*`DZ_SIZE_W+:`DZ_SIZE_W]);
      low = longint'(page_reg[e]) / span * span;
      range_low = longint'(s_invalidate_first) * 16;
      range_high = longint'(s_invalidate_last) * 16 + 15;
      in_range = (low <= range_high) && (low + span - 1 >= range_low);
      expect_clear[e] = s_invalidate_valid &&
          ((tag_reg[e] & s_invalidate_mask) == (s_invalidate_tag & s_invalidate_mask)) &&
          (!RANGE_EN || !s_invalidate_range || in_range);
    end
  end

  // Expected overlap of a fill with the range
  logic fill_in_range;
  always_comb begin
    longint unsigned span;
    longint unsigned low;
    span = pages_of(s_fill_size);
    low = longint'(s_fill_page) / span * span;
    fill_in_range = (low <= longint'(s_invalidate_last) * 16 + 15) &&
        (low + span - 1 >= longint'(s_invalidate_first) * 16);
  end

  wire [ENTRIES-1:0] fill_kept = s_fill_valid && fill_write ? fill_select : '0;
  wire [ENTRIES-1:0] fill_taken = s_fill_valid ? fill_select : '0;
  wire [ENTRIES-1:0] any_level_hits = level_hits_0 | level_hits_1 | level_hits_2 | level_hits_3 |
      level_hits_4;

  // The cache applies each invalidation in the cycle after it is given
  assert property (@(posedge clk) disable iff (rst) s_invalidate_valid == $past(s_mark_valid))
  else $error("walk cache: invalidation not applied in the cycle after its mark");

  assert property (@(posedge clk) disable iff (rst) s_mark_valid |=>
                   ((s_invalidate_tag & s_invalidate_mask) == $past(
      s_mark_tag & s_mark_mask
  )) && (s_invalidate_mask == $past(
      s_mark_mask
  )) && (s_invalidate_range == $past(
      s_mark_range
  )) && (s_invalidate_first == $past(
      s_mark_first
  )) && (s_invalidate_last == $past(
      s_mark_last
  )))
  else $error("walk cache: invalidation fields differ from its mark");

  // A lookup never uses an entry that the invalidation of its cycle clears
  assert property (@(posedge clk) disable iff (rst) (any_level_hits & expect_clear) == '0)
  else $error("walk cache: lookup hit an entry that its cycle's invalidation clears");

  // Lookups hide exactly the valid entries that the invalidation of their cycle clears
  assert property (@(posedge clk) disable iff (rst) (valid_reg & hide_reg) == (valid_reg & expect_clear))
  else $error("walk cache: hidden entries differ from the entries the invalidation clears");

  // An invalidation clears every entry it covers, unless a surviving fill rewrote it
  assert property (@(posedge clk) disable iff (rst) s_invalidate_valid |=> (valid_reg & $past(
      expect_clear & ~fill_kept
  )) == '0)
  else $error("walk cache: an entry the invalidation covers is still valid");

  // An invalidation keeps every valid entry it does not cover, unless a fill took its slot
  assert property (@(posedge clk) disable iff (rst) s_invalidate_valid |=> (~valid_reg & $past(
      valid_reg & ~expect_clear & ~fill_taken
  )) == '0)
  else $error("walk cache: an entry outside the invalidation was cleared");

  // A range reaches only a cache that holds entry sizes
  assert property (@(posedge clk) disable iff (rst) s_invalidate_valid && s_invalidate_range |->
                   RANGE_EN != 0)
  else $error("walk cache: range invalidation of a cache without entry sizes");

  // One entry per key, so a lookup meets at most one entry per level
  assert property (@(posedge clk) disable iff (rst) $onehot0(
      level_hits_0
  ) && $onehot0(
      level_hits_1
  ) && $onehot0(
      level_hits_2
  ) && $onehot0(
      level_hits_3
  ) && $onehot0(
      level_hits_4
  ))
  else $error("walk cache: two entries match one lookup at one level");

  // A fill key is held at most once, so its match line can select the slot
  assert property (@(posedge clk) disable iff (rst) $onehot0(fill_hits))
  else $error("walk cache: two entries match one fill key");

  // A fill writes exactly one slot
  assert property (@(posedge clk) disable iff (rst) s_fill_valid |-> $onehot(fill_select))
  else $error("walk cache: fill selects no slot or several");

  // A fill that the same cycle's invalidation covers leaves no valid entry behind
  assert property (@(posedge clk) disable iff (rst) s_fill_valid && s_invalidate_valid &&
                   ((s_fill_tag & s_invalidate_mask) == (s_invalidate_tag & s_invalidate_mask)) &&
                   (!RANGE_EN || !s_invalidate_range || fill_in_range) |=>
                   $stable(
      valid_reg
  ) || ((valid_reg & ~$past(
      valid_reg
  )) == '0))
  else $error("walk cache: fill survived a covering invalidation");

  // A cancelled fill leaves no valid entry behind
  assert property (@(posedge clk) disable iff (rst) s_fill_valid && s_fill_cancel |=>
                   ((valid_reg & ~$past(
      valid_reg
  )) == '0))
  else $error("walk cache: cancelled fill left a valid entry");

  // Entries that stay valid beside a kept fill and that one lookup meets at the same level
  // A lookup compares the whole tag and the page above the level's offset, and picks a level
  // before it reads the data, so only an entry of the same tag, level and page is a second copy.
  logic [ENTRIES-1:0] fill_duplicates;
  always_comb begin
    fill_duplicates = '0;
    if (s_fill_valid && fill_write) begin
      for (int e = 0; e < ENTRIES; e++) begin
        fill_duplicates[e] = valid_next[e] && !fill_select[e] && (tag_reg[e] == s_fill_tag) &&
            (level_reg[e] == s_fill_level) &&
            (((page_reg[e] ^ s_fill_page) & ({`DZ_VPN_W{1'b1}} << (9 * s_fill_level))) == '0);
      end
    end
  end

  // No translation is held twice in the cache
  a_no_duplicate_fill :
  assert property (@(posedge clk) disable iff (rst) s_fill_valid |-> fill_duplicates == '0);

  assert property (@(posedge clk) !$isunknown(valid_reg) || rst)
  else $error("walk cache: unknown valid bits");

endmodule

bind dz_walk_cache dz_walk_cache_chk #(
    .ENTRIES   (ENTRIES),
    .TAG_W     (TAG_W),
    .RANGE_EN  (RANGE_EN),
    .GROUPS    (GROUPS),
    .GROUP_BITS(GROUP_BITS)
) walk_cache_chk (
    .clk               (clk),
    .rst               (rst),
    .valid_reg         (valid_reg),
    .hide_reg          (hide_reg),
    .level_hits_0      (level_hits[0]),
    .level_hits_1      (level_hits[1]),
    .level_hits_2      (level_hits[2]),
    .level_hits_3      (level_hits[3]),
    .level_hits_4      (level_hits[4]),
    .fill_hits         (fill_hits),
    .fill_select       (fill_select),
    .s_fill_valid      (s_fill_valid),
    .s_fill_cancel     (s_fill_cancel),
    .s_mark_valid      (s_invalidate_valid),
    .s_mark_care       (s_invalidate_care),
    .s_mark_tag        (s_invalidate_tag),
    .s_mark_range      (s_invalidate_range),
    .s_mark_first      (s_invalidate_first),
    .s_mark_last       (s_invalidate_last),
    .s_invalidate_valid(invalidate_valid_reg),
    .s_fill_tag        (s_tag),
    .s_invalidate_care (invalidate_care_reg),
    .s_invalidate_tag  (invalidate_tag_reg),
    .s_invalidate_range(invalidate_range_reg),
    .s_invalidate_first(invalidate_first_reg),
    .s_invalidate_last (invalidate_last_reg),
    .tag_reg           (tag_reg),
    .page_reg          (page_reg),
    .entry_sizes       (entry_sizes),
    .fill_write        (fill_write),
    .s_fill_page       (s_fill_page),
    .s_fill_size       (s_fill_size),
    .s_fill_level      (s_fill_level),
    .level_reg         (level_reg),
    .valid_next        (valid_next)
);
