// Eight-phase buck power stage and output filter in real arithmetic
module bvr_tb_plant
  import bvr_pkg::*;
(
    input logic                 clk_i,
    input logic [NumPhases-1:0] pwm_i,
    input logic [NumPhases-1:0] pwm_oe_i
);

  // Component values
  real dt = 2.604e-9;
  real vin = 12.0;
  real inductance = 150e-9;
  real capacitance = 1.5e-3;
  real esr = 0.3e-3;
  real diode_drop = 0.7;
  real dcr[NumPhases];

  // State
  real il[NumPhases];
  real vc = 0.0;
  real vout = 0.0;
  real i_total = 0.0;
  real i_load = 0.0;
  real i_cap = 0.0;

  // Load current source with slew, plus an optional resistor
  real load_goal = 0.0;
  real load_source = 0.0;
  real load_slew = 0.0;  // A per clock, 0 means an instant step
  real load_resistance = 0.0;  // 0 means no resistor

  // Record of the latest load step: time of the first clock that carries the
  // new load, taken at the posedge that ends that clock
  bit step_armed = 1'b0;
  realtime step_start_time = 0;
  real step_from = 0.0;

  // External source that holds the output (back-feed cases)
  bit force_on = 1'b0;
  real force_voltage = 0.0;

  // Testbench drive of the switch nodes instead of the DUT pins
  bit override_on = 1'b0;
  logic [NumPhases-1:0] override_pwm = '0;
  logic [NumPhases-1:0] override_oe = '0;

  // Energy ledger, joules
  real energy_in = 0.0;
  real energy_load = 0.0;
  real energy_forced = 0.0;
  real energy_dcr = 0.0;
  real energy_esr = 0.0;
  real energy_diode = 0.0;
  real energy_node = 0.0;
  real energy_start = 0.0;

  longint unsigned steps = 0;

  initial begin
    foreach (dcr[k]) dcr[k] = 0.5e-3;
    foreach (il[k]) il[k] = 0.0;
  end

  function automatic real stored_energy();
    real e;
    e = 0.5 * capacitance * vc * vc;
    foreach (il[k]) e += 0.5 * inductance * il[k] * il[k];
    return e;
  endfunction

  // Control tasks
  task automatic set_output(input real voltage);
    vc   = voltage;
    vout = voltage;
  endtask

  task automatic set_phase_current(input int phase, input real current);
    il[phase] = current;
  endtask

  task automatic set_load(input real amps, input real amps_per_us = 0.0);
    load_goal = amps;
    load_slew = amps_per_us * 1e6 * dt;
    if (amps_per_us <= 0.0) load_source = amps;
  endtask

  // Load step whose start the testbench times
  task automatic step_load(input real amps, input real amps_per_us);
    step_from  = load_source;
    step_armed = 1'b1;
    set_load(amps, amps_per_us);
  endtask

  task automatic set_resistor(input real ohms);
    load_resistance = ohms;
  endtask

  task automatic force_output(input bit on, input real voltage = 0.0);
    force_on = on;
    force_voltage = voltage;
    if (on) set_output(voltage);
  endtask

  task automatic reset_ledger();
    energy_in = 0.0;
    energy_load = 0.0;
    energy_forced = 0.0;
    energy_dcr = 0.0;
    energy_esr = 0.0;
    energy_diode = 0.0;
    energy_node = 0.0;
    energy_start = stored_energy();
  endtask

  function automatic real ledger_residual();
    real out;
    out = energy_load + energy_dcr + energy_esr + energy_diode + energy_forced
        + stored_energy() - energy_start;
    return energy_in - out;
  endfunction

  // One step per clock
  // The pins read here are the values held during the clock that just ended,
  // so each step integrates exactly the switch state of that clock.
  always @(posedge clk_i) begin
    logic [NumPhases-1:0] pwm_now;
    logic [NumPhases-1:0] oe_now;
    real v_sw;
    real next;
    real i_mean;
    real i_res;
    real source_now;

    pwm_now = override_on ? override_pwm : pwm_i;
    oe_now  = override_on ? override_oe : pwm_oe_i;

    // Load slew
    if (step_armed && load_source != step_from) begin
      // Instant step, already applied by set_load
      step_armed = 1'b0;
      step_start_time = $realtime;
    end
    if (load_slew > 0.0) begin
      if (load_source < load_goal) begin
        load_source += load_slew;
        if (load_source > load_goal) load_source = load_goal;
      end else if (load_source > load_goal) begin
        load_source -= load_slew;
        if (load_source < load_goal) load_source = load_goal;
      end
      if (step_armed && load_source != step_from) begin
        step_armed = 1'b0;
        step_start_time = $realtime;
      end
    end

    // Inductor currents from the switch-node voltage
    // The ledger uses the mean of the old and new current of each step, which
    // keeps it exact for the inductors at this step size.
    i_total = 0.0;
    for (int k = 0; k < NumPhases; k++) begin
      v_sw = 0.0;
      next = il[k];
      if (oe_now[k] === 1'b1) begin
        v_sw = (pwm_now[k] === 1'b1) ? vin : 0.0;
        next = il[k] + (v_sw - il[k] * dcr[k] - vout) * dt / inductance;
      end else if (il[k] > 0.0) begin
        // Tri-stated, the low-side body diode carries the current down to zero
        v_sw = -diode_drop;
        next = il[k] + (v_sw - il[k] * dcr[k] - vout) * dt / inductance;
        if (next < 0.0) next = 0.0;
      end else if (il[k] < 0.0) begin
        // Tri-stated, the high-side body diode returns the current to the input
        v_sw = vin + diode_drop;
        next = il[k] + (v_sw - il[k] * dcr[k] - vout) * dt / inductance;
        if (next > 0.0) next = 0.0;
      end
      i_mean = 0.5 * (il[k] + next);
      if (v_sw > 0.0) energy_in += vin * i_mean * dt;
      if (oe_now[k] !== 1'b1) energy_diode += diode_drop * (i_mean > 0.0 ? i_mean : -i_mean) * dt;
      energy_dcr += il[k] * dcr[k] * i_mean * dt;
      energy_node += vout * i_mean * dt;
      il[k] = next;
      i_total += il[k];
    end

    // The source part of the load fades out below 50 mV, as a real load would
    source_now = load_source;
    if (vout < 0.05) source_now = (vout > 0.0) ? load_source * vout / 0.05 : 0.0;

    // Output node
    if (force_on) begin
      vc = force_voltage;
      vout = force_voltage;
      i_res = (load_resistance > 0.0) ? vout / load_resistance : 0.0;
      i_load = source_now + i_res;
      i_cap = 0.0;
      energy_forced += vout * (i_total - i_load) * dt;
      energy_load += vout * i_load * dt;
    end else begin
      if (load_resistance > 0.0) begin
        vout  = (vc + esr * (i_total - source_now)) / (1.0 + esr / load_resistance);
        i_res = vout / load_resistance;
      end else begin
        vout  = vc + esr * (i_total - source_now);
        i_res = 0.0;
      end
      i_load = source_now + i_res;
      i_cap  = i_total - i_load;
      energy_esr += i_cap * i_cap * esr * dt;
      energy_load += vout * i_load * dt;
      vc += i_cap * dt / capacitance;
      vout = vc + esr * i_cap;
    end

    steps++;
  end

endmodule
