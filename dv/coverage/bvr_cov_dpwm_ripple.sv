// Cover points of the DPWM ripple canceller and pair average
module bvr_cov_dpwm_ripple
  import bvr_pkg::*;
#(
    parameter int unsigned RoundedW   = 14,
    parameter int unsigned CorrectedW = DutyW + 2,
    parameter int unsigned PairSumW   = DutyW + 1
) (
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic                         duty_valid_i,
    input fast_mode_e                   mode_i,
    input logic                         switching_i,
    input phase_count_t                 active_count_i,
    // Internal to the canceller
    input logic                         engaged,
    input logic                         count_steady,
    input logic                         seeded_q,
    input logic                         seeded_now,
    input logic                         in_slot,
    input logic                         reseed,
    input logic signed [  RoundedW-1:0] rounded,
    input logic signed [  RoundedW-1:0] clamped,
    input logic signed [CorrectedW-1:0] difference,
    // Internal to the pair average
    input logic                         pair_engaged,
    input logic                         pair,
    input logic                         paired_q,
    input logic        [  PairSumW-1:0] pair_sum
);

  localparam logic signed [CorrectedW-1:0] DutyMax = CorrectedW'((1 << DutyW) - 1);

  // What a strobe does
  c_bypass : cover property (@(posedge clk_i) disable iff (!rst_ni)
    duty_valid_i && !engaged && switching_i);
  c_reseed_on_engagement : cover property (@(posedge clk_i) disable iff (!rst_ni)
    reseed && !seeded_q);
  c_reseed_on_count_change : cover property (@(posedge clk_i) disable iff (!rst_ni)
    reseed && seeded_q && !count_steady);
  c_in_slot : cover property (@(posedge clk_i) disable iff (!rst_ni)
    duty_valid_i && seeded_now && in_slot && mode_i == MODE_LINEAR);
  c_out_of_slot : cover property (@(posedge clk_i) disable iff (!rst_ni)
    duty_valid_i && seeded_now && !in_slot);
  c_freeze_step : cover property (@(posedge clk_i) disable iff (!rst_ni)
    duty_valid_i && seeded_now && mode_i == MODE_STEP);
  c_freeze_release : cover property (@(posedge clk_i) disable iff (!rst_ni)
    duty_valid_i && seeded_now && mode_i == MODE_RELEASE);

  // Correction clamp and u' saturation
  c_correction_clamp_low : cover property (@(posedge clk_i) disable iff (!rst_ni)
    rounded < clamped);
  c_correction_clamp_high : cover property (@(posedge clk_i) disable iff (!rst_ni)
    rounded > clamped);
  c_corrected_saturate_low : cover property (@(posedge clk_i) disable iff (!rst_ni)
    duty_valid_i && seeded_now && in_slot && difference < 0);
  c_corrected_saturate_high : cover property (@(posedge clk_i) disable iff (!rst_ni)
    duty_valid_i && seeded_now && in_slot && difference > DutyMax);

  // Pair average at four phases
  c_pair_average : cover property (@(posedge clk_i) disable iff (!rst_ni)
    duty_valid_i && pair);
  c_pair_round_up : cover property (@(posedge clk_i) disable iff (!rst_ni)
    duty_valid_i && pair && !pair_sum[0]);
  c_pair_first : cover property (@(posedge clk_i) disable iff (!rst_ni)
    duty_valid_i && pair_engaged && !paired_q);
  c_pair_count_change : cover property (@(posedge clk_i) disable iff (!rst_ni)
    duty_valid_i && pair_engaged && !count_steady);
  c_pair_fast_mode : cover property (@(posedge clk_i) disable iff (!rst_ni)
    duty_valid_i && switching_i && active_count_i == phase_count_t'(4) &&
    mode_i != MODE_LINEAR);
  c_pair_stopped : cover property (@(posedge clk_i) disable iff (!rst_ni)
    duty_valid_i && !switching_i && active_count_i == phase_count_t'(4));
  c_pair_floor : cover property (@(posedge clk_i) disable iff (!rst_ni)
    duty_valid_i && pair && pair_sum[PairSumW-1:1] == '0);
  c_pair_ceiling : cover property (@(posedge clk_i) disable iff (!rst_ni)
    duty_valid_i && pair && pair_sum[PairSumW-1:1] == '1);

endmodule

bind bvr_dpwm_ripple bvr_cov_dpwm_ripple #(
    .RoundedW  (RoundedW),
    .CorrectedW(CorrectedW),
    .PairSumW  (PairSumW)
) u_cov_dpwm_ripple (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .duty_valid_i  (duty_valid_i),
    .mode_i        (mode_i),
    .switching_i   (switching_i),
    .active_count_i(active_count_i),
    .engaged       (engaged),
    .count_steady  (count_steady),
    .seeded_q      (seeded_q),
    .seeded_now    (seeded_now),
    .in_slot       (in_slot),
    .reseed        (reseed),
    .rounded       (rounded),
    .clamped       (clamped),
    .difference    (difference),
    .pair_engaged  (pair_engaged),
    .pair          (pair),
    .paired_q      (paired_q),
    .pair_sum      (pair_sum)
);
