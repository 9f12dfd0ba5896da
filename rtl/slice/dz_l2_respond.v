// L2 response stage

`include "dz_defs.vh"

module dz_l2_respond #(
    parameter integer SET_BITS = 8
) (
    input wire clk,
    input wire rst,

    // Stage-2 outcome
    input wire                   answer,
    input wire                   probe,
    input wire                   absent,
    input wire                   release_entry,
    input wire                   retry_entry,
    input wire                   fence_last,
    input wire [            3:0] parity_error,
    input wire [   SET_BITS-1:0] set,
    input wire [   `DZ_PORT_W:0] entry,
    input wire [ `DZ_PORT_W-1:0] port,
    input wire [ `DZ_SLOT_W-1:0] slot,
    input wire [`DZ_EPOCH_W-1:0] answer_epoch,

    // Walk completion
    input wire                   from_done,
    input wire [`DZ_FAULT_W-1:0] done_fault,
    input wire [  `DZ_GPA_W-1:0] done_gpa,
    input wire                   done_implicit,
    input wire                   done_fill,
    input wire [  `DZ_PPN_W-1:0] done_ppn,
    input wire [ `DZ_SIZE_W-1:0] done_size,
    input wire [ `DZ_PBMT_W-1:0] done_pbmt,
    input wire                   done_global,
    input wire [ `DZ_PERM_W-1:0] done_perm,
    input wire [`DZ_GPERM_W-1:0] done_gperm,
    input wire [ `DZ_SIZE_W-1:0] done_s1_size,

    // Lookup hit
    input wire [  `DZ_PPN_W-1:0] hit_ppn,
    input wire [ `DZ_SIZE_W-1:0] hit_size,
    input wire [ `DZ_PBMT_W-1:0] hit_pbmt,
    input wire                   hit_global,
    input wire [ `DZ_PERM_W-1:0] hit_perm,
    input wire [`DZ_GPERM_W-1:0] hit_gperm,
    input wire [ `DZ_SIZE_W-1:0] hit_s1_size,

    // Entry dispositions
    output wire                s_release_valid,
    output wire [`DZ_PORT_W:0] s_release_entry,
    output wire                s_retry_valid,
    output wire [`DZ_PORT_W:0] s_retry_entry,

    // Return bus
    output wire                   m_ret_valid,
    output wire [ `DZ_PORT_W-1:0] m_ret_port,
    output wire [ `DZ_SLOT_W-1:0] m_ret_slot,
    output wire [`DZ_FAULT_W-1:0] m_ret_fault,
    output wire [  `DZ_PPN_W-1:0] m_ret_ppn,
    output wire [ `DZ_SIZE_W-1:0] m_ret_size,
    output wire [ `DZ_PBMT_W-1:0] m_ret_pbmt,
    output wire [  `DZ_GPA_W-1:0] m_ret_gpa,
    output wire                   m_ret_implicit,
    output wire                   m_ret_fill,
    output wire                   m_ret_global,
    output wire [ `DZ_PERM_W-1:0] m_ret_perm,
    output wire [`DZ_GPERM_W-1:0] m_ret_gperm,
    output wire [ `DZ_SIZE_W-1:0] m_ret_s1_size,
    output wire [`DZ_EPOCH_W-1:0] m_ret_epoch,
    output wire                   m_ret_probe,
    output wire                   m_ret_absent,

    // Fence acknowledge and parity event
    output wire       s_fence_ack,
    output wire       event_parity,
    output wire [2:0] event_way_errors,
    output wire [7:0] event_parity_set,
    output wire [1:0] event_parity_way
);

  // Output registers
  reg ret_valid_reg;
  reg [`DZ_PORT_W-1:0] ret_port_reg;
  reg [`DZ_SLOT_W-1:0] ret_slot_reg;
  reg [`DZ_FAULT_W-1:0] ret_fault_reg;
  reg [`DZ_PPN_W-1:0] ret_ppn_reg;
  reg [`DZ_SIZE_W-1:0] ret_size_reg;
  reg [`DZ_PBMT_W-1:0] ret_pbmt_reg;
  reg [`DZ_GPA_W-1:0] ret_gpa_reg;
  reg ret_implicit_reg;
  reg ret_fill_reg;
  reg ret_global_reg;
  reg [`DZ_PERM_W-1:0] ret_perm_reg;
  reg [`DZ_GPERM_W-1:0] ret_gperm_reg;
  reg [`DZ_SIZE_W-1:0] ret_s1_size_reg;
  reg [`DZ_EPOCH_W-1:0] ret_epoch_reg;
  reg ret_probe_reg;
  reg ret_absent_reg;
  reg release_valid_reg;
  reg retry_valid_reg;
  reg [`DZ_PORT_W:0] entry_out_reg;
  reg ack_reg;
  reg [3:0] parity_reg;
  reg [SET_BITS-1:0] parity_set_reg;
  reg [1:0] parity_way_reg;

  // Control registers
  always @(posedge clk) begin
    if (rst) begin
      ret_valid_reg <= 1'b0;
      ret_probe_reg <= 1'b0;
      ret_absent_reg <= 1'b0;
      release_valid_reg <= 1'b0;
      retry_valid_reg <= 1'b0;
      ack_reg <= 1'b0;
      parity_reg <= 4'd0;
    end else begin
      ret_valid_reg <= answer;
      ret_probe_reg <= probe;
      ret_absent_reg <= absent;
      release_valid_reg <= release_entry;
      retry_valid_reg <= retry_entry;
      ack_reg <= fence_last;
      parity_reg <= parity_error;
    end
  end

  // Response payload
  always @(posedge clk) begin
    ret_port_reg <= port;
    ret_slot_reg <= slot;
    ret_epoch_reg <= answer_epoch;
    entry_out_reg <= entry;
    parity_set_reg <= set;
    parity_way_reg <= parity_error[0] ? 2'd0 : parity_error[1] ? 2'd1 : parity_error[2] ? 2'd2 : 2'd3;
    if (from_done) begin
      ret_fault_reg <= done_fault;
      ret_ppn_reg <= done_ppn;
      ret_size_reg <= done_size;
      ret_pbmt_reg <= done_pbmt;
      ret_gpa_reg <= done_gpa;
      ret_implicit_reg <= done_implicit;
      ret_fill_reg <= done_fill;
      ret_global_reg <= done_global;
      ret_perm_reg <= done_perm;
      ret_gperm_reg <= done_gperm;
      ret_s1_size_reg <= done_s1_size;
    end else begin
      ret_fault_reg <= `DZ_FAULT_NONE;
      ret_ppn_reg <= hit_ppn;
      ret_size_reg <= hit_size;
      ret_pbmt_reg <= hit_pbmt;
      ret_gpa_reg <= {`DZ_GPA_W{1'b0}};
      ret_implicit_reg <= 1'b0;
      ret_fill_reg <= 1'b1;
      ret_global_reg <= hit_global;
      ret_perm_reg <= hit_perm;
      ret_gperm_reg <= hit_gperm;
      ret_s1_size_reg <= hit_s1_size;
    end
  end

  // Hold every valid low through reset
  assign s_release_valid = release_valid_reg && !rst;
  assign s_release_entry = entry_out_reg;
  assign s_retry_valid = retry_valid_reg && !rst;
  assign s_retry_entry = entry_out_reg;

  assign m_ret_valid = ret_valid_reg && !rst;
  assign m_ret_port = ret_port_reg;
  assign m_ret_slot = ret_slot_reg;
  assign m_ret_fault = ret_fault_reg;
  assign m_ret_gpa = ret_gpa_reg;
  assign m_ret_implicit = ret_implicit_reg;
  assign m_ret_epoch = ret_epoch_reg;
  assign m_ret_probe = ret_probe_reg && !rst;
  assign m_ret_absent = ret_absent_reg && !rst;

  // Clear an absent answer's translation after the register
  // The lookup result that makes an answer absent comes late in stage 2, so the clear stays off
  // the compare path into the payload registers.
  assign m_ret_ppn = ret_absent_reg ? {`DZ_PPN_W{1'b0}} : ret_ppn_reg;
  assign m_ret_size = ret_absent_reg ? {`DZ_SIZE_W{1'b0}} : ret_size_reg;
  assign m_ret_pbmt = ret_absent_reg ? {`DZ_PBMT_W{1'b0}} : ret_pbmt_reg;
  assign m_ret_fill = ret_fill_reg && !ret_absent_reg;
  assign m_ret_global = ret_global_reg && !ret_absent_reg;
  assign m_ret_perm = ret_absent_reg ? {`DZ_PERM_W{1'b0}} : ret_perm_reg;
  assign m_ret_gperm = ret_absent_reg ? {`DZ_GPERM_W{1'b0}} : ret_gperm_reg;
  assign m_ret_s1_size = ret_absent_reg ? {`DZ_SIZE_W{1'b0}} : ret_s1_size_reg;

  assign s_fence_ack = ack_reg && !rst;

  // Count the failing ways after the register, off the SRAM read path
  wire [2:0] failing_ways = {2'd0, parity_reg[0]} + {2'd0, parity_reg[1]} + {2'd0, parity_reg[2]} +
      {2'd0, parity_reg[3]};

  assign event_parity = |parity_reg && !rst;
  assign event_way_errors = rst ? 3'd0 : failing_ways;
  generate
    if (SET_BITS < 8) begin : gen_parity_set_pad
      assign event_parity_set = {{8 - SET_BITS{1'b0}}, parity_set_reg};
    end else begin : gen_parity_set
      assign event_parity_set = parity_set_reg;
    end
  endgenerate
  assign event_parity_way = parity_way_reg;

endmodule
