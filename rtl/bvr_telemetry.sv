// Telemetry: output voltage, currents and duty, averaged over 2^k samples
//
// Each source strobe loads a sample register, and one channel per value
// averages those samples in blocks. The phase currents and the total share
// the balance unit's total strobe, so they always come from the same
// moments, and one block counter per source serves all of its channels.
// With Average = 0 every channel keeps its latest sample instead.
module bvr_telemetry
  import bvr_pkg::*;
#(
    parameter bit Average = 1'b1
) (
    input  logic           clk_i,
    /* verilator lint_off SYNCASYNCNET */  // disable iff of the assertion macros
    input  logic           rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  telemetry_cfg_t cfg_i,
    input  logic           raw_valid_i,
    input  err_t           raw_data_i,
    input  vref_t          vref_i,
    input  isense_array_t  isense_latest_i,
    input  logic           total_valid_i,
    input  isense_sum_t    total_i,
    input  logic           duty_valid_i,
    input  duty_t          duty_i,
    input  phase_count_t   active_count_i,
    output telemetry_t     telemetry_o
);

  `include "bvr_assert.svh"

  localparam int unsigned VoutW = VrefW + 2;
  localparam vref_t VoutMax = '1;
  localparam int unsigned MaxShift = (1 << ShiftW) - 1;

  // Sources, each with its own strobe and block count
  localparam int unsigned SourceVout = 0;
  localparam int unsigned SourceCurrent = 1;
  localparam int unsigned SourceDuty = 2;
  localparam int unsigned NumSources = 3;

  typedef logic [MaxShift-1:0] block_count_t;

  typedef logic signed [VoutW-1:0] vout_diff_t;

  shift_t shift_q;

  logic vout_valid_q;
  vref_t vout_q;
  logic current_valid_q;
  isense_sum_t total_q;
  isense_array_t iphase_q;
  logic duty_valid_q;
  duty_t duty_q;

  vout_diff_t vout_diff;
  vref_t vout_sample;
  isense_array_t iphase_sample;

  // Samples
  assign vout_diff = vout_diff_t'({1'b0, vref_i}) - vout_diff_t'(raw_data_i);

  always_comb begin
    if (vout_diff < 0) vout_sample = '0;
    else if (vout_diff > vout_diff_t'({1'b0, VoutMax})) vout_sample = VoutMax;
    else vout_sample = vref_t'(vout_diff);
  end

  always_comb begin
    for (int phase = 0; phase < NumPhases; phase++) begin
      iphase_sample[phase] = (phase < int'(active_count_i)) ? isense_latest_i[phase] : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shift_q <= CfgDefault.telemetry.average_shift;
      vout_valid_q <= 1'b0;
      vout_q <= '0;
      current_valid_q <= 1'b0;
      total_q <= '0;
      iphase_q <= '0;
      duty_valid_q <= 1'b0;
      duty_q <= '0;
    end else begin
      shift_q <= cfg_i.average_shift;
      vout_valid_q <= raw_valid_i;
      current_valid_q <= total_valid_i;
      duty_valid_q <= duty_valid_i;
      if (raw_valid_i) vout_q <= vout_sample;
      if (total_valid_i) begin
        total_q  <= total_i;
        iphase_q <= iphase_sample;
      end
      if (duty_valid_i) duty_q <= duty_i;
    end
  end

  // Block control
  logic [NumSources-1:0] strobe;
  logic [NumSources-1:0] first;
  logic [NumSources-1:0] done_q;
  block_count_t round_half;

  assign strobe = {duty_valid_q, current_valid_q, vout_valid_q};

  if (Average) begin : g_block
    block_count_t count_q[NumSources];
    block_count_t count_d[NumSources];
    logic [NumSources-1:0] done_d;
    block_count_t block_last;
    logic restart;

    // A shift change drops the blocks in progress
    assign restart = cfg_i.average_shift != shift_q;
    assign block_last = block_count_t'((1 << shift_q) - 1);
    assign round_half = (shift_q == '0) ? '0 : block_count_t'(1) << (shift_q - 1'b1);

    always_comb begin
      for (int source = 0; source < NumSources; source++) begin
        first[source]   = count_q[source] == '0;
        count_d[source] = count_q[source];
        done_d[source]  = 1'b0;
        if (restart) begin
          count_d[source] = '0;
        end else if (strobe[source]) begin
          if (count_q[source] == block_last) begin
            count_d[source] = '0;
            done_d[source]  = 1'b1;
          end else begin
            count_d[source] = count_q[source] + 1'b1;
          end
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        for (int source = 0; source < NumSources; source++) count_q[source] <= '0;
        done_q <= '0;
      end else begin
        for (int source = 0; source < NumSources; source++) count_q[source] <= count_d[source];
        done_q <= done_d;
      end
    end

    for (genvar source = 0; source < NumSources; source++) begin : g_check
      `BVR_ASSERT(a_count_in_block, count_q[source] <= block_last)
    end

  end else begin : g_no_block

    assign first = '0;
    assign done_q = '0;
    assign round_half = '0;

    logic unused_strobe;
    assign unused_strobe = ^strobe;

  end

  // Channels
  bvr_telemetry_channel #(
      .Width  (VrefW),
      .Average(Average)
  ) u_vout (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .shift_i       (shift_q),
      .round_half_i  (round_half),
      .sample_valid_i(vout_valid_q),
      .first_i       (first[SourceVout]),
      .sample_i      (vout_q),
      .done_i        (done_q[SourceVout]),
      .value_o       (telemetry_o.vout)
  );

  bvr_telemetry_channel #(
      .Width  (IsenseSumW),
      .Average(Average)
  ) u_iout (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .shift_i       (shift_q),
      .round_half_i  (round_half),
      .sample_valid_i(current_valid_q),
      .first_i       (first[SourceCurrent]),
      .sample_i      (total_q),
      .done_i        (done_q[SourceCurrent]),
      .value_o       (telemetry_o.iout)
  );

  bvr_telemetry_channel #(
      .Width  (DutyW),
      .Average(Average)
  ) u_duty (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .shift_i       (shift_q),
      .round_half_i  (round_half),
      .sample_valid_i(duty_valid_q),
      .first_i       (first[SourceDuty]),
      .sample_i      (duty_q),
      .done_i        (done_q[SourceDuty]),
      .value_o       (telemetry_o.duty)
  );

  for (genvar phase = 0; phase < NumPhases; phase++) begin : g_iphase
    bvr_telemetry_channel #(
        .Width  (IsenseW),
        .Average(Average)
    ) u_iphase (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .shift_i       (shift_q),
        .round_half_i  (round_half),
        .sample_valid_i(current_valid_q),
        .first_i       (first[SourceCurrent]),
        .sample_i      (iphase_q[phase]),
        .done_i        (done_q[SourceCurrent]),
        .value_o       (telemetry_o.iphase[phase])
    );
  end

  `BVR_ASSERT_KNOWN(a_strobes_known, {raw_valid_i, total_valid_i, duty_valid_i})
  `BVR_ASSERT(a_raw_known, raw_valid_i |-> !$isunknown({raw_data_i, vref_i}))
  `BVR_ASSERT(a_current_known, total_valid_i |-> !$isunknown({total_i, isense_latest_i,
                                                              active_count_i}))
  `BVR_ASSERT(a_duty_known, duty_valid_i |-> !$isunknown(duty_i))

endmodule
