// Loop-gain test of tb_top: crossover and phase margin in closed loop

// A sine of a few ADC LSB is added to the error that the ADC model converts.
// The loop acts on the code at the pin (b), and the plant's own error at the
// same conversion (a = vref - vout) is known to the testbench, so the loop
// gain is T = -a / b. Correlations run over blocks of six dither patterns
// (96 carrier cycles, 3072 samples), and every test frequency has a whole
// number j of periods in a block. That rejects the ripple, the dither tones
// and their harmonics exactly, except at j = 6, 12 and so on, which are
// dither harmonics themselves and are skipped.
localparam real LoopAmplitudeLsb = 6.0;
localparam int LoopBlockSamples = 6 * 16 * CarrierCounts / SampleSpacing;
localparam real LoopStepHz = real'(ClocksPerUs) * 1e6 / real'(LoopBlockSamples * SampleSpacing);
localparam int LoopDitherStep = 6;
localparam int LoopUpdateClocks = SampleSpacing * DecimFactor;
localparam int LoopSettleBlocks = 1;
localparam int LoopBlocks = 48;
localparam int LoopEdgeBlocks = 16;
localparam int LoopSpan = 2;
localparam real LoopPi = 3.141592653589793;

typedef struct {
  int j;
  real hz;
  int blocks;
  real t_re;
  real t_im;
  real mag_se;
  real phase_se;
  real a_lsb;
  real b_lsb;
} loop_point_t;

// Latch wait of every phase cycle, from the duty strobe it takes to its start
// A cycle that starts in clock cs takes the newest strobe of clock cs - 4 or
// earlier, and its pin rises in clock cs + 1. Each phase also records the
// slot of that strobe (its position among the eight strobes of a carrier
// cycle, counted from the first strobe of the sweep) for the post script.
bit loop_wait_on = 1'b0;
bit loop_broken = 1'b0;
longint unsigned loop_strobes[3] = '{0, 0, 0};
longint unsigned loop_slot_origin = 0;
longint unsigned loop_wait_sum = 0;
longint unsigned loop_wait_count = 0;
int loop_wait_min = 0;
int loop_wait_max = 0;
int loop_phase_wait[NumPhases];
int loop_phase_slot[NumPhases];
int loop_phase_cycles[NumPhases];
bit loop_phase_moved[NumPhases];
bit loop_strobe_off_grid = 1'b0;
logic [NumPhases-1:0] loop_pwm_q = '0;

// Strobes of the sweep and those that the pair average model averaged
longint loop_pair_strobes = 0;
longint loop_pair_averaged = 0;

task automatic loop_wait_start();
  /*verilator no_inline_task*/
  loop_slot_origin = 0;
  loop_wait_sum = 0;
  loop_wait_count = 0;
  loop_strobe_off_grid = 1'b0;
  foreach (loop_phase_cycles[k]) begin
    loop_phase_cycles[k] = 0;
    loop_phase_moved[k] = 1'b0;
  end
  loop_wait_on = 1'b1;
endtask

always @(negedge clk) begin
  logic [NumPhases-1:0] rises;
  longint unsigned used;
  int wait_clocks;
  int slot;

  rises = pwm & pwm_oe & ~loop_pwm_q;
  loop_pwm_q = pwm & pwm_oe;
  if (duty_valid === 1'b1) begin
    loop_strobes[2] = loop_strobes[1];
    loop_strobes[1] = loop_strobes[0];
    loop_strobes[0] = clock_count;
    if (loop_wait_on && loop_slot_origin == 0) loop_slot_origin = clock_count;
  end
  if (loop_wait_on && loop_slot_origin != 0 && rises != '0) begin
    used = 0;
    foreach (loop_strobes[i]) begin
      if (used == 0 && loop_strobes[i] >= loop_slot_origin && loop_strobes[i] + 5 <= clock_count)
        used = loop_strobes[i];
    end
    if (used != 0) begin
      wait_clocks = int'(clock_count - 1 - used);
      if ((used - loop_slot_origin) % LoopUpdateClocks != 0) loop_strobe_off_grid = 1'b1;
      slot = int'(((used - loop_slot_origin) / LoopUpdateClocks) % 8);
      for (int k = 0; k < NumPhases; k++) begin
        if (rises[k]) begin
          if (loop_wait_count == 0 || wait_clocks < loop_wait_min) loop_wait_min = wait_clocks;
          if (loop_wait_count == 0 || wait_clocks > loop_wait_max) loop_wait_max = wait_clocks;
          loop_wait_sum += longint'(wait_clocks);
          loop_wait_count++;
          if (loop_phase_cycles[k] != 0 &&
              (wait_clocks != loop_phase_wait[k] || slot != loop_phase_slot[k]))
            loop_phase_moved[k] = 1'b1;
          loop_phase_wait[k] = wait_clocks;
          loop_phase_slot[k] = slot;
          loop_phase_cycles[k]++;
        end
      end
    end
  end
end

// Next conversion clock of the ADC model at or after one of its clocks
function automatic longint unsigned loop_conversion_at(input longint unsigned clock);
  longint unsigned at;
  at = clock;
  while (at % SampleSpacing != u_adc.strobe_phase) at++;
  return at;
endfunction

function automatic real loop_angle(input longint unsigned conversion, input longint unsigned origin,
                                   input int j);
  return 2.0 * LoopPi * real'(j) * real'(conversion - origin) /
      real'(LoopBlockSamples * SampleSpacing);
endfunction

// Test frequencies around the design crossover, LoopSpan steps to either
// side, with a skipped dither harmonic replaced by the next step outwards
function automatic void loop_plan(input real fc_hz, ref int points[$]);
  int centre;
  int below;
  int above;
  centre = int'(fc_hz / LoopStepHz);
  points.delete();
  if (centre % LoopDitherStep != 0) points.push_back(centre);
  below = centre;
  above = centre;
  for (int i = 0; i < LoopSpan; i++) begin
    do below--; while (below % LoopDitherStep == 0);
    do above++; while (above % LoopDitherStep == 0);
    points.push_front(below);
    points.push_back(above);
  end
endfunction

// One frequency: settle, then correlate a and b over whole blocks
// The sine switches to the new frequency at phase 0 of both, so the
// perturbation stays continuous from one point to the next.
task automatic loop_measure(input int j, input int blocks, input longint unsigned origin,
                            output loop_point_t point, output longint unsigned next_origin);
  /*verilator no_inline_task*/
  longint unsigned block_clocks;
  longint unsigned start;
  longint unsigned stop;
  int samples;
  int block;
  real angle;
  real a;
  real b;
  real a_re[LoopBlocks];
  real a_im[LoopBlocks];
  real b_re[LoopBlocks];
  real b_im[LoopBlocks];
  real sum_a_re;
  real sum_a_im;
  real sum_b_re;
  real sum_b_im;
  real t_re;
  real t_im;
  real norm;
  real mag;
  real mag_var;
  real phase_var;
  real phase_diff;

  block_clocks = longint'(LoopBlockSamples) * SampleSpacing;
  point.j = j;
  point.hz = real'(j) * LoopStepHz;
  point.blocks = blocks;
  start = origin + longint'(LoopSettleBlocks) * block_clocks;
  stop = start + longint'(blocks) * block_clocks;
  next_origin = stop;

  u_adc.perturb_next_period = real'(LoopBlockSamples * SampleSpacing) / real'(j);
  u_adc.perturb_next_origin = origin;
  u_adc.perturb_next_amplitude = LoopAmplitudeLsb * AdcLsb;
  u_adc.perturb_switch = 1'b1;

  foreach (a_re[i]) begin
    a_re[i] = 0.0;
    a_im[i] = 0.0;
    b_re[i] = 0.0;
    b_im[i] = 0.0;
  end
  samples = 0;
  while (samples < blocks * LoopBlockSamples && !loop_broken) begin
    @(negedge clk);
    if (err_valid === 1'b1 && u_adc.last_conversion_clock >= start) begin
      if (u_adc.last_conversion_clock != start + longint'(samples) * SampleSpacing) begin
        fail($sformatf("loop gain: conversion in clock %0d, expected %0d",
                       u_adc.last_conversion_clock, start + longint'(samples) * SampleSpacing));
        return;
      end
      angle = loop_angle(u_adc.last_conversion_clock, origin, j);
      a = u_adc.last_error / AdcLsb;
      b = real'(int'(err_data));
      check(int'(err_data) > -256 && int'(err_data) < 255, "loop gain: error code at full scale");
      block = samples / LoopBlockSamples;
      a_re[block] += a * $cos(angle);
      a_im[block] -= a * $sin(angle);
      b_re[block] += b * $cos(angle);
      b_im[block] -= b * $sin(angle);
      samples++;
    end
  end
  if (samples < blocks * LoopBlockSamples) return;

  // T = -A / B over the window, and its standard error from the blocks
  sum_a_re = 0.0;
  sum_a_im = 0.0;
  sum_b_re = 0.0;
  sum_b_im = 0.0;
  for (int i = 0; i < blocks; i++) begin
    sum_a_re += a_re[i];
    sum_a_im += a_im[i];
    sum_b_re += b_re[i];
    sum_b_im += b_im[i];
  end
  norm = sum_b_re * sum_b_re + sum_b_im * sum_b_im;
  point.t_re = -(sum_a_re * sum_b_re + sum_a_im * sum_b_im) / norm;
  point.t_im = -(sum_a_im * sum_b_re - sum_a_re * sum_b_im) / norm;
  point.a_lsb = 2.0 * $sqrt(sum_a_re * sum_a_re + sum_a_im * sum_a_im) / real'(samples);
  point.b_lsb = 2.0 * $sqrt(norm) / real'(samples);

  mag = $sqrt(point.t_re * point.t_re + point.t_im * point.t_im);
  mag_var = 0.0;
  phase_var = 0.0;
  for (int i = 0; i < blocks; i++) begin
    norm = b_re[i] * b_re[i] + b_im[i] * b_im[i];
    t_re = -(a_re[i] * b_re[i] + a_im[i] * b_im[i]) / norm;
    t_im = -(a_im[i] * b_re[i] - a_re[i] * b_im[i]) / norm;
    mag_var += ($sqrt(t_re * t_re + t_im * t_im) / mag - 1.0) ** 2;
    phase_diff = $atan2(t_im * point.t_re - t_re * point.t_im,
                        t_re * point.t_re + t_im * point.t_im);
    phase_var += phase_diff * phase_diff;
  end
  point.mag_se = $sqrt(mag_var / real'(blocks * (blocks - 1)));
  point.phase_se = $sqrt(phase_var / real'(blocks * (blocks - 1))) * 180.0 / LoopPi;
endtask

task automatic test_loop_gain();
  /*verilator no_inline_task*/
  bit ok;
  int phases;
  int vid;
  real load;
  real fc_khz;
  real mean;
  int plan[$];
  loop_point_t points[$];
  loop_point_t point;
  longint unsigned origin;
  longint unsigned events;
  longint unsigned entries;
  longint unsigned rises;
  int file;

  if (!$value$plusargs("PHASES=%d", phases)) phases = CfgDefault.dpwm.populated;
  if (!$value$plusargs("VID=%d", vid)) vid = BootVid;
  if (!$value$plusargs("LOAD=%f", load)) load = 0.0;
  if (!$value$plusargs("FC_KHZ=%f", fc_khz)) fc_khz = 80.0;
  loop_plan(fc_khz * 1e3, plan);

  begin_test(2 * SoftStartClocks + 30000 * ClocksPerUs);
  u_plant.set_load(load > 5.0 ? 5.0 : load);
  set_phase_management(1'b0);
  if (phases != CfgDefault.dpwm.populated) set_populated(phases);
  start_rail(ok);
  check(ok, "rail did not reach ON");
  if (!ok) return;
  if (vid != BootVid) move_vid(vid);
  if (load > 5.0) begin
    u_plant.set_load(load, 2.0);
    wait_us((load - 5.0) / 2.0);
  end
  wait_us(150);
  settle_output(200, "before the sweep", mean);
  if (fault === 1'b1) return;
  check(int'(u_dut.u_dpwm.active_count_i) == phases, $sformatf(
        "%0d phases active, %0d wanted", int'(u_dut.u_dpwm.active_count_i), phases));

  events = step_events + release_events;
  entries = step_entries + release_entries;
  rises = pins_fast_rises;
  loop_broken = 1'b0;
  loop_wait_start();
  loop_pair_strobes = -pair_average_ref.strobes;
  loop_pair_averaged = -pair_average_ref.averages;
  origin = loop_conversion_at(u_adc.clock_count + 2 * SampleSpacing);
  fork
    begin
      foreach (plan[i]) begin
        loop_measure(plan[i], (i == 0 || i == plan.size() - 1) ? LoopEdgeBlocks : LoopBlocks, origin,
                     point, origin);
        if (loop_broken) break;
        points.push_back(point);
        note($sformatf("%.2f kHz: |T| %.4f (se %.4f), phase %.2f deg (se %.2f), a %.2f LSB, b %.2f LSB",
                       point.hz / 1e3, $sqrt(point.t_re ** 2 + point.t_im ** 2), point.mag_se,
                       $atan2(point.t_im, point.t_re) * 180.0 / LoopPi, point.phase_se, point.a_lsb,
                       point.b_lsb));
      end
    end
    while (loop_wait_on) begin
      @(negedge clk);
      if (pgood !== 1'b1 || fault === 1'b1 || int'(u_dut.u_dpwm.active_count_i) != phases)
        loop_broken = 1'b1;
    end
  join_any
  loop_wait_on = 1'b0;
  loop_pair_strobes += pair_average_ref.strobes;
  loop_pair_averaged += pair_average_ref.averages;
  u_adc.perturb_amplitude = 0.0;
  u_adc.perturb_switch = 1'b0;
  check(!loop_broken, "loop gain: pgood fell, a fault latched or the count changed in the sweep");
  if (loop_broken) return;
  check_no_fast(events, entries, rises, "loop gain");
  check(loop_wait_count > 0, "loop gain: no phase cycle seen");
  if (loop_wait_count == 0) return;
  check(!loop_strobe_off_grid, "loop gain: duty strobes not 64 clocks apart");
  for (int k = 0; k < phases; k++) begin
    check(loop_phase_cycles[k] > 0, $sformatf("loop gain: no cycle of phase %0d seen", k));
    check(!loop_phase_moved[k], $sformatf("loop gain: wait or slot of phase %0d moved", k));
  end
  note($sformatf("latch wait %.1f clocks on average, %0d to %0d, over %0d phase cycles",
                 real'(loop_wait_sum) / real'(loop_wait_count), loop_wait_min, loop_wait_max,
                 loop_wait_count));

  file = $fopen({out_dir, "/loop_gain.txt"}, "w");
  if (file == 0) begin
    fail({"cannot write ", out_dir, "/loop_gain.txt"});
    return;
  end
  $fdisplay(file, "phases %0d", phases);
  $fdisplay(file, "vref_code %0d", int'(vref));
  $fdisplay(file, "load_a %.3f", load);
  $fdisplay(file, "dcr_ohm %.6f", u_plant.dcr[0]);
  $fdisplay(file, "amplitude_lsb %.3f", LoopAmplitudeLsb);
  $fdisplay(file, "wait_mean %.3f", real'(loop_wait_sum) / real'(loop_wait_count));
  $fdisplay(file, "wait_min %0d", loop_wait_min);
  $fdisplay(file, "wait_max %0d", loop_wait_max);
  $fdisplay(file, "strobes %0d", loop_pair_strobes);
  $fdisplay(file, "averaged_strobes %0d", loop_pair_averaged);
  for (int k = 0; k < phases; k++)
    $fdisplay(file, "phase %0d %0d %0d", k, loop_phase_slot[k], loop_phase_wait[k]);
  foreach (points[i])
    $fdisplay(file, "point %.4f %.6f %.6f %.6f %.4f %.4f %.4f %0d", points[i].hz, points[i].t_re,
              points[i].t_im, points[i].mag_se, points[i].phase_se, points[i].a_lsb,
              points[i].b_lsb, points[i].blocks);
  $fclose(file);
endtask

task automatic run_loop_test(input string name, output bit found);
  /*verilator no_inline_task*/
  found = 1'b1;
  case (name)
    "loop_gain": test_loop_gain();
    default: found = 1'b0;
  endcase
endtask
