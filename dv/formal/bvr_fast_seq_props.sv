// Mode, lockout and time-limit properties of the fast-response sequencer, bound into bvr_fast_seq
module bvr_fast_seq_props
  import bvr_pkg::*;
(
    input logic           clk_i,
    input logic           rst_ni,
    input fast_cfg_t      cfg_i,
    input logic           armed_i,
    input logic           sample_valid_i,
    input detect_sample_t sample_i,
    input fast_mode_e     mode_o,
    input logic           hold_o,
    input logic           set_all_o,
    input logic           freeze_o,
    input fast_status_t   status_o,
    // Internal state for the induction lemmas
    input logic [LongClocksW-1:0] elapsed_q,
    input logic [LongClocksW-1:0] lock_count_q,
    input logic                   lock_kind_q,
    input logic                   follow_q
);

  `include "bvr_assert.svh"

  localparam int unsigned AgeW = LongClocksW + 1;

  typedef logic [AgeW-1:0] age_t;

  localparam age_t AgeMax = '1;

  logic active;
  logic active_q;
  fast_mode_e mode_q;
  fast_cfg_t cfg_q;
  logic relock_q;
  logic follow_prev_q;
  age_t mode_age;
  age_t mode_age_q;
  long_clocks_t lock_now;
  long_clocks_t lock_left_q;
  logic lock_after_step;
  logic lock_after_step_q;
  logic lockout;
  logic lockout_q;

  assign active = armed_i && cfg_i.enable;

  // Clocks the present mode has been shown, including this one
  assign mode_age = mode_o == MODE_LINEAR ? '0 : mode_o != mode_q ? age_t'(1) :
      mode_age_q == AgeMax ? AgeMax : mode_age_q + age_t'(1);

  // Lockout model, from the exit decided in the previous clock
  always_comb begin
    lock_now = lock_left_q;
    lock_after_step = lock_after_step_q;
    if (active_q && mode_o == MODE_LINEAR && mode_q != MODE_LINEAR) begin
      lock_now = cfg_q.lockout_clocks;
      lock_after_step = mode_q == MODE_STEP;
    end
    lockout = mode_o == MODE_LINEAR && lock_now != '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      mode_q <= MODE_LINEAR;
      cfg_q <= '0;
      relock_q <= 1'b0;
      follow_prev_q <= 1'b0;
      mode_age_q <= '0;
      lock_left_q <= '0;
      lock_after_step_q <= 1'b0;
      lockout_q <= 1'b0;
    end else begin
      active_q <= active;
      mode_q <= mode_o;
      cfg_q <= cfg_i;
      relock_q <= sample_valid_i && sample_i.relock;
      follow_prev_q <= follow_q;
      mode_age_q <= mode_age;
      lock_left_q <= (!active || !lockout) ? '0 : lock_now - long_clocks_t'(1);
      lock_after_step_q <= lock_after_step;
      lockout_q <= lockout;
    end
  end

`ifdef FORMAL
  logic init_q = 1'b1;
  always_ff @(posedge clk_i) init_q <= 1'b0;
  always_comb assume (rst_ni == !init_q);

  // Induction lemmas
  always @(posedge clk_i) begin
    if (!init_q) begin
      l_elapsed : assert (mode_o == MODE_LINEAR ? elapsed_q == '0 :
                          elapsed_q == '1 ? mode_age > age_t'(elapsed_q) :
                          mode_age == age_t'(elapsed_q) + age_t'(1));
      l_lock_count : assert (lock_count_q == (lockout ? lock_now : '0));
      l_lock_kind : assert (!lockout || lock_kind_q == lock_after_step);
      l_follow : assert (!follow_q || (mode_o == MODE_LINEAR && (!lockout || lock_after_step)));
    end
  end

  always @(posedge clk_i) begin
    if (!init_q) begin
      p_mode_legal : assert (mode_o inside {MODE_LINEAR, MODE_STEP, MODE_RELEASE});
      p_inactive_linear : assert (active_q || mode_o == MODE_LINEAR);
      p_no_step_to_release : assert (!(mode_q == MODE_STEP && mode_o == MODE_RELEASE));
      p_step_max : assert (!(mode_q == MODE_STEP && mode_o == MODE_STEP &&
                             mode_age_q >= age_t'(cfg_q.step_max_clocks)));
      p_release_max : assert (!(mode_q == MODE_RELEASE && mode_o == MODE_RELEASE &&
                                mode_age_q >= age_t'(cfg_q.release_max_clocks)));
      p_release_lockout : assert (!(mode_q == MODE_LINEAR && mode_o == MODE_RELEASE &&
                                    lockout_q && lock_after_step_q));
      p_step_lockout : assert (!(mode_q == MODE_LINEAR && mode_o == MODE_STEP &&
                                 lockout_q && !lock_after_step_q && !relock_q));
      p_release_lockout_step : assert (!(mode_q == MODE_LINEAR && mode_o == MODE_STEP &&
                                         lockout_q && lock_after_step_q && !relock_q &&
                                         !follow_prev_q));
      p_lockout_status : assert (status_o.lockout == lockout && status_o.mode == mode_o);
      p_outputs : assert (hold_o == (mode_o != MODE_LINEAR) && set_all_o == (mode_o == MODE_STEP) &&
                          freeze_o == (hold_o || lockout));
    end
  end
`else
  `BVR_ASSERT(l_elapsed, mode_o == MODE_LINEAR ? elapsed_q == '0 : elapsed_q == '1 ?
              mode_age > age_t'(elapsed_q) : mode_age == age_t'(elapsed_q) + age_t'(1))
  `BVR_ASSERT(l_lock_count, lock_count_q == (lockout ? lock_now : '0))
  `BVR_ASSERT(l_lock_kind, !lockout || lock_kind_q == lock_after_step)
  `BVR_ASSERT(l_follow, follow_q |-> mode_o == MODE_LINEAR && (!lockout || lock_after_step))
  `BVR_ASSERT(p_mode_legal, mode_o inside {MODE_LINEAR, MODE_STEP, MODE_RELEASE})
  `BVR_ASSERT(p_inactive_linear, !active |=> mode_o == MODE_LINEAR)
  `BVR_ASSERT(p_no_step_to_release, mode_o == MODE_STEP |=> mode_o != MODE_RELEASE)
  `BVR_ASSERT(p_step_max,
              mode_o == MODE_STEP && mode_age >= age_t'(cfg_i.step_max_clocks) |=> mode_o != MODE_STEP)
  `BVR_ASSERT(p_release_max, mode_o == MODE_RELEASE && mode_age >= age_t'(cfg_i.release_max_clocks)
              |=> mode_o != MODE_RELEASE)
  `BVR_ASSERT(p_release_lockout, lockout && lock_after_step |=> mode_o != MODE_RELEASE)
  `BVR_ASSERT(p_step_lockout, lockout && !lock_after_step && !(sample_valid_i && sample_i.relock)
              |=> mode_o != MODE_STEP)
  `BVR_ASSERT(p_release_lockout_step, lockout && lock_after_step && !follow_q
              && !(sample_valid_i && sample_i.relock) |=> mode_o != MODE_STEP)
  `BVR_ASSERT(p_lockout_status, status_o.lockout == lockout && status_o.mode == mode_o)
  `BVR_ASSERT(p_outputs, hold_o == (mode_o != MODE_LINEAR) && set_all_o == (mode_o == MODE_STEP)
              && freeze_o == (hold_o || lockout))
`endif

endmodule

bind bvr_fast_seq bvr_fast_seq_props u_formal_props (
    .*,
    .lock_kind_q(logic'(lock_kind_q))
);
