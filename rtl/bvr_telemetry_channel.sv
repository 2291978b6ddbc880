// One telemetry channel: a 2^k-sample block average, or the latest sample
//
// The block control in bvr_telemetry says which sample starts a block and
// when a block has finished, and it handles a shift change on its own. The
// first sample of a block is added to half an output LSB, so the shift at
// the end of the block rounds to nearest without a second add. The finished
// sum stays in the accumulator for the clock in which it is shifted into the
// register, because the next block starts from the rounding constant and not
// from the accumulator.
module bvr_telemetry_channel
  import bvr_pkg::*;
#(
    parameter int unsigned Width = 8,
    parameter bit Average = 1'b1,
    localparam int unsigned MaxShift = (1 << ShiftW) - 1
) (
    input  logic                  clk_i,
    /* verilator lint_off SYNCASYNCNET */  // disable iff of the assertion macros
    input  logic                  rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  shift_t                shift_i,
    input  logic   [MaxShift-1:0] round_half_i,
    input  logic                  sample_valid_i,
    input  logic                  first_i,
    input  logic   [   Width-1:0] sample_i,
    input  logic                  done_i,
    output logic   [   Width-1:0] value_o
);

  `include "bvr_assert.svh"

  localparam int unsigned SumW = Width + MaxShift;

  typedef logic [Width-1:0] value_t;

  value_t value_q;

  if (Average) begin : g_average
    typedef logic [SumW-1:0] acc_t;

    acc_t acc_q, acc_d;
    value_t value_d;
    acc_t base;
    logic [SumW:0] sum;

    // Block sum
    assign base = first_i ? acc_t'(round_half_i) : acc_q;
    assign sum = {1'b0, base} + (SumW + 1)'(sample_i);
    assign acc_d = sample_valid_i ? acc_t'(sum) : acc_q;

    // Mean of the finished block
    assign value_d = done_i ? value_t'(acc_q >> shift_i) : value_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        acc_q   <= '0;
        value_q <= '0;
      end else begin
        acc_q   <= acc_d;
        value_q <= value_d;
      end
    end

    // A block of 2^15 full-scale samples plus the rounding constant fits
    // SumW bits exactly, so the carry out of the sum must stay clear.
    `BVR_ASSERT(a_sum_no_wrap, sample_valid_i |-> !sum[SumW])
    `BVR_ASSERT(a_mean_in_range, done_i |-> (acc_q >> shift_i) <= acc_t'(value_t'('1)))

  end else begin : g_latest

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        value_q <= '0;
      end else if (sample_valid_i) begin
        value_q <= sample_i;
      end
    end

    logic unused_block;
    assign unused_block = ^{shift_i, round_half_i, first_i, done_i};

  end

  assign value_o = value_q;

  `BVR_ASSERT_KNOWN(a_valid_known, sample_valid_i)
  `BVR_ASSERT(a_sample_known, sample_valid_i |-> !$isunknown(sample_i))
  `BVR_ASSERT_KNOWN(a_value_known, value_o)

endmodule
