// L2 word pack

`include "dz_defs.vh"

module dz_l2_pack #(
    parameter integer TAG_W = 37,
    parameter integer RAM_W = 133,
    parameter integer PARITY_EN = 1
) (
    input  wire [       TAG_W-1:0] tag,
    input  wire                    virt,
    input  wire [  `DZ_ASID_W-1:0] asid,
    input  wire [  `DZ_VMID_W-1:0] vmid,
    input  wire                    s1bare,
    input  wire [`DZ_DOMAIN_W-1:0] domain,
    input  wire                    global_page,
    input  wire [   `DZ_PPN_W-1:0] ppn,
    input  wire [  `DZ_PBMT_W-1:0] pbmt,
    input  wire [  `DZ_PERM_W-1:0] perm,
    input  wire [ `DZ_GPERM_W-1:0] gperm,
    input  wire [  `DZ_SIZE_W-1:0] s1_size,
    output wire [       RAM_W-1:0] word
);

  localparam integer TAG_HALF_W = TAG_W + `DZ_ASID_W + `DZ_VMID_W + 3 + `DZ_DOMAIN_W;
  localparam integer DATA_HALF_W = `DZ_PPN_W + `DZ_PBMT_W + `DZ_PERM_W + `DZ_GPERM_W + `DZ_SIZE_W;
  localparam integer USED_W = TAG_HALF_W + DATA_HALF_W + 2;

  // Concatenate halves
  wire [TAG_HALF_W-1:0] tag_half = {global_page, domain, s1bare, virt, vmid, asid, tag};
  wire [DATA_HALF_W-1:0] data_half = {s1_size, gperm, perm, pbmt, ppn};

  // Generate parity of both halves
  wire parity_tag = (PARITY_EN != 0) ? ^tag_half : 1'b0;
  wire parity_data = (PARITY_EN != 0) ? ^data_half : 1'b0;

  generate
    if (RAM_W > USED_W) begin : gen_pad
      assign word = {{RAM_W - USED_W{1'b0}}, parity_data, parity_tag, data_half, tag_half};
    end else begin : gen_exact
      assign word = {parity_data, parity_tag, data_half, tag_half};
    end
  endgenerate

endmodule
