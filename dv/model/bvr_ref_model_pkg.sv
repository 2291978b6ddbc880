// Transaction-level reference model of Bourges-VRC, written from the interface specification
package bvr_ref_model_pkg;

  import bvr_pkg::*;

  localparam longint AccMin = -(64'sd1 <<< 30);
  localparam longint AccMax = (64'sd1 <<< 30) - 1;
  localparam longint DerivMin = -(64'sd1 <<< 15);
  localparam longint DerivMax = (64'sd1 <<< 15) - 1;
  localparam longint CompLatencyClocks = longint'(CompLatency);

  typedef enum int {
    UPDATE_STOPPED,
    UPDATE_HELD,
    UPDATE_EXIT,
    UPDATE_START,
    UPDATE_SWAP,
    UPDATE_NORMAL
  } update_kind_e;

  // One accepted error sample, as every raw-stream consumer sees it
  typedef struct {
    longint index;
    longint clock;
    int     code;
    int     vref;
  } raw_sample_t;

  typedef struct {
    int x;
    bit run;
    bit hold;
    bit hold_seen;
    bit bank;
    int vref;
  } update_in_t;

  typedef struct {
    update_kind_e kind;
    longint       u;
    longint       p;
    longint       i;
    longint       o;
    longint       d;
    longint       s;
    bit           sat_high;
    bit           sat_low;
  } update_out_t;

  // The upper bound is tested first, so inverted limits give high when both apply
  function automatic longint sat(longint value, longint low, longint high);
    if (value > high) return high;
    if (value < low) return low;
    return value;
  endfunction

  function automatic string kind_name(update_kind_e kind);
    case (kind)
      UPDATE_STOPPED: return "stopped";
      UPDATE_HELD:    return "held";
      UPDATE_EXIT:    return "exit";
      UPDATE_START:   return "start";
      UPDATE_SWAP:    return "swap";
      default:        return "normal";
    endcase
  endfunction

  // Raw-sample consumers
  //
  // Anything that runs on the accepted raw error stream extends this class and
  // registers with the front end. The load-step detector model joins as one
  // more sink, so it sees exactly the samples that the decimator sees.
  virtual class raw_sample_sink;
    pure virtual function void reset();
    pure virtual function void raw_sample(raw_sample_t sample);
  endclass

  // Error front end
  class front_end_model;
    front_end_cfg_t cfg;
    raw_sample_sink sinks             [$];

    longint         clock;
    bit             watching;
    longint         last_accept_clock;
    longint         raw_count;
    longint         dec_count;
    longint         drop_count;
    int             spacing_errors;
    int             group_fill;
    int             group_sum;

    function new();
      cfg = CfgDefault.front_end;
      reset();
    endfunction

    function void add_sink(raw_sample_sink sink);
      sinks.push_back(sink);
    endfunction

    function void reset();
      clock = 0;
      watching = 1'b0;
      last_accept_clock = 0;
      raw_count = 0;
      dec_count = 0;
      drop_count = 0;
      spacing_errors = 0;
      group_fill = 0;
      group_sum = 0;
      foreach (sinks[k]) sinks[k].reset();
    endfunction

    // One clock out of reset with the pin values of that clock. Returns 1
    // when the strobe is accepted. A completed group comes back through
    // dec_done and dec_value.
    function bit tick(bit valid, int code, int vref, output bit dec_done, output int dec_value);
      raw_sample_t sample;
      bit accepted;

      dec_done  = 1'b0;
      dec_value = 0;
      accepted  = 1'b0;

      if (valid) begin
        if (!watching || clock - last_accept_clock >= longint'(SampleSpacing)) begin
          accepted = 1'b1;
        end else begin
          drop_count++;
          if (spacing_errors < 255) spacing_errors++;
        end
      end

      if (accepted) begin
        watching = 1'b1;
        last_accept_clock = clock;
        raw_count++;

        sample.index = raw_count;
        sample.clock = clock;
        sample.code  = code;
        sample.vref  = vref;
        foreach (sinks[k]) sinks[k].raw_sample(sample);

        group_sum += code;
        group_fill++;
        if (group_fill == DecimFactor) begin
          dec_done  = 1'b1;
          dec_value = group_sum;
          dec_count++;
          group_fill = 0;
          group_sum  = 0;
        end
      end

      clock++;
      return accepted;
    endfunction

    // ADC lost in the clock most recently passed to tick()
    function bit adc_lost();
      return watching && (clock - 1 - last_accept_clock >= longint'(cfg.adc_lost_clocks));
    endfunction
  endclass

  // Compensator
  class compensator_model;
    comp_cfg_t cfg;
    pid_coef_t bank_coef     [2];

    longint    integ;
    longint    offset;
    longint    deriv_prev;
    longint    deriv_history [4];
    longint    u_prev;
    bit        start_pending;
    bit        prev_held;
    bit        prev_bank;
    int        gain_shift;
    int        prev_gain_shift;
    int        prev_active_count;
    bit        sat_high;
    bit        sat_low;
    bit        offset_dropped;

    function new();
      cfg = CfgDefault.comp;
      bank_coef[0] = PidCoefDefault;
      bank_coef[1] = PidCoefDefault;
      reset();
    endfunction

    // Coefficients and limits are left alone. A test that writes them stands
    // in for the register file and puts back the reset values itself.
    function void reset();
      integ = 0;
      offset = 0;
      deriv_prev = 0;
      foreach (deriv_history[k]) deriv_history[k] = 0;
      u_prev = 0;
      start_pending = 1'b1;
      prev_held = 1'b0;
      prev_bank = 1'b0;
      gain_shift = 0;
      prev_gain_shift = 0;
      prev_active_count = NumPhases;
      sat_high = 1'b0;
      sat_low = 1'b0;
      offset_dropped = 1'b0;
    endfunction

    // Gain shift for an active count, so that N x 2^g lies between 5 and 8
    static function int gain_shift_of(int active_count);
      if (active_count <= 1) return 3;
      if (active_count == 2) return 2;
      if (active_count <= 4) return 1;
      return 0;
    endfunction

    // Span m and shift g_d of the derivative, so that m x 2^g_d = 2^g
    static function int derivative_span(int shift);
      return shift >= 2 ? 4 : 1;
    endfunction

    static function int derivative_shift(int shift);
      return shift == 2 ? 0 : shift == 3 ? 1 : shift;
    endfunction

    // The g register, loaded in a cycle-start clock, in every hold clock and
    // in every clock whose count is above that of the clock before. Call once
    // per clock after that clock's update, because an update in a loading clock
    // still uses the old shift.
    function void tick_gain(bit load, int active_count);
      if (load || active_count > prev_active_count) gain_shift = gain_shift_of(active_count);
      prev_active_count = active_count;
    endfunction

    static function longint scaled(coef_t value, int shift);
      return sat(longint'(value) <<< shift, 0, 65535);
    endfunction

    function void set_coef(bit bank, coef_sel_e sel, coef_t value);
      case (sel)
        COEF_KP: bank_coef[bank].kp = value;
        COEF_KI: bank_coef[bank].ki = value;
        COEF_KD: bank_coef[bank].kd = value;
        default: bank_coef[bank].kf = value;
      endcase
    endfunction

    function longint u_min();
      return longint'(cfg.u_min);
    endfunction

    function longint u_max();
      return longint'(cfg.u_max);
    endfunction

    // Every preload and stopped update fills the history with its own x
    function void fill_history(longint x);
      foreach (deriv_history[k]) deriv_history[k] = x;
    endfunction

    // Shifted one at a time, because a self-referencing assignment pattern
    // gives wrong values in Verilator 5.052
    function void push_history(longint x);
      for (int k = 3; k > 0; k--) deriv_history[k] = deriv_history[k-1];
      deriv_history[0] = x;
    endfunction

    function update_out_t update(update_in_t in);
      update_out_t out;
      longint kp;
      longint ki;
      longint kd;
      longint kf;
      longint x;
      longint p;
      longint d_int;
      longint dx;
      longint deriv;
      longint integ_new;
      longint integ_bled;
      longint bleed;
      longint s_new;
      longint u_target;
      longint integ_preload;
      longint loop_u;

      kp = scaled(bank_coef[in.bank].kp, gain_shift);
      ki = scaled(bank_coef[in.bank].ki, gain_shift);
      kd = scaled(bank_coef[in.bank].kd, derivative_shift(gain_shift));
      kf = longint'(bank_coef[in.bank].kf);
      x = longint'(in.x);
      p = (kp * x) <<< 2;

      out.kind = UPDATE_NORMAL;
      out.u = 0;
      out.p = p;
      out.s = 0;
      offset_dropped = 1'b0;

      // Pick the kind
      if (!in.run) out.kind = UPDATE_STOPPED;
      else if (in.hold) out.kind = UPDATE_HELD;
      else if (prev_held || in.hold_seen) out.kind = UPDATE_EXIT;
      else if (start_pending) out.kind = UPDATE_START;
      else if (in.bank != prev_bank) out.kind = UPDATE_SWAP;

      case (out.kind)
        UPDATE_STOPPED: begin
          integ = 0;
          offset = 0;
          deriv_prev = 0;
          fill_history(x);
          prev_held = 1'b0;
          start_pending = 1'b1;
          out.u = 0;
          out.s = 0;
        end

        UPDATE_HELD: begin
          // The loop's own integrator I - O and the P of this update when positive
          out.s = integ - offset + (p > 0 ? p : 0);
          out.u = sat(sat(out.s, AccMin, AccMax) >>> AccFracW, u_min(), u_max());
          prev_held = 1'b1;
          start_pending = 1'b0;
        end

        UPDATE_NORMAL: begin
          d_int = (ki * x + 2) >>> 2;
          dx = x - deriv_history[derivative_span(gain_shift)-1];
          deriv = sat(
              ((kf * deriv_prev + (64'sd1 <<< 15)) >>> 16) + ((kd * dx + (64'sd1 <<< 5)) >>> 6),
              DerivMin,
              DerivMax
          );
          // The hand-back offset of the last exit bleeds out a quarter at a time,
          // and whole at a change of g, because it matches the P of the old g.
          // Neither is done when the loop's own integrator I - O already lies
          // past the limit that the bleed moves I towards.
          bleed = gain_shift != prev_gain_shift ? offset : offset >>> 2;
          loop_u = (integ - offset) >>> AccFracW;
          if ((loop_u > u_max() && bleed < 0) || (loop_u < u_min() && bleed > 0)) begin
            bleed = 0;
            offset = 0;
            offset_dropped = 1'b1;
          end
          integ_bled = integ - bleed;
          integ_new = sat(integ_bled + d_int, AccMin, AccMax);
          s_new = p + integ_new + (deriv <<< 12);

          // Conditional integration
          if (((s_new >>> AccFracW) > u_max() && d_int > 0) ||
              ((s_new >>> AccFracW) < u_min() && d_int < 0)) begin
            integ_new = sat(integ_bled, AccMin, AccMax);
          end
          offset = offset - bleed;

          out.s = p + integ_new + (deriv <<< 12);
          out.u = sat(out.s >>> AccFracW, u_min(), u_max());
          integ = integ_new;
          deriv_prev = deriv;
          push_history(x);
          prev_held = 1'b0;
        end

        default: begin
          // Exit, start and swap are preloads that differ in the target and the offset.
          // An exit and a swap both hand back at the previous output, which
          // is the last held output when the previous update was held.
          if (out.kind == UPDATE_START) begin
            u_target = sat((longint'(in.vref) * longint'(cfg.kff)) >>> KffFracW, u_min(), u_max());
          end else begin
            u_target = sat(u_prev, u_min(), u_max());
          end

          // The offset counts from the integrator the loop had before the fast mode.
          // A swap keeps its offset, because its shift of I belongs to the new
          // bank's P and must not bleed out.
          integ_preload = sat((u_target <<< AccFracW) - p, AccMin, AccMax);
          if (out.kind == UPDATE_START) offset = 0;
          else if (out.kind == UPDATE_EXIT) offset = sat(integ_preload - (integ - offset), AccMin, AccMax);
          integ = integ_preload;
          deriv_prev = 0;
          fill_history(x);
          prev_held = 1'b0;
          start_pending = 1'b0;
          out.s = p + integ;
          out.u = sat(out.s >>> AccFracW, u_min(), u_max());
        end
      endcase

      // A held or stopped update clears both flags, whatever its u
      if (out.kind inside {UPDATE_STOPPED, UPDATE_HELD}) begin
        sat_high = 1'b0;
        sat_low  = 1'b0;
      end else begin
        sat_high = (out.s >>> AccFracW) > u_max();
        sat_low  = (out.s >>> AccFracW) < u_min();
      end
      out.sat_high = sat_high;
      out.sat_low = sat_low;
      out.i = integ;
      out.o = offset;
      out.d = deriv_prev;

      u_prev = out.u;
      prev_bank = in.bank;
      prev_gain_shift = gain_shift;
      return out;
    endfunction
  endclass

  // Coefficient banks
  class coef_bank_model;
    bit        active;
    bit        pending;
    pid_coef_t bank_coef[2];
    bit        done;
    bit        refused;

    function new();
      reset();
    endfunction

    function void reset();
      active = 1'b0;
      pending = 1'b0;
      bank_coef[0] = PidCoefDefault;
      bank_coef[1] = PidCoefDefault;
      done = 1'b0;
      refused = 1'b0;
    endfunction

    // One clock out of reset with the inputs of that clock. Afterwards the
    // members hold what the ports show in the next clock.
    function void tick(bit cycle_start, bit swap_req, bit wr_valid, coef_write_t wr);
      done = wr_valid && wr.bank != active;
      refused = wr_valid && wr.bank == active;
      if (done) begin
        case (wr.sel)
          COEF_KP: bank_coef[wr.bank].kp = wr.data;
          COEF_KI: bank_coef[wr.bank].ki = wr.data;
          COEF_KD: bank_coef[wr.bank].kd = wr.data;
          default: bank_coef[wr.bank].kf = wr.data;
        endcase
      end

      // A request in the clock of the swapping cycle start waits for the next one
      if (cycle_start && pending) begin
        active  = !active;
        pending = swap_req;
      end else begin
        pending = pending || swap_req;
      end
    endfunction
  endclass

  // Load-step detector

  localparam int DetectMin = -(1 << (DetectW - 1));
  localparam int DetectMax = (1 << (DetectW - 1)) - 1;
  localparam int FilterInMin = -2048;
  localparam int FilterInMax = 2047;
  localparam int RunMax = 15;
  localparam int WindowMax = 8;
  localparam int HistoryLength = 2 * WindowMax;
  localparam int RefHistoryLength = 7;
  localparam int LagFracW = 8;
  localparam int DetectDLatency = 5;
  localparam int DetectSampleLatency = 6;

  // Flags, sums and slope of one sample, as sample_o carries them
  typedef struct {
    bit step_event;
    bit release_event;
    bit relock;
    bit step_return;
    bit release_return;
    int sum;
    int past;
    int slope;
  } detect_flags_t;

  typedef struct {
    longint        index;
    bit            fill;
    bit            restart;
    int            predicted;
    int            x;
    int            d;
    bit            step_sample;
    bit            release_sample;
    int            confirm;
    detect_flags_t flags;
  } detect_result_t;

  typedef struct {
    longint         due;
    detect_result_t result;
  } detect_pending_t;

  // Detector ports of one clock
  typedef struct {
    bit             d_valid;
    int             d;
    bit             filled;
    bit             sample_valid;
    detect_result_t sample;
  } detect_ports_t;

  function automatic int clamp_window(int value);
    if (value < 1) return 1;
    if (value > WindowMax) return WindowMax;
    return value;
  endfunction

  function automatic detect_flags_t no_flags();
    detect_flags_t flags;

    flags.step_event = 1'b0;
    flags.release_event = 1'b0;
    flags.relock = 1'b0;
    flags.step_return = 1'b0;
    flags.release_return = 1'b0;
    flags.sum = 0;
    flags.past = 0;
    flags.slope = 0;
    return flags;
  endfunction

  function automatic detect_result_t no_result();
    detect_result_t result;

    result.index = 0;
    result.fill = 1'b0;
    result.restart = 1'b0;
    result.predicted = 0;
    result.x = 0;
    result.d = 0;
    result.step_sample = 1'b0;
    result.release_sample = 1'b0;
    result.confirm = 0;
    result.flags = no_flags();
    return result;
  endfunction

  // Each sample is classified in its strobe clock T_n and confirmed in the
  // clock that reads armed_i for it. tick() adds the clocks of the ports.
  class detector_model extends raw_sample_sink;
    detect_cfg_t     cfg;

    // Predicted response, cleared by reset only
    int              ref_history [RefHistoryLength];
    longint          lag;

    // Filter state, cleared by every restart
    int              x_history   [HistoryLength];
    int              window_last;
    int              delay_last;
    int              since_restart;
    int              slope;
    int              step_run;
    int              release_run;
    longint          sample_count;

    // Ports in the clock after the last tick()
    longint          clock;
    detect_pending_t pipe        [$];
    bit              d_valid;
    int              d;
    bit              sample_valid;
    detect_result_t  sample;
    bit              filled;

    // Results of raw_sample()
    detect_result_t  results     [$];

    function new();
      cfg = CfgDefault.detect;
      reset();
    endfunction

    // Settings are left alone, as in the compensator model
    virtual function void reset();
      foreach (ref_history[k]) ref_history[k] = 0;
      lag = 0;
      restart();
      window_last = 0;
      delay_last = 0;
      sample_count = 0;
      clock = 0;
      pipe.delete();
      d_valid = 1'b0;
      d = 0;
      sample_valid = 1'b0;
      sample = no_result();
      filled = 1'b0;
      results.delete();
    endfunction

    function void restart();
      foreach (x_history[k]) x_history[k] = 0;
      since_restart = 0;
      slope = 0;
      step_run = 0;
      release_run = 0;
    endfunction

    // As a front-end sink the runs count as armed
    virtual function void raw_sample(raw_sample_t raw);
      detect_result_t result;

      result = classify(raw.code, raw.vref);
      confirm(result, 1'b1);
      results.push_back(result);
    endfunction

    function int predict(int vref);
      longint delayed;
      longint target;
      int latency;
      int predicted;

      latency = int'(cfg.predict_latency);
      delayed = latency == 0 ? longint'(vref) : longint'(ref_history[latency-1]);
      target = delayed <<< LagFracW;
      lag = lag + ((target - lag) >>> int'(cfg.predict_shift));
      predicted = cfg.predict_en ? int'((target - lag + 128) >>> LagFracW) : 0;

      for (int k = RefHistoryLength - 1; k > 0; k--) ref_history[k] = ref_history[k-1];
      ref_history[0] = vref;
      return predicted;
    endfunction

    // Sample n with the settings of its strobe clock
    function detect_result_t classify(int code, int vref);
      detect_result_t result;
      int window;
      int delay;
      int sum;
      int past;

      window = clamp_window(int'(cfg.window));
      delay = clamp_window(int'(cfg.delay));
      sample_count++;
      result = no_result();
      result.index = sample_count;
      result.confirm = int'(cfg.confirm);

      result.predicted = predict(vref);
      result.x = int'(sat(longint'(code) - longint'(result.predicted), FilterInMin, FilterInMax));

      // Restart on a changed M or D, and on the first sample after reset
      if (window != window_last || delay != delay_last) begin
        restart();
        result.restart = 1'b1;
      end
      window_last = window;
      delay_last = delay;

      for (int k = HistoryLength - 1; k > 0; k--) x_history[k] = x_history[k-1];
      x_history[0] = result.x;
      sum = 0;
      past = 0;
      for (int k = 0; k < window; k++) begin
        sum += x_history[k];
        past += x_history[k+delay];
      end

      if (since_restart <= window + delay) since_restart++;
      result.fill = since_restart <= window + delay;
      result.d = result.fill ? 0 : int'(sat(longint'(sum - past), DetectMin, DetectMax));
      result.flags.sum = sum;
      result.flags.past = past;

      result.step_sample = !result.fill && result.d >= int'(cfg.step_level);
      result.release_sample = !result.fill && -result.d >= int'(cfg.release_level);
      result.flags.relock = !result.fill && result.d >= int'(cfg.relock_step_level);
      result.flags.step_return = result.d < int'(cfg.step_exit_level);
      result.flags.release_return = -result.d < int'(cfg.release_exit_level);

      if (!result.fill && !result.step_sample) slope = slope - (slope >>> 3) + result.d;
      result.flags.slope = slope;
      return result;
    endfunction

    // Runs of a sample, with armed_i of the clock that reads it
    function void confirm(ref detect_result_t result, input bit armed);
      if (!armed) begin
        disarm();
        return;
      end
      step_run = result.step_sample ? (step_run < RunMax ? step_run + 1 : RunMax) : 0;
      release_run = result.release_sample ? (release_run < RunMax ? release_run + 1 : RunMax) : 0;
      result.flags.step_event = result.step_sample && step_run == result.confirm + 1;
      result.flags.release_event = result.release_sample && release_run == result.confirm + 1;
    endfunction

    function void disarm();
      step_run = 0;
      release_run = 0;
    endfunction

    function detect_ports_t ports();
      detect_ports_t result;

      result.d_valid = d_valid;
      result.d = d;
      result.filled = filled;
      result.sample_valid = sample_valid;
      result.sample = sample;
      return result;
    endfunction

    // One clock out of reset with the inputs of that clock. A sample in clock
    // T_n shows d in T_n + 5 and its flags in T_n + 6.
    function void tick(bit raw_valid, int code, int vref, bit armed);
      detect_pending_t entry;

      d_valid = 1'b0;
      sample_valid = 1'b0;
      if (!armed) disarm();

      // Flags registered in T_n + 5 with armed_i of that clock
      if (pipe.size() > 0 && pipe[0].due == clock + 1) begin
        entry = pipe.pop_front();
        confirm(entry.result, armed);
        sample_valid = 1'b1;
        sample = entry.result;
      end

      if (raw_valid) begin
        entry.due = clock + DetectSampleLatency;
        entry.result = classify(code, vref);
        pipe.push_back(entry);
      end

      // d shows in T_n + 5
      foreach (pipe[k]) begin
        if (pipe[k].due - (DetectSampleLatency - DetectDLatency) == clock + 1) begin
          d_valid = 1'b1;
          d = pipe[k].result.d;
          filled = !pipe[k].result.fill;
        end
      end
      clock++;
    endfunction
  endclass

  // Fast-response sequencer

  localparam int ElapsedMax = 1023;
  localparam int CountMax = 65535;
  localparam int SizeLandClocks = 3;
  localparam int SizeScaleFracW = 5;
  localparam int SizeScaleTable[16] = '{256, 256, 128, 85, 64, 51, 43, 37, 32, 32, 32, 32, 32, 32, 32, 32};

  typedef enum int {
    EXIT_NONE,
    EXIT_RETURN,
    EXIT_SIZE,
    EXIT_MAX,
    EXIT_DISARM
  } exit_reason_e;

  typedef struct {
    longint land;
    bit     qualifies;
    int     sum;
  } probe_t;

  // Sequencer ports of one clock
  typedef struct {
    fast_mode_e mode;
    bit         hold;
    bit         lockout;
    int         step_count;
    int         release_count;
  } fast_ports_t;

  // One clock per tick(); afterwards the members show the outputs of the next clock
  class fast_seq_model;
    fast_cfg_t    cfg;
    int           populated;

    fast_mode_e   mode;
    int           elapsed;
    int           lockout_left;
    bit           lockout_step;
    bit           reentry_block;
    bit           deferred_step;
    bit           length_ends;
    int           length;
    bit           size_pending;
    bit           size_can_end;
    bit           size_later;
    bit           length_later;
    bit           follow_armed;
    int           follow_length;
    probe_t       probes       [$];
    probe_t       latest_probe;
    longint       size_land;
    longint       size_value;
    int           sum_ref;
    int           slope_ref;
    int           step_count;
    int           release_count;
    longint       clock;

    // What the last tick() decided, for tests and cover counts
    bit           entered;
    bit           relock_entry;
    bit           deferred_entry;
    bit           follow_entry;
    bit           probe_taken;
    exit_reason_e exit_reason;
    longint       last_size;

    function new();
      cfg = CfgDefault.fast;
      populated = NumPhases;
      reset();
    endfunction

    function void reset();
      mode = MODE_LINEAR;
      elapsed = 0;
      lockout_left = 0;
      lockout_step = 1'b0;
      reentry_block = 1'b0;
      deferred_step = 1'b0;
      length_ends = 1'b0;
      length = 0;
      size_pending = 1'b0;
      size_can_end = 1'b0;
      size_later = 1'b0;
      length_later = 1'b0;
      follow_armed = 1'b0;
      follow_length = 0;
      probes.delete();
      latest_probe = '{0, 1'b0, 0};
      size_land = 0;
      size_value = 0;
      sum_ref = 0;
      slope_ref = 0;
      step_count = 0;
      release_count = 0;
      clock = 0;
      entered = 1'b0;
      relock_entry = 1'b0;
      deferred_entry = 1'b0;
      follow_entry = 1'b0;
      probe_taken = 1'b0;
      exit_reason = EXIT_NONE;
      last_size = 0;
    endfunction

    function bit hold();
      return mode != MODE_LINEAR;
    endfunction

    function bit set_all();
      return mode == MODE_STEP;
    endfunction

    function bit lockout();
      return lockout_left > 0;
    endfunction

    function bit freeze();
      return mode != MODE_LINEAR || lockout_left > 0;
    endfunction

    function fast_ports_t ports();
      fast_ports_t result;

      result.mode = mode;
      result.hold = hold();
      result.lockout = lockout();
      result.step_count = step_count;
      result.release_count = release_count;
      return result;
    endfunction

    // Gains are set for eight phases and scaled by 8/N of the populated count
    function longint scaled_gain(int gain);
      return (longint'(gain) * longint'(SizeScaleTable[populated & 15])) >> SizeScaleFracW;
    endfunction

    function longint size_of(int sum);
      longint jump;

      jump = longint'(sum) - longint'(sum_ref);
      return (scaled_gain(int'(cfg.step_gain)) * jump +
              scaled_gain(int'(cfg.slope_gain)) * longint'(slope_ref) + 32) >>> 6;
    endfunction

    // A probe sizes against the reference held for the chain, before the length limits
    function void start_probe(detect_flags_t flags);
      probe_t probe;

      probe.land = clock + SizeLandClocks;
      probe.qualifies = size_of(flags.sum) >
          longint'(follow_length) + scaled_gain(int'(cfg.follow_margin));
      probe.sum = flags.sum;
      probes.push_back(probe);
      latest_probe = probe;
      probe_taken = 1'b1;
    endfunction

    // Every sizing setting and the populated count are read in the decision
    // clock, and the length lands three clocks later. The entering sample's
    // length can end the STEP only when its size is at most the minimum,
    // because it sees just the start of a ramp.
    function void start_size(int sum, bit entering);
      last_size = size_of(sum);
      size_value = sat(last_size, longint'(cfg.step_min_clocks), longint'(cfg.step_max_clocks));
      size_can_end = !entering || last_size <= longint'(cfg.step_min_clocks);
      size_later = !entering;
      size_pending = 1'b1;
      size_land = clock + SizeLandClocks;
    endfunction

    function void tick(bit armed, bit valid, detect_flags_t flags);
      fast_mode_e next_mode;
      bit active;
      bit step_lockout;
      bit release_lockout;
      bit enter_step;
      bit enter_release;
      bit leave;
      bit keep_step;
      bit follow_due;
      bit probe;

      next_mode = mode;
      active = armed && cfg.enable;
      step_lockout = lockout_left > 0 && lockout_step;
      release_lockout = lockout_left > 0 && !lockout_step;
      enter_step = 1'b0;
      enter_release = 1'b0;
      leave = 1'b0;
      keep_step = 1'b0;
      entered = 1'b0;
      relock_entry = 1'b0;
      deferred_entry = 1'b0;
      follow_entry = 1'b0;
      probe_taken = 1'b0;
      exit_reason = EXIT_NONE;

      // Probe result of three clocks before
      follow_due = 1'b0;
      while (probes.size() > 0 && probes[0].land <= clock) begin
        if (probes[0].land == clock && probes[0].qualifies) follow_due = 1'b1;
        void'(probes.pop_front());
      end

      if (active) begin
        case (mode)
          MODE_LINEAR: begin
            if (follow_due && follow_armed) begin
              enter_step = 1'b1;
              follow_entry = 1'b1;
            end else if (valid && flags.step_event && !reentry_block && !step_lockout &&
                         !release_lockout) begin
              enter_step = 1'b1;
            end else if (valid && deferred_step && !flags.step_return && !reentry_block &&
                         !step_lockout) begin
              enter_step = 1'b1;
              deferred_entry = 1'b1;
            end else if (valid && flags.relock && !flags.step_return && !reentry_block &&
                         (step_lockout || release_lockout)) begin
              enter_step = 1'b1;
              relock_entry = 1'b1;
            end else if (valid && flags.release_event && !release_lockout) begin
              enter_release = 1'b1;
            end
          end
          MODE_STEP: begin
            if (valid && flags.step_return) exit_reason = EXIT_RETURN;
            else if (length_ends && elapsed + 1 >= length) exit_reason = EXIT_SIZE;
            else if (elapsed + 1 >= int'(cfg.step_max_clocks)) exit_reason = EXIT_MAX;
            else keep_step = 1'b1;
            leave = exit_reason != EXIT_NONE;
          end
          default: begin
            if (valid && flags.relock && !flags.step_return && !reentry_block) begin
              enter_step = 1'b1;
              relock_entry = 1'b1;
            end else if (valid && flags.release_return) begin
              exit_reason = EXIT_RETURN;
            end else if (elapsed + 1 >= int'(cfg.release_max_clocks)) begin
              exit_reason = EXIT_MAX;
            end
            leave = exit_reason != EXIT_NONE;
          end
        endcase
      end else if (mode != MODE_LINEAR) begin
        exit_reason = EXIT_DISARM;
      end

      // A sample in LINEAR that would relock while a follow-on is armed probes
      probe = active && mode == MODE_LINEAR && follow_armed && valid && flags.relock &&
          !flags.step_return && !enter_step && !enter_release;
      if (probe) start_probe(flags);

      // A sized exit arms the follow-on, entries and returns disarm it
      if (!active || enter_step || enter_release || (valid && flags.step_return)) begin
        follow_armed = 1'b0;
      end else if (exit_reason == EXIT_SIZE && length_later) begin
        follow_armed = 1'b1;
        follow_length = elapsed + 1;
      end

      // Sized length of the STEP, landing three clocks after its decision
      if (size_pending && size_land == clock) begin
        length = int'(size_value);
        length_ends = size_can_end;
        length_later = size_later;
        size_pending = 1'b0;
      end
      // A follow-on keeps the reference of the STEP that started the chain,
      // and its entering length can end it like the length of a later sample
      if (follow_entry) begin
        length_ends = 1'b0;
        start_size(latest_probe.sum, 1'b0);
      end else if (enter_step) begin
        sum_ref = flags.past < 0 ? 0 : flags.past;
        slope_ref = flags.slope;
        length_ends = 1'b0;
        // The entering sample sizes from sum - past, so whether it ends the STEP is unchanged
        start_size(flags.sum - flags.past + sum_ref, 1'b1);
      end else if (keep_step && valid) begin
        start_size(flags.sum, 1'b0);
      end

      // Lockouts and re-entry block
      if (!active || enter_step || enter_release) begin
        lockout_left = 0;
      end else if (leave) begin
        lockout_left = int'(cfg.lockout_clocks);
        lockout_step = mode == MODE_RELEASE;
      end else if (lockout_left > 0) begin
        lockout_left--;
      end

      // A step confirmed in the STEP lockout, or on the sample that ends a
      // RELEASE by its return or maximum, waits for the next sample that can start it
      if (!active || enter_step || enter_release || (valid && flags.step_return)) begin
        deferred_step = 1'b0;
      end else if (valid && flags.step_event && !reentry_block &&
                   ((mode == MODE_LINEAR && step_lockout) ||
                    (mode == MODE_RELEASE && exit_reason inside {EXIT_RETURN, EXIT_MAX}))) begin
        deferred_step = 1'b1;
      end

      if (!active) reentry_block = 1'b0;
      else if (enter_step) reentry_block = 1'b1;
      else if (valid && flags.step_return) reentry_block = 1'b0;

      // Mode and elapsed clocks
      if (!active || leave) next_mode = MODE_LINEAR;
      else if (enter_step) next_mode = MODE_STEP;
      else if (enter_release) next_mode = MODE_RELEASE;
      entered = enter_step || enter_release;
      if (next_mode != mode || entered) elapsed = 0;
      else if (elapsed < ElapsedMax) elapsed++;
      mode = next_mode;

      // Event counts, whatever the mode does
      if (valid && flags.step_event && step_count < CountMax) step_count++;
      if (valid && flags.release_event && release_count < CountMax) release_count++;
      clock++;
    endfunction
  endclass

  // Ripple canceller of the DPWM
  localparam int CancelSlots = 8;
  localparam int CancelSlotClocks = 64;
  localparam longint CancelDutyMax = (64'sd1 <<< DutyW) - 1;
  localparam longint CancelEstimateMax = 256 * CancelDutyMax + 7;
  localparam longint CancelSumLimit = 64'sd1 <<< 24;
  localparam int CancelCorrectionLimit = 1024;

  typedef enum int {
    CANCEL_BYPASS,
    CANCEL_RESEED,
    CANCEL_CORRECTED,
    CANCEL_OUT_OF_SLOT
  } cancel_action_e;

  function automatic bit cancel_count(int active);
    return active >= 2;
  endfunction

  // Learning shift of the estimates, 1/16 at eight phases and 1/4 below
  function automatic int cancel_shift(int active);
    return active == 8 ? 4 : 2;
  endfunction

  class canceller_model;
    longint         estimate       [CancelSlots];
    longint         sum;
    int             previous_slot;
    bit             seeded;
    int             previous_active;

    // Latest strobe
    int             u_out;
    int             correction;
    int             slot;
    cancel_action_e action;

    // Counts since reset
    longint         strobes;
    longint         bypassed;
    longint         reseeds;
    longint         corrected;
    longint         out_of_slot;
    int             largest_correction;
    bit             range_ok;

    function new();
      reset();
    endfunction

    function void reset();
      foreach (estimate[i]) estimate[i] = 0;
      sum = 0;
      previous_slot = 0;
      seeded = 1'b0;
      previous_active = 0;
      u_out = 0;
      correction = 0;
      slot = 0;
      action = CANCEL_BYPASS;
      strobes = 0;
      bypassed = 0;
      reseeds = 0;
      corrected = 0;
      out_of_slot = 0;
      largest_correction = 0;
      range_ok = 1'b1;
    endfunction

    // Deviation of a slot from the mean, in duty LSB, rounded half up
    function int slot_deviation(int s);
      return int'(sat((8 * estimate[s] - sum + 1024) >>> 11, -CancelCorrectionLimit,
                      CancelCorrectionLimit - 1));
    endfunction

    // One clock out of reset with the inputs of that clock. With a strobe,
    // u_out is u' of that strobe and the state is the one after it. The
    // estimates learn in every mode, also from the u held in a fast mode.
    function void tick(bit switching, int active, int carrier, bit strobe, int u);
      bit     engaged;
      int     shift;
      longint change;

      engaged = switching && cancel_count(active);
      if (!engaged || active != previous_active) seeded = 1'b0;
      previous_active = active;
      if (!strobe) return;

      strobes++;
      slot = (carrier % CarrierCounts) / CancelSlotClocks;
      correction = 0;
      u_out = u;
      if (!engaged) begin
        action = CANCEL_BYPASS;
        bypassed++;
      end else if (!seeded) begin
        action = CANCEL_RESEED;
        reseeds++;
        foreach (estimate[i]) estimate[i] = 256 * longint'(u);
        sum = 2048 * longint'(u);
        seeded = 1'b1;
      end else begin
        if (slot == (previous_slot + 1) % CancelSlots) begin
          action = CANCEL_CORRECTED;
          corrected++;
          correction = slot_deviation(slot);
          if (correction > largest_correction) largest_correction = correction;
          if (-correction > largest_correction) largest_correction = -correction;
        end else begin
          action = CANCEL_OUT_OF_SLOT;
          out_of_slot++;
        end
        u_out = int'(sat(longint'(u) - correction, 0, CancelDutyMax));
        shift = cancel_shift(active);
        change = (longint'(u) <<< (8 - shift)) - ((estimate[slot] + (1 <<< (shift - 1))) >>> shift);
        estimate[slot] += change;
        sum += change;
        if (estimate[slot] < 0 || estimate[slot] > CancelEstimateMax || sum < 0 ||
            sum >= CancelSumLimit)
          range_ok = 1'b0;
      end
      previous_slot = slot;
    endfunction
  endclass

  // Pair average of the DPWM duty register at four phases
  localparam int PairAverageCount = 4;

  class pair_average_model;
    int     previous_u;
    bit     paired;
    int     previous_active;

    // Latest strobe
    int     duty;
    bit     averaged;

    // Counts since reset
    longint strobes;
    longint averages;

    function new();
      reset();
    endfunction

    function void reset();
      previous_u = 0;
      paired = 1'b0;
      previous_active = 0;
      duty = 0;
      averaged = 1'b0;
      strobes = 0;
      averages = 0;
    endfunction

    // One clock out of reset with the inputs of that clock. With a strobe, u is
    // the canceller output u' of that strobe and duty is what the duty register
    // takes from it.
    function void tick(bit switching, int active, bit linear, bit strobe, int u);
      bit engaged;

      engaged = switching && active == PairAverageCount && linear;
      if (!engaged || active != previous_active) paired = 1'b0;
      previous_active = active;
      if (!strobe) return;

      strobes++;
      averaged = engaged && paired;
      if (averaged) begin
        duty = (u + previous_u + 1) >> 1;
        averages++;
      end else begin
        duty = u;
      end
      previous_u = u;
      if (engaged) paired = 1'b1;
    endfunction
  endclass

endpackage
