// One telemetry channel: a 2^k-sample block average, or the latest sample
//
// Samples are added in blocks of 2^k. The accumulator starts each block at
// half an output LSB, so the shift at the end of the block rounds to nearest
// without a second add. The mean of in-range samples stays in range, so the
// average cannot wrap.
module bvr_telemetry_channel
  import bvr_pkg::*;
#(
    parameter int unsigned Width = 8,
    parameter bit Average = 1'b1
) (
    input  logic               clk_i,
    /* verilator lint_off SYNCASYNCNET */  // disable iff of the assertion macros
    input  logic               rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  shift_t             shift_i,
    input  logic               restart_i,
    input  logic               sample_valid_i,
    input  logic   [Width-1:0] sample_i,
    output logic   [Width-1:0] value_o
);

  `include "bvr_assert.svh"

  localparam int unsigned MaxShift = (1 << ShiftW) - 1;
  localparam int unsigned SumW = Width + MaxShift;

  typedef logic [Width-1:0] value_t;

  value_t value_q;

  if (Average) begin : g_average
    typedef logic [SumW-1:0] acc_t;
    typedef logic [MaxShift-1:0] block_count_t;

    acc_t acc_q, acc_d;
    acc_t result_q, result_d;
    block_count_t count_q, count_d;
    logic done_q, done_d;
    value_t value_d;

    block_count_t block_last;
    acc_t round_half;
    acc_t base;
    acc_t sum;

    assign block_last = block_count_t'((1 << shift_i) - 1);
    assign round_half = (shift_i == '0) ? acc_t'(0) : acc_t'(1) << (shift_i - 1'b1);

    // Block sum
    assign base = (count_q == '0) ? round_half : acc_q;
    assign sum = base + acc_t'(sample_i);

    always_comb begin
      acc_d = acc_q;
      count_d = count_q;
      result_d = result_q;
      done_d = 1'b0;
      if (restart_i) begin
        count_d = '0;
      end else if (sample_valid_i) begin
        if (count_q == block_last) begin
          result_d = sum;
          done_d   = 1'b1;
          count_d  = '0;
        end else begin
          acc_d   = sum;
          count_d = count_q + 1'b1;
        end
      end
    end

    // Mean of the finished block
    assign value_d = (done_q && !restart_i) ? value_t'(result_q >> shift_i) : value_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        acc_q <= '0;
        count_q <= '0;
        result_q <= '0;
        done_q <= 1'b0;
        value_q <= '0;
      end else begin
        acc_q <= acc_d;
        count_q <= count_d;
        result_q <= result_d;
        done_q <= done_d;
        value_q <= value_d;
      end
    end

    `BVR_ASSERT(a_mean_in_range, done_q |-> (result_q >> shift_i) <= acc_t'(value_t'('1)))
    `BVR_ASSERT(a_count_in_block, count_q <= block_last)

  end else begin : g_latest

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        value_q <= '0;
      end else if (sample_valid_i) begin
        value_q <= sample_i;
      end
    end

    logic unused_settings;
    assign unused_settings = ^{shift_i, restart_i};

  end

  assign value_o = value_q;

  `BVR_ASSERT_KNOWN(a_valid_known, sample_valid_i)
  `BVR_ASSERT(a_sample_known, sample_valid_i |-> !$isunknown(sample_i))
  `BVR_ASSERT_KNOWN(a_value_known, value_o)

endmodule
