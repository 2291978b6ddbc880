// Reference generator. Every reference change goes through one slew limiter
// on r, which carries 16 fraction bits and moves toward its goal by the
// rate of the current command without passing it. The target (VID minus the
// applied AVP offset) is registered a stage ahead of the limiter, and
// vref_o and the status come from an output register behind it. A higher VID
// marks the clock in which the target changes, and vid_rise_o then stays high
// while r climbs toward the target under REF_TRACK or REF_SOFT_START.
module bvr_ref_gen
  import bvr_pkg::*;
(
    input  logic        clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertions also read the reset, in disable iff
    input  logic        rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  ref_cfg_t    cfg_i,
    input  ref_cmd_e    cmd_i,
    input  avp_t        avp_offset_i,
    output vref_t       vref_o,
    output ref_status_t status_o,
    output logic        vid_rise_o
);

  `include "bvr_assert.svh"

  localparam int unsigned RefFracW = RateW;
  localparam int unsigned RefW = VrefW + RefFracW;

  typedef logic [RefW-1:0] ref_t;
  typedef logic signed [RefW+1:0] ref_step_t;
  typedef logic signed [AvpW:0] avp_diff_t;
  typedef logic signed [VrefW:0] vref_diff_t;

  localparam vref_t VidMin = vref_t'(960);
  localparam vref_t VidMax = vref_t'(1920);

  // VID range check and AVP hysteresis
  vref_t vid_q, vid_d;
  logic vid_range_error_q, vid_range_error_d;
  avp_t avp_q, avp_d;
  avp_diff_t avp_diff;
  avp_t avp_distance;

  // Target, floored at zero
  vref_t target_q, target_d;
  vref_diff_t target_diff;

  // Slew limiter
  ref_t r_q, r_d;
  ref_cmd_e cmd_q;
  logic moving_q, moving_d;
  ref_t goal;
  rate_t rate;
  logic slewing;
  logic move_up;
  logic move_down;
  logic clear;
  ref_t step_up;
  ref_t step_down;
  ref_step_t overshoot_up;
  ref_step_t overshoot_down;
  logic reach_up;
  logic reach_down;

  // VID rise
  logic vid_up_q, vid_up_d;
  logic rise_mark_q;
  logic vid_rise_q, vid_rise_d;
  logic below_target;

  // Output register
  vref_t vref_q;
  vref_t status_target_q;
  logic at_target_q, at_target_d;
  logic status_moving_q;

  // Range check, hysteresis and target
  always_comb begin
    vid_range_error_d = cfg_i.vid < VidMin || cfg_i.vid > VidMax;
    vid_d = vid_range_error_d ? vid_q : cfg_i.vid;

    avp_diff = avp_diff_t'({1'b0, avp_offset_i}) - avp_diff_t'({1'b0, avp_q});
    avp_distance = avp_diff[AvpW] ? avp_t'(-avp_diff) : avp_t'(avp_diff);
    avp_d = avp_distance > avp_t'(cfg_i.avp_hysteresis) ? avp_offset_i : avp_q;

    target_diff = vref_diff_t'({1'b0, vid_q}) - vref_diff_t'({2'b0, avp_q});
    target_d = target_diff[VrefW] ? '0 : vref_t'(target_diff);
  end

  // Goal and rate of the command
  always_comb begin
    goal = r_q;
    rate = '0;
    slewing = 1'b0;
    unique case (cmd_i)
      REF_SOFT_START: begin
        goal = {target_q, RefFracW'(0)};
        rate = cfg_i.soft_start_rate;
        slewing = 1'b1;
      end
      REF_TRACK: begin
        goal = {target_q, RefFracW'(0)};
        rate = cfg_i.slew_rate;
        slewing = 1'b1;
      end
      REF_SOFT_STOP: begin
        goal = '0;
        rate = cfg_i.soft_stop_rate;
        slewing = 1'b1;
      end
      default: ;
    endcase
  end

  // The reach tests are three-input sums that run beside the step adds
  // instead of comparing the step result, so the path is one carry chain
  // plus the select.
  always_comb begin
    clear = cmd_i == REF_ZERO || (cmd_i == REF_SOFT_START && cmd_q != REF_SOFT_START);
    move_up = slewing && !clear && r_q < goal;
    move_down = slewing && !clear && r_q > goal;

    step_up = r_q + ref_t'(rate);
    step_down = r_q - ref_t'(rate);
    overshoot_up = ref_step_t'({2'b0, r_q}) + ref_step_t'({2'b0, rate}) - ref_step_t'({2'b0, goal});
    overshoot_down = ref_step_t'({2'b0, goal}) + ref_step_t'({2'b0, rate})
        - ref_step_t'({2'b0, r_q});
    reach_up = !overshoot_up[RefW+1];
    reach_down = !overshoot_down[RefW+1];

    r_d = r_q;
    if (clear) begin
      r_d = '0;
    end else if (move_up) begin
      r_d = reach_up ? goal : step_up;
    end else if (move_down) begin
      r_d = reach_down ? goal : step_down;
    end

    // A zero rate leaves r where it is, even away from the goal
    if (clear) begin
      moving_d = r_q != '0;
    end else begin
      moving_d = (move_up || move_down) && rate != '0;
    end
  end

  assign at_target_d = r_q == {target_q, RefFracW'(0)};

  // Higher VID taken, marked in the clock the target changes
  assign vid_up_d = !vid_range_error_d && cfg_i.vid > vid_q;

  // Under REF_TRACK and REF_SOFT_START the goal is the target with a zero
  // fraction, so the integer part of r tells whether r is below it, without
  // the goal select. A rise that starts in soft start carries into ON.
  assign below_target = r_q[RefW-1:RefFracW] < target_q;
  assign vid_rise_d = (cmd_i == REF_TRACK || cmd_i == REF_SOFT_START)
      && (rise_mark_q || vid_rise_q) && below_target;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vid_q             <= BootVid;
      vid_range_error_q <= 1'b0;
      avp_q             <= '0;
      target_q          <= BootVid;
      r_q               <= '0;
      cmd_q             <= REF_ZERO;
      moving_q          <= 1'b0;
      vref_q            <= '0;
      status_target_q   <= BootVid;
      at_target_q       <= 1'b0;
      status_moving_q   <= 1'b0;
      vid_up_q          <= 1'b0;
      rise_mark_q       <= 1'b0;
      vid_rise_q        <= 1'b0;
    end else begin
      vid_q             <= vid_d;
      vid_range_error_q <= vid_range_error_d;
      avp_q             <= avp_d;
      target_q          <= target_d;
      r_q               <= r_d;
      cmd_q             <= cmd_i;
      moving_q          <= moving_d;
      vref_q            <= r_q[RefW-1:RefFracW];
      status_target_q   <= target_q;
      at_target_q       <= at_target_d;
      status_moving_q   <= moving_q;
      vid_up_q          <= vid_up_d;
      rise_mark_q       <= vid_up_q;
      vid_rise_q        <= vid_rise_d;
    end
  end

  assign vref_o = vref_q;
  assign status_o = '{
          vref: vref_q,
          target: status_target_q,
          at_target: at_target_q,
          moving: status_moving_q,
          vid_range_error: vid_range_error_q
      };
  assign vid_rise_o = vid_rise_q;

  `BVR_ASSERT(a_no_overshoot_up, $past(move_up) |-> r_q <= $past(goal))
  `BVR_ASSERT(a_no_overshoot_down, $past(move_down) |-> r_q >= $past(goal))
  `BVR_ASSERT(a_vid_in_range, vid_q >= VidMin && vid_q <= VidMax)
  `BVR_ASSERT(a_vid_rise_climbs,
              vid_rise_o |-> $past((cmd_i == REF_TRACK || cmd_i == REF_SOFT_START) && below_target))
  `BVR_ASSERT_KNOWN(a_cmd_known, cmd_i)
  `BVR_ASSERT_KNOWN(a_vref_known, {vref_o, vid_rise_o})

endmodule
