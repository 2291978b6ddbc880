// Phase current band and unplanned overcurrent latches, checked in every top-level test
module tb_top_band
  import bvr_pkg::*;
(
    input logic                      clk_i,
    input logic                      rst_ni,
    input real                       il_i                   [NumPhases],
    input logic                      cycle_start_i,
    input phase_count_t              active_i,
    input logic                      switching_i,
    input seq_state_e                state_i,
    input fast_mode_e                mode_i,
    input logic                      lockout_i,
    input logic                      dropping_i,
    input logic                      fault_i,
    input fault_cause_t              latched_i,
    input real                       load_source_i,
    input real                       load_resistance_i,
    input bit                        force_on_i,
    input bit                        overcurrent_expected_i
);

  localparam real BandWide = 10.0;
  localparam real BandTwo = 14.0;
  localparam real TransientBound = 20.0;
  localparam int StartCycles = 512;
  localparam int FastCycles = 384;
  localparam int LoadCycles = 384;
  localparam int ReportedErrors = 10;

  int unsigned error_count = 0;
  string first_error = "";

  // Cycle counts by how they were judged
  longint unsigned band_cycles = 0;
  longint unsigned transient_cycles = 0;
  longint unsigned fault_cycles = 0;
  longint unsigned dropping_cycles = 0;
  longint unsigned idle_cycles = 0;
  longint unsigned single_cycles = 0;
  longint unsigned other_cycles = 0;
  longint unsigned transient_skipped = 0;

  // Largest deviation from the mean, inside and outside the windows
  real band_worst = 0.0;
  real transient_worst = 0.0;
  int band_worst_count = 0;
  int transient_worst_count = 0;
  realtime band_worst_time = 0;
  realtime transient_worst_time = 0;
  int unsigned overcurrent_latches = 0;

  // Cycles past their limit, by verdict
  int unsigned band_errors = 0;
  int unsigned window_errors = 0;
  int unsigned soft_start_errors = 0;
  int unsigned overcurrent_declared = 0;

  function automatic void flag(input string text);
    error_count++;
    if (first_error == "") first_error = text;
    if (error_count <= ReportedErrors) $display("%t band: %s", $time, text);
  endfunction

  // Present cycle
  real sum[NumPhases];
  int clocks = 0;
  bit open = 1'b0;
  bit on_all = 1'b0;
  bit running_all = 1'b0;
  bit switching_all = 1'b0;
  bit fast_any = 1'b0;
  bit dropping_any = 1'b0;
  bit fault_any = 1'b0;
  int count_end = 0;

  // Windows, as the index of the last cycle that they cover
  longint cycle_index = 0;
  longint settle_until = -1;
  longint rise_until = -1;
  longint fast_until = -1;
  longint load_until = -1;
  bit switching_q = 1'b0;
  bit fast_q = 1'b0;
  int count_q = 0;
  real load_source_q = 0.0;
  real load_resistance_q = 0.0;
  bit force_on_q = 1'b0;
  fault_cause_t latched_q = '0;

  function automatic longint last_window_end();
    longint last;
    last = settle_until;
    if (fast_until > last) last = fast_until;
    if (load_until > last) last = load_until;
    if (rise_until > last) last = rise_until;
    return last;
  endfunction

  function automatic void judge_cycle();
    real average[NumPhases];
    real mean;
    real deviation;
    real limit;
    int worst_phase;
    bit band;
    string currents;
    string verdict;

    if (!open || clocks != CarrierCounts) return;
    if (fault_any) begin
      fault_cycles++;
      return;
    end
    if (dropping_any) begin
      dropping_cycles++;
      return;
    end
    if (!switching_all) begin
      idle_cycles++;
      return;
    end
    if (count_end < 2) begin
      single_cycles++;
      return;
    end
    if (!running_all) begin
      other_cycles++;
      return;
    end

    // After a load change, a rise of N or a fast mode neither limit applies
    if (fast_any || cycle_index <= fast_until || cycle_index <= load_until ||
        cycle_index <= rise_until) begin
      transient_skipped++;
      return;
    end
    band = on_all && cycle_index > settle_until;
    limit = !band ? TransientBound : count_end == 2 ? BandTwo : BandWide;

    mean = 0.0;
    for (int k = 0; k < count_end; k++) begin
      average[k] = sum[k] / real'(clocks);
      mean += average[k];
    end
    mean /= real'(count_end);
    deviation = 0.0;
    worst_phase = 0;
    for (int k = 0; k < count_end; k++) begin
      if ((average[k] > mean ? average[k] - mean : mean - average[k]) > deviation) begin
        deviation = average[k] > mean ? average[k] - mean : mean - average[k];
        worst_phase = k;
      end
    end

    if (band) begin
      band_cycles++;
      if (deviation > band_worst) begin
        band_worst = deviation;
        band_worst_count = count_end;
        band_worst_time = $realtime;
      end
    end else begin
      transient_cycles++;
      if (deviation > transient_worst) begin
        transient_worst = deviation;
        transient_worst_count = count_end;
        transient_worst_time = $realtime;
      end
    end

    if (deviation > limit) begin
      if (band) band_errors++;
      else if (!on_all) soft_start_errors++;
      else window_errors++;
      if (band) verdict = $sformatf("band, %0d cycles after the last window", cycle_index -
                                    last_window_end());
      else if (!on_all) verdict = "soft start";
      else
        verdict = $sformatf("window, %0d cycles after a switch-on or a fall of N",
                            cycle_index - settle_until + StartCycles);
      currents = "";
      for (int k = 0; k < count_end; k++) currents = {currents, $sformatf(" %.2f", average[k])};
      flag($sformatf(
           "phase %0d is %.2f A from the mean of %.2f A at N = %0d (%s, limit %.0f A), cycle averages%s",
           worst_phase,
           deviation,
           mean,
           count_end,
           verdict,
           limit,
           currents
           ));
    end
  endfunction

  function automatic void open_cycle();
    foreach (sum[k]) sum[k] = 0.0;
    clocks = 0;
    open = 1'b1;
    on_all = 1'b1;
    running_all = 1'b1;
    switching_all = 1'b1;
    fast_any = 1'b0;
    dropping_any = 1'b0;
    fault_any = 1'b0;
  endfunction

  // Sampled at mid-clock, as the other top-level checks are
  always @(negedge clk_i) begin
    bit fast_now;
    int count_now;
    fault_cause_t latched_now;

    if (!rst_ni) begin
      open = 1'b0;
      switching_q = 1'b0;
      fast_q = 1'b0;
      latched_q = '0;
    end else begin
      count_now = int'(active_i);
      fast_now = mode_i != MODE_LINEAR || lockout_i === 1'b1;
      latched_now = latched_i;

      if (cycle_start_i === 1'b1) begin
        judge_cycle();
        cycle_index++;
        open_cycle();
      end

      // Windows open in the cycle of the event. A load change counts only
      // while the phases switch, because only then do they take it up.
      if (switching_i === 1'b1 && !switching_q) settle_until = cycle_index + StartCycles;
      if (count_now != count_q) settle_until = cycle_index + StartCycles;
      if (count_now > count_q) rise_until = cycle_index + StartCycles;
      if (fast_q && !fast_now) fast_until = cycle_index + FastCycles;
      if (switching_i === 1'b1 && (load_source_i != load_source_q ||
          load_resistance_i != load_resistance_q || force_on_i != force_on_q))
        load_until = cycle_index + LoadCycles;
      switching_q = switching_i === 1'b1;
      fast_q = fast_now;
      count_q = count_now;
      load_source_q = load_source_i;
      load_resistance_q = load_resistance_i;
      force_on_q = force_on_i;

      if (open) begin
        clocks++;
        foreach (sum[k]) sum[k] += il_i[k];
        count_end = count_now;
        if (state_i != SEQ_ON) on_all = 1'b0;
        if (!(state_i inside {SEQ_SOFT_START, SEQ_ON})) running_all = 1'b0;
        if (switching_i !== 1'b1) switching_all = 1'b0;
        if (fast_now) fast_any = 1'b1;
        if (dropping_i === 1'b1) dropping_any = 1'b1;
        if (fault_i === 1'b1 || latched_now != '0) fault_any = 1'b1;
      end

      // An overcurrent latch is a failure unless the test set out to cause one
      if ((latched_now.oc_phase && !latched_q.oc_phase) ||
          (latched_now.oc_total && !latched_q.oc_total)) begin
        overcurrent_latches++;
        if (overcurrent_expected_i) overcurrent_declared++;
        else
          flag($sformatf(
               "overcurrent latched (%s) in a test that did not set out to cause one",
               latched_now.oc_phase ? "oc_phase" : "oc_total"
               ));
      end
      latched_q = latched_now;
    end
  end

  // End of test
  function automatic void report(output bit ok);
    $display("band: %0d cycles judged in the band, largest deviation %.2f A (N = %0d at %0t)",
             band_cycles, band_worst, band_worst_count, band_worst_time);
    $display(
        "band: %0d cycles judged in windows and soft start (20 A), largest deviation %.2f A (N = %0d at %0t)",
        transient_cycles, transient_worst, transient_worst_count, transient_worst_time);
    $display(
        "band: not judged, %0d cycles with a fault, %0d dropping, %0d not switching, %0d at one phase, %0d in soft stop, %0d after a load change, a rise of N or a fast mode",
        fault_cycles, dropping_cycles, idle_cycles, single_cycles, other_cycles,
        transient_skipped);
    $display("band: %0d overcurrent latches, %0d of them declared by the test, %0d errors",
             overcurrent_latches, overcurrent_declared, error_count);
    $display("band: cycles past their limit, %0d in the band, %0d in windows, %0d in soft start",
             band_errors, window_errors, soft_start_errors);
    if (band_cycles == 0) $display("band: the band never applied in this test");
    if (band_cycles == 0 && transient_cycles == 0)
      $display("band: no cycle was judged in this test");
    ok = error_count == 0;
  endfunction

endmodule
