// Clock-level models of the phase manager, the balance trims and the AVP code
package bvr_balance_model_pkg;

  import bvr_pkg::*;

  localparam int TrimFracW = 22;
  localparam int AvpMax = 511;
  localparam int AvpFineMax = 16 * AvpMax;
  localparam int DwellMax = 65535;
  localparam int DropCountMax = 255;
  localparam int TotalLatency = 4;
  localparam int PassLatency = 19;
  localparam int AvpLatency = 5;
  localparam int LeaveWeightMax = 8;
  localparam int RiseAllowance = 8;
  localparam int RiseFactor = 2;
  localparam int PredictLatency = 2;
  localparam int DemandShift = 2;
  localparam int DemandFracW = 8;
  localparam int DemandLevel = 256;
  localparam int FallHoldMax = 4095;
  localparam int ShareMax = 511;
  localparam int TrimMax = 511;
  localparam longint ReciprocalTable[NumPhases+1] = '{0, 32768, 16384, 10923, 8192, 6554, 5461, 4681, 4096};

  // Floor shift of a signed value
  function automatic longint shift_floor(longint value, int amount);
    return value >>> amount;
  endfunction

  function automatic longint sat(longint value, longint low, longint high);
    if (value > high) return high;
    if (value < low) return low;
    return value;
  endfunction

  // Inputs of one clock as the phase manager sees them
  typedef struct {
    phase_cfg_t  cfg;
    int          populated;
    seq_state_e  state;
    bit          cycle_start;
    bit          total_valid;
    int          total;
    phase_mask_t isense_valid;
    int          isense[NumPhases];
    bit          set_all;
    bit          freeze;
    bit          duty_valid;
    int          duty;
    int          vref;
    int          kff;
    bit          fast_enable;
  } phase_in_t;

  // Phase manager, one call of tick() per clock out of reset
  // After tick() the fields hold the registers of the next clock.
  class phase_mgr_model;
    int n;
    bit dropping;
    int dwell;
    int timeout;
    bit zero_seen;
    longint z;
    int latest_total;

    // Latest code and rise per phase, and the predicted total on its way to the rules
    int code[NumPhases];
    int rise[NumPhases];
    int predicted_pipe[PredictLatency];
    int predicted;

    // Filtered duty command and the demand flag on its way to the rules
    longint duty_filter;
    int fall_hold;
    int previous_vref;
    bit demand_pipe[PredictLatency];
    bit demand;

    // What the last clock decided, for the tests
    int rule;
    bit drop_started;
    bit drop_timed_out;
    bit drop_cancelled;

    function new();
      reset();
    endfunction

    function void reset();
      n = NumPhases;
      dropping = 0;
      dwell = 0;
      timeout = 0;
      zero_seen = 0;
      z = 0;
      latest_total = 0;
      foreach (code[k]) code[k] = 0;
      foreach (rise[k]) rise[k] = 0;
      foreach (predicted_pipe[i]) predicted_pipe[i] = 0;
      predicted = 0;
      duty_filter = 0;
      fall_hold = 0;
      previous_vref = 0;
      foreach (demand_pipe[i]) demand_pipe[i] = 0;
      demand = 0;
      rule = 0;
      drop_started = 0;
      drop_timed_out = 0;
      drop_cancelled = 0;
    endfunction

    function int filtered();
      return int'(z >> 8);
    endfunction

    // The count output follows the populated count outside ON or when disabled
    function int active(phase_in_t in);
      return (in.state == SEQ_ON && in.cfg.enable) ? n : in.populated;
    endfunction

    // Predicted total of the active phases from the codes and rises of this clock
    function int predict(int count);
      int level;
      int excess;
      level  = 0;
      excess = 0;
      for (int k = 0; k < count && k < NumPhases; k++) begin
        level += code[k];
        excess += rise[k] - RiseAllowance;
      end
      return level + RiseFactor * ((excess > 0) ? excess : 0);
    endfunction

    // Duty asked of every active phase beyond the feedforward duty, above the
    // level, with fast mode on and no fall of the reference in the last 4096 clocks
    function bit demand_of(phase_in_t in);
      longint feedforward;
      feedforward = (longint'(in.vref) * longint'(in.kff)) >> 16;
      return (duty_filter >> DemandFracW) - feedforward > DemandLevel && in.fast_enable &&
          in.vref >= previous_vref && fall_hold == 0;
    endfunction

    // Count after an add: the smallest that carries the predicted total at the
    // add level, at least one more and at most the populated count
    function int add_target(phase_in_t in);
      int target;
      target = NumPhases;
      for (int count = NumPhases - 1; count >= 1; count--) begin
        if (predicted <= count * int'(in.cfg.add_level)) target = count;
      end
      if (target < n + 1) target = n + 1;
      if (target > in.populated) target = in.populated;
      return target;
    endfunction

    function void tick(phase_in_t in);
      int next_n;
      bit next_dropping;
      bit restart;
      bit ready;
      bit zero_now;
      int ip;
      int leaving;
      int floor;

      ip = filtered();
      predicted = predicted_pipe[PredictLatency-1];
      demand = demand_pipe[PredictLatency-1];
      floor = int'(in.cfg.min_active) < in.populated ? int'(in.cfg.min_active) : in.populated;
      next_n = n;
      next_dropping = dropping;
      restart = 0;
      drop_started = 0;
      drop_timed_out = 0;
      drop_cancelled = 0;
      ready = zero_seen || (timeout + 1 >= int'(in.cfg.drop_timeout_cycles));
      leaving = n - 1;

      if (in.set_all) begin
        rule = 1;
        next_n = in.populated;
        next_dropping = 0;
        restart = 1;
      end else if (in.state != SEQ_ON || !in.cfg.enable) begin
        rule = 2;
        next_n = in.populated;
        next_dropping = 0;
        restart = 1;
      end else if (n > in.populated) begin
        rule = 3;
        next_n = in.populated;
        next_dropping = 0;
        restart = 1;
      end else if (in.freeze) begin
        rule = 4;
        next_dropping = 0;
        restart = 1;
      end else if (dropping && (predicted > n * int'(in.cfg.add_level) || demand ||
                                (in.cycle_start && n <= floor))) begin
        rule = 5;
        next_dropping = 0;
        drop_cancelled = 1;
        restart = 1;
      end else if (!dropping && n < in.populated && (predicted > n * int'(in.cfg.add_level) ||
                                                     demand || (in.cycle_start && n < floor))) begin
        rule = 6;
        next_n = demand ? in.populated : add_target(in);
        restart = 1;
      end else if (in.cycle_start && dropping && ready) begin
        rule = 7;
        next_n = n - 1;
        next_dropping = 0;
        restart = 1;
        drop_timed_out = !zero_seen;
      end else if (in.cycle_start && !dropping && n > floor &&
                   ip < (n - 1) * int'(in.cfg.drop_level) &&
                   dwell + 1 >= int'(in.cfg.dwell_cycles)) begin
        rule = 8;
        next_dropping = 1;
        drop_started = 1;
      end else begin
        rule = 9;
      end

      // Low sample of the leaving phase, taken while the flag is set
      // A code of 0 is left out because it may hide a phase pushed below zero.
      zero_now = dropping && leaving >= 0 && leaving < NumPhases && in.isense_valid[leaving] &&
          in.isense[leaving] > 0 && in.isense[leaving] < int'(in.cfg.zero_level);

      if (drop_started) timeout = 0;
      else if (dropping && in.cycle_start && timeout < DropCountMax) timeout++;
      if (!dropping) zero_seen = 0;
      else if (zero_now) zero_seen = 1;

      if (restart) dwell = 0;
      else if (in.cycle_start && dwell < DwellMax) dwell++;

      if (in.total_valid) begin
        z = z + shift_floor((longint'(in.total) <<< 8) - z, 4);
        latest_total = in.total;
      end

      // Predicted total of this clock, then the codes and rises of the next
      for (int i = PredictLatency - 1; i > 0; i--) predicted_pipe[i] = predicted_pipe[i-1];
      predicted_pipe[0] = predict(active(in));
      for (int i = PredictLatency - 1; i > 0; i--) demand_pipe[i] = demand_pipe[i-1];
      demand_pipe[0] = demand_of(in);
      if (in.vref < previous_vref) fall_hold = FallHoldMax;
      else if (fall_hold > 0) fall_hold--;
      previous_vref = in.vref;
      if (in.duty_valid) begin
        duty_filter = duty_filter +
            shift_floor((longint'(in.duty) <<< DemandFracW) - duty_filter, DemandShift);
      end
      for (int k = 0; k < NumPhases; k++) begin
        if (in.state != SEQ_ON || !in.cfg.enable || k >= active(in)) begin
          code[k] = 0;
          rise[k] = 0;
        end else if (in.isense_valid[k]) begin
          rise[k] = in.isense[k] - code[k];
          code[k] = in.isense[k];
        end
      end

      n = next_n;
      dropping = next_dropping;
    endfunction
  endclass

  // Inputs of one clock as the balance sees them
  typedef struct {
    balance_cfg_t cfg;
    seq_state_e   state;
    bit           cycle_start;
    int           n;
    bit           dropping;
    bit           fast;
    phase_mask_t  isense_valid;
    int           isense[NumPhases];
    phase_mask_t  driven;
  } balance_in_t;

  typedef struct {
    longint clock;
    int     n;
    longint limit;
    longint increment[NumPhases];
    int     share[NumPhases];
  } pass_t;

  // Current balance, one call of tick() per clock out of reset
  // After tick() the fields hold the registers of the next clock. A pass is
  // computed in its cycle-start clock t and its increments are written in
  // clock t + 18, unless a clear of every trim or a count change came in
  // between, and the trims show the rounding one clock after that. pass_saturated is judged on the accumulators of
  // the pass clock.
  class balance_model;
    int latest[NumPhases];
    longint acc[NumPhases];
    int share[NumPhases];
    bit fast_seen;
    int trims[NumPhases];
    int weight;
    int previous_n;
    longint now;

    // Total pipeline
    longint total_due;
    int total_pending;
    bit total_valid;
    int total;

    pass_t passes[$];
    bit pass_written;
    bit pass_saturated;
    int passes_done;
    longint last_mean;
    bit pass_boosted;

    function new();
      reset();
    endfunction

    function void reset();
      foreach (latest[k]) latest[k] = 0;
      foreach (acc[k]) acc[k] = 0;
      foreach (share[k]) share[k] = 0;
      fast_seen = 0;
      foreach (trims[k]) trims[k] = 0;
      weight = LeaveWeightMax;
      previous_n = NumPhases;
      now = 0;
      total_due = -1;
      total_pending = 0;
      total_valid = 0;
      total = 0;
      passes.delete();
      pass_written = 0;
      pass_saturated = 0;
      passes_done = 0;
      last_mean = 0;
      pass_boosted = 0;
    endfunction

    // Outputs of the next clock in one call, for a checker that reads them every clock
    function void outputs(output int latest_out[NumPhases], output int trims_out[NumPhases],
                          output bit total_valid_out, output int total_out);
      latest_out = latest;
      trims_out = trims;
      total_valid_out = total_valid;
      total_out = total;
    endfunction

    // Accumulator rounded to nearest with halves upward, plus the share term
    function int trim(int phase);
      longint rounded;
      rounded = (acc[phase] + (longint'(1) <<< (TrimFracW - 1))) >>> TrimFracW;
      return int'(sat(rounded + share[phase], -TrimMax, TrimMax));
    endfunction

    function void tick(balance_in_t in);
      int snapshot[NumPhases];
      int sum;
      int w;
      int big_w;
      longint a_sum;
      longint mean;
      longint limit;
      longint next_acc[NumPhases];
      int next_share[NumPhases];
      int gain;
      int shift;
      bit clear_all;
      bit count_change;
      bit pass_now;
      pass_t pass;

      // Trim register, from the accumulators of this clock
      foreach (trims[k]) trims[k] = trim(k);

      // Latest codes
      for (int k = 0; k < NumPhases; k++) begin
        if (!in.driven[k]) latest[k] = 0;
        else if (in.isense_valid[k]) latest[k] = in.isense[k];
      end

      // Snapshot and total
      sum = 0;
      for (int k = 0; k < NumPhases; k++) begin
        snapshot[k] = (k < in.n) ? latest[k] : 0;
        sum += snapshot[k];
      end
      total_valid = 0;
      if (total_due == now) begin
        total_valid = 1;
        total = total_pending;
      end
      if (in.cycle_start) begin
        total_due = now + TotalLatency - 1;
        total_pending = sum;
      end

      // Leave weight
      count_change = in.n != previous_n;
      // A lockout is LINEAR and takes passes, only STEP and RELEASE hold the trims
      pass_now = in.cycle_start && in.state == SEQ_ON && in.cfg.enable && !in.fast &&
          !count_change;
      w = weight;
      if (pass_now) begin
        if (in.dropping) w = (w > 0) ? w - 1 : 0;
        else w = (w < LeaveWeightMax) ? w + 1 : LeaveWeightMax;
      end
      if (count_change || in.state != SEQ_ON) w = LeaveWeightMax;

      // Pass
      if (pass_now && in.n > 0) begin
        big_w = LeaveWeightMax * (in.n - 1) + w;
        a_sum = 0;
        for (int k = 0; k < in.n; k++) a_sum += acc[k];
        mean = (shift_floor(a_sum, 19) * ReciprocalTable[in.n]) <<< 4;
        gain = int'(in.cfg.gain_shift);
        limit = (in.cfg.trim_limit < 0) ? 0 : longint'(in.cfg.trim_limit) <<< TrimFracW;
        pass.clock = now;
        pass.n = in.n;
        pass.limit = limit;
        for (int k = 0; k < NumPhases; k++) pass.increment[k] = 0;
        for (int k = 0; k < NumPhases; k++) pass.share[k] = 0;
        // A fast mode since the last cycle start leaves the share term at 0
        // Each term is the step of the rounded running sum, so the terms add up to zero
        if (!fast_seen && !in.dropping) begin
          longint running;
          longint rounded;
          longint rounded_before;
          running = 0;
          rounded_before = 0;
          for (int k = 0; k < in.n; k++) begin
            running += longint'(sum) - longint'(in.n) * snapshot[k];
            rounded = (running * ReciprocalTable[in.n] + 8192) >>> 14;
            pass.share[k] = int'(sat(rounded - rounded_before, -ShareMax, ShareMax));
            rounded_before = rounded;
          end
        end
        pass_saturated = 0;
        for (int k = 0; k < in.n; k++) begin
          longint error;
          longint value;
          error = longint'((k == in.n - 1) ? w : LeaveWeightMax) * sum -
              longint'(big_w) * snapshot[k];

          // An empty leaving phase counts as -1 A so its trim is steered back up
          if (k == in.n - 1 && in.dropping && snapshot[k] == 0)
            error = longint'(w) * sum + longint'(LeaveWeightMax) * big_w;

          shift = 15 - gain;
          if (k == in.n - 1 && in.dropping) shift = (19 - gain < 15) ? 19 - gain : 15;
          pass.increment[k] = (error <<< shift) - mean;
          value = acc[k] + pass.increment[k];
          if (value > limit || value < -limit) pass_saturated = 1;
        end
        passes.push_back(pass);
        passes_done++;
        last_mean = mean;
        pass_boosted = in.dropping;
      end

      // Accumulator registers
      // A count change or a clear of every trim cancels a pass in flight.
      clear_all = in.state == SEQ_OFF || in.state == SEQ_SOFT_START || in.state == SEQ_FAULT ||
          !in.cfg.enable || count_change;
      if (clear_all) passes.delete();
      foreach (next_acc[k]) next_acc[k] = acc[k];
      foreach (next_share[k]) next_share[k] = share[k];
      pass_written = 0;
      if (passes.size() > 0 && passes[0].clock + PassLatency - 1 == now) begin
        pass = passes.pop_front();
        pass_written = 1;
        for (int k = 0; k < NumPhases; k++)
        if (k < pass.n && k < in.n) begin
          next_acc[k] = sat(acc[k] + pass.increment[k], -pass.limit, pass.limit);
          next_share[k] = pass.share[k];
        end
      end
      for (int k = 0; k < NumPhases; k++) begin
        if (clear_all || k >= in.n) begin
          next_acc[k] = 0;
          next_share[k] = 0;
        end
      end
      foreach (acc[k]) acc[k] = next_acc[k];
      foreach (share[k]) share[k] = next_share[k];

      // STEP or RELEASE in any clock from the latest cycle start on
      fast_seen = in.fast || (fast_seen && !in.cycle_start);

      weight = w;
      previous_n = in.n;
      now++;
    endfunction

    // Mean of the active trims, in duty LSB
    function real mean_trim(int n);
      real sum;
      sum = 0.0;
      for (int k = 0; k < n; k++) sum += real'(trims[k]);
      return (n > 0) ? sum / n : 0.0;
    endfunction
  endclass

  // Load line, one call of tick() per clock out of reset
  class load_line_model;
    longint y;
    int avp;
    int last_fine;
    longint now;
    longint result_due[$];
    int result_value[$];
    // Filter state and resistance as the pipeline stages take them
    longint y_due[$];
    longint y_clock[$];

    function new();
      reset();
    endfunction

    function void reset();
      y = 0;
      avp = 0;
      last_fine = 0;
      now = 0;
      result_due.delete();
      result_value.delete();
      y_due.delete();
      y_clock.delete();
    endfunction

    // Offset v with 4 fraction bits
    function int fine_of(longint filter_state, int resistance);
      longint current;
      longint product;
      longint scaled;
      longint value;
      current = filter_state >> 11;
      product = current * resistance;
      scaled = (product >> 7) * 52429;
      value = scaled >> 17;
      return (value > AvpFineMax) ? AvpFineMax : int'(value);
    endfunction

    // Output c after a result v, with c and h of the comparison clock
    function int moved_code(int fine, int code, int hysteresis);
      int distance;
      distance = fine - 16 * code;
      if (distance < 0) distance = -distance;
      return (distance > 8 + hysteresis) ? (fine + 8) >> 4 : code;
    endfunction

    // The new y holds from s + 2 and is multiplied there with R of that
    // clock. The offset is compared with c and h in s + 4 and shows from s + 5.
    function void tick(bit total_valid, int total, load_line_cfg_t cfg);
      int next_avp;
      if (y_due.size() > 0 && y_clock[0] + 2 == now) begin
        result_due.push_back(now + 2);
        result_value.push_back(fine_of(y_due[0], int'(cfg.resistance)));
        void'(y_due.pop_front());
        void'(y_clock.pop_front());
      end
      next_avp = avp;
      if (result_due.size() > 0 && result_due[0] == now) begin
        last_fine = result_value[0];
        next_avp = moved_code(result_value[0], avp, int'(cfg.hysteresis));
        void'(result_due.pop_front());
        void'(result_value.pop_front());
      end
      if (!cfg.enable) next_avp = 0;
      if (total_valid) begin
        y = y + shift_floor((longint'(total) <<< 15) - y, int'(cfg.filter_shift));
        y_due.push_back(y);
        y_clock.push_back(now);
      end
      avp = next_avp;
      now++;
    endfunction
  endclass

endpackage
