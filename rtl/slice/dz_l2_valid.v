// L2 set valid bits

module dz_l2_valid #(
    parameter integer SET_BITS = 8,
    parameter integer BLOCK_SET_BITS = 2
) (
    input wire clk,
    input wire rst,

    // Set read in stage 1
    input wire [SET_BITS-1:0] read_set,

    // Set of the stage-2 operation and its ways
    input  wire [SET_BITS-1:0] set,
    output wire [         3:0] set_valid,
    input  wire [         3:0] way_live,
    input  wire [         3:0] way_overlap,
    input  wire [         3:0] parity_error,

    // Clears
    input wire                clear_all,
    input wire                clear_splinter,
    input wire [         3:0] clear_ways,
    input wire                clear_range,
    input wire [SET_BITS-1:0] range_first,
    input wire [SET_BITS-1:0] range_last,
    input wire                sweep,
    input wire [         3:0] sweep_match,

    // Fill
    input  wire       fill_set,
    input  wire       fill_splinter,
    output reg  [1:0] fill_way
);

  localparam integer WAYS = 4;
  localparam integer SETS = 1 << SET_BITS;

  // Set bits that a 16-page block spans, and the bits that name the block
  localparam integer SPAN_BITS = (BLOCK_SET_BITS < SET_BITS) ? BLOCK_SET_BITS : SET_BITS;
  localparam [SET_BITS-1:0] BLOCK_MASK = {SET_BITS{1'b1}} << SPAN_BITS;

  integer b;
  integer c;
  integer r;

  // Array state in flops
  reg [SETS*WAYS-1:0] valid_reg;
  reg [SETS*WAYS-1:0] valid_next;
  reg [SETS*WAYS-1:0] splinter_reg;
  reg [SETS*WAYS-1:0] splinter_next;
  reg [1:0] victim_reg;
  reg [1:0] victim_next;

  // Valid bits of the stage-2 set, read in stage 1
  reg [WAYS-1:0] set_valid_reg;
  reg [WAYS-1:0] set_valid_next;

  assign set_valid = set_valid_reg;

  // Choose the way a fill writes
  wire [WAYS-1:0] fill_overlap = way_live & way_overlap;
  reg fill_found;
  reg free_found;
  reg [1:0] free_way;
  always @(*) begin
    fill_found = 1'b0;
    fill_way   = 2'd0;
    free_found = 1'b0;
    free_way   = 2'd0;
    for (b = WAYS - 1; b >= 0; b = b - 1) begin
      if (fill_overlap[b]) begin
        fill_found = 1'b1;
        fill_way   = b[1:0];
      end
      if (!way_live[b]) begin
        free_found = 1'b1;
        free_way   = b[1:0];
      end
    end
    if (!fill_found) fill_way = free_found ? free_way : victim_reg;
  end

  // Clear and set valid bits at stage 2
  reg [WAYS-1:0] set_clear;
  reg [WAYS-1:0] set_fill;
  always @(*) begin
    set_clear = parity_error | clear_ways;
    set_fill  = {WAYS{1'b0}};
    if (sweep) set_clear = set_clear | (sweep_match & way_live);
    if (fill_set) begin
      set_clear = set_clear | fill_overlap;
      set_fill[fill_way] = 1'b1;
    end
  end

  // Find the sets of a range's two 16-page blocks
  reg [SETS-1:0] range_sets;
  always @(*) begin
    for (r = 0; r < SETS; r = r + 1) begin
      range_sets[r] = clear_range &&
          ((((r[SET_BITS-1:0] ^ range_first) & BLOCK_MASK) == {SET_BITS{1'b0}}) ||
           (((r[SET_BITS-1:0] ^ range_last) & BLOCK_MASK) == {SET_BITS{1'b0}}));
    end
  end

  // Apply the whole-array and range clears first, then the stage-2 set
  reg [SETS*WAYS-1:0] valid_base;
  always @(*) begin
    valid_base = valid_reg;
    if (clear_all) valid_base = {SETS * WAYS{1'b0}};
    if (clear_splinter) valid_base = valid_base & ~splinter_reg;
    for (r = 0; r < SETS; r = r + 1) begin
      if (range_sets[r]) valid_base[r*WAYS+:WAYS] = {WAYS{1'b0}};
    end
    valid_next = valid_base;
    valid_next[set*WAYS+:WAYS] = (valid_base[set*WAYS+:WAYS] & ~set_clear) | set_fill;
    splinter_next = splinter_reg;
    for (c = 0; c < WAYS; c = c + 1) begin
      if (set_fill[c]) begin
        splinter_next[set*WAYS+c] = fill_splinter;
      end
    end
    victim_next = (fill_set && !fill_found && !free_found) ? victim_reg + 1'b1 : victim_reg;
  end

  // Read the next operation's set, forwarding this cycle's stage-2 update
  // The select reads the array after the whole-array and range clears but
  // before the late set update, which is merged only when the two sets are equal.
  always @(*) begin
    set_valid_next = valid_base[read_set*WAYS+:WAYS];
    if (read_set == set) set_valid_next = (set_valid_next & ~set_clear) | set_fill;
  end

  // Registers
  always @(posedge clk) begin
    if (rst) begin
      valid_reg <= {SETS * WAYS{1'b0}};
      splinter_reg <= {SETS * WAYS{1'b0}};
      victim_reg <= 2'd0;
      set_valid_reg <= {WAYS{1'b0}};
    end else begin
      valid_reg <= valid_next;
      splinter_reg <= splinter_next;
      victim_reg <= victim_next;
      set_valid_reg <= set_valid_next;
    end
  end

endmodule
