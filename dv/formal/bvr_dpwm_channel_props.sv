// Pulse, guard and cycle properties of one DPWM channel, bound into bvr_dpwm_channel
module bvr_dpwm_channel_props
  import bvr_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input count_t     ton_min_i,
    input count_t     toff_min_i,
    input count_t     carrier_i,
    input logic       active_i,
    input count_t     offset_i,
    input fast_mode_e mode_i,
    input logic       switching_i,
    input logic       fault_i,
    input logic       pwm_o,
    input logic       pwm_oe_o,
    input logic       phase_start_o,
    // Internal state for the induction lemmas
    input count_t     guard_q,
    input logic       fast_pulse_q,
    input logic       tracking,
    input logic [CarrierW:0] position_q,
    input logic [CarrierW:0] last_q,
    input logic [CarrierW:0] decide_q,
    input count_t     end_offset_q,
    input count_t     offset_next_q,
    input logic [CarrierW:0] last_next_q,
    input logic [CarrierW:0] decide_next_q,
    input logic [CarrierW:0] on_count_q
);

  `include "bvr_assert.svh"

  localparam int unsigned LeadClocks = 4;
  localparam int unsigned SpanW = CarrierW + 2;
  // A transition cycle is 512 + delta clocks, delta in -256 to 255
  localparam int unsigned CycleMin = CarrierCounts - CarrierCounts / 2;
  localparam int unsigned CycleMax = CarrierCounts + CarrierCounts / 2 - 1;

  typedef logic [SpanW-1:0] span_t;

  localparam count_t RunMax = '1;
  localparam span_t SpanMax = '1;

  logic linear;
  logic rise;
  logic fall;
  count_t high_run;
  count_t high_run_q;
  count_t low_run;
  count_t low_run_q;
  logic high_clean_q;
  logic low_counted_q;
  logic low_counted;
  logic high_clean;
  logic pwm_prev_q;
  logic oe_prev_q;
  logic linear_q;
  logic release_cut_q;
  logic fault_q;
  count_t ton_min_q;
  count_t toff_min_q;
  count_t [LeadClocks-1:0] offset_history_q;
  span_t since_start_q;
  logic steady_since_start_q;
  logic rose_since_start_q;
  count_t expected_start_q;
  logic joined_q;

  assign linear = mode_i == MODE_LINEAR;
  assign rise = pwm_o && !pwm_prev_q;
  assign fall = !pwm_o && pwm_prev_q;

  // Clocks at the present pin level, including this one
  assign high_run = !pwm_o ? '0 : !pwm_prev_q ? count_t'(1) :
      high_run_q == RunMax ? RunMax : high_run_q + count_t'(1);
  assign low_run = !(pwm_oe_o && !pwm_o) ? '0 : !(oe_prev_q && !pwm_prev_q) ? count_t'(1) :
      low_run_q == RunMax ? RunMax : low_run_q + count_t'(1);

  assign low_counted = !(pwm_oe_o && !pwm_o) ? 1'b0 : !(oe_prev_q && !pwm_prev_q) ? pwm_prev_q :
      low_counted_q;
  assign high_clean = rise ? linear_q : high_clean_q;

  // Pin history
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pwm_prev_q <= 1'b0;
      oe_prev_q <= 1'b0;
      linear_q <= 1'b1;
      release_cut_q <= 1'b0;
      fault_q <= 1'b0;
      ton_min_q <= '0;
      toff_min_q <= '0;
      high_run_q <= '0;
      low_run_q <= '0;
      high_clean_q <= 1'b0;
      low_counted_q <= 1'b0;
      offset_history_q <= '0;
    end else begin
      pwm_prev_q <= pwm_o;
      oe_prev_q <= pwm_oe_o;
      linear_q <= linear;
      release_cut_q <= mode_i == MODE_RELEASE && switching_i && !fault_i;
      fault_q <= fault_i;
      ton_min_q <= ton_min_i;
      toff_min_q <= toff_min_i;
      high_run_q <= high_run;
      low_run_q <= low_run;
      // A pulse is clean when its rise was decided in LINEAR, whatever crosses it later
      high_clean_q <= high_clean;
      // A low run counts only when it began with a fall of a driven pin
      if (!(pwm_oe_o && !pwm_o)) begin
        low_counted_q <= 1'b0;
      end else if (!(oe_prev_q && !pwm_prev_q)) begin
        low_counted_q <= pwm_prev_q;
      end
      offset_history_q <= {offset_history_q[LeadClocks-2:0], offset_i};
    end
  end

  // Own cycle history
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_start_q <= '0;
      steady_since_start_q <= 1'b0;
      rose_since_start_q <= 1'b0;
      expected_start_q <= '0;
      joined_q <= 1'b0;
    end else begin
      if (phase_start_o) begin
        // This cycle ends where the offset seen at its sampling point puts it
        expected_start_q <= offset_history_q[LeadClocks-1];
        // The cycle before this start was steady too, so its sampling point was four clocks ago
        joined_q <= steady_since_start_q;
        since_start_q <= span_t'(1);
        steady_since_start_q <= active_i && switching_i && !fault_i && linear && linear_q;
        rose_since_start_q <= 1'b0;
      end else begin
        if (since_start_q != SpanMax) since_start_q <= since_start_q + span_t'(1);
        steady_since_start_q <= steady_since_start_q && active_i && switching_i && !fault_i && linear;
        rose_since_start_q <= rose_since_start_q || rise;
      end
    end
  end

`ifdef FORMAL
  // Reset in the first step only, master carrier from 0 in the clock after it
  logic init_q = 1'b1;
  logic first_q = 1'b0;
  count_t carrier_q;
  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
    first_q <= init_q;
    carrier_q <= carrier_i;
  end

  always_comb begin
    assume (rst_ni == !init_q);
    if (!init_q) assume (carrier_i == (first_q ? '0 : carrier_q + count_t'(1)));
    // Offsets move with the active count, which changes in the clock after a cycle start. Every
    // offset of the table is 0 or at least 64.
    if (!init_q && !first_q && carrier_i != count_t'(1)) assume (offset_i == offset_history_q[0]);
    assume (offset_i == '0 || offset_i >= count_t'(CarrierCounts / NumPhases));
`ifdef FORMAL_CYCLE
    // STEP joins of idle phases are left to simulation
    assume (mode_i != MODE_STEP);
`endif
  end

  // Lemmas for induction
`ifdef FORMAL_PULSE
  always @(posedge clk_i) begin
    if (!init_q) begin
      l_guard : assert ((pwm_oe_o || guard_q == RunMax) && (!pwm_o || pwm_oe_o) &&
                        (!pwm_o || guard_q == high_run) &&
                        (!(pwm_oe_o && !pwm_o) || guard_q == (low_counted ? low_run : RunMax)));
      l_clean_pulse : assert (!(pwm_o && high_clean && fast_pulse_q));
    end
  end

  always @(posedge clk_i) begin
    if (!init_q) begin
      p_min_on_time : assert (!(fall && high_clean_q && !release_cut_q && high_run_q < ton_min_q));
      p_min_off_time : assert (!(rise && linear_q && low_counted_q && low_run_q < toff_min_q));
      p_no_rise_in_fault : assert (!(rise && fault_q));
      p_fall_in_fault : assert (!(fault_q && pwm_prev_q && high_run_q >= ton_min_q && pwm_o));
    end
  end
`endif

`ifdef FORMAL_CYCLE
  localparam logic [CarrierW:0] LastMin = (CarrierW + 1)'(CycleMin - 1);
  localparam logic [CarrierW:0] LastMax = (CarrierW + 1)'(CycleMax - 1);
  logic [CarrierW:0] last_from_offsets;
  assign last_from_offsets = (CarrierW + 1)'(CarrierCounts - 1) +
      {1'b0, offset_next_q - end_offset_q} - ((offset_next_q - end_offset_q) >= count_t'(CarrierCounts / 2) ?
                                              (CarrierW + 1)'(CarrierCounts) : '0);

  always @(posedge clk_i) begin
    if (!init_q && !first_q) begin
      l_lengths : assert (last_q >= LastMin && last_q <= LastMax && decide_q == last_q - 3);
      l_steady : assert (!steady_since_start_q ||
                         (!tracking && position_q <= last_q &&
                          (phase_start_o || since_start_q == span_t'(position_q)) &&
                          (phase_start_o || !rose_since_start_q || pwm_o || !pwm_oe_o || position_q >= on_count_q) &&
                          (position_q < decide_q + 3 ||
                           (last_next_q == last_from_offsets && decide_next_q == last_next_q - 3))));
      l_aligned : assert (tracking || (position_q <= last_q &&
                          count_t'(carrier_i) + count_t'(last_q) + count_t'(1) - count_t'(position_q) == end_offset_q));
      l_joined : assert (!(steady_since_start_q && joined_q) || phase_start_o ||
                         expected_start_q == end_offset_q);
    end
  end

  always @(posedge clk_i) begin
    if (!init_q) begin
      p_start_at_offset : assert (!(phase_start_o && steady_since_start_q && joined_q) ||
                                  carrier_i == expected_start_q);
      p_no_doubled_cycle : assert (!(phase_start_o && steady_since_start_q &&
                                     (since_start_q < span_t'(CycleMin) ||
                                      since_start_q > span_t'(CycleMax))));
      p_no_skipped_cycle : assert (!(steady_since_start_q && since_start_q > span_t'(CycleMax)));
      p_one_pulse_per_cycle : assert (!(rise && linear_q && steady_since_start_q && rose_since_start_q));
    end
  end
`endif
`else
  `BVR_ASSERT(p_min_on_time, fall && high_clean_q && !release_cut_q |-> high_run_q >= ton_min_q)
  `BVR_ASSERT(p_min_off_time, rise && $past(linear) && low_counted_q |-> low_run_q >= toff_min_q)
  `BVR_ASSERT(p_no_rise_in_fault, $past(fault_i) |-> !$rose(pwm_o))
  `BVR_ASSERT(p_fall_in_fault,
              fault_i && pwm_o && high_run >= ton_min_i |=> !pwm_o)
  `BVR_ASSERT(p_start_at_offset, phase_start_o && steady_since_start_q && joined_q
              |-> carrier_i == expected_start_q)
  `BVR_ASSERT(p_no_doubled_cycle, phase_start_o && steady_since_start_q
              |-> since_start_q inside {[span_t'(CycleMin) : span_t'(CycleMax)]})
  `BVR_ASSERT(p_no_skipped_cycle, steady_since_start_q |-> since_start_q <= span_t'(CycleMax))
  `BVR_ASSERT(p_one_pulse_per_cycle,
              rise && $past(linear) && steady_since_start_q |-> !rose_since_start_q)
`endif

endmodule

bind bvr_dpwm_channel bvr_dpwm_channel_props u_formal_props (.*);
