// Error front end. The pin strobe is checked against the last accepted one
// (16 clocks minimum) and registered straight into the raw stream, so the
// raw sample leaves one clock after the pins. Accepted samples are summed in
// groups of four for the decimated stream, and a clock counter since the last
// accepted strobe drives the ADC-lost level.
module bvr_front_end
  import bvr_pkg::*;
(
    input  logic              clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertions also read the reset, in disable iff
    input  logic              rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  front_end_cfg_t    cfg_i,
    input  logic              err_valid_i,
    input  err_t              err_data_i,
    output logic              raw_valid_o,
    output err_t              raw_data_o,
    output logic              dec_valid_o,
    output dec_t              dec_data_o,
    output logic              adc_lost_o,
    output front_end_status_t status_o
);

  `include "bvr_assert.svh"

  localparam int unsigned GapW = $bits(cfg_i.adc_lost_clocks);
  localparam int unsigned GroupW = $clog2(DecimFactor);
  localparam int unsigned SpacingCountW = $bits(status_o.spacing_errors);

  typedef logic [GapW-1:0] gap_t;
  typedef logic [GroupW-1:0] group_t;
  typedef logic [SpacingCountW-1:0] spacing_count_t;

  localparam gap_t GapMax = '1;
  localparam gap_t MinSpacing = gap_t'(SampleSpacing);
  localparam group_t GroupLast = group_t'(DecimFactor - 1);
  localparam spacing_count_t SpacingCountMax = '1;

  logic seen_q, seen_d;
  gap_t gap_q, gap_d;
  logic accept;
  logic reject;

  logic raw_valid_q, raw_valid_d;
  err_t raw_data_q, raw_data_d;

  group_t group_q, group_d;
  dec_t sum_q, sum_d;
  dec_t group_total;
  logic dec_valid_q, dec_valid_d;
  dec_t dec_data_q, dec_data_d;

  logic adc_lost_q, adc_lost_d;
  spacing_count_t spacing_errors_q, spacing_errors_d;

  // Spacing check at the pins
  assign accept = err_valid_i && (!seen_q || gap_q >= MinSpacing);
  assign reject = err_valid_i && !accept;

  always_comb begin
    seen_d = seen_q || accept;
    gap_d  = gap_q;
    if (accept) begin
      gap_d = gap_t'(1);
    end else if (gap_q != GapMax) begin
      gap_d = gap_q + gap_t'(1);
    end

    spacing_errors_d = spacing_errors_q;
    if (reject && spacing_errors_q != SpacingCountMax) begin
      spacing_errors_d = spacing_errors_q + spacing_count_t'(1);
    end
  end

  // Raw stream, first flop at the pins
  assign raw_valid_d = accept;
  assign raw_data_d  = accept ? err_data_i : raw_data_q;

  // ADC lost from the next gap value, so the flop is exact at the threshold
  assign adc_lost_d  = seen_d && gap_d >= cfg_i.adc_lost_clocks;

  // Boxcar over groups of four raw samples
  always_comb begin
    group_total = sum_q + dec_t'(raw_data_q);
    group_d     = group_q;
    sum_d       = sum_q;
    dec_valid_d = 1'b0;
    dec_data_d  = dec_data_q;
    if (raw_valid_q) begin
      group_d = group_q + group_t'(1);
      if (group_q == GroupLast) begin
        sum_d       = '0;
        dec_valid_d = 1'b1;
        dec_data_d  = group_total;
      end else begin
        sum_d = group_total;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q           <= 1'b0;
      gap_q            <= '0;
      raw_valid_q      <= 1'b0;
      raw_data_q       <= '0;
      group_q          <= '0;
      sum_q            <= '0;
      dec_valid_q      <= 1'b0;
      dec_data_q       <= '0;
      adc_lost_q       <= 1'b0;
      spacing_errors_q <= '0;
    end else begin
      seen_q           <= seen_d;
      gap_q            <= gap_d;
      raw_valid_q      <= raw_valid_d;
      raw_data_q       <= raw_data_d;
      group_q          <= group_d;
      sum_q            <= sum_d;
      dec_valid_q      <= dec_valid_d;
      dec_data_q       <= dec_data_d;
      adc_lost_q       <= adc_lost_d;
      spacing_errors_q <= spacing_errors_d;
    end
  end

  assign raw_valid_o = raw_valid_q;
  assign raw_data_o = raw_data_q;
  assign dec_valid_o = dec_valid_q;
  assign dec_data_o = dec_data_q;
  assign adc_lost_o = adc_lost_q;
  assign status_o = '{spacing_errors: spacing_errors_q, adc_lost: adc_lost_q};

  // Checks
`ifndef SYNTHESIS
  // Raw strobes since the last decimated strobe, for the group check only
  logic [GroupW:0] raw_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      raw_count_q <= '0;
    end else if (dec_valid_q) begin
      raw_count_q <= {GroupW'(0), raw_valid_q};
    end else if (raw_valid_q) begin
      raw_count_q <= raw_count_q + 1'b1;
    end
  end
`endif

  `BVR_ASSERT(a_raw_spacing, raw_valid_o |=> !raw_valid_o [* (SampleSpacing - 1)])
  `BVR_ASSERT(a_dec_after_four, dec_valid_o |-> raw_count_q == (GroupW + 1)'(DecimFactor))
  `BVR_ASSERT(a_no_lost_before_first, !seen_q |-> !adc_lost_o)
  `BVR_ASSERT_KNOWN(a_raw_valid_known, raw_valid_o)
  `BVR_ASSERT_KNOWN(a_raw_data_known, raw_valid_o ? raw_data_o : '0)
  `BVR_ASSERT_KNOWN(a_dec_known, {dec_valid_o, dec_data_o, adc_lost_o})

endmodule
