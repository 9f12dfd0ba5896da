// Walk step fault cover points

`include "dz_defs.vh"

module dz_walk_step_cov (
    input logic clk,
    input logic rst,

    input logic       s_valid,
    input logic       s_gstage,
    input logic [1:0] s_s1_level,
    input logic [1:0] s_g_level,

    input logic                   m_valid,
    input logic [            2:0] m_action,
    input logic [`DZ_FAULT_W-1:0] m_fault
);

  localparam logic [2:0] ACTION_DONE = 3'd2;

  // Fault kind by level and stage, legal pairs only
  covergroup cg_walk_fault with function sample (logic [4:0] code);
    kind_by_level_by_stage: coverpoint code {
      bins page_s1_level0 = {5'b01_0_00};
      bins page_s1_level1 = {5'b01_0_01};
      bins page_s1_level2 = {5'b01_0_10};
      bins page_s1_level3 = {5'b01_0_11};
      bins access_s1_level0 = {5'b10_0_00};
      bins access_s1_level1 = {5'b10_0_01};
      bins access_s1_level2 = {5'b10_0_10};
      bins access_s1_level3 = {5'b10_0_11};
      bins access_g_level0 = {5'b10_1_00};
      bins access_g_level1 = {5'b10_1_01};
      bins access_g_level2 = {5'b10_1_10};
      bins access_g_level3 = {5'b10_1_11};
      bins guest_g_level0 = {5'b11_1_00};
      bins guest_g_level1 = {5'b11_1_01};
      bins guest_g_level2 = {5'b11_1_10};
      bins guest_g_level3 = {5'b11_1_11};
    }
  endgroup

  cg_walk_fault fault_cg = new;

  // Hold the stage and level of the PTE that the registered result was checked from. The result
  // output names the stage of its next read, not of the PTE that faulted.
  logic       checked_gstage;
  logic [1:0] checked_level;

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
