// PTE check

`include "dz_defs.vh"

module dz_pte_check #(
    parameter integer SVNAPOT_EN = 1
) (
    input wire [   `DZ_XLEN-1:0] pte,
    input wire [`DZ_LEVEL_W-1:0] level,
    input wire [           35:0] page,
    input wire [  `DZ_ACC_W-1:0] access,
    input wire                   user,
    input wire                   sum,
    input wire                   mxr,
    input wire                   pbmte,

    output wire                  malformed,
    output wire                  leaf,
    output wire                  permitted,
    output wire                  accessed,
    output wire                  need_update,
    output wire [  `DZ_XLEN-1:0] updated,
    output wire [ `DZ_PPN_W-1:0] granule,
    output wire [`DZ_SIZE_W-1:0] size
);

  // Fields
  wire                  valid = pte[`DZ_PTE_V];
  wire                  read = pte[`DZ_PTE_R];
  wire                  write = pte[`DZ_PTE_W];
  wire                  execute = pte[`DZ_PTE_X];
  wire                  user_page = pte[`DZ_PTE_U];
  wire                  dirty = pte[`DZ_PTE_D];
  wire                  napot = pte[`DZ_PTE_N];
  wire [`DZ_PBMT_W-1:0] pbmt = pte[`DZ_PTE_PBMT_HI:`DZ_PTE_PBMT_LO];
  wire [ `DZ_PPN_W-1:0] ppn = pte[`DZ_PTE_PPN_HI:`DZ_PTE_PPN_LO];
  wire                  store = (access == `DZ_ACC_STORE) || (access == `DZ_ACC_AMO);

  assign leaf = read | execute;
  assign accessed = pte[`DZ_PTE_A];

  // Check reserved encodings
  wire reserved = |pte[`DZ_PTE_RSVD_HI:`DZ_PTE_RSVD_LO];
  wire napot_legal = (SVNAPOT_EN != 0) && leaf && (level == 3'd0) && (ppn[3:0] == 4'b1000);
  wire napot_bad = napot && !napot_legal;
  wire pbmt_bad = (pbmt != `DZ_PBMT_PMA) && (!leaf || (pbmt == `DZ_PBMT_RSVD) || !pbmte);
  wire pointer_bad = !leaf && (dirty || accessed || user_page || (level == 3'd0));

  // Check superpage alignment
  reg  misaligned;
  always @* begin
    case (level)
      3'd1: misaligned = |ppn[8:0];
      3'd2: misaligned = |ppn[17:0];
      3'd3: misaligned = |ppn[26:0];
      3'd4: misaligned = |ppn[35:0];
      default: misaligned = 1'b0;
    endcase
  end

  assign malformed = !valid || (!read && write) || reserved || napot_bad || pbmt_bad ||
      pointer_bad || (leaf && misaligned);

  // Check privilege
  wire privilege_ok = user ? user_page : (!user_page || (sum && (access != `DZ_ACC_FETCH)));

  // Check access type
  reg  type_ok;
  always @* begin
    case (access)
      `DZ_ACC_FETCH: type_ok = execute;
      `DZ_ACC_LOAD: type_ok = read || (mxr && execute);
      default: type_ok = write;
    endcase
  end

  assign permitted = privilege_ok && type_ok;

  // Compute A and D update
  assign need_update = !accessed || (store && !dirty);
  assign updated = pte | ({{(`DZ_XLEN - 1) {1'b0}}, 1'b1} << `DZ_PTE_A) |
      ({{(`DZ_XLEN - 1) {1'b0}}, store} << `DZ_PTE_D);

  // Compose granule of the input page
  reg [ `DZ_PPN_W-1:0] granule_word;
  reg [`DZ_SIZE_W-1:0] size_code;
  always @* begin
    case (level)
      3'd1: begin
        granule_word = {ppn[`DZ_PPN_W-1:9], page[8:0]};
        size_code = `DZ_SIZE_2M;
      end
      3'd2: begin
        granule_word = {ppn[`DZ_PPN_W-1:18], page[17:0]};
        size_code = `DZ_SIZE_1G;
      end
      3'd3: begin
        granule_word = {ppn[`DZ_PPN_W-1:27], page[26:0]};
        size_code = `DZ_SIZE_512G;
      end
      3'd4: begin
        granule_word = {ppn[`DZ_PPN_W-1:36], page[35:0]};
        size_code = `DZ_SIZE_256T;
      end
      default: begin
        if (napot) begin
          granule_word = {ppn[`DZ_PPN_W-1:4], page[3:0]};
          size_code = `DZ_SIZE_64K;
        end else begin
          granule_word = ppn;
          size_code = `DZ_SIZE_4K;
        end
      end
    endcase
  end

  assign granule = granule_word;
  assign size = size_code;

endmodule
