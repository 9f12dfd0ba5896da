// Single-port RAM wrapper

module dz_ram_sp #(
    parameter integer DEPTH  = 256,
    parameter integer ADDR_W = 8,
    parameter integer WIDTH  = 128
) (
    input  wire              clk,
    input  wire              en,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wdata,
    output wire [ WIDTH-1:0] rdata
);

  // Platform macro geometry: a 128-bit macro, and a 34-bit one beside it for wider words
  localparam integer MACRO_ADDR_W = 8;
  localparam integer MACRO_WIDTH = 128;
  localparam integer SIDE_WIDTH = 34;

  // Map only full-depth arrays to the macros, and only in synthesis
`ifdef SYNTHESIS
  localparam integer MACRO_DEPTH = 256;
  localparam integer USE_MACRO =
      (DEPTH == MACRO_DEPTH && WIDTH <= MACRO_WIDTH + SIDE_WIDTH) ? 1 : 0;
`else
  localparam integer USE_MACRO = 0;
`endif
  localparam integer MAIN_W = (WIDTH < MACRO_WIDTH) ? WIDTH : MACRO_WIDTH;
  localparam integer SIDE_W = (WIDTH > MACRO_WIDTH) ? WIDTH - MACRO_WIDTH : 1;

  wire read = en && !we;
  wire write = en && we;

  generate
    if (USE_MACRO != 0) begin : g_macro
      wire [ MACRO_WIDTH-1:0] macro_wdata;
      wire [ MACRO_WIDTH-1:0] macro_rdata;
      wire [MACRO_ADDR_W-1:0] macro_addr;

      // Pad narrow words with zeros
      assign macro_wdata[MAIN_W-1:0] = wdata[MAIN_W-1:0];
      if (MAIN_W < MACRO_WIDTH) begin : g_pad
        assign macro_wdata[MACRO_WIDTH-1:MAIN_W] = {(MACRO_WIDTH - MAIN_W) {1'b0}};
      end
      assign macro_addr = addr[MACRO_ADDR_W-1:0];

      fakeram_256x128 u_macro (
          .clk    (clk),
          .ce_in  (en),
          .we_in  (write),
          .addr_in(macro_addr),
          .wd_in  (macro_wdata),
          .rd_out (macro_rdata)
      );

      assign rdata[MAIN_W-1:0] = macro_rdata[MAIN_W-1:0];

      // Store the bits above 128 in the side macro, enabled and written with the first
      if (WIDTH > MACRO_WIDTH) begin : g_side
        wire [SIDE_WIDTH-1:0] side_wdata;
        wire [SIDE_WIDTH-1:0] side_rdata;

        assign side_wdata[SIDE_W-1:0] = wdata[WIDTH-1:MACRO_WIDTH];
        if (SIDE_W < SIDE_WIDTH) begin : g_side_pad
          assign side_wdata[SIDE_WIDTH-1:SIDE_W] = {(SIDE_WIDTH - SIDE_W) {1'b0}};
        end

        fakeram7_256x34 u_side_macro (
            .clk    (clk),
            .ce_in  (en),
            .we_in  (write),
            .addr_in(macro_addr),
            .wd_in  (side_wdata),
            .rd_out (side_rdata)
        );

        assign rdata[WIDTH-1:MACRO_WIDTH] = side_rdata[SIDE_W-1:0];
      end
    end else begin : g_model
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_reg;

`ifndef SYNTHESIS
      // Scramble read data outside the cycle after a read, because the macro
      // keeps nothing on its outputs once it is idle or written.
      function automatic [WIDTH-1:0] scramble;
        input [WIDTH-1:0] previous;
        integer bit_index;
        reg [31:0] random_word;
        begin
          for (bit_index = 0; bit_index < WIDTH; bit_index = bit_index + 1) begin
            random_word = $random;
            scramble[bit_index] = previous[bit_index] ^ (^random_word);
          end
        end
      endfunction
`endif

      // Write the addressed word
      always @(posedge clk) begin
        if (write) begin
          mem[addr] <= wdata;
        end
      end

      // Register the read word
`ifdef SYNTHESIS
      always @(posedge clk) begin
        if (read) begin
          rdata_reg <= mem[addr];
        end
      end
`else
      always @(posedge clk) begin
        if (read) begin
          rdata_reg <= mem[addr];
        end else begin
          rdata_reg <= scramble(rdata_reg);
        end
      end
`endif

      assign rdata = rdata_reg;
    end
  endgenerate

endmodule
