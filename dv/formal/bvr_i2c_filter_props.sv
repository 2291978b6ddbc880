// Pass and reject properties of the I2C line filter, bound into bvr_i2c_filter
module bvr_i2c_filter_props (
    input logic clk_i,
    input logic rst_ni,
    input logic line_i,
    input logic level_o,
    input logic rise_o,
    input logic fall_o
);

  `include "bvr_assert.svh"

  // Two synchronizer flops, then 21 clocks of the new level
  localparam int unsigned SyncClocks = 2;
  localparam int unsigned FilterClocks = 21;
  localparam int unsigned HistoryW = SyncClocks + FilterClocks;

  logic [HistoryW-1:0] history_q;
  logic [HistoryW-1:0] filled_q;
  logic level_q;
  logic all_high;
  logic all_low;

  // history_q[i] is line_i from i + 1 clocks ago
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      history_q <= '0;
      filled_q <= '0;
      level_q <= 1'b1;
    end else begin
      history_q <= {history_q[HistoryW-2:0], line_i};
      filled_q <= {filled_q[HistoryW-2:0], 1'b1};
      level_q <= level_o;
    end
  end

  assign all_high = filled_q[HistoryW-1] && &history_q[HistoryW-1:SyncClocks];
  assign all_low = filled_q[HistoryW-1] && ~|history_q[HistoryW-1:SyncClocks];

`ifdef FORMAL
  logic init_q = 1'b1;
  always_ff @(posedge clk_i) init_q <= 1'b0;
  always_comb assume (rst_ni == !init_q);

  always @(posedge clk_i) begin
    if (!init_q) begin
      p_rise_needs_run : assert (!(level_o && !level_q) || all_high);
      p_fall_needs_run : assert (!(!level_o && level_q) || all_low);
      p_run_passes : assert ((!all_high || level_o) && (!all_low || !level_o));
      p_edge_strobes : assert (rise_o == (level_o && !level_q) && fall_o == (!level_o && level_q));
    end
  end
`else
  `BVR_ASSERT(p_rise_needs_run, $rose(level_o) |-> all_high)
  `BVR_ASSERT(p_fall_needs_run, $fell(level_o) |-> all_low)
  `BVR_ASSERT(p_run_passes, (all_high |-> level_o) and (all_low |-> !level_o))
  `BVR_ASSERT(p_edge_strobes, ##1 rise_o == $rose(level_o) && fall_o == $fell(level_o))
`endif

endmodule

bind bvr_i2c_filter bvr_i2c_filter_props u_formal_props (.*);
