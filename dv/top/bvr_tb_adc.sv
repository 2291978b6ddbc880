// Reference DAC and windowed error ADC
module bvr_tb_adc
  import bvr_pkg::*;
(
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [VrefW-1:0] vref_i,
    input  real              vout_i,
    output logic             err_valid_o,
    output logic [ ErrW-1:0] err_data_o
);

  localparam real Lsb = 0.625e-3;
  localparam int CodeMax = 255;
  localparam int CodeMin = -256;
  localparam real Pi = 3.141592653589793;

  // Settings
  int unsigned strobe_phase = 0;
  int unsigned late_start_clocks = 0;
  bit noise_on = 1'b1;
  int unsigned noise_state = 32'h1234_5678;

  // Controls
  bit strobes_stopped = 1'b0;
  bit pinned = 1'b0;
  int pinned_code = 0;
  int override_codes[$];
  bit inject_pending = 1'b0;
  int inject_code = 0;

  // Sine added to the converted error, volts and clocks, phase 0 at the origin clock
  // A new sine waits in the next_ fields and takes over at its own origin.
  real perturb_amplitude = 0.0;
  real perturb_period = 1.0;
  longint unsigned perturb_origin = 0;
  bit perturb_switch = 1'b0;
  real perturb_next_amplitude = 0.0;
  real perturb_next_period = 1.0;
  longint unsigned perturb_next_origin = 0;

  longint unsigned clock_count = 0;
  longint unsigned blocked_until = 0;
  longint unsigned sample_count = 0;

  // Conversion in flight, one sample deep
  bit pending = 1'b0;
  int pending_code = 0;
  longint unsigned pending_due = 0;
  longint unsigned pending_conversion = 0;

  // Last emitted strobe
  longint unsigned last_strobe_clock = 0;
  longint unsigned last_conversion_clock = 0;
  int last_code = 0;
  real last_analog = 0.0;

  // Error vref - vout at the conversion, without the sine
  real pending_error = 0.0;
  real last_error = 0.0;

  function automatic int next_noise();
    int unsigned x;
    x = noise_state;
    x ^= x << 13;
    x ^= x >> 17;
    x ^= x << 5;
    noise_state = x;
    return int'(x % 5) - 2;
  endfunction

  function automatic int clamp_code(input int code);
    if (code > CodeMax) return CodeMax;
    if (code < CodeMin) return CodeMin;
    return code;
  endfunction

  function automatic real dac_voltage();
    return real'(vref_i) * Lsb;
  endfunction

  task automatic seed_noise(input int unsigned seed);
    noise_state = (seed == 0) ? 32'h1234_5678 : seed * 32'h9e37_79b9 + 1;
  endtask

  task automatic pin(input bit on, input int code = 0);
    pinned = on;
    pinned_code = code;
  endtask

  // Replace the codes of the next strobes, one entry per strobe
  task automatic override_next(input int code, input int count = 1);
    repeat (count) override_codes.push_back(code);
  endtask

  task automatic cancel_overrides();
    override_codes.delete();
  endtask

  task automatic inject(input int code);
    inject_code = code;
    inject_pending = 1'b1;
  endtask

  // The late start counts from the release of the reset pin
  always @(posedge rst_ni) begin
    if (late_start_clocks != 0) blocked_until = clock_count + late_start_clocks;
  end

  // Conversion, at mid-clock when the plant is settled
  always @(negedge clk_i) begin
    real diff;
    int  code;
    if (clock_count % SampleSpacing == strobe_phase) begin
      diff = dac_voltage() - vout_i;
      pending_error = diff;
      if (perturb_switch && clock_count >= perturb_next_origin) begin
        perturb_switch = 1'b0;
        perturb_amplitude = perturb_next_amplitude;
        perturb_period = perturb_next_period;
        perturb_origin = perturb_next_origin;
      end
      if (perturb_amplitude != 0.0)
        diff += perturb_amplitude * $sin(
            2.0 * Pi * real'(longint'(clock_count) - longint'(perturb_origin)) / perturb_period
        );
      code = int'($floor(diff / Lsb + 0.5));
      if (noise_on) code += next_noise();
      last_analog = diff;
      pending = 1'b1;
      pending_code = clamp_code(code);
      pending_due = clock_count + SampleSpacing;
      pending_conversion = clock_count;
    end
  end

  // Strobes
  always @(posedge clk_i) begin
    bit fire;
    int code;
    longint unsigned conversion;
    clock_count++;
    fire = 1'b0;
    code = 0;
    conversion = 0;

    if (pending && clock_count >= pending_due) begin
      pending = 1'b0;
      if (!strobes_stopped && clock_count >= blocked_until) begin
        fire = 1'b1;
        code = pending_code;
        conversion = pending_conversion;
        last_error = pending_error;
        if (pinned) code = pinned_code;
        if (override_codes.size() > 0) code = override_codes.pop_front();
      end
    end

    if (inject_pending) begin
      inject_pending = 1'b0;
      fire = 1'b1;
      code = inject_code;
      conversion = clock_count;
    end

    err_valid_o <= fire;
    err_data_o  <= fire ? ErrW'(code) : '0;
    if (fire) begin
      last_strobe_clock = clock_count;
      last_code = code;
      last_conversion_clock = conversion;
      sample_count++;
    end
  end

  initial begin
    err_valid_o = 1'b0;
    err_data_o  = '0;
  end

endmodule
