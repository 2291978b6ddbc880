// Behavioural model of the DPWM pins, clock by clock
module tb_dpwm_model
  import bvr_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  dpwm_cfg_t                    cfg,
    input  logic                         duty_valid,
    input  duty_t                        duty,
    input  trim_array_t                  trim,
    input  phase_count_t                 active_count,
    input  fast_mode_e                   mode,
    input  logic                         switching,
    input  logic                         fault,
    input  logic                         hold_low,
    output logic         [NumPhases-1:0] pwm,
    output logic         [NumPhases-1:0] oe,
    output logic         [NumPhases-1:0] phase_start,
    output logic                         cycle_start,
    output duty_t                        duty_register
);

  localparam int Period = 512;
  localparam int Lead = 4;
  localparam int LongAgo = -1_000_000;
  localparam int Slots = 8;
  localparam int SlotClocks = Period / Slots;
  localparam int DutyMax = 8191;
  localparam int CreditMin = -2048;
  localparam int CreditMax = 2047;
  localparam int RepayMax = 64;
  localparam int BookDelay = 5;
  localparam int RemoveDelay = 6;
  localparam int Reciprocal[NumPhases+1] = '{0, 32768, 16384, 10923, 8192, 6554, 5461, 4681, 4096};

  typedef enum int {
    PIN_TRI,
    PIN_LOW,
    PIN_HIGH
  } pin_e;

  // Phase state
  int now;
  duty_t duty_held;
  pin_e pin[NumPhases];
  int level_since[NumPhases];
  bit step_pulse[NumPhases];
  bit serving[NumPhases];
  bit serve_next[NumPhases];
  bit step_join[NumPhases];
  int cycle_begin[NumPhases];
  int cycle_length[NumPhases];
  int end_offset[NumPhases];
  int on_count[NumPhases];
  int dither_cycle[NumPhases];
  int next_offset[NumPhases];
  int next_length[NumPhases];
  int next_count[NumPhases];
  bit driving[NumPhases];

  // On-time credit state, and what it did
  int credit[NumPhases];
  bit pending[NumPhases];
  int count_change[NumPhases];
  bit count_fast[NumPhases];
  bit booking[NumPhases];
  int booking_clock[NumPhases];
  int booking_change[NumPhases];
  int booking_base[NumPhases];
  int removal_clock[$];
  int removal_mean[$];
  bit removal_set[$][NumPhases];
  fast_mode_e previous_mode;
  int repayment_of[NumPhases];
  int repaid;
  int removals;

  // Ripple canceller state, and what the latest strobe did
  longint estimate[Slots];
  longint estimate_sum;
  int previous_slot;
  int previous_count;
  bit seeded;
  int last_correction;
  int last_corrected;
  int bypassed;
  int reseeds;
  int in_slot;
  int out_of_slot;

  // Pair average state, and what the strobes did
  int previous_output;
  bit paired;
  int averaged;
  int unaveraged;

  function automatic int spec_offset(int count, int phase);
    if (count < 1 || count > NumPhases || phase >= count) return 0;
    return (2 * phase * Period + count) / (2 * count);
  endfunction

  // Offsets of every phase at every count, worked out once
  int offset_of[1 << PhaseCountW][NumPhases];

  initial begin
    foreach (offset_of[count, phase]) offset_of[count][phase] = spec_offset(count, phase);
  end

  function automatic int bitrev4(int value);
    return ((value & 1) << 3) | ((value & 2) << 1) | ((value & 4) >> 1) | ((value & 8) >> 3);
  endfunction

  function automatic int wrap_delta(int delta);
    int wrapped = ((delta % Period) + Period) % Period;
    return (wrapped >= Period / 2) ? wrapped - Period : wrapped;
  endfunction

  function automatic int cycle_count(int level, int dither_index, bit dither_on, int ton, int toff,
                                     int length, int repayment);
    int count = (level >> 4) - repayment;
    if (dither_on && (level % 16) > bitrev4(dither_index)) count++;
    if (count <= 0) return 0;
    if (count < ton) return ton;
    if (count > length - toff) return (length - toff < 0) ? 0 : length - toff;
    return count;
  endfunction

  function automatic int sat_credit(int value);
    if (value < CreditMin) return CreditMin;
    if (value > CreditMax) return CreditMax;
    return value;
  endfunction

  function automatic bit canceller_count(int count);
    return count >= 2;
  endfunction

  function automatic int canceller_shift(int count);
    return count == NumPhases ? 4 : 2;
  endfunction

  // u' of a strobe of u in this clock, with the state update of the specification
  function automatic int ripple_strobe(int u, int slot, bit engaged, int count);
    int corrected = u;
    last_correction = 0;
    if (!engaged) begin
      bypassed++;
    end else if (!seeded) begin
      reseeds++;
      for (int i = 0; i < Slots; i++) estimate[i] = 256 * longint'(u);
      estimate_sum = 2048 * longint'(u);
      seeded = 1;
    end else begin
      if (slot != (previous_slot + 1) % Slots) begin
        out_of_slot++;
      end else begin
        longint deviation = 8 * estimate[slot] - estimate_sum + 1024;
        longint rounded = deviation >>> 11;
        in_slot++;
        if (rounded < -1024) rounded = -1024;
        if (rounded > 1023) rounded = 1023;
        last_correction = int'(rounded);
      end
      corrected = u - last_correction;
      if (corrected < 0) corrected = 0;
      if (corrected > DutyMax) corrected = DutyMax;
      begin
        int shift = canceller_shift(count);
        longint step = (longint'(u) << (8 - shift)) - ((estimate[slot] + (1 << (shift - 1))) >> shift);
        estimate[slot] += step;
        estimate_sum += step;
      end
    end
    previous_slot  = slot;
    last_corrected = corrected;
    return corrected;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now = 0;
      duty_held = '0;
      for (int i = 0; i < Slots; i++) estimate[i] = 0;
      estimate_sum = 0;
      previous_slot = 0;
      previous_count = 0;
      seeded = 0;
      previous_output = 0;
      paired = 0;
      previous_mode = MODE_LINEAR;
      removal_clock.delete();
      removal_mean.delete();
      removal_set.delete();
      duty_register <= '0;
      for (int k = 0; k < NumPhases; k++) begin
        pin[k] = PIN_TRI;
        level_since[k] = LongAgo;
        step_pulse[k] = 0;
        serving[k] = 0;
        serve_next[k] = 0;
        step_join[k] = 0;
        cycle_begin[k] = 0;
        cycle_length[k] = Period;
        end_offset[k] = 0;
        on_count[k] = 0;
        dither_cycle[k] = 0;
        next_offset[k] = 0;
        next_length[k] = Period;
        next_count[k] = 0;
        driving[k] = 0;
        credit[k] = 0;
        pending[k] = 0;
        count_change[k] = 0;
        count_fast[k] = 0;
        booking[k] = 0;
        repayment_of[k] = 0;
      end
      pwm <= '0;
      oe <= '0;
      phase_start <= '0;
      cycle_start <= 1'b1;
    end else begin
      int carrier;
      int latest;
      bit run;
      bit engaged;
      bit pair_engaged;
      bit clear_all;
      bit removal;
      carrier = now % Period;
      run = switching && !fault;

      // Credit clears and the mean removal due in this clock
      clear_all = !run || int'(active_count) != previous_count || int'(active_count) < 2;
      if (clear_all) begin
        removal_clock.delete();
        removal_mean.delete();
        removal_set.delete();
      end
      removal = removal_clock.size() > 0 && removal_clock[0] == now;
      if (removal) removals++;

      // Ripple canceller and pair average, ahead of the duty register
      engaged = switching && canceller_count(int'(active_count));
      pair_engaged = switching && int'(active_count) == 4 && mode == MODE_LINEAR;
      if (!engaged || int'(active_count) != previous_count) seeded = 0;
      if (!pair_engaged || int'(active_count) != previous_count) paired = 0;
      previous_count = int'(active_count);
      latest = int'(duty_held);
      if (duty_valid) begin
        int canceller_output;
        canceller_output = ripple_strobe(int'(duty), carrier / SlotClocks, engaged,
                                         int'(active_count));
        if (pair_engaged && paired) begin
          latest = (canceller_output + previous_output + 1) >> 1;
          averaged++;
        end else begin
          latest = canceller_output;
          if (int'(active_count) == 4) unaveraged++;
        end
        previous_output = canceller_output;
        if (pair_engaged) paired = 1;
      end

      for (int k = 0; k < NumPhases; k++) begin
        bit   idle;
        bit   unused;
        bit   populated;
        bit   active;
        bit   step_drive;
        bit   release_drive;
        bit   want;
        bit   start;
        int   target;
        int   position;
        int   length;
        int   ending;
        int   held;
        pin_e next;
        bit   clears;
        bit   wish;
        int   change;
        int   credit_before;
        bit   pending_before;

        target = offset_of[active_count][k];
        active = k < int'(active_count);
        populated = k < int'(cfg.populated);
        // A phase that STEP drove out of tracking follows the active count until STEP ends
        unused = !serving[k] && !serve_next[k];
        idle = unused || step_join[k];
        if (idle) begin
          position = ((carrier - target) % Period + Period) % Period;
          length   = Period;
          ending   = target;
        end else begin
          position = now - cycle_begin[k];
          length   = cycle_length[k];
          ending   = end_offset[k];
        end
        held = (pin[k] == PIN_TRI) ? Period : now - level_since[k] + 1;
        want = position < on_count[k];
        wish = want;
        clears = clear_all || !active;
        credit_before = credit[k];
        pending_before = pending[k];

        // A clear before the cycle start gives back the count without repayment
        if (booking[k] && clears) begin
          if (now < booking_clock[k] + Lead) begin
            next_count[k] = booking_base[k];
            repayment_of[k] = 0;
          end
          if (now <= booking_clock[k] + Lead) booking[k] = 0;
        end
        step_drive = mode == MODE_STEP && populated;
        release_drive = mode == MODE_RELEASE;

        // Pin rules in priority order
        next = pin[k];
        if (fault) begin
          if (pin[k] != PIN_HIGH || held >= int'(cfg.ton_min)) begin
            next = (populated && hold_low) ? PIN_LOW : PIN_TRI;
          end
        end else if (!switching) begin
          if (pin[k] != PIN_HIGH || held >= int'(cfg.ton_min)) next = PIN_TRI;
        end else if (step_drive) begin
          next = PIN_HIGH;
        end else if (release_drive) begin
          if (pin[k] != PIN_TRI) next = PIN_LOW;
        end else if (!serving[k]) begin
          if (pin[k] != PIN_HIGH || held >= int'(cfg.ton_min) || step_pulse[k]) next = PIN_TRI;
        end else begin
          case (pin[k])
            PIN_HIGH: if (!want && (held >= int'(cfg.ton_min) || step_pulse[k])) next = PIN_LOW;
            PIN_LOW:  if (want && held >= int'(cfg.toff_min)) next = PIN_HIGH;
            default:  next = want ? PIN_HIGH : PIN_LOW;
          endcase
        end

        // Only a pulse that STEP raised loses the on-time guard, a LINEAR pulse keeps it
        if (next != PIN_HIGH) step_pulse[k] = 0;
        else if (pin[k] != PIN_HIGH) step_pulse[k] = run && step_drive;
        if (next == PIN_TRI) level_since[k] = LongAgo;
        else if ((next == PIN_HIGH) != (pin[k] == PIN_HIGH)) level_since[k] = now + 1;
        pin[k] = next;

        // Credit: the count of the previous clock, the booking and the removal
        change = count_change[k];
        if (booking[k] && now == booking_clock[k] + BookDelay) begin
          change += booking_change[k];
          booking[k] = 0;
        end
        if (removal && removal_set[0][k]) change -= removal_mean[0];
        if (clears) credit[k] = 0;
        else if (change != 0) credit[k] = sat_credit(credit[k] + change);

        // Pending flag: set by a count of a fast mode, cleared by the removal that reaches it
        if (clears) pending[k] = 0;
        else if (count_fast[k]) pending[k] = 1;
        else if (removal && removal_set[0][k]) pending[k] = 0;

        count_change[k] = 0;
        count_fast[k] = 0;
        if (!clears && driving[k]) begin
          count_change[k] = int'(next == PIN_HIGH) - int'(wish);
          count_fast[k] = count_change[k] != 0 && mode != MODE_LINEAR;
        end

        // Counter leaves tracking when the phase commits or is forced on by STEP
        if (idle) begin
          cycle_begin[k]  = now - position;
          cycle_length[k] = Period;
          end_offset[k]   = target;
        end

        // Sampling point
        if (position == length - Lead) begin
          int level;
          int repayment;
          int base;
          serve_next[k] = active && run;
          next_offset[k] = target;
          next_length[k] = Period + (idle ? 0 : wrap_delta(target - ending));
          level = latest + int'(trim[k]);
          if (level < 0) level = 0;
          if (level > 8191) level = 8191;
          repayment = 0;
          if (!pending_before && active && run) begin
            repayment = credit_before;
            if (repayment > RepayMax) repayment = RepayMax;
            if (repayment < -RepayMax) repayment = -RepayMax;
          end
          base = cycle_count(level, dither_cycle[k], cfg.dither_en, int'(cfg.ton_min),
                             int'(cfg.toff_min), next_length[k], 0);
          next_count[k] = cycle_count(level, dither_cycle[k], cfg.dither_en, int'(cfg.ton_min),
                                      int'(cfg.toff_min), next_length[k], repayment);
          booking[k] = !clears;
          booking_clock[k] = now;
          booking_change[k] = next_count[k] - base;
          booking_base[k] = base;
          repayment_of[k] = clears ? 0 : repayment;
          if (clears) next_count[k] = base;
          if (next_count[k] != base) repaid++;
        end
        if (!run) serve_next[k] = 0;

        if (position == 0) dither_cycle[k] = (dither_cycle[k] + 1) % 16;

        // Cycle start
        start = 0;
        if (position == length - 1) begin
          start = serve_next[k] && run;
          cycle_begin[k] = now + 1;
          cycle_length[k] = next_length[k];
          end_offset[k] = next_offset[k];
          on_count[k] = next_count[k];
          driving[k] = start;
        end
        if (!run) driving[k] = 0;
        if (!run || !step_drive) step_join[k] = 0;
        else if (unused) step_join[k] = 1;
        if (!run) serving[k] = 0;
        else if (step_drive) serving[k] = 1;
        else if (position == length - 1) serving[k] = serve_next[k];

        phase_start[k] <= start;
        pwm[k] <= next == PIN_HIGH;
        oe[k] <= next != PIN_TRI;
      end

      if (removal) begin
        void'(removal_clock.pop_front());
        void'(removal_mean.pop_front());
        void'(removal_set.pop_front());
      end

      // Mean of the credits when a fast mode ends, over the phases that drive in the next clock
      if (mode == MODE_LINEAR && previous_mode != MODE_LINEAR) begin
        int total;
        int members;

        // The credits summed here already hold what a pending removal would take out
        removal_clock.delete();
        removal_mean.delete();
        removal_set.delete();

        total = 0;
        members = 0;
        foreach (credit[k]) begin
          total += credit[k];
          members += int'(driving[k]);
        end
        removal_clock.push_back(now + RemoveDelay);
        removal_mean.push_back((total * Reciprocal[members] + 16384) >>> 15);
        removal_set.push_back(driving);
      end
      previous_mode = mode;

      duty_held = duty_t'(latest);
      duty_register <= duty_held;
      cycle_start   <= ((now + 1) % Period) == 0;
      now++;
    end
  end

endmodule
