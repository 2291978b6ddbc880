// I2C line synchronizer and spike filter
module bvr_i2c_filter (
    input  logic clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertions also read the reset, in disable iff
    input  logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic line_i,
    output logic level_o,
    output logic rise_o,
    output logic fall_o
);

  `include "bvr_assert.svh"

  // A new level must be seen in this many consecutive clocks (54.7 ns)
  localparam int unsigned FilterClocks = 21;
  localparam int unsigned CountW = $clog2(FilterClocks);

  typedef logic [CountW-1:0] count_t;

  localparam count_t CountLast = count_t'(FilterClocks - 1);

  logic line_sync;
  logic level_q, level_d;
  count_t count_q, count_d;
  logic rise_q, rise_d;
  logic fall_q, fall_d;

  // The released bus level is high, so reset to it
  bvr_sync #(
      .Width(1),
      .ResetValue(1'b1)
  ) u_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (line_i),
      .q_o   (line_sync)
  );

  always_comb begin
    level_d = level_q;
    count_d = '0;
    rise_d  = 1'b0;
    fall_d  = 1'b0;
    if (line_sync != level_q) begin
      if (count_q == CountLast) begin
        level_d = line_sync;
        rise_d  = line_sync;
        fall_d  = !line_sync;
      end else begin
        count_d = count_q + count_t'(1);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      level_q <= 1'b1;
      count_q <= '0;
      rise_q  <= 1'b0;
      fall_q  <= 1'b0;
    end else begin
      level_q <= level_d;
      count_q <= count_d;
      rise_q  <= rise_d;
      fall_q  <= fall_d;
    end
  end

  assign level_o = level_q;
  assign rise_o  = rise_q;
  assign fall_o  = fall_q;

  `BVR_ASSERT_INIT(a_filter_length, FilterClocks >= 2)
  `BVR_ASSERT(a_rise_sets_level, rise_o |-> level_o)
  `BVR_ASSERT(a_fall_clears_level, fall_o |-> !level_o)
  `BVR_ASSERT(a_edge_only_on_change, $changed(level_o) |-> rise_o || fall_o)
  `BVR_ASSERT_KNOWN(a_outputs_known, {level_o, rise_o, fall_o})

endmodule
