// Held walk results

`include "dz_defs.vh"

module dz_walk_result #(
    parameter integer CONTEXTS = 4
) (
    input wire clk,

    // Result of the step that ends a walk
    input wire                   write_valid,
    input wire [            1:0] write_index,
    input wire [`DZ_FAULT_W-1:0] write_fault,
    input wire [  `DZ_GPA_W-1:0] write_gpa,
    input wire                   write_implicit,
    input wire                   write_fill,
    input wire [  `DZ_PPN_W-1:0] write_ppn,
    input wire [ `DZ_SIZE_W-1:0] write_size,
    input wire [ `DZ_PBMT_W-1:0] write_pbmt,
    input wire                   write_global,
    input wire [ `DZ_PERM_W-1:0] write_perm,
    input wire [`DZ_GPERM_W-1:0] write_gperm,
    input wire [ `DZ_SIZE_W-1:0] write_s1_size,

    // Completion presented to the slice
    input  wire [            1:0] done_index,
    output wire [`DZ_FAULT_W-1:0] done_fault,
    output wire [  `DZ_GPA_W-1:0] done_gpa,
    output wire                   done_implicit,
    output wire                   done_fill,
    output wire [  `DZ_PPN_W-1:0] done_ppn,
    output wire [ `DZ_SIZE_W-1:0] done_size,
    output wire [ `DZ_PBMT_W-1:0] done_pbmt,
    output wire                   done_global,
    output wire [ `DZ_PERM_W-1:0] done_perm,
    output wire [`DZ_GPERM_W-1:0] done_gperm,
    output wire [ `DZ_SIZE_W-1:0] done_s1_size,

    // Fault and page sizes of every context, for the fence marks
    output wire [           CONTEXTS-1:0] faulted,
    output wire [CONTEXTS*`DZ_SIZE_W-1:0] held_size,
    output wire [CONTEXTS*`DZ_SIZE_W-1:0] held_s1_size
);

  reg [`DZ_FAULT_W-1:0] fault_reg[0:CONTEXTS-1];
  reg [`DZ_GPA_W-1:0] gpa_reg[0:CONTEXTS-1];
  reg implicit_reg[0:CONTEXTS-1];
  reg fill_reg[0:CONTEXTS-1];
  reg [`DZ_PPN_W-1:0] ppn_reg[0:CONTEXTS-1];
  reg [`DZ_SIZE_W-1:0] size_reg[0:CONTEXTS-1];
  reg [`DZ_PBMT_W-1:0] pbmt_reg[0:CONTEXTS-1];
  reg global_reg[0:CONTEXTS-1];
  reg [`DZ_PERM_W-1:0] perm_reg[0:CONTEXTS-1];
  reg [`DZ_GPERM_W-1:0] gperm_reg[0:CONTEXTS-1];
  reg [`DZ_SIZE_W-1:0] s1_size_reg[0:CONTEXTS-1];

  // Hold the result until the completion is taken
  // A context is read only while its phase says it is done, so the result needs no reset.
  always @(posedge clk) begin
    if (write_valid) begin
      fault_reg[write_index] <= write_fault;
      gpa_reg[write_index] <= write_gpa;
      implicit_reg[write_index] <= write_implicit;
      fill_reg[write_index] <= write_fill;
      ppn_reg[write_index] <= write_ppn;
      size_reg[write_index] <= write_size;
      pbmt_reg[write_index] <= write_pbmt;
      global_reg[write_index] <= write_global;
      perm_reg[write_index] <= write_perm;
      gperm_reg[write_index] <= write_gperm;
      s1_size_reg[write_index] <= write_s1_size;
    end
  end

  // Read the completion
  assign done_fault = fault_reg[done_index];
  assign done_gpa = gpa_reg[done_index];
  assign done_implicit = implicit_reg[done_index];
  assign done_fill = fill_reg[done_index];
  assign done_ppn = ppn_reg[done_index];
  assign done_size = size_reg[done_index];
  assign done_pbmt = pbmt_reg[done_index];
  assign done_global = global_reg[done_index];
  assign done_perm = perm_reg[done_index];
  assign done_gperm = gperm_reg[done_index];
  assign done_s1_size = s1_size_reg[done_index];

  // Tap every context
  genvar g;
  generate
    for (g = 0; g < CONTEXTS; g = g + 1) begin : gen_tap
      assign faulted[g] = (fault_reg[g] != `DZ_FAULT_NONE);
      assign held_size[g*`DZ_SIZE_W+:`DZ_SIZE_W] = size_reg[g];
      assign held_s1_size[g*`DZ_SIZE_W+:`DZ_SIZE_W] = s1_size_reg[g];
    end
  endgenerate

endmodule
