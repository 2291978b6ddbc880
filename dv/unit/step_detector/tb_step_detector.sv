// Unit testbench of the load-step detector
`timescale 1ps / 1ps

// Left out of line coverage, which is reported for the RTL only
// verilator coverage_off
module tb_step_detector;
  import bvr_pkg::*;
  import bvr_ref_model_pkg::*;

  localparam bit StopAtFirstFailure = 1'b0;
  localparam int unsigned HalfPeriod = 1302;
  localparam int Spacing = 16;
  localparam int ErrMin = -256;
  localparam int ErrMax = 255;

  // Slews in reference LSB per sample (20 and 50 mV/us at 24 MS/s)
  localparam real SlewDefault = 20.0e-3 / 0.625e-3 / 24.0;
  localparam real SlewMax = 50.0e-3 / 0.625e-3 / 24.0;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  detect_cfg_t cfg;
  logic raw_valid = 1'b0;
  err_t raw_data = '0;
  vref_t vref = '0;
  logic armed = 1'b1;
  logic d_valid;
  detect_t d;
  logic sample_valid;
  detect_sample_t sample;
  detect_status_t status;

  always #(HalfPeriod) clk = ~clk;

  bvr_step_detector dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .cfg_i         (cfg),
      .raw_valid_i   (raw_valid),
      .raw_data_i    (raw_data),
      .vref_i        (vref),
      .armed_i       (armed),
      .d_valid_o     (d_valid),
      .d_o           (d),
      .sample_valid_o(sample_valid),
      .sample_o      (sample),
      .status_o      (status)
  );

  `include "bvr_tb_report.svh"

  detector_model model;

  // What the model produced, for the directed checks
  detect_result_t seen_results[$];
  longint compared_clocks = 0;
  longint compared_samples = 0;
  longint step_events = 0;
  longint release_events = 0;
  bit dump_enable = 1'b0;
  int dump_file = 0;
  longint dump_index = 0;
  longint reset_clock = 0;
  bit settings_logged = 1'b0;
  string logged_settings;
  int dump_code[$];
  int dump_vref[$];

  // Model on the rising edge, with the inputs the flops see
  always @(posedge clk) begin
    if (!rst_n) begin
      model.reset();
      reset_clock = 0;
    end else begin
      model.cfg = cfg;
      model.tick(raw_valid, int'(raw_data), int'(vref), armed);
      reset_clock++;
      if (raw_valid) dump_sample();
      if (model.sample_valid) begin
        seen_results.push_back(model.sample);
        if (model.sample.flags.step_event) step_events++;
        if (model.sample.flags.release_event) release_events++;
      end
    end
  end

  // Compare every clock out of reset, half a clock after the edge. A reset
  // asserted on this falling edge is judged from the next one, to avoid a race
  // with the design's own reset process.
  bit reset_at_edge = 1'b1;
  int design_d_min = 0;
  int design_d_max = 0;

  always @(posedge clk) reset_at_edge = !rst_n;

  always @(negedge clk) begin
    if (reset_at_edge && !rst_n) begin
      check(!d_valid && !sample_valid && status == '0 && d == '0,
            "outputs not at their reset values during reset");
    end else if (!reset_at_edge && model != null) begin
      compared_clocks++;
      if (d_valid && int'(d) < design_d_min) design_d_min = int'(d);
      if (d_valid && int'(d) > design_d_max) design_d_max = int'(d);
      compare_clock();
    end
  end

  function automatic void compare_clock();
    detect_flags_t flags;

    flags = model.sample.flags;
    if (d_valid !== model.d_valid) mismatch("d_valid_o", int'(d_valid), int'(model.d_valid));
    if (int'(d) != model.d) mismatch("d_o", int'(d), model.d);
    if (int'(status.d) != model.d) mismatch("status_o.d", int'(status.d), model.d);
    if (status.filled !== model.filled) begin
      mismatch("status_o.filled", int'(status.filled), int'(model.filled));
    end
    if (sample_valid !== model.sample_valid) begin
      mismatch("sample_valid_o", int'(sample_valid), int'(model.sample_valid));
    end
    if (sample_valid) compared_samples++;
    if (sample.step_event !== flags.step_event) begin
      mismatch($sformatf("step_event of sample %0d", model.sample.index), int'(sample.step_event),
               int'(flags.step_event));
    end
    if (sample.release_event !== flags.release_event) begin
      mismatch($sformatf("release_event of sample %0d", model.sample.index),
               int'(sample.release_event), int'(flags.release_event));
    end
    if (sample.relock !== flags.relock) begin
      mismatch($sformatf("relock of sample %0d", model.sample.index), int'(sample.relock),
               int'(flags.relock));
    end
    if (sample.step_return !== flags.step_return) begin
      mismatch($sformatf("step_return of sample %0d", model.sample.index),
               int'(sample.step_return), int'(flags.step_return));
    end
    if (sample.release_return !== flags.release_return) begin
      mismatch($sformatf("release_return of sample %0d", model.sample.index),
               int'(sample.release_return), int'(flags.release_return));
    end
    if (int'(sample.sum) != flags.sum) begin
      mismatch($sformatf("sum of sample %0d", model.sample.index), int'(sample.sum), flags.sum);
    end
    if (int'(sample.past) != flags.past) begin
      mismatch($sformatf("past of sample %0d", model.sample.index), int'(sample.past), flags.past);
    end
    if (int'(sample.slope) != flags.slope) begin
      mismatch($sformatf("slope of sample %0d", model.sample.index), int'(sample.slope),
               flags.slope);
    end
  endfunction

  // Dump for check_detector.py, with a settings line whenever one it needs changes
  function automatic void dump_sample();
    string line;

    if (!dump_enable) return;
    line = $sformatf("settings %0d %0d %0d %0d %0d", clamp_window(int'(cfg.window)),
                     clamp_window(int'(cfg.delay)), cfg.predict_en, cfg.predict_shift,
                     cfg.predict_latency);
    if (!settings_logged || line != logged_settings) $fdisplay(dump_file, "%s", line);
    settings_logged = 1'b1;
    logged_settings = line;
    dump_code.push_back(int'(raw_data));
    dump_vref.push_back(int'(vref));
  endfunction

  // The design's d goes in the dump when it shows, with the codes of its sample
  always @(negedge clk) begin
    if (dump_enable && rst_n && !reset_at_edge && d_valid && dump_code.size() > 0) begin
      dump_index++;
      $fdisplay(dump_file, "%0d %0d %0d %0d %0d %0d", dump_index, dump_code.pop_front(),
                dump_vref.pop_front(), d, status.filled, reset_clock);
    end
  end

  function automatic void close_dump_run();
    if (dump_enable && settings_logged) $fdisplay(dump_file, "end %0d", reset_clock);
    settings_logged = 1'b0;
    dump_index = 0;
    dump_code.delete();
    dump_vref.delete();
  endfunction

  // Stimulus, every call is one or more clocks from a falling edge
  task automatic tick(int clocks = 1);
    repeat (clocks) begin
      @(negedge clk);
      raw_valid = 1'b0;
    end
  endtask

  function automatic int clamp_code(int code);
    if (code < ErrMin) return ErrMin;
    if (code > ErrMax) return ErrMax;
    return code;
  endfunction

  task automatic send(int code, int gap = Spacing);
    raw_valid = 1'b1;
    raw_data = err_t'(clamp_code(code));
    tick();
    tick(gap - 1);
  endtask

  task automatic send_with_ref(int code, int reference, int gap = Spacing);
    vref = vref_t'(reference);
    send(code, gap);
  endtask

  // Wait until the flags of the last sample have shown
  task automatic drain();
    tick(DetectSampleLatency + 1);
  endtask

  task automatic apply_reset(int clocks = 3);
    close_dump_run();
    rst_n = 1'b0;
    tick(clocks);
    rst_n = 1'b1;
  endtask

  function automatic int noise(int amplitude);
    return int'(random_below(2 * amplitude + 1)) - amplitude;
  endfunction

  // Levels of their own, so the directed cases do not follow the reset values
  function automatic detect_cfg_t plain_cfg();
    detect_cfg_t value;

    value = CfgDefault.detect;
    value.step_level = 12'd16;
    value.step_exit_level = 12'd6;
    value.release_level = 12'd20;
    value.release_exit_level = 12'd8;
    value.relock_step_level = 12'd24;
    value.predict_en = 1'b0;
    return value;
  endfunction

  // Last result the model gave for a sample, by index since reset
  function automatic detect_result_t result_of(longint index);
    for (int k = seen_results.size() - 1; k >= 0; k--) begin
      if (seen_results[k].index == index) return seen_results[k];
    end
    fail($sformatf("no result for sample %0d", index));
    return no_result();
  endfunction

  function automatic int extreme_d(bit highest);
    int value;

    value = 0;
    foreach (seen_results[k]) begin
      if (highest && seen_results[k].d > value) value = seen_results[k].d;
      if (!highest && seen_results[k].d < value) value = seen_results[k].d;
    end
    return value;
  endfunction

  // Samples of e whose d at M = 1, D = 1 follows a given sequence after two fill samples
  task automatic send_d_sequence(int start, int steps[$]);
    int code;

    code = start;
    send(code);
    send(code);
    foreach (steps[k]) begin
      code += steps[k];
      if (code < ErrMin || code > ErrMax) fail($sformatf("d sequence leaves the range at %0d", code));
      send(code);
    end
  endtask

  // Tests
  task automatic test_defaults();
    check(CfgDefault.detect.window == 4 && CfgDefault.detect.delay == 2, "M and D reset values");
    check(CfgDefault.detect.confirm == 1, "C reset value");
    check(CfgDefault.detect.step_level == 16 && CfgDefault.detect.step_exit_level == 6,
          "step levels");
    check(CfgDefault.detect.release_level == 20 && CfgDefault.detect.release_exit_level == 0,
          "release levels");
    check(CfgDefault.detect.relock_step_level == 24, "relock level");
    check(CfgDefault.detect.predict_shift == 5 && CfgDefault.detect.predict_latency == 2 &&
          CfgDefault.detect.predict_en == 1, "prediction reset values");
    check(CfgDefault.fast.enable == 1 && CfgDefault.fast.step_min_clocks == 8 &&
          CfgDefault.fast.step_max_clocks == 96 && CfgDefault.fast.release_max_clocks == 1023 &&
          CfgDefault.fast.lockout_clocks == 192, "sequencer reset values");
    check(CfgDefault.fast.step_gain == 21 && CfgDefault.fast.slope_gain == 14, "sizing gains");

    // Step of 10 after zeros at the defaults: first real d on the 7th sample
    cfg = CfgDefault.detect;
    repeat (8) send(0);
    repeat (8) send(10);
    drain();
    check(result_of(6).fill && !result_of(7).fill, "7th sample is the first with a real d");
    check(result_of(10).d == 20 && result_of(11).flags.step_event, "step of 10 confirmed");
  endtask

  task automatic random_segment();
    int kind;
    int length;
    int level;
    int slope;
    real reference;
    real output_level;
    real rate;

    kind = int'(random_below(8));
    length = 8 + int'(random_below(40));
    case (kind)
      // Noise of plus or minus 2 around a random level
      0: begin
        level = int'(random_below(80)) - 40;
        repeat (length) send(level + noise(2));
      end
      // Load step: ESR jump, slope, then recovery
      1: begin
        level = noise(2);
        slope = int'(random_below(6));
        repeat (4) send(level + noise(2));
        level += 5 + int'(random_below(40));
        for (int k = 0; k < length; k++) send(level + slope * k / 2 + noise(2));
        repeat (8) send(noise(2));
      end
      // Load release, the mirror
      2: begin
        level = -(5 + int'(random_below(40)));
        slope = int'(random_below(6));
        for (int k = 0; k < length; k++) send(level - slope * k / 2 + noise(2));
        repeat (8) send(noise(2));
      end
      // Ramp of e
      3: begin
        level = noise(20);
        slope = noise(8);
        for (int k = 0; k < length; k++) send(level + slope * k + noise(2));
      end
      // Reference motion through a first-order plant
      4: begin
        reference = real'(vref);
        output_level = reference;
        rate = (real'(int'(random_below(2001))) - 1000.0) / 1000.0 * SlewMax;
        for (int k = 0; k < length + 16; k++) begin
          if (k < length) reference += rate;
          if (reference < 0.0) reference = 0.0;
          if (reference > 2047.0) reference = 2047.0;
          output_level += (reference - output_level) * (1.0 - $exp(-1.0 / 32.0));
          send_with_ref($rtoi(reference - output_level) + noise(2), $rtoi(reference));
        end
      end
      // Pinned at full scale
      5: repeat (length) send(random_below(2) == 0 ? ErrMax : ErrMin);
      // Any code, any reference
      6: repeat (length) send_with_ref(int'(random_below(512)) - 256, int'(random_below(2048)));
      // Longer gaps between strobes
      default: repeat (length) send(noise(30), Spacing + int'(random_below(40)));
    endcase
  endtask

  function automatic detect_cfg_t random_cfg();
    detect_cfg_t value;

    value = cfg;
    case (random_below(6))
      0: begin
        value.window = window_t'(random_below(16));
        value.delay = window_t'(random_below(16));
      end
      1: value.confirm = confirm_t'(random_below(8));
      2: begin
        value.step_level = thresh_t'(random_below(60));
        value.step_exit_level = thresh_t'(random_below(20));
        value.relock_step_level = thresh_t'(random_below(80));
      end
      3: begin
        value.release_level = thresh_t'(random_below(60));
        value.release_exit_level = thresh_t'(random_below(20));
      end
      4: begin
        value.predict_shift = shift_t'(random_below(16));
        value.predict_latency = latency_t'(random_below(8));
        value.predict_en = random_below(4) != 0;
      end
      default: value = CfgDefault.detect;
    endcase
    return value;
  endfunction

  task automatic test_random(int segments);
    cfg = CfgDefault.detect;
    vref = vref_t'(1280);
    for (int k = 0; k < segments; k++) begin
      // Settings in any clock, strobe clocks included
      if (random_below(4) == 0) begin
        fork
          begin
            tick(int'(random_below(Spacing)));
            cfg = random_cfg();
          end
        join_none
      end
      if (random_below(6) == 0) armed = !armed;
      if (random_below(40) == 0) begin
        #(HalfPeriod / 2);
        apply_reset(1 + int'(random_below(4)));
      end
      random_segment();
    end
    armed = 1'b1;
    drain();
    check(step_events > 0 && release_events > 0,
          $sformatf("random run raised %0d steps and %0d releases", step_events, release_events));
  endtask

  // One below and at each level, at M = 1, D = 1 where d is one difference
  task automatic test_thresholds();
    longint base;

    cfg = plain_cfg();
    cfg.window = 4'd1;
    cfg.delay = 4'd1;
    cfg.confirm = 3'd0;
    cfg.step_level = 12'd16;
    cfg.step_exit_level = 12'd6;
    cfg.release_level = 12'd20;
    cfg.release_exit_level = 12'd8;
    cfg.relock_step_level = 12'd24;

    // Step level: 15 then 16, each after a zero
    base = model.sample_count;
    send_d_sequence(0, '{15, -15, 16, -16});
    drain();
    check(!result_of(base + 3).step_sample && !result_of(base + 3).flags.step_event,
          "d = 15 is no step sample");
    check(result_of(base + 5).step_sample && result_of(base + 5).flags.step_event,
          "d = 16 is a confirmed step at C = 0");

    // Step return: 6 is no return, 5 is
    base = model.sample_count;
    send_d_sequence(0, '{6, 5});
    drain();
    check(!result_of(base + 3).flags.step_return, "d = 6 is no step return");
    check(result_of(base + 4).flags.step_return, "d = 5 is a step return");

    // Release level and return
    base = model.sample_count;
    send_d_sequence(100, '{-19, 19, -20, 20, -8, -7});
    drain();
    check(!result_of(base + 3).release_sample, "d = -19 is no release sample");
    check(result_of(base + 5).release_sample && result_of(base + 5).flags.release_event,
          "d = -20 is a confirmed release");
    check(!result_of(base + 7).flags.release_return, "d = -8 is no release return");
    check(result_of(base + 8).flags.release_return, "d = -7 is a release return");

    // Relock level
    base = model.sample_count;
    send_d_sequence(-100, '{23, -23, 24});
    drain();
    check(!result_of(base + 3).flags.relock, "d = 23 is no relock sample");
    check(result_of(base + 5).flags.relock, "d = 24 is a relock sample");

    // Levels at 0: every real sample is a step sample, fill samples are returns
    cfg.step_level = 12'd0;
    cfg.step_exit_level = 12'd0;
    base = model.sample_count;
    repeat (4) send(0);
    drain();
    check(result_of(base + 3).step_sample && !result_of(base + 3).flags.step_return,
          "d = 0 at level 0");

    // The largest levels never fire
    cfg.step_level = '1;
    cfg.release_level = '1;
    cfg.relock_step_level = '1;
    send_d_sequence(-256, '{511, -511});
    drain();
    check(!result_of(model.sample_count - 1).step_sample, "d = 511 against a level of 4095");
  endtask

  // C = 0, 1 and 7 on a d held above the level
  task automatic test_confirm();
    longint base;
    int steps[$];
    int confirm_values[3] = '{0, 1, 7};

    foreach (confirm_values[k]) begin
      apply_reset();
      cfg = plain_cfg();
      cfg.window = 4'd1;
      cfg.delay = 4'd1;
      cfg.confirm = confirm_t'(confirm_values[k]);
      steps.delete();
      repeat (10) steps.push_back(20);
      base = model.sample_count;
      send_d_sequence(-100, steps);
      drain();
      for (int n = 3; n <= 12; n++) begin
        check(result_of(base + n).flags.step_event == (n == 3 + confirm_values[k]),
              $sformatf("C = %0d, event on sample %0d of the run", confirm_values[k], n - 2));
      end
    end

    // A run broken by one sample below the level starts again
    apply_reset();
    cfg = plain_cfg();
    cfg.window = 4'd1;
    cfg.delay = 4'd1;
    cfg.confirm = 3'd2;
    base = model.sample_count;
    send_d_sequence(-100, '{20, 20, 15, 20, 20, 20});
    drain();
    check(!result_of(base + 4).flags.step_event, "two of three");
    check(result_of(base + 8).flags.step_event, "three after the break");

    // Disarmed in the clock that reads armed_i for the third sample
    base = model.sample_count;
    send(0);
    send(20);
    send(40);
    raw_valid = 1'b1;
    raw_data = err_t'(60);
    tick(DetectDLatency);
    armed = 1'b0;
    tick();
    armed = 1'b1;
    tick(Spacing - DetectDLatency - 1);
    send(80);
    send(100);
    send(120);
    drain();
    check(!result_of(base + 4).flags.step_event, "no event from a disarmed sample");
    check(!result_of(base + 6).flags.step_event && result_of(base + 7).flags.step_event,
          "run restarts after the disarmed sample");
  endtask

  // Between the exit level and the level, neither flag
  task automatic test_hysteresis();
    longint base;

    cfg = plain_cfg();
    cfg.window = 4'd1;
    cfg.delay = 4'd1;
    cfg.confirm = 3'd1;
    base = model.sample_count;
    send_d_sequence(-150, '{20, 20, 10, 10, 20, 20, 3});
    drain();
    check(result_of(base + 4).flags.step_event, "first confirmation");
    check(!result_of(base + 5).flags.step_return && !result_of(base + 5).step_sample,
          "d = 10 is inside the hysteresis band");
    check(result_of(base + 8).flags.step_event, "second run confirms again");
    check(result_of(base + 9).flags.step_return, "d = 3 returns");

    base = model.sample_count;
    send_d_sequence(150, '{-25, -25, -12, -25, -25, -5});
    drain();
    check(result_of(base + 4).flags.release_event, "release confirmation");
    check(!result_of(base + 5).flags.release_return && !result_of(base + 5).release_sample,
          "d = -12 is inside the release band");
    check(result_of(base + 8).flags.release_return, "d = -5 returns");
  endtask

  // M or D written in mid-stream restarts the fill, a write restored between strobes does not
  task automatic test_fill_restart();
    longint base;

    cfg = CfgDefault.detect;
    repeat (20) send(noise(2) + 5);
    base = model.sample_count;
    cfg.window = 4'd6;
    repeat (12) send(noise(2) + 5);
    drain();
    check(result_of(base + 1).restart && result_of(base + 8).fill && !result_of(base + 9).fill,
          "M write: eight fill samples");
    check(result_of(base + 1).flags.slope == 0, "slope cleared by the restart");

    base = model.sample_count;
    send(5, 4);
    cfg.delay = 4'd3;
    tick(4);
    cfg.delay = 4'd2;
    tick(Spacing - 8);
    repeat (4) send(5);
    drain();
    check(!result_of(base + 2).restart && !result_of(base + 2).fill,
          "setting restored between strobes");

    base = model.sample_count;
    cfg.delay = 4'd9;
    repeat (16) send(noise(2));
    cfg.delay = 4'd8;
    send(0);
    cfg.window = 4'd0;
    send(0);
    drain();
    check(result_of(base + 1).restart && !result_of(base + 16).fill, "D = 9 acts as 8");
    check(!result_of(base + 17).restart, "D = 8 after D = 9 is no restart");
    check(result_of(base + 18).restart, "M = 0 after M = 6 restarts");

    // Setting changed in the strobe clock applies to that sample
    base = model.sample_count;
    raw_valid = 1'b1;
    raw_data = err_t'(3);
    cfg.window = 4'd2;
    tick();
    tick(Spacing - 1);
    drain();
    check(result_of(base + 1).restart, "setting of the strobe clock");
  endtask

  // A reference ramp through a first-order plant, with and without prediction
  task automatic ramp_response(real rate, bit predict, bit with_noise, output int peak,
                               output int trough, output int events);
    real reference;
    real output_level;
    real history[$];
    longint base;

    apply_reset();
    cfg = CfgDefault.detect;
    cfg.predict_en = predict;
    reference = 1000.0;
    output_level = reference;
    vref = vref_t'(1000);

    // The lag starts from 0 at reset, so it settles first
    repeat (400) send(with_noise ? noise(2) : 0);
    base = model.sample_count;

    // The plant sees the reference two samples late and follows it with a
    // continuous lag of 32 samples, about what the closed loop shows at the top
    history.delete();
    for (int k = 0; k < 400; k++) begin
      real delayed;

      if (k >= 40 && k < 240) reference += rate;
      history.push_front(reference);
      delayed = history.size() > 2 ? history[2] : history[history.size()-1];
      output_level += (delayed - output_level) * (1.0 - $exp(-1.0 / 32.0));
      send_with_ref($rtoi($floor(delayed - output_level + 0.5)) + (with_noise ? noise(2) : 0),
                    $rtoi($floor(reference)));
    end
    drain();

    peak = -10000;
    trough = 10000;
    events = 0;
    for (longint n = base + 1; n <= model.sample_count; n++) begin
      detect_result_t result;

      result = result_of(n);
      if (result.d > peak) peak = result.d;
      if (result.d < trough) trough = result.d;
      if (result.flags.step_event || result.flags.release_event) events++;
    end
  endtask

  task automatic test_predict_ramp();
    int peak;
    int trough;
    int events;
    real rates[2];

    rates[0] = SlewMax;
    rates[1] = SlewDefault;
    foreach (rates[k]) begin
      ramp_response(rates[k], 1'b1, 1'b0, peak, trough, events);
      $display("slew %.3f LSB per sample, prediction on: d from %0d to %0d, %0d events", rates[k],
               trough, peak, events);
      check(events == 0, $sformatf("prediction on, slew %.2f: %0d events", rates[k], events));
      ramp_response(-rates[k], 1'b1, 1'b1, peak, trough, events);
      $display("slew %.3f LSB per sample, prediction on, noise: d from %0d to %0d, %0d events",
               -rates[k], trough, peak, events);
      check(events == 0, $sformatf("prediction on, slew %.2f with noise: %0d events", -rates[k],
                                   events));
    end

    // Without prediction the start of the ramp reaches about M D s, so 50 mV/us fires
    ramp_response(SlewMax, 1'b0, 1'b0, peak, trough, events);
    $display("slew %.3f LSB per sample, prediction off: d from %0d to %0d, %0d events", SlewMax,
             trough, peak, events);
    check(peak > int'(CfgDefault.detect.step_level), "prediction off: d passes the step level");
    check(events > 0, "prediction off: the ramp raises an event");
  endtask

  // Reference jumps through the predicted response drive d to both ends of its range
  task automatic test_saturation();
    cfg = plain_cfg();
    cfg.window = 4'd8;
    cfg.delay = 4'd8;
    cfg.predict_en = 1'b1;
    cfg.predict_latency = 3'd0;
    cfg.predict_shift = 4'd15;
    vref = '0;
    repeat (8) send(0);
    repeat (20) send_with_ref(ErrMin, 2047);
    drain();
    check(extreme_d(1'b0) == DetectMin, $sformatf("d at the low end: %0d", extreme_d(1'b0)));
    check(design_d_min == DetectMin, "design d at the low end");

    apply_reset();
    cfg.predict_shift = 4'd0;
    repeat (8) send_with_ref(0, 2047);
    cfg.predict_shift = 4'd15;
    repeat (20) send_with_ref(ErrMax, 0);
    drain();
    check(extreme_d(1'b1) == DetectMax, $sformatf("d at the high end: %0d", extreme_d(1'b1)));
    check(design_d_max == DetectMax, "design d at the high end");
  endtask

  // Reset in mid-stream, and a strobe in the first clock after reset
  task automatic test_reset();
    cfg = CfgDefault.detect;
    vref = vref_t'(1400);
    repeat (30) send(noise(2) + 10);

    // Assert between edges, while a sample is in the pipeline
    raw_valid = 1'b1;
    raw_data = err_t'(40);
    tick();
    tick(2);
    #(HalfPeriod / 2);
    rst_n = 1'b0;
    tick(2);
    check(!d_valid && status == '0, "reset clears d and status at once");
    rst_n = 1'b1;

    // First clock out of reset
    raw_valid = 1'b1;
    raw_data = err_t'(7);
    tick();
    tick(DetectDLatency - 1);
    check(d_valid && int'(d) == 0 && !status.filled, "sample in the first clock after reset");
    tick(Spacing - DetectDLatency);
    repeat (12) send(noise(2));
    drain();
    check(result_of(1).fill && result_of(1).index == 1, "first sample after reset fills");
    check(!result_of(7).fill, "fill counted from the first clock after reset");

    // Reset during fill, then the lag starts from 0 again
    apply_reset(1);
    cfg.predict_en = 1'b1;
    send_with_ref(0, 800);
    drain();
    check(result_of(1).predicted == 0, "delay line cleared by reset");
  endtask

  // Noise and ripple at the defaults, dumped for check_detector.py
  task automatic test_filter_dump();
    real phase;

    cfg = CfgDefault.detect;
    cfg.predict_en = 1'b0;
    vref = vref_t'(1280);
    phase = 0.3;
    for (int k = 0; k < 3000; k++) begin
      send($rtoi($floor(3.0 * $sin(2.0 * 3.14159265358979 * k / 4.0 + phase) + 0.5)) +
           noise(2) + (k % 500 < 20 ? 30 : 0));
    end
    // Wider window, reference motion with prediction, then a restart
    apply_reset();
    cfg.window = 4'd6;
    cfg.delay = 4'd3;
    cfg.predict_en = 1'b1;

    // k = 0 lets the lag follow at once, so the reset leaves no slow transient
    cfg.predict_shift = 4'd0;
    for (int k = 0; k < 1500; k++) begin
      if (k % 100 == 50) cfg.predict_shift = shift_t'(random_below(16));
      send_with_ref(noise(20), 1200 + int'(random_below(100)));
    end
    cfg.window = 4'd4;
    cfg.delay = 4'd2;
    for (int k = 0; k < 1200; k++) send_with_ref(noise(20), 1200 + int'(random_below(100)));
    drain();
  endtask

  initial begin
    string outdir;
    int dump_arg;

    model = new();
    watchdog_clocks = 4_000_000;
    read_test_args("random", 1);
    cfg = CfgDefault.detect;
    if ($value$plusargs("DUMP_DET=%d", dump_arg) && dump_arg != 0) begin
      if (!$value$plusargs("OUTDIR=%s", outdir)) outdir = ".";
      dump_file = $fopen({outdir, "/det.txt"}, "w");
      if (dump_file == 0) fail({"cannot open det.txt in ", outdir});
      else dump_enable = 1'b1;
    end

    tick(2);
    rst_n = 1'b1;
    tick();

    case (test_name)
      "defaults":     test_defaults();
      "random":       test_random(400);
      "thresholds":   test_thresholds();
      "confirm":      test_confirm();
      "hysteresis":   test_hysteresis();
      "fill_restart": test_fill_restart();
      "predict_ramp": test_predict_ramp();
      "saturation":   test_saturation();
      "reset":        test_reset();
      "filter_dump":  test_filter_dump();
      default:        fail({"unknown test ", test_name});
    endcase

    drain();
    check(compared_samples > 0, "no sample was compared");
    $display("compared %0d clocks and %0d samples, %0d step and %0d release events",
             compared_clocks, compared_samples, step_events, release_events);
    if (dump_enable) begin
      close_dump_run();
      $fclose(dump_file);
    end
    finish_test();
  end

endmodule
// verilator coverage_on
