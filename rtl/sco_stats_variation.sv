`include "sco_assert.svh"

module sco_stats_variation
  import sco_pkg::*;
  import sco_stats_pkg::*;
(
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               start_i,
    input  block_t                             block_i,
    input  block_sum_t                         mean_i          [NUM_CHANNELS],
    input  block_sum_t                         power_i         [NUM_CHANNELS],
    input  logic           [ NUM_CHANNELS-1:0] included_i,
    input  logic           [   INCLUDED_W-1:0] included_count_i,
    input  logic           [      SHIFT_W-1:0] shift_i,
    output logic                               last_o,
    output first_moment_t                      mean_first_o    [NUM_CHANNELS],
    output second_moment_t                     mean_second_o   [NUM_CHANNELS],
    output first_moment_t                      power_first_o   [NUM_CHANNELS],
    output second_moment_t                     power_second_o  [NUM_CHANNELS],
    output logic           [POWER_TOTAL_W-1:0] power_total_o,
    output logic           [      SCALE_W-1:0] power_scale_o,
    output logic           [      SCALE_W-1:0] mean_scale_o
);

  localparam int unsigned TREE_STAGES = SLOT_LOG2;
  localparam int unsigned STAGES = TREE_STAGES + 7;
  localparam int unsigned STAGE_SPREAD = TREE_STAGES;
  localparam int unsigned STAGE_CLAMP = TREE_STAGES + 4;
  localparam int unsigned STAGE_FIRST = TREE_STAGES + 5;
  localparam int unsigned STAGE_SECOND = TREE_STAGES + 6;
  localparam int unsigned LOW_W = SPREAD_W / 2;
  localparam int unsigned HIGH_W = SPREAD_W - LOW_W;
  localparam block_t LAST_BLOCK = block_t'(TAPER_BLOCKS - 1);

  typedef logic signed [SPREAD_W-1:0] spread_t;
  typedef logic signed [LEVEL_W-1:0] level_t;
  typedef logic [SECOND_MOMENT_W-1:0] square_t;

  typedef struct packed {
    logic   valid;
    logic   first;
    block_t block;
  } tag_t;

  // stage tags
  tag_t tag_q[STAGES];

  // level of each block over the included slots
  spread_t scaled_q[TREE_STAGES][2][NUM_CHANNELS];
  level_t level[2];

  // deviations
  spread_t level_q[2];
  spread_t offset_q[2];
  spread_t scaled_late_q[2][2][NUM_CHANNELS];
  logic [LOW_W:0] low_q[2][NUM_CHANNELS];
  logic [HIGH_W-1:0] scaled_high_q[2][NUM_CHANNELS];
  logic [HIGH_W-1:0] offset_high_q[2];
  spread_t rounded_q[2][NUM_CHANNELS];
  deviation_t deviation_q[2][NUM_CHANNELS];
  square_t square_q[2][NUM_CHANNELS];
  first_moment_t first_q[2][NUM_CHANNELS];
  second_moment_t second_q[2][NUM_CHANNELS];

  // scales from the first block
  logic [BETA_W-1:0] beta;
  logic [BETA_W:0] mean_half_beta;
  logic [SCALE_W-1:0] power_scale_d;
  logic [SCALE_W-1:0] mean_scale_d;
  logic [SCALE_W-1:0] power_scale_q;
  logic [SCALE_W-1:0] mean_scale_q;
  logic [SCALE_W-1:0] scale[2];
  logic [POWER_TOTAL_W-1:0] power_total_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned stage = 0; stage < STAGES; stage++) begin
        tag_q[stage] <= '0;
      end
    end else begin
      tag_q[0] <= '{valid: start_i, first: block_i == '0, block: block_i};
      for (int unsigned stage = 1; stage < STAGES; stage++) begin
        tag_q[stage] <= tag_q[stage-1];
      end
    end
  end

  // level tree
  for (genvar level_index = 0; level_index <= TREE_STAGES; level_index++) begin : g_tree
    localparam int unsigned COUNT = NUM_CHANNELS >> level_index;
    level_t value[2][COUNT];

    if (level_index == 0) begin : g_leaves
      always_comb begin
        for (int unsigned slot = 0; slot < COUNT; slot++) begin
          value[0][slot] = included_i[slot] ? level_t'(mean_i[slot]) : level_t'(0);
          value[1][slot] = included_i[slot] ? level_t'(power_i[slot]) : level_t'(0);
        end
      end
    end else begin : g_add
      level_t value_q[2][COUNT];

      always_ff @(posedge clk_i) begin
        for (int unsigned stat = 0; stat < 2; stat++) begin
          for (int unsigned slot = 0; slot < COUNT; slot++) begin
            value_q[stat][slot] <= g_tree[level_index-1].value[stat][2*slot]
                + g_tree[level_index-1].value[stat][2*slot+1];
          end
        end
      end

      assign value = value_q;
    end
  end

  assign level[0] = g_tree[TREE_STAGES].value[0][0];
  assign level[1] = g_tree[TREE_STAGES].value[1][0];

  // slot values times the included count, alongside the tree
  always_ff @(posedge clk_i) begin
    for (int unsigned slot = 0; slot < NUM_CHANNELS; slot++) begin
      scaled_q[0][0][slot] <= spread_t'(mean_i[slot]) * $signed({1'b0, included_count_i});
      scaled_q[0][1][slot] <= spread_t'(power_i[slot]) * $signed({1'b0, included_count_i});
    end
    for (int unsigned stage = 1; stage < TREE_STAGES; stage++) begin
      scaled_q[stage] <= scaled_q[stage-1];
    end
  end

  // scale shifts of the first block
  always_comb begin
    beta = '0;
    for (int unsigned position = 0; position < LEVEL_W; position++) begin
      if (level[1][position]) begin
        beta = BETA_W'(position + 1);
      end
    end
    mean_half_beta = ({1'b0, beta} + (BETA_W + 1)'(shift_i)) >> 1;
    power_scale_d = (beta > BETA_W'(POWER_SCALE_BIAS)) ? SCALE_W'(beta - BETA_W'(POWER_SCALE_BIAS))
        : '0;
    mean_scale_d = (mean_half_beta > (BETA_W + 1)'(MEAN_SCALE_BIAS))
        ? SCALE_W'(mean_half_beta - (BETA_W + 1)'(MEAN_SCALE_BIAS)) : '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      power_scale_q <= '0;
      mean_scale_q  <= '0;
    end else if (tag_q[STAGE_SPREAD-1].valid && tag_q[STAGE_SPREAD-1].first) begin
      power_scale_q <= power_scale_d;
      mean_scale_q  <= mean_scale_d;
    end
  end

  assign scale[0] = mean_scale_q;
  assign scale[1] = power_scale_q;

  // The rounding constant is taken off the level once per block, and the
  // slot difference, 41 bits at M = 16, is split in halves over two stages.
  always_ff @(posedge clk_i) begin
    for (int unsigned stat = 0; stat < 2; stat++) begin
      level_q[stat] <= spread_t'(level[stat]);
      offset_q[stat] <= level_q[stat]
          - ((scale[stat] == '0) ? spread_t'(0) : (spread_t'(1) <<< (scale[stat] - 1'b1)));
      offset_high_q[stat] <= offset_q[stat][SPREAD_W-1:LOW_W];
      for (int unsigned slot = 0; slot < NUM_CHANNELS; slot++) begin
        scaled_late_q[0][stat][slot] <= scaled_q[TREE_STAGES-1][stat][slot];
        scaled_late_q[1][stat][slot] <= scaled_late_q[0][stat][slot];
        low_q[stat][slot] <= {1'b0, scaled_late_q[1][stat][slot][LOW_W-1:0]}
            - {1'b0, offset_q[stat][LOW_W-1:0]};
        scaled_high_q[stat][slot] <= scaled_late_q[1][stat][slot][SPREAD_W-1:LOW_W];
      end
    end
  end

  // deviation from the level, rounded and clamped
  always_ff @(posedge clk_i) begin
    for (int unsigned stat = 0; stat < 2; stat++) begin
      for (int unsigned slot = 0; slot < NUM_CHANNELS; slot++) begin
        rounded_q[stat][slot] <= {
          scaled_high_q[stat][slot] - offset_high_q[stat] - HIGH_W'(low_q[stat][slot][LOW_W]),
          low_q[stat][slot][LOW_W-1:0]
        };
        if ((rounded_q[stat][slot] >>> scale[stat]) > spread_t'(32767)) begin
          deviation_q[stat][slot] <= deviation_t'(32767);
        end else if ((rounded_q[stat][slot] >>> scale[stat]) < -spread_t'(32768)) begin
          deviation_q[stat][slot] <= deviation_t'(-32768);
        end else begin
          deviation_q[stat][slot] <= deviation_t'(rounded_q[stat][slot] >>> scale[stat]);
        end
      end
    end
  end

  // moments over the blocks
  always_ff @(posedge clk_i) begin
    for (int unsigned stat = 0; stat < 2; stat++) begin
      for (int unsigned slot = 0; slot < NUM_CHANNELS; slot++) begin
        if (tag_q[STAGE_FIRST-1].valid) begin
          square_q[stat][slot] <= deviation_q[stat][slot] * deviation_q[stat][slot];
          first_q[stat][slot] <= tag_q[STAGE_FIRST-1].first
              ? first_moment_t'(deviation_q[stat][slot])
              : first_q[stat][slot] + first_moment_t'(deviation_q[stat][slot]);
        end
        if (tag_q[STAGE_SECOND-1].valid) begin
          second_q[stat][slot] <= tag_q[STAGE_SECOND-1].first
              ? second_moment_t'(square_q[stat][slot])
              : second_q[stat][slot] + second_moment_t'(square_q[stat][slot]);
        end
      end
    end
  end

  // power total over the window
  always_ff @(posedge clk_i) begin
    if (tag_q[STAGE_SPREAD-1].valid) begin
      power_total_q <= tag_q[STAGE_SPREAD-1].first ? POWER_TOTAL_W'($unsigned(level[1])) :
          power_total_q + POWER_TOTAL_W'($unsigned(level[1]));
    end
  end

  assign last_o = tag_q[STAGES-1].valid && tag_q[STAGES-1].block == LAST_BLOCK;
  assign mean_first_o = first_q[0];
  assign mean_second_o = second_q[0];
  assign power_first_o = first_q[1];
  assign power_second_o = second_q[1];
  assign power_total_o = power_total_q;
  assign power_scale_o = power_scale_q;
  assign mean_scale_o = mean_scale_q;

  // assertions
  `SCO_ASSERT(power_level_sign, tag_q[STAGE_SPREAD-1].valid |-> !level[1][LEVEL_W-1])
  `SCO_COVER(deviation_clamp, tag_q[STAGE_CLAMP].valid && deviation_q[0][0] == deviation_t'(32767))

endmodule
