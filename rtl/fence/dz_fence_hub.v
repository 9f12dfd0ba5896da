// Fence broadcast hub

module dz_fence_hub #(
    parameter integer NUM_CHILDREN = 4,
    parameter integer NUM_LANES = 1,
    parameter integer DESC_W = 78,
    parameter integer COUNT_W = 4
) (
    input wire clk,
    input wire rst,

    // Descriptors from the parent
    input wire              s_desc_valid,
    input wire [DESC_W-1:0] s_desc,

    // Acknowledgements and starvation to the parent
    output wire [NUM_LANES-1:0] s_ack,
    output wire                 s_starve,

    // Descriptors to the children
    output wire              m_desc_valid,
    output wire [DESC_W-1:0] m_desc,

    // Acknowledgements and starvation from the children, lane l of child c at bit l*NUM_CHILDREN+c
    input wire [NUM_LANES*NUM_CHILDREN-1:0] m_ack,
    input wire [          NUM_CHILDREN-1:0] m_starve
);

  localparam integer NUM_COUNTERS = NUM_LANES * NUM_CHILDREN;
  localparam [COUNT_W-1:0] COUNT_ONE = {{(COUNT_W - 1) {1'b0}}, 1'b1};
  localparam [COUNT_W-1:0] COUNT_ZERO = {COUNT_W{1'b0}};

  // Descriptor stage
  reg                                desc_valid_reg;
  reg     [              DESC_W-1:0] desc_reg;

  // Acknowledgements held per child and lane, not yet passed up
  reg     [NUM_COUNTERS*COUNT_W-1:0] count_reg;
  reg     [NUM_COUNTERS*COUNT_W-1:0] count_next;
  reg     [           NUM_LANES-1:0] ack_reg;
  reg     [           NUM_LANES-1:0] ack_fire;
  reg                                starve_reg;

  integer                            fire_lane;
  integer                            fire_child;
  integer                            count_lane;
  integer                            count_child;

  // Pass one acknowledgement up once every child has acknowledged
  // The acknowledgements are counted pulses, one per descriptor in stream order, so a child that
  // runs ahead banks its pulses here until the slowest child catches up.
  always @(*) begin
    for (fire_lane = 0; fire_lane < NUM_LANES; fire_lane = fire_lane + 1) begin
      ack_fire[fire_lane] = 1'b1;
      for (fire_child = 0; fire_child < NUM_CHILDREN; fire_child = fire_child + 1) begin
        if (count_reg[(fire_lane*NUM_CHILDREN+fire_child)*COUNT_W+:COUNT_W] == COUNT_ZERO &&
            !m_ack[fire_lane*NUM_CHILDREN+fire_child]) begin
          ack_fire[fire_lane] = 1'b0;
        end
      end
    end
  end

  // Update each child's banked count
  always @(*) begin
    for (count_lane = 0; count_lane < NUM_LANES; count_lane = count_lane + 1) begin
      for (count_child = 0; count_child < NUM_CHILDREN; count_child = count_child + 1) begin
        count_next[(count_lane*NUM_CHILDREN+count_child)*COUNT_W+:COUNT_W] =
            count_reg[(count_lane*NUM_CHILDREN+count_child)*COUNT_W+:COUNT_W] +
            (m_ack[count_lane*NUM_CHILDREN+count_child] ? COUNT_ONE : COUNT_ZERO) -
            (ack_fire[count_lane] ? COUNT_ONE : COUNT_ZERO);
      end
    end
  end

  // Control state
  always @(posedge clk) begin
    if (rst) begin
      desc_valid_reg <= 1'b0;
      count_reg <= {(NUM_COUNTERS * COUNT_W) {1'b0}};
      ack_reg <= {NUM_LANES{1'b0}};
      starve_reg <= 1'b0;
    end else begin
      desc_valid_reg <= s_desc_valid;
      count_reg <= count_next;
      ack_reg <= ack_fire;
      starve_reg <= |m_starve;
    end
  end

  // Register the descriptor for the children
  always @(posedge clk) begin
    if (s_desc_valid) begin
      desc_reg <= s_desc;
    end
  end

  // Outputs, held low in reset
  assign m_desc_valid = desc_valid_reg && !rst;
  assign m_desc = desc_reg;
  assign s_ack = rst ? {NUM_LANES{1'b0}} : ack_reg;
  assign s_starve = starve_reg && !rst;

endmodule
