// Shared telemetry datapath. It adds one sample per clock into the block
// sum of its channel, and one clock after the last sample of a block it
// shifts the finished sum into the channel's register. The first sample of
// a block is added to half an output LSB instead of the old sum, so the
// shift rounds to nearest without a second add. Blocks of one sample skip
// the queue and load their register directly.
module bvr_telemetry_channel
  import bvr_pkg::*;
(
    input  logic               clk_i,
    /* verilator lint_off SYNCASYNCNET */  // disable iff of the assertion macros
    input  logic               rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic               sample_valid_i,
    input  telem_channel_t     channel_i,
    input  telem_value_t       sample_i,
    input  logic               first_i,
    input  logic               last_i,
    input  shift_t             shift_i,
    input  telem_mask_t        bypass_i,
    input  telem_value_array_t bypass_value_i,
    output telem_value_array_t value_o
);

  `include "bvr_assert.svh"

  localparam int unsigned MaxShift = (1 << ShiftW) - 1;
  localparam int unsigned SumW = TelemValueW + MaxShift;

  typedef logic [SumW-1:0] sum_t;
  typedef logic [MaxShift-1:0] half_t;

  half_t round_half;
  sum_t [TelemChannelCount-1:0] stored;
  sum_t base;
  logic [SumW:0] sum;

  logic finish_q;
  telem_channel_t finish_channel_q;
  shift_t finish_shift_q;
  sum_t finish_sum_q;
  sum_t mean;

  // Block sum
  assign round_half = (shift_i == '0) ? '0 : half_t'(1) << (shift_i - 1'b1);
  assign base = first_i ? sum_t'(round_half) : stored[channel_i];
  assign sum = {1'b0, base} + (SumW + 1)'(sample_i);

  // Sum register array, each entry only as wide as its channel needs
  for (genvar channel = 0; channel < TelemChannelCount; channel++) begin : g_sum
    localparam int unsigned ChannelSumW = telem_width(channel) + MaxShift;

    logic [ChannelSumW-1:0] sum_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) sum_q <= '0;
      else if (sample_valid_i && channel_i == telem_channel_t'(channel)) begin
        sum_q <= sum[ChannelSumW-1:0];
      end
    end

    assign stored[channel] = sum_t'(sum_q);

    // A block of 2^15 full-scale samples plus the rounding constant fits exactly
    `BVR_ASSERT(a_sum_no_wrap, sample_valid_i && channel_i == telem_channel_t'(channel) |->
                sum >> ChannelSumW == '0)
  end

  // Mean of the finished block, one clock later
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      finish_q <= 1'b0;
      finish_channel_q <= '0;
      finish_shift_q <= '0;
      finish_sum_q <= '0;
    end else begin
      finish_q <= sample_valid_i && last_i;
      if (sample_valid_i && last_i) begin
        finish_channel_q <= channel_i;
        finish_shift_q <= shift_i;
        finish_sum_q <= sum_t'(sum);
      end
    end
  end

  assign mean = finish_sum_q >> finish_shift_q;

  for (genvar channel = 0; channel < TelemChannelCount; channel++) begin : g_value
    localparam int unsigned ChannelW = telem_width(channel);

    logic [ChannelW-1:0] value_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) value_q <= '0;
      else if (bypass_i[channel]) value_q <= bypass_value_i[channel][ChannelW-1:0];
      else if (finish_q && finish_channel_q == telem_channel_t'(channel)) begin
        value_q <= mean[ChannelW-1:0];
      end
    end

    assign value_o[channel] = telem_value_t'(value_q);

    // The mean of samples in range is in range, so no clamp follows the shift
    `BVR_ASSERT(a_mean_in_range, finish_q && finish_channel_q == telem_channel_t'(channel) |->
                mean >> ChannelW == '0)
  end

  `BVR_ASSERT_KNOWN(a_valid_known, sample_valid_i)
  `BVR_ASSERT(a_sample_known, sample_valid_i |-> !$isunknown({channel_i, sample_i, first_i, last_i,
                                                              shift_i}))
  `BVR_ASSERT(a_channel_in_range, sample_valid_i |-> channel_i < telem_channel_t'(TelemChannelCount))
  `BVR_ASSERT(a_sample_in_range, sample_valid_i |-> sample_i >> telem_width(int'(channel_i)) == '0)
  `BVR_ASSERT_KNOWN(a_value_known, value_o)

endmodule
