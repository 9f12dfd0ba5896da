// L2 set valid bits

module dz_l2_valid #(
    parameter integer SET_BITS = 8
) (
    input wire clk,
    input wire rst,

    // Set of the stage-2 operation and its ways
    input  wire [SET_BITS-1:0] set,
    output wire [         3:0] set_valid,
    input  wire [         3:0] way_live,
    input  wire [         3:0] way_overlap,
    input  wire [         3:0] parity_error,

    // Clears
    input wire       clear_all,
    input wire       clear_splinter,
    input wire       clear_set,
    input wire       sweep,
    input wire [3:0] sweep_match,

    // Fill
    input  wire       fill_set,
    input  wire       fill_splinter,
    output reg  [1:0] fill_way
);

  localparam integer WAYS = 4;
  localparam integer SETS = 1 << SET_BITS;

  integer b;
  integer c;

  // Array state in flops
  reg [SETS*WAYS-1:0] valid_reg;
  reg [SETS*WAYS-1:0] valid_next;
  reg [SETS*WAYS-1:0] splinter_reg;
  reg [SETS*WAYS-1:0] splinter_next;
  reg [1:0] victim_reg;
  reg [1:0] victim_next;

  // Read valid bits of the set
  assign set_valid = valid_reg[set*WAYS+:WAYS];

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
    set_clear = parity_error;
    set_fill  = {WAYS{1'b0}};
    if (clear_set) set_clear = {WAYS{1'b1}};
    if (sweep) set_clear = set_clear | (sweep_match & way_live);
    if (fill_set) begin
      set_clear = set_clear | fill_overlap;
      set_fill[fill_way] = 1'b1;
    end
  end

  always @(*) begin
    valid_next = valid_reg;
    splinter_next = splinter_reg;
    if (clear_all) valid_next = {SETS * WAYS{1'b0}};
    if (clear_splinter) valid_next = valid_next & ~splinter_reg;
    valid_next[set*WAYS+:WAYS] = (valid_next[set*WAYS+:WAYS] & ~set_clear) | set_fill;
    for (c = 0; c < WAYS; c = c + 1) begin
      if (set_fill[c]) begin
        splinter_next[set*WAYS+c] = fill_splinter;
      end
    end
    victim_next = (fill_set && !fill_found && !free_found) ? victim_reg + 1'b1 : victim_reg;
  end

  // Registers
  always @(posedge clk) begin
    if (rst) begin
      valid_reg <= {SETS * WAYS{1'b0}};
      splinter_reg <= {SETS * WAYS{1'b0}};
      victim_reg <= 2'd0;
    end else begin
      valid_reg <= valid_next;
      splinter_reg <= splinter_next;
      victim_reg <= victim_next;
    end
  end

endmodule
