// Protection unit. Each detector counts consecutive samples beyond its level
// and sets its cause in the fault latch once the count reaches its debounce
// setting. The total current is summed in a three-stage adder tree, so its
// check lands three clocks after the strobe clock. A clear is granted only when
// no latched cause persists, and OV keeps the phases held low until the
// output is back under the OV clear level.
module bvr_protection
  import bvr_pkg::*;
(
    input  logic          clk_i,
    /* verilator lint_off SYNCASYNCNET */  // disable iff of the assertion macros
    input  logic          rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  prot_cfg_t     cfg_i,
    input  logic          raw_valid_i,
    input  err_t          raw_data_i,
    input  phase_mask_t   isense_valid_i,
    input  isense_array_t isense_data_i,
    input  phase_mask_t   phase_driven_i,
    input  logic          ov_arm_i,
    input  logic          uv_arm_i,
    input  logic          adc_lost_i,
    input  logic          clear_req_i,
    input  logic          clear_cmd_i,
    output logic          fault_o,
    output logic          hold_low_o,
    output prot_status_t  status_o
);

  `include "bvr_assert.svh"

  localparam int unsigned NumPairs = NumPhases / 2;
  localparam int unsigned NumQuads = NumPhases / 4;
  localparam int unsigned TotalStages = 3;

  typedef logic [IsenseW:0] pair_sum_t;
  typedef logic [IsenseW+1:0] quad_sum_t;
  typedef logic signed [ErrW:0] wide_err_t;

  // Consecutive count, saturating
  function automatic debounce_t count_next(debounce_t count, logic beyond);
    if (!beyond) return '0;
    if (count == '1) return count;
    return count + 1'b1;
  endfunction

  // A setting of 0 acts as 1
  function automatic logic count_trips(debounce_t count, debounce_t setting);
    debounce_t limit;
    limit = (setting == '0) ? debounce_t'(1) : setting;
    return count >= limit;
  endfunction

  debounce_t [NumPhases-1:0] oc_phase_count_q, oc_phase_count_d;
  debounce_t oc_total_count_q, oc_total_count_d;
  debounce_t ov_count_q, ov_count_d;
  debounce_t uv_count_q, uv_count_d;

  isense_array_t latest_q, latest_d;
  pair_sum_t [NumPairs-1:0] pair_q, pair_d;
  quad_sum_t [NumQuads-1:0] quad_q, quad_d;
  logic [TotalStages-1:0] total_eval_q;
  isense_sum_t total;

  err_t last_err_q;
  fault_cause_t latched_q, latched_d;
  fault_cause_t first_q, first_d;
  phase_mask_t oc_phases_q, oc_phases_d;
  logic fault_q;
  logic hold_low_q, hold_low_d;
  logic clear_refused_q, clear_refused_d;

  wide_err_t neg_err;
  wide_err_t last_neg_err;
  phase_mask_t oc_phase_trip;
  fault_cause_t trip;
  fault_cause_t kept;
  logic ov_persists;
  logic adc_persists;
  logic drive_persists;
  logic persists;
  logic clear_grant;
  logic clear_refuse;

  // Clear decision
  assign last_neg_err = -wide_err_t'(last_err_q);
  assign ov_persists = latched_q.ov && (last_neg_err >= $signed({2'b00, cfg_i.ov_clear_level}));
  assign adc_persists = latched_q.adc_lost && adc_lost_i;
  assign drive_persists = (latched_q.oc_phase || latched_q.oc_total || latched_q.uv) &&
      (phase_driven_i != '0);
  assign persists = ov_persists || adc_persists || drive_persists;

  assign clear_grant = (clear_req_i || clear_cmd_i) && !persists;
  assign clear_refuse = clear_cmd_i && persists;

  // Per-phase overcurrent
  always_comb begin
    for (int k = 0; k < NumPhases; k++) begin
      oc_phase_count_d[k] = clear_grant ? '0 : oc_phase_count_q[k];
      oc_phase_trip[k] = 1'b0;
      if (isense_valid_i[k]) begin
        oc_phase_count_d[k] =
            count_next(oc_phase_count_d[k], isense_data_i[k] > cfg_i.oc_phase_level);
        oc_phase_trip[k] = count_trips(oc_phase_count_d[k], cfg_i.oc_phase_debounce);
      end
    end
  end

  // Total overcurrent adder tree
  always_comb begin
    for (int k = 0; k < NumPhases; k++) begin
      latest_d[k] = latest_q[k];
      if (isense_valid_i[k]) latest_d[k] = isense_data_i[k];
      if (!phase_driven_i[k]) latest_d[k] = '0;
    end
    for (int i = 0; i < NumPairs; i++) begin
      pair_d[i] = pair_sum_t'(latest_q[2*i]) + pair_sum_t'(latest_q[2*i+1]);
    end
    for (int j = 0; j < NumQuads; j++) begin
      quad_d[j] = quad_sum_t'(pair_q[2*j]) + quad_sum_t'(pair_q[2*j+1]);
    end
    total = isense_sum_t'(quad_q[0]) + isense_sum_t'(quad_q[1]);
  end

  always_comb begin
    oc_total_count_d = clear_grant ? '0 : oc_total_count_q;
    if (total_eval_q[TotalStages-1]) begin
      oc_total_count_d = count_next(oc_total_count_d, total > cfg_i.oc_total_level);
    end
  end

  // Over- and undervoltage on raw samples
  assign neg_err = -wide_err_t'(raw_data_i);

  always_comb begin
    ov_count_d = clear_grant ? '0 : ov_count_q;
    uv_count_d = clear_grant ? '0 : uv_count_q;
    if (raw_valid_i) begin
      ov_count_d = count_next(ov_count_d, neg_err > $signed({2'b00, cfg_i.ov_level}));
      uv_count_d = count_next(uv_count_d, raw_data_i > $signed({1'b0, cfg_i.uv_level}));
    end
    if (!ov_arm_i) ov_count_d = '0;
    if (!uv_arm_i) uv_count_d = '0;
  end

  // Causes of this clock
  always_comb begin
    trip = '0;
    trip.oc_phase = |oc_phase_trip;
    trip.oc_total = total_eval_q[TotalStages-1] &&
        count_trips(oc_total_count_d, cfg_i.oc_total_debounce);
    trip.ov = raw_valid_i && ov_arm_i && count_trips(ov_count_d, cfg_i.ov_debounce);
    trip.uv = raw_valid_i && uv_arm_i && count_trips(uv_count_d, cfg_i.uv_debounce);
    trip.adc_lost = adc_lost_i;
  end

  // Fault latch
  always_comb begin
    kept = clear_grant ? '0 : latched_q;
    latched_d = kept | trip;
    first_d = clear_grant ? '0 : first_q;
    if (kept == '0) first_d = trip;
    oc_phases_d = (clear_grant ? '0 : oc_phases_q) | oc_phase_trip;

    hold_low_d  = hold_low_q;
    if (trip.ov && !kept.ov) begin
      hold_low_d = 1'b1;
    end else if (clear_grant) begin
      hold_low_d = 1'b0;
    end else if (raw_valid_i && (neg_err < $signed({2'b00, cfg_i.ov_clear_level}))) begin
      hold_low_d = 1'b0;
    end

    clear_refused_d = clear_refused_q;
    if (clear_grant) clear_refused_d = 1'b0;
    else if (clear_refuse) clear_refused_d = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      oc_phase_count_q <= '0;
      oc_total_count_q <= '0;
      ov_count_q <= '0;
      uv_count_q <= '0;
      latest_q <= '0;
      pair_q <= '0;
      quad_q <= '0;
      total_eval_q <= '0;
      last_err_q <= '0;
      latched_q <= '0;
      first_q <= '0;
      oc_phases_q <= '0;
      fault_q <= 1'b0;
      hold_low_q <= 1'b0;
      clear_refused_q <= 1'b0;
    end else begin
      oc_phase_count_q <= oc_phase_count_d;
      oc_total_count_q <= oc_total_count_d;
      ov_count_q <= ov_count_d;
      uv_count_q <= uv_count_d;
      latest_q <= latest_d;
      pair_q <= pair_d;
      quad_q <= quad_d;
      total_eval_q <= {total_eval_q[TotalStages-2:0], isense_valid_i != '0};
      if (raw_valid_i) last_err_q <= raw_data_i;
      latched_q <= latched_d;
      first_q <= first_d;
      oc_phases_q <= oc_phases_d;
      fault_q <= latched_d != '0;
      hold_low_q <= hold_low_d;
      clear_refused_q <= clear_refused_d;
    end
  end

  assign fault_o = fault_q;
  assign hold_low_o = hold_low_q;
  assign status_o = '{
          latched: latched_q,
          first: first_q,
          oc_phases: oc_phases_q,
          clear_refused: clear_refused_q
      };

  // Assertions
  `BVR_ASSERT(a_fault_is_latch, fault_q == (latched_q != '0))
  `BVR_ASSERT(a_fall_needs_grant, $fell(fault_q) |-> $past(clear_grant))
  `BVR_ASSERT(a_cause_kept_until_grant, ((~latched_q & $past(latched_q)) != '0) |-> $past
                                        (clear_grant))
  `BVR_ASSERT(a_first_kept_until_grant, ((~first_q & $past(first_q)) != '0) |-> $past(clear_grant))
  `BVR_ASSERT(a_phases_kept_until_grant, ((~oc_phases_q & $past(oc_phases_q)) != '0) |-> $past
                                         (clear_grant))
  `BVR_ASSERT(a_grant_when_clear, clear_grant |-> !persists)
  `BVR_ASSERT(a_hold_low_needs_ov, hold_low_q |-> latched_q.ov)
  `BVR_ASSERT(a_first_is_latched, (first_q & ~latched_q) == '0)
  `BVR_ASSERT(a_first_when_fault, fault_q |-> (first_q != '0))
  `BVR_ASSERT(a_oc_phases_latched, (oc_phases_q != '0) |-> latched_q.oc_phase)
  `BVR_ASSERT_KNOWN(a_outputs_known, {fault_o, hold_low_o, status_o})

endmodule
