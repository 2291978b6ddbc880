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
    longint    deriv_prev;
    longint    x_prev;
    longint    u_hold;
    longint    u_prev;
    bit        start_pending;
    bit        prev_held;
    bit        prev_bank;
    bit        sat_high;
    bit        sat_low;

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
      deriv_prev = 0;
      x_prev = 0;
      u_hold = 0;
      u_prev = 0;
      start_pending = 1'b1;
      prev_held = 1'b0;
      prev_bank = 1'b0;
      sat_high = 1'b0;
      sat_low = 1'b0;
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

    function longint integ_output();
      return sat(integ >>> AccFracW, u_min(), u_max());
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
      longint s_new;
      longint u_target;

      kp = longint'(bank_coef[in.bank].kp);
      ki = longint'(bank_coef[in.bank].ki);
      kd = longint'(bank_coef[in.bank].kd);
      kf = longint'(bank_coef[in.bank].kf);
      x = longint'(in.x);
      p = (kp * x) <<< 2;

      out.kind = UPDATE_NORMAL;
      out.u = 0;
      out.p = p;
      out.s = 0;

      // Pick the kind
      if (!in.run) out.kind = UPDATE_STOPPED;
      else if (in.hold) out.kind = UPDATE_HELD;
      else if (prev_held || in.hold_seen) out.kind = UPDATE_EXIT;
      else if (start_pending) out.kind = UPDATE_START;
      else if (in.bank != prev_bank) out.kind = UPDATE_SWAP;

      case (out.kind)
        UPDATE_STOPPED: begin
          integ = 0;
          deriv_prev = 0;
          x_prev = x;
          u_hold = 0;
          prev_held = 1'b0;
          start_pending = 1'b1;
          out.u = 0;
          out.s = 0;
        end

        UPDATE_HELD: begin
          if (!prev_held) u_hold = integ_output();
          prev_held = 1'b1;
          start_pending = 1'b0;
          out.u = u_hold;
          out.s = u_hold <<< AccFracW;
        end

        UPDATE_NORMAL: begin
          d_int = (ki * x + 2) >>> 2;
          dx = x - x_prev;
          deriv = sat(
              ((kf * deriv_prev + (64'sd1 <<< 15)) >>> 16) + ((kd * dx + (64'sd1 <<< 5)) >>> 6),
              DerivMin,
              DerivMax
          );
          integ_new = sat(integ + d_int, AccMin, AccMax);
          s_new = p + integ_new + (deriv <<< 12);

          // Conditional integration
          if (((s_new >>> AccFracW) > u_max() && d_int > 0) ||
              ((s_new >>> AccFracW) < u_min() && d_int < 0)) begin
            integ_new = integ;
          end

          out.s = p + integ_new + (deriv <<< 12);
          out.u = sat(out.s >>> AccFracW, u_min(), u_max());
          integ = integ_new;
          deriv_prev = deriv;
          x_prev = x;
          prev_held = 1'b0;
        end

        default: begin
          // Exit, start and swap are preloads that differ only in the target.
          // An exit and a swap both hand back at the previous output, which
          // is u_hold when the previous update was held.
          if (out.kind == UPDATE_START) begin
            u_target = sat((longint'(in.vref) * longint'(cfg.kff)) >>> KffFracW, u_min(), u_max());
          end else begin
            u_target = u_prev;
          end

          integ = sat((u_target <<< AccFracW) - p, AccMin, AccMax);
          deriv_prev = 0;
          x_prev = x;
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
      out.d = deriv_prev;

      u_prev = out.u;
      prev_bank = in.bank;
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

endpackage
