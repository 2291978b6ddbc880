// Checkers, pulse logs and helpers of tb_dpwm

// Spec arithmetic
function automatic int spec_offset(int count, int phase);
  /*verilator no_inline_task*/
  if (count < 1 || count > NumPhases || phase >= count) return 0;
  return (2 * phase * Period + count) / (2 * count);
endfunction

function automatic int bit_reverse4(int value);
  /*verilator no_inline_task*/
  int result = 0;
  for (int b = 0; b < 4; b++) if (value & (1 << b)) result |= 1 << (3 - b);
  return result;
endfunction

function automatic int saturate_level(int u, int t);
  /*verilator no_inline_task*/
  int level = u + t;
  if (level < 0) return 0;
  if (level > 8191) return 8191;
  return level;
endfunction

function automatic int spec_width(int level, int dither_index, bit dither_on, int ton, int toff,
                                  int length = Period);
  /*verilator no_inline_task*/
  int count = level / 16;
  if (dither_on && (level % 16) > bit_reverse4(dither_index % 16)) count += 1;
  if (count == 0) return 0;
  if (count < ton) return ton;
  if (count > length - toff) return (length - toff > 0) ? length - toff : 0;
  return count;
endfunction

// Pin logs, filled from the clock snapshot
int rise_log[NumPhases][$];
int fall_log[NumPhases][$];
int width_by_rise[NumPhases][int];
int oe_on_log[NumPhases][$];
int oe_off_log[NumPhases][$];
int last_rise[NumPhases];
int last_fall[NumPhases];
bit high_clean[NumPhases];
bit low_clean[NumPhases];
phase_mask_t pwm_seen;
phase_mask_t oe_seen;
fast_mode_e mode_seen;
logic fault_seen;
int checked_pulses;
int checked_gaps;
int trace_from = -1;
int trace_to = -1;
int last_strobe = -1_000_000;

task automatic clear_logs();
  for (int k = 0; k < NumPhases; k++) begin
    rise_log[k].delete();
    fall_log[k].delete();
    width_by_rise[k].delete();
    oe_on_log[k].delete();
    oe_off_log[k].delete();
  end
endtask

// Snapshot of clock clock_count, taken at its closing edge before any register moves
always @(posedge clk) begin
  if (!rst_n) begin
    clock_count <= 0;
    pwm_seen <= '0;
    oe_seen <= '0;
    mode_seen <= MODE_LINEAR;
    fault_seen <= 1'b0;
    for (int k = 0; k < NumPhases; k++) begin
      high_clean[k] = 0;
      low_clean[k]  = 0;
    end
  end else begin
    // Trace window for debugging
    if (clock_count >= trace_from && clock_count <= trace_to) begin
      $display("clock %0d mode %s fault %b hold %b sw %b N %0d duty %b/%0d pwm %b oe %b",
               clock_count, mode.name(), fault, hold_low, switching, active_count, duty_valid,
               duty, pwm, pwm_oe);
    end

    // Outputs against the model and the carrier
    if ($isunknown({pwm, pwm_oe, cycle_start, phase_start})) fail("output unknown");
    if (cycle_start !== ((clock_count % Period) == 0)) fail("cycle_start_o not at carrier 0");
    if (driven !== pwm_oe) fail("driven_o differs from pwm_oe_o");
    if ((pwm & ~pwm_oe) != '0) fail("pwm_o high while tri-stated");
    if (pwm !== model_pwm || pwm_oe !== model_oe) begin
      fail($sformatf("pins pwm=%b oe=%b, model pwm=%b oe=%b", pwm, pwm_oe, model_pwm, model_oe));
    end
    if (phase_start !== model_phase_start) begin
      fail($sformatf("phase_start_o=%b, model %b", phase_start, model_phase_start));
    end
    if (dut.duty_q !== model_duty) begin
      fail($sformatf("duty register %0d, model u' %0d", dut.duty_q, model_duty));
    end

    // Edges, minimum times and the fault rule. An edge seen in this clock was decided in the
    // previous one, under mode_seen and fault_seen.
    for (int k = 0; k < NumPhases; k++) begin
      automatic bit linear = mode_seen == MODE_LINEAR;
      if (pwm[k] && !pwm_seen[k]) begin
        if (fault_seen) fail($sformatf("phase %0d rose while fault_i was high", k));
        if (linear && low_clean[k] && pwm_oe[k]) begin
          checked_gaps++;
          if (clock_count - last_fall[k] < int'(cfg.toff_min)) begin
            fail($sformatf("phase %0d low gap %0d < toff_min", k, clock_count - last_fall[k]));
          end
        end
        rise_log[k].push_back(clock_count);
        last_rise[k]  = clock_count;
        high_clean[k] = linear;
      end else if (!pwm[k] && pwm_seen[k]) begin
        if (linear && high_clean[k]) begin
          checked_pulses++;
          if (clock_count - last_rise[k] < int'(cfg.ton_min)) begin
            fail($sformatf("phase %0d pulse %0d < ton_min", k, clock_count - last_rise[k]));
          end
        end
        fall_log[k].push_back(clock_count);
        width_by_rise[k][last_rise[k]] = clock_count - last_rise[k];
        last_fall[k] = clock_count;
        low_clean[k] = linear && pwm_oe[k];
      end else begin
        high_clean[k] = high_clean[k] && linear;
        low_clean[k]  = low_clean[k] && linear && pwm_oe[k];
      end
      if (pwm_oe[k] && !oe_seen[k]) oe_on_log[k].push_back(clock_count);
      if (!pwm_oe[k] && oe_seen[k]) oe_off_log[k].push_back(clock_count);
    end

    pwm_seen <= pwm;
    oe_seen <= pwm_oe;
    mode_seen <= mode;
    fault_seen <= fault;
    clock_count <= clock_count + 1;
  end
end

// Stimulus helpers. Inputs change at the falling edge, in the clock clock_count.
task automatic set_idle_inputs();
  cfg = CfgDefault.dpwm;
  duty_valid = 1'b0;
  duty = '0;
  trim = '0;
  active_count = phase_count_t'(NumPhases);
  mode = MODE_LINEAR;
  switching = 1'b0;
  fault = 1'b0;
  hold_low = 1'b0;
endtask

task automatic wait_clock(int clock);
  while (clock_count < clock) @(negedge clk);
endtask

task automatic wait_clocks(int count);
  repeat (count) @(negedge clk);
endtask

// Next clock at which the carrier equals position, at least one clock ahead
task automatic wait_carrier(int position);
  @(negedge clk);
  while ((clock_count % Period) != position) @(negedge clk);
endtask

// The compensator strobes at least 64 clocks apart, and the DPWM asserts it
task automatic strobe_duty(int value);
  while (clock_count - last_strobe < StrobeSpacing) @(negedge clk);
  last_strobe = clock_count;
  duty_valid = 1'b1;
  duty = duty_t'(value);
  @(negedge clk);
  duty_valid = 1'b0;
endtask

// Reset released at a falling edge, the next clock is clock 0
task automatic apply_reset();
  @(negedge clk);
  rst_n = 1'b0;
  last_strobe = -1_000_000;
  wait_clocks(3);
  rst_n = 1'b1;
endtask

task automatic start_switching(int count, int value);
  apply_reset();
  active_count = phase_count_t'(count);
  last_strobe = clock_count;
  duty_valid = 1'b1;
  duty = duty_t'(value);
  switching = 1'b1;
  @(negedge clk);
  duty_valid = 1'b0;
endtask

// Clock of the first cycle start of phase k at carrier position offset that is at least the
// lead time after clock from
function automatic int first_start_after(int from, int offset);
  /*verilator no_inline_task*/
  int start = (from / Period) * Period + offset;
  while (start - Lead < from) start += Period;
  return start;
endfunction

function automatic bit has_value(const ref int entries[$], input int value);
  /*verilator no_inline_task*/
  foreach (entries[i]) if (entries[i] == value) return 1;
  return 0;
endfunction

function automatic int count_between(const ref int entries[$], input int from, input int to);
  /*verilator no_inline_task*/
  int count = 0;
  foreach (entries[i]) if (entries[i] >= from && entries[i] < to) count++;
  return count;
endfunction

// Width of the pulse that rose at clock rise, or -1
function automatic int width_of(int phase, int rise);
  if (width_by_rise[phase].exists(rise)) return width_by_rise[phase][rise];
  return -1;
endfunction
