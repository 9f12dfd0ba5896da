// Walk step fault cover points

`include "dz_defs.vh"

module dz_walk_step_cov (
    input logic clk,
    input logic rst,

    input logic                   s_valid,
    input logic                   s_gstage,
    input logic [`DZ_LEVEL_W-1:0] s_s1_level,
    input logic [`DZ_LEVEL_W-1:0] s_g_level,

    input logic                   m_valid,
    input logic [            2:0] m_action,
    input logic [`DZ_FAULT_W-1:0] m_fault
);

  localparam logic [2:0] ACTION_DONE = 3'd2;

  // Fault kind by level and stage, legal pairs only
  covergroup cg_walk_fault with function sample (logic [5:0] code);
    kind_by_level_by_stage: coverpoint code {
      bins page_s1_level0 = {6'b01_0_000};
      bins page_s1_level1 = {6'b01_0_001};
      bins page_s1_level2 = {6'b01_0_010};
      bins page_s1_level3 = {6'b01_0_011};
      bins page_s1_level4 = {6'b01_0_100};
      bins access_s1_level0 = {6'b10_0_000};
      bins access_s1_level1 = {6'b10_0_001};
      bins access_s1_level2 = {6'b10_0_010};
      bins access_s1_level3 = {6'b10_0_011};
      bins access_s1_level4 = {6'b10_0_100};
      bins access_g_level0 = {6'b10_1_000};
      bins access_g_level1 = {6'b10_1_001};
      bins access_g_level2 = {6'b10_1_010};
      bins access_g_level3 = {6'b10_1_011};
      bins access_g_level4 = {6'b10_1_100};
      bins guest_g_level0 = {6'b11_1_000};
      bins guest_g_level1 = {6'b11_1_001};
      bins guest_g_level2 = {6'b11_1_010};
      bins guest_g_level3 = {6'b11_1_011};
      bins guest_g_level4 = {6'b11_1_100};
    }
  endgroup

  cg_walk_fault                   fault_cg = new;

  // Hold the stage and level of the PTE that the registered result was checked from. The result
  // output names the stage of its next read, not of the PTE that faulted.
  logic                           checked_gstage;
  logic         [`DZ_LEVEL_W-1:0] checked_level;

  always @(posedge clk) begin
    if (s_valid) begin
      checked_gstage <= s_gstage;
      checked_level  <= s_gstage ? s_g_level : s_s1_level;
    end

    // Sample each completed walk that ends in a fault
    if (!rst && m_valid && m_action == ACTION_DONE && m_fault != `DZ_FAULT_NONE)
      fault_cg.sample({m_fault, checked_gstage, checked_level});
  end

endmodule

bind dz_walk_step dz_walk_step_cov u_walk_step_cov (
    .clk       (clk),
    .rst       (rst),
    .s_valid   (s_valid),
    .s_gstage  (s_gstage),
    .s_s1_level(s_s1_level),
    .s_g_level (s_g_level),
    .m_valid   (m_valid),
    .m_action  (m_action),
    .m_fault   (m_fault)
);
