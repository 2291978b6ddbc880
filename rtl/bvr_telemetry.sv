// Telemetry: output voltage, currents and duty, averaged over 2^k samples.
// Each source strobe loads a sample register and one block counter per
// source says which sample opens or closes a block. The samples then wait
// their turn at one shared datapath, which adds one sample per clock, output
// voltage first, then duty, then the total and the eight phase currents.
// With Average = 0 every register keeps its latest sample instead.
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
  logic [NumSources-1:0] last;

  assign strobe = {duty_valid_q, current_valid_q, vout_valid_q};

  if (Average) begin : g_average
    block_count_t count_q[NumSources];
    block_count_t count_d[NumSources];
    block_count_t block_last;
    logic restart;

    // A shift change drops the blocks in progress
    assign restart = cfg_i.average_shift != shift_q;
    assign block_last = block_count_t'((1 << shift_q) - 1);

    always_comb begin
      for (int source = 0; source < NumSources; source++) begin
        first[source]   = count_q[source] == '0;
        last[source]    = 1'b0;
        count_d[source] = count_q[source];
        if (restart) begin
          count_d[source] = '0;
        end else if (strobe[source]) begin
          if (count_q[source] == block_last) begin
            count_d[source] = '0;
            last[source]    = 1'b1;
          end else begin
            count_d[source] = count_q[source] + 1'b1;
          end
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        for (int source = 0; source < NumSources; source++) count_q[source] <= '0;
      end else begin
        for (int source = 0; source < NumSources; source++) count_q[source] <= count_d[source];
      end
    end

    for (genvar source = 0; source < NumSources; source++) begin : g_check
      `BVR_ASSERT(a_count_in_block, count_q[source] <= block_last)
    end

    // Waiting samples, served one per clock: output voltage, duty, then the current channels
    telem_tag_t duty_tag_q, duty_tag_d;
    telem_tag_t current_tag_q, current_tag_d;
    logic duty_wait_q, duty_wait_d;
    logic current_wait_q, current_wait_d;
    telem_channel_t current_next_q, current_next_d;

    telem_tag_t vout_tag;
    telem_tag_t duty_tag;
    telem_tag_t current_tag;
    telem_channel_t current_channel;
    logic duty_ready;
    logic current_ready;

    logic serve_valid;
    telem_channel_t serve_channel;
    telem_value_t serve_sample;
    telem_tag_t serve_tag;
    telem_value_array_t values;

    assign vout_tag = '{first: first[SourceVout], last: last[SourceVout], shift: shift_q};
    assign duty_tag = duty_valid_q ?
        '{first: first[SourceDuty], last: last[SourceDuty], shift: shift_q} : duty_tag_q;
    assign current_tag = current_valid_q ?
        '{first: first[SourceCurrent], last: last[SourceCurrent], shift: shift_q} : current_tag_q;
    assign current_channel = current_valid_q ? TelemChannelIout : current_next_q;
    assign duty_ready = duty_valid_q || duty_wait_q;
    assign current_ready = current_valid_q || current_wait_q;

    always_comb begin
      serve_valid = 1'b1;
      serve_channel = current_channel;
      serve_tag = current_tag;
      duty_wait_d = duty_ready;
      current_wait_d = current_ready;
      current_next_d = current_channel;
      if (vout_valid_q) begin
        serve_channel = TelemChannelVout;
        serve_tag = vout_tag;
      end else if (duty_ready) begin
        serve_channel = TelemChannelDuty;
        serve_tag = duty_tag;
        duty_wait_d = 1'b0;
      end else if (current_ready) begin
        current_wait_d = current_channel != telem_channel_t'(TelemChannelCount - 1);
        current_next_d = current_wait_d ? current_channel + 1'b1 : TelemChannelIout;
      end else begin
        serve_valid = 1'b0;
      end
    end

    always_comb begin
      serve_sample = telem_value_t'(iphase_q[serve_channel-TelemChannelIphase]);
      if (serve_channel == TelemChannelVout) serve_sample = telem_value_t'(vout_q);
      if (serve_channel == TelemChannelDuty) serve_sample = telem_value_t'(duty_q);
      if (serve_channel == TelemChannelIout) serve_sample = telem_value_t'(total_q);
    end

    assign duty_tag_d = duty_tag;
    assign current_tag_d = current_tag;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        duty_tag_q <= '0;
        current_tag_q <= '0;
        duty_wait_q <= 1'b0;
        current_wait_q <= 1'b0;
        current_next_q <= TelemChannelIout;
      end else begin
        duty_tag_q <= duty_tag_d;
        current_tag_q <= current_tag_d;
        duty_wait_q <= duty_wait_d;
        current_wait_q <= current_wait_d;
        current_next_q <= current_next_d;
      end
    end

    // With k = 0 a block is one sample, so every register loads it two clocks after its strobe
    // and none waits for the adder. The queued copy later writes the same value again.
    telem_mask_t bypass_q, bypass_d;
    telem_value_array_t bypass_value;

    always_comb begin
      bypass_d = '0;
      bypass_d[TelemChannelVout] = vout_valid_q && vout_tag.last && vout_tag.shift == '0;
      bypass_d[TelemChannelDuty] = duty_valid_q && duty_tag.last && duty_tag.shift == '0;
      for (int channel = int'(TelemChannelIout); channel < TelemChannelCount; channel++) begin
        bypass_d[channel] = current_valid_q && current_tag.last && current_tag.shift == '0;
      end
    end

    always_comb begin
      bypass_value = '0;
      bypass_value[TelemChannelVout] = telem_value_t'(vout_q);
      bypass_value[TelemChannelDuty] = telem_value_t'(duty_q);
      bypass_value[TelemChannelIout] = telem_value_t'(total_q);
      for (int phase = 0; phase < NumPhases; phase++) begin
        bypass_value[int'(TelemChannelIphase)+phase] = telem_value_t'(iphase_q[phase]);
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) bypass_q <= '0;
      else bypass_q <= bypass_d;
    end

    bvr_telemetry_channel u_channel (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .sample_valid_i(serve_valid),
        .channel_i     (serve_channel),
        .sample_i      (serve_sample),
        .first_i       (serve_tag.first),
        .last_i        (serve_tag.last),
        .shift_i       (serve_tag.shift),
        .bypass_i      (bypass_q),
        .bypass_value_i(bypass_value),
        .value_o       (values)
    );

    assign telemetry_o.vout = vref_t'(values[TelemChannelVout]);
    assign telemetry_o.duty = duty_t'(values[TelemChannelDuty]);
    assign telemetry_o.iout = isense_sum_t'(values[TelemChannelIout]);
    for (genvar phase = 0; phase < NumPhases; phase++) begin : g_iphase
      assign telemetry_o.iphase[phase] = isense_t'(values[TelemChannelIphase+phase]);
    end

    // Sources are far enough apart that no sample is overwritten while it waits
    `BVR_ASSERT(a_duty_not_lost, duty_valid_q |-> !duty_wait_q)
    `BVR_ASSERT(a_current_not_lost, current_valid_q |-> !current_wait_q)
    `BVR_ASSERT(a_vout_alone, vout_valid_q |=> !vout_valid_q)

  end else begin : g_latest

    assign first = '0;
    assign last  = '0;

    telemetry_t latest_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        latest_q <= '0;
      end else begin
        if (vout_valid_q) latest_q.vout <= vout_q;
        if (duty_valid_q) latest_q.duty <= duty_q;
        if (current_valid_q) begin
          latest_q.iout   <= total_q;
          latest_q.iphase <= iphase_q;
        end
      end
    end

    assign telemetry_o = latest_q;

    logic unused_block;
    assign unused_block = ^{strobe, first, last, cfg_i.average_shift, shift_q};

  end

  `BVR_ASSERT_KNOWN(a_strobes_known, {raw_valid_i, total_valid_i, duty_valid_i})
  `BVR_ASSERT(a_raw_known, raw_valid_i |-> !$isunknown({raw_data_i, vref_i}))
  `BVR_ASSERT(a_current_known, total_valid_i |-> !$isunknown({total_i, isense_latest_i,
                                                              active_count_i}))
  `BVR_ASSERT(a_duty_known, duty_valid_i |-> !$isunknown(duty_i))

endmodule
