// Fence broadcast hub checker

module dz_fence_hub_chk #(
    parameter integer NUM_CHILDREN = 4,
    parameter integer NUM_LANES = 1,
    parameter integer DESC_W = 78,
    parameter integer COUNT_W = 4
) (
    input wire clk,
    input wire rst,

    input wire                              s_desc_valid,
    input wire [                DESC_W-1:0] s_desc,
    input wire [             NUM_LANES-1:0] s_ack,
    input wire                              s_starve,
    input wire                              m_desc_valid,
    input wire [                DESC_W-1:0] m_desc,
    input wire [NUM_LANES*NUM_CHILDREN-1:0] m_ack,
    input wire [          NUM_CHILDREN-1:0] m_starve,

    input wire [NUM_LANES*NUM_CHILDREN*COUNT_W-1:0] count_reg,
    input wire [                     NUM_LANES-1:0] ack_fire
);

  localparam integer TOTAL_W = 32;
  localparam integer NUM_COUNTERS = NUM_LANES * NUM_CHILDREN;
  localparam [COUNT_W-1:0] COUNT_MAX = {COUNT_W{1'b1}};

  // Totals seen at the ports
  logic [  TOTAL_W-1:0] forwarded;
  logic [  TOTAL_W-1:0] child_acks             [NUM_COUNTERS];
  logic [  TOTAL_W-1:0] parent_acks            [   NUM_LANES];

  logic                 acks_within_stream;
  logic                 parent_behind_children;
  logic                 no_overflow;
  logic                 no_underflow;
  logic                 counts_match;
  logic [NUM_LANES-1:0] lane_ready;

  // Summaries over every child
  always_comb begin
    acks_within_stream = 1'b1;
    parent_behind_children = 1'b1;
    no_overflow = 1'b1;
    no_underflow = 1'b1;
    counts_match = 1'b1;
    for (int l = 0; l < NUM_LANES; l++) begin
      lane_ready[l] = 1'b1;
      for (int c = 0; c < NUM_CHILDREN; c++) begin
        int k;
        k = l * NUM_CHILDREN + c;

        // A child acknowledges only descriptors it has already been sent
        if (m_ack[k] && child_acks[k] >= forwarded) acks_within_stream = 1'b0;

        // The parent never hears of a descriptor some child has not acknowledged
        if (s_ack[l] && child_acks[k] <= parent_acks[l]) parent_behind_children = 1'b0;

        // The banked count never wraps in either direction
        if (m_ack[k] && !ack_fire[l] && count_reg[k*COUNT_W+:COUNT_W] == COUNT_MAX)
          no_overflow = 1'b0;
        if (ack_fire[l] && !m_ack[k] && count_reg[k*COUNT_W+:COUNT_W] == '0) no_underflow = 1'b0;

        // The banked count is the child's lead over the pulses passed up or about to be
        if (TOTAL_W'(count_reg[k*COUNT_W+:COUNT_W]) !=
            child_acks[k] - parent_acks[l] - TOTAL_W'(s_ack[l]))
          counts_match = 1'b0;

        if (child_acks[k] <= parent_acks[l] + TOTAL_W'(s_ack[l])) lane_ready[l] = 1'b0;
      end
    end
  end

  // Track the totals
  always_ff @(posedge clk) begin
    if (rst) begin
      forwarded <= '0;
      for (int k = 0; k < NUM_COUNTERS; k++) child_acks[k] <= '0;
      for (int l = 0; l < NUM_LANES; l++) parent_acks[l] <= '0;
    end else begin
      if (m_desc_valid) forwarded <= forwarded + 1'b1;
      for (int k = 0; k < NUM_COUNTERS; k++) begin
        if (m_ack[k]) child_acks[k] <= child_acks[k] + 1'b1;
      end
      for (int l = 0; l < NUM_LANES; l++) begin
        if (s_ack[l]) parent_acks[l] <= parent_acks[l] + 1'b1;
      end
    end
  end

  // Reset holds every valid and acknowledgement low
  reset_quiet :
  assert property (@(posedge clk) rst |-> !m_desc_valid && s_ack == '0 && !s_starve);

  // Descriptors pass in order through one register
  descriptor_one_stage :
  assert property (@(posedge clk) disable iff (rst) s_desc_valid |=> m_desc_valid &&
      m_desc == $past(
      s_desc
  ));
  no_descriptor_from_nothing :
  assert property (@(posedge clk) disable iff (rst) !s_desc_valid |=> !m_desc_valid);

  // Acknowledgements are reduced by counting
  child_ack_in_stream :
  assert property (@(posedge clk) disable iff (rst) acks_within_stream);
  parent_ack_after_every_child :
  assert property (@(posedge clk) disable iff (rst) parent_behind_children);
  count_never_overflows :
  assert property (@(posedge clk) disable iff (rst) no_overflow);
  count_never_underflows :
  assert property (@(posedge clk) disable iff (rst) no_underflow);
  count_is_child_lead :
  assert property (@(posedge clk) disable iff (rst) counts_match);
  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane
    parent_ack_not_withheld :
    assert property (@(posedge clk) disable iff (rst) lane_ready[l] |=> s_ack[l]);
  end

  // Starvation passes through one register
  starve_one_stage :
  assert property (@(posedge clk) disable iff (rst) !$past(rst) |-> s_starve == $past(|m_starve));

endmodule

bind dz_fence_hub dz_fence_hub_chk #(
    .NUM_CHILDREN(NUM_CHILDREN),
    .NUM_LANES   (NUM_LANES),
    .DESC_W      (DESC_W),
    .COUNT_W     (COUNT_W)
) checker_inst (
    .clk         (clk),
    .rst         (rst),
    .s_desc_valid(s_desc_valid),
    .s_desc      (s_desc),
    .s_ack       (s_ack),
    .s_starve    (s_starve),
    .m_desc_valid(m_desc_valid),
    .m_desc      (m_desc),
    .m_ack       (m_ack),
    .m_starve    (m_starve),
    .count_reg   (count_reg),
    .ack_fire    (ack_fire)
);
