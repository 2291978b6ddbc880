// Fast-response sequencer. Confirmed steps and releases from the detector
// move the mode from LINEAR to STEP or RELEASE, each mode ends on the
// derivative's return or its time limit, and a lockout of the opposite mode
// follows. A STEP is sized from the deficit estimate in a short multiply
// pipeline beside the mode logic and re-sized on every sample. When a STEP
// ends by its size while later samples still show a growing deficit, a
// follow-on STEP starts at once, sized against the same reference.
module bvr_fast_seq
  import bvr_pkg::*;
(
    input  logic           clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertions also read the reset, in disable iff
    input  logic           rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  fast_cfg_t      cfg_i,
    input  logic           armed_i,
    input  phase_count_t   populated_i,
    input  logic           sample_valid_i,
    input  detect_sample_t sample_i,
    output fast_mode_e     mode_o,
    output logic           hold_o,
    output logic           set_all_o,
    output logic           freeze_o,
    output fast_status_t   status_o
);

  `include "bvr_assert.svh"

  // Widths
  localparam int unsigned ElapsedW = LongClocksW;
  localparam int unsigned JumpW = DetectSumW + 1;
  localparam int unsigned GainFracW = 6;
  localparam int unsigned ScaledGainW = GainW + SlewScaleW - SlewScaleFracW;
  localparam int unsigned GainProductW = GainW + SlewScaleW;
  localparam int unsigned JumpProductW = JumpW + ScaledGainW + 1;
  localparam int unsigned SlopeProductW = DetectSlopeW + ScaledGainW + 1;
  localparam int unsigned SizeSumW = JumpProductW + 1;
  localparam int unsigned SizeW = SizeSumW - GainFracW;

  typedef logic [ElapsedW-1:0] elapsed_t;
  typedef logic [ElapsedW:0] elapsed_next_t;
  typedef logic signed [JumpW-1:0] jump_t;
  typedef logic signed [JumpProductW-1:0] jump_product_t;
  typedef logic signed [SlopeProductW-1:0] slope_product_t;
  typedef logic signed [SizeSumW-1:0] size_sum_t;
  typedef logic signed [SizeW-1:0] size_t;
  typedef logic [ScaledGainW-1:0] scaled_gain_t;
  typedef logic [GainProductW-1:0] gain_product_t;
  typedef logic [ScaledGainW:0] follow_floor_t;

  typedef enum logic {
    LOCK_STEP    = 1'b0,
    LOCK_RELEASE = 1'b1
  } lock_kind_e;

  localparam elapsed_t ElapsedMax = '1;
  localparam event_count_t CountMax = '1;
  localparam size_sum_t SizeRound = size_sum_t'(1 << (GainFracW - 1));

  // Mode state
  fast_mode_e mode_q, mode_d;
  elapsed_t elapsed_q, elapsed_d;
  elapsed_next_t elapsed_next;
  lock_kind_e lock_kind_q, lock_kind_d;
  long_clocks_t lock_count_q, lock_count_d;
  logic block_q, block_d;
  logic deferred_q, deferred_d;
  logic step_wanted;
  logic relock_wanted;
  logic active;
  logic lock_active;
  logic step_locked;
  logic release_locked;
  logic enter_step;
  logic enter_release;
  logic exit_step;
  logic exit_release;
  logic size_known;
  logic exit_sized;

  // Follow-on state
  logic follow_q, follow_d;
  elapsed_t served_q, served_d;
  logic probe;
  logic follow_ready;
  logic enter_follow;
  sum_t probe_sum_q, probe_sum_d;

  // Sizing pipeline
  sum_t ref_sum_q, ref_sum_d;
  slope_t ref_slope_q, ref_slope_d;
  logic resize;
  jump_t jump;
  logic s1_valid_q;
  logic s1_entry_q;
  jump_t s1_jump_q;
  slope_t s1_slope_q;
  slew_scale_t scale;
  gain_product_t step_gain_product;
  gain_product_t slope_gain_product;
  scaled_gain_t s1_step_gain_q;
  scaled_gain_t s1_slope_gain_q;
  short_clocks_t s1_min_q;
  short_clocks_t s1_max_q;
  logic s2_valid_q;
  logic s2_entry_q;
  jump_product_t s2_jump_product_q;
  slope_product_t s2_slope_product_q;
  short_clocks_t s2_min_q;
  short_clocks_t s2_max_q;
  logic s3_valid_q;
  logic s3_entry_q;
  size_t s3_size_q;
  short_clocks_t s3_min_q;
  short_clocks_t s3_max_q;
  gain_product_t margin_product;
  logic s1_probe_q;
  scaled_gain_t s1_margin_q;
  logic s2_probe_q;
  follow_floor_t s2_floor_q;
  logic s3_probe_q;
  follow_floor_t s3_floor_q;
  size_sum_t size_sum;
  size_t size_floor;
  short_clocks_t length_q, length_d;
  logic length_valid_q, length_valid_d;
  logic length_late_q, length_late_d;

  // Event counts
  event_count_t step_count_q, step_count_d;
  event_count_t release_count_q, release_count_d;

  // Mode decision
  always_comb begin
    active = armed_i && cfg_i.enable;
    lock_active = lock_count_q != '0;
    step_locked = lock_active && lock_kind_q == LOCK_STEP;
    release_locked = lock_active && lock_kind_q == LOCK_RELEASE;
    elapsed_next = elapsed_next_t'(elapsed_q) + elapsed_next_t'(1);
    size_known = length_valid_q && elapsed_next >= elapsed_next_t'(length_q);
    follow_ready = follow_q && s3_valid_q && s3_probe_q && s3_size_q > size_t'({1'b0, s3_floor_q});
    step_wanted = sample_i.step_event || (deferred_q && !sample_i.step_return);
    relock_wanted = sample_i.relock && !sample_i.step_return;

    enter_step = 1'b0;
    enter_follow = 1'b0;
    enter_release = 1'b0;
    exit_step = 1'b0;
    exit_sized = 1'b0;
    exit_release = 1'b0;
    unique case (mode_q)
      MODE_LINEAR: begin
        if (follow_ready) begin
          enter_step   = 1'b1;
          enter_follow = 1'b1;
        end else if (sample_valid_i && !block_q &&
            ((step_wanted && !lock_active) || (relock_wanted && lock_active))) begin
          enter_step = 1'b1;
        end else if (sample_valid_i && sample_i.release_event && !release_locked) begin
          enter_release = 1'b1;
        end
      end
      MODE_STEP: begin
        exit_sized = !(sample_valid_i && sample_i.step_return) && size_known;
        exit_step = (sample_valid_i && sample_i.step_return) || size_known
            || elapsed_next >= elapsed_next_t'(cfg_i.step_max_clocks);
      end
      MODE_RELEASE: begin
        if (sample_valid_i && relock_wanted && !block_q) begin
          enter_step = 1'b1;
        end else begin
          exit_release = (sample_valid_i && sample_i.release_return)
              || elapsed_next >= elapsed_next_t'(cfg_i.release_max_clocks);
        end
      end
      default: ;
    endcase
  end

  always_comb begin
    mode_d = mode_q;
    elapsed_d = elapsed_q;
    lock_kind_d = lock_kind_q;
    lock_count_d = lock_count_q;
    block_d = block_q;
    deferred_d = deferred_q;
    ref_sum_d = ref_sum_q;
    ref_slope_d = ref_slope_q;
    follow_d = follow_q;
    served_d = served_q;
    probe_sum_d = probe_sum_q;

    if (!active) begin
      mode_d = MODE_LINEAR;
      elapsed_d = '0;
      lock_count_d = '0;
      block_d = 1'b0;
    end else if (enter_step || enter_release) begin
      mode_d = enter_step ? MODE_STEP : MODE_RELEASE;
      elapsed_d = '0;
      lock_count_d = '0;
    end else if (exit_step || exit_release) begin
      mode_d = MODE_LINEAR;
      elapsed_d = '0;
      lock_kind_d = exit_step ? LOCK_RELEASE : LOCK_STEP;
      lock_count_d = cfg_i.lockout_clocks;
    end else if (mode_q != MODE_LINEAR) begin
      if (elapsed_q != ElapsedMax) begin
        elapsed_d = elapsed_q + elapsed_t'(1);
      end
    end else if (lock_active) begin
      lock_count_d = lock_count_q - long_clocks_t'(1);
    end

    // The reference is clamped at the setpoint, because a past below it would count the surplus
    // already in the output as deficit. The entering sample still sizes from its own past.
    if (active && enter_step) begin
      block_d = 1'b1;
      if (!enter_follow) begin
        ref_sum_d   = sample_i.past < 0 ? '0 : sample_i.past;
        ref_slope_d = sample_i.slope;
      end
    end else if (active && sample_valid_i && sample_i.step_return) begin
      block_d = 1'b0;
    end

    // A step confirmed in the STEP lockout, or on the sample that ends a RELEASE, waits for the
    // lockout to end, because its run raises no second event
    if (!active || enter_step || enter_release || (sample_valid_i && sample_i.step_return)) begin
      deferred_d = 1'b0;
    end else if (sample_valid_i && sample_i.step_event && !block_q
        && ((mode_q == MODE_LINEAR && step_locked) || exit_release)) begin
      deferred_d = 1'b1;
    end

    // Follow-on after a sized exit
    if (!active || enter_step || enter_release || (sample_valid_i && sample_i.step_return)) begin
      follow_d = 1'b0;
    end else if (exit_sized && length_late_q) begin
      follow_d = 1'b1;
      served_d = elapsed_t'(elapsed_next);
    end
    if (probe) begin
      probe_sum_d = sample_i.sum;
    end
  end

  // Sizing. A sample sizes the STEP that it enters or keeps going. The gains are scaled by
  // 8 / N in the decision clock, which is the only multiply of that stage.
  assign scale = slew_scale(populated_i);
  assign step_gain_product = gain_product_t'(cfg_i.step_gain) * gain_product_t'(scale);
  assign slope_gain_product = gain_product_t'(cfg_i.slope_gain) * gain_product_t'(scale);
  assign margin_product = gain_product_t'(cfg_i.follow_margin) * gain_product_t'(scale);

  assign probe = active && mode_q == MODE_LINEAR && follow_q && !enter_step && !enter_release
      && sample_valid_i && sample_i.relock && !sample_i.step_return;
  assign resize = active && (enter_step || probe
      || (mode_q == MODE_STEP && sample_valid_i && !exit_step));
  always_comb begin
    if (enter_follow) begin
      jump = jump_t'(probe_sum_q) - jump_t'(ref_sum_q);
    end else if (enter_step) begin
      jump = jump_t'(sample_i.sum) - jump_t'(sample_i.past);
    end else begin
      jump = jump_t'(sample_i.sum) - jump_t'(ref_sum_q);
    end
  end

  assign size_sum = size_sum_t'(s2_jump_product_q) + size_sum_t'(s2_slope_product_q) + SizeRound;

  // Lower bound first, so a minimum above the maximum gives the maximum. The entering sample
  // only sees part of a ramp, so a positive deficit from it cannot end the STEP, and the STEP
  // waits for the size of the next sample.
  always_comb begin
    size_floor = s3_size_q <= size_t'({1'b0, s3_min_q}) ? size_t'({1'b0, s3_min_q}) : s3_size_q;
    length_d = length_q;
    length_valid_d = length_valid_q;
    length_late_d = length_late_q;
    if (s3_valid_q && !s3_probe_q) begin
      length_late_d = !s3_entry_q;
      length_valid_d = !s3_entry_q || s3_size_q <= size_t'({1'b0, s3_min_q});
      length_d = size_floor >= size_t'({1'b0, s3_max_q}) ? s3_max_q : short_clocks_t'(size_floor);
    end
    if (active && enter_step) begin
      length_valid_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q         <= 1'b0;
      s1_entry_q         <= 1'b0;
      s1_probe_q         <= 1'b0;
      s1_margin_q        <= '0;
      s2_probe_q         <= 1'b0;
      s2_floor_q         <= '0;
      s3_probe_q         <= 1'b0;
      s3_floor_q         <= '0;
      s1_jump_q          <= '0;
      s1_slope_q         <= '0;
      s1_step_gain_q     <= '0;
      s1_slope_gain_q    <= '0;
      s1_min_q           <= '0;
      s1_max_q           <= '0;
      s2_valid_q         <= 1'b0;
      s2_entry_q         <= 1'b0;
      s2_jump_product_q  <= '0;
      s2_slope_product_q <= '0;
      s2_min_q           <= '0;
      s2_max_q           <= '0;
      s3_valid_q         <= 1'b0;
      s3_entry_q         <= 1'b0;
      s3_size_q          <= '0;
      s3_min_q           <= '0;
      s3_max_q           <= '0;
    end else begin
      s1_valid_q <= resize;
      if (resize) begin
        s1_entry_q      <= enter_step && !enter_follow;
        s1_jump_q       <= jump;
        s1_probe_q      <= probe;
        s1_margin_q     <= scaled_gain_t'(margin_product >> SlewScaleFracW);
        s1_slope_q      <= enter_step && !enter_follow ? sample_i.slope : ref_slope_q;
        s1_step_gain_q  <= scaled_gain_t'(step_gain_product >> SlewScaleFracW);
        s1_slope_gain_q <= scaled_gain_t'(slope_gain_product >> SlewScaleFracW);
        s1_min_q        <= cfg_i.step_min_clocks;
        s1_max_q        <= cfg_i.step_max_clocks;
      end
      s2_valid_q <= s1_valid_q;
      if (s1_valid_q) begin
        s2_jump_product_q <= jump_product_t'(s1_jump_q) * jump_product_t'({1'b0, s1_step_gain_q});
        s2_slope_product_q <= slope_product_t'(s1_slope_q)
            * slope_product_t'({1'b0, s1_slope_gain_q});
        s2_entry_q <= s1_entry_q;
        s2_probe_q <= s1_probe_q;
        s2_floor_q <= follow_floor_t'(served_q) + follow_floor_t'(s1_margin_q);
        s2_min_q <= s1_min_q;
        s2_max_q <= s1_max_q;
      end
      s3_valid_q <= s2_valid_q;
      if (s2_valid_q) begin
        s3_entry_q <= s2_entry_q;
        s3_probe_q <= s2_probe_q;
        s3_floor_q <= s2_floor_q;
        s3_size_q  <= size_t'(size_sum >>> GainFracW);
        s3_min_q   <= s2_min_q;
        s3_max_q   <= s2_max_q;
      end
    end
  end

  // Event counts, saturating
  always_comb begin
    step_count_d = step_count_q;
    release_count_d = release_count_q;
    if (sample_valid_i && sample_i.step_event && step_count_q != CountMax) begin
      step_count_d = step_count_q + event_count_t'(1);
    end
    if (sample_valid_i && sample_i.release_event && release_count_q != CountMax) begin
      release_count_d = release_count_q + event_count_t'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mode_q          <= MODE_LINEAR;
      elapsed_q       <= '0;
      lock_kind_q     <= LOCK_STEP;
      lock_count_q    <= '0;
      block_q         <= 1'b0;
      deferred_q      <= 1'b0;
      ref_sum_q       <= '0;
      ref_slope_q     <= '0;
      length_q        <= '0;
      length_valid_q  <= 1'b0;
      length_late_q   <= 1'b0;
      follow_q        <= 1'b0;
      served_q        <= '0;
      probe_sum_q     <= '0;
      step_count_q    <= '0;
      release_count_q <= '0;
    end else begin
      mode_q          <= mode_d;
      elapsed_q       <= elapsed_d;
      lock_kind_q     <= lock_kind_d;
      lock_count_q    <= lock_count_d;
      block_q         <= block_d;
      deferred_q      <= deferred_d;
      ref_sum_q       <= ref_sum_d;
      ref_slope_q     <= ref_slope_d;
      length_q        <= length_d;
      length_valid_q  <= length_valid_d;
      length_late_q   <= length_late_d;
      follow_q        <= follow_d;
      served_q        <= served_d;
      probe_sum_q     <= probe_sum_d;
      step_count_q    <= step_count_d;
      release_count_q <= release_count_d;
    end
  end

  assign mode_o = mode_q;
  assign hold_o = mode_q != MODE_LINEAR;
  assign set_all_o = mode_q == MODE_STEP;
  assign freeze_o = mode_q != MODE_LINEAR || lock_count_q != '0;
  assign status_o = '{
          mode: mode_q,
          lockout: lock_count_q != '0,
          step_count: step_count_q,
          release_count: release_count_q
      };

  // Exact sizing sum, to show that it never wraps
`ifndef SYNTHESIS
  longint size_sum_exact;
  assign size_sum_exact = longint'(s2_jump_product_q) + longint'(s2_slope_product_q)
      + longint'(SizeRound);
`endif

  // Checks
  `BVR_ASSERT(a_disarmed_linear, !(armed_i && cfg_i.enable) |=> mode_o == MODE_LINEAR)
  `BVR_ASSERT(a_lockout_in_linear, lock_count_q != '0 |-> mode_o == MODE_LINEAR)
  `BVR_ASSERT(a_no_direct_release, mode_o == MODE_STEP |=> mode_o != MODE_RELEASE)
  `BVR_ASSERT(a_hold_with_mode, hold_o == (mode_o != MODE_LINEAR))
  `BVR_ASSERT(a_mode_legal, mode_o inside {MODE_LINEAR, MODE_STEP, MODE_RELEASE})
  `BVR_ASSERT(a_one_change, !(enter_step && enter_release))
  `BVR_ASSERT(a_elapsed_no_wrap, elapsed_d != '0 |-> elapsed_d >= elapsed_q)
  `BVR_ASSERT(a_lockout_no_wrap, lock_count_d > lock_count_q |-> exit_step || exit_release)
  `BVR_ASSERT(a_counts_saturate,
              step_count_d >= step_count_q && release_count_d >= release_count_q)
  `BVR_ASSERT(a_size_sum_exact, s2_valid_q |-> longint'(size_sum) == size_sum_exact)
  `BVR_ASSERT(a_follow_with_block, follow_q |-> block_q && mode_q == MODE_LINEAR)
  `BVR_ASSERT(a_deferred_unblocked, deferred_q |-> !block_q && mode_q == MODE_LINEAR)
  `BVR_ASSERT(a_follow_from_linear, enter_follow |-> mode_q == MODE_LINEAR)
  `BVR_ASSERT(a_probe_from_linear, s1_valid_q && s1_probe_q |-> $past(mode_q) == MODE_LINEAR)
  `BVR_ASSERT(a_probe_leaves_length, s3_valid_q && s3_probe_q |=> length_q == $past(length_q))
  `BVR_ASSERT_KNOWN(a_outputs_known, {mode_o, hold_o, set_all_o, freeze_o, status_o})

endmodule
