// Register map and passive I2C bus monitor of the reference model
package bvr_reg_model_pkg;

  import bvr_pkg::*;

  typedef enum int {
    WRITE_REFUSED,
    WRITE_SETTING,
    WRITE_COEF,
    WRITE_SWAP,
    WRITE_FAULT_CLEAR
  } write_kind_e;

  // Settings and both coefficient banks as the register map sets them
  class reg_file_model;
    bvr_cfg_t  cfg;
    pid_coef_t bank_coef[2];

    function new();
      reset();
    endfunction

    function void reset();
      cfg = CfgDefault;
      bank_coef[0] = PidCoefDefault;
      bank_coef[1] = PidCoefDefault;
    endfunction

    static function bit is_coef(reg_addr_t addr);
      return addr >= AddrCoef0Kp && addr <= AddrCoef1Kf;
    endfunction

    static function bit coef_bank(reg_addr_t addr);
      return addr >= AddrCoef1Kp;
    endfunction

    static function coef_sel_e coef_sel(reg_addr_t addr);
      return coef_sel_e'(addr[1:0]);
    endfunction

    // Kind of a write by address and value. A coefficient write is judged
    // later against the bank, and a fault clear by the protection unit.
    static function write_kind_e classify(reg_addr_t addr, reg_data_t data);
      bit legal;

      if (is_coef(addr)) return WRITE_COEF;
      if (addr == AddrBankSwap) return data == 16'h0001 ? WRITE_SWAP : WRITE_REFUSED;
      if (addr == AddrFaultClear) return data == 16'h0001 ? WRITE_FAULT_CLEAR : WRITE_REFUSED;

      case (addr)
        AddrOperation:       legal = data[15:1] == '0;
        AddrSeqConfig:       legal = data[15:3] == '0;
        AddrOcPhase:         legal = data[15:12] == '0;
        AddrOcTotal:         legal = data[11] == 1'b0;
        AddrOv:              legal = data[15:12] == '0;
        AddrOvClear:         legal = data[15:8] == '0;
        AddrUv:              legal = data[15:12] == '0;
        AddrVid:             legal = data[15:11] == '0 && data >= 960 && data <= 1920;
        AddrSoftStartRate,
        AddrSlewRate,
        AddrSoftStopRate:    legal = data != '0;
        AddrAvpHysteresis:   legal = data[15:4] == '0;
        AddrCompUMin,
        AddrCompUMax:        legal = data[15:13] == '0;
        AddrCompKff:         legal = 1'b1;
        AddrAdcLostClocks:   legal = data[15:8] == '0 && data >= 17;
        AddrDetWindow: begin
          legal = data[15:11] == '0 && data[3:0] inside {[1 : 8]} && data[7:4] inside {[1 : 8]};
        end
        AddrDetStepLevel,
        AddrDetReleaseLevel,
        AddrDetRelockLevel:  legal = data[15:12] == '0 && data[11:0] != '0;
        AddrDetStepExit,
        AddrDetReleaseExit:  legal = data[15:12] == '0;
        AddrDetPredict:      legal = data[15:9] == '0 && data[7] == 1'b0;
        AddrFastEnable:      legal = data[15:1] == '0;
        AddrFastStepClocks:  legal = data[7:0] != '0 && data[15:8] >= data[7:0];
        AddrFastReleaseMax:  legal = data[15:10] == '0 && data[9:0] != '0;
        AddrFastLockout:     legal = data[15:10] == '0;
        AddrFastGain:        legal = 1'b1;
        AddrFastFollow:      legal = data[15:8] == '0;
        AddrDpwmTonMin,
        AddrDpwmToffMin:     legal = data <= 127;
        AddrDpwmDither:      legal = data[15:1] == '0;
        AddrDpwmPopulated:   legal = data >= 1 && data <= 8;
        AddrBalConfig:       legal = data[15:8] == '0 && data[3:1] == '0;
        AddrBalTrimLimit:    legal = data <= 511;
        AddrLlConfig:        legal = data[15:12] == '0 && data[3:1] == '0;
        AddrLlResistance:    legal = data[15:8] == '0;
        AddrPhEnable:        legal = data[15:1] == '0;
        AddrPhAddLevel,
        AddrPhDropLevel:     legal = data[15:11] == '0;
        AddrPhDwell:         legal = data != '0;
        AddrPhDropTimeout:   legal = data[15:8] == '0 && data[7:0] != '0;
        AddrPhZeroLevel:     legal = data[15:8] == '0;
        AddrPhMinActive:     legal = data >= 1 && data <= 8;
        AddrTelemConfig:     legal = data[15:4] == '0;
        default:             legal = 1'b0;
      endcase
      return legal ? WRITE_SETTING : WRITE_REFUSED;
    endfunction

    // An accepted setting or coefficient write
    function void apply(reg_addr_t addr, reg_data_t data);
      if (is_coef(addr)) begin
        case (coef_sel(addr))
          COEF_KP: bank_coef[coef_bank(addr)].kp = data;
          COEF_KI: bank_coef[coef_bank(addr)].ki = data;
          COEF_KD: bank_coef[coef_bank(addr)].kd = data;
          default: bank_coef[coef_bank(addr)].kf = data;
        endcase
        return;
      end

      case (addr)
        AddrOperation: cfg.seq.operation = data[0];
        AddrSeqConfig: cfg.seq.fresh_skip = data[2:0];
        AddrOcPhase: begin
          cfg.prot.oc_phase_level = data[7:0];
          cfg.prot.oc_phase_debounce = data[11:8];
        end
        AddrOcTotal: begin
          cfg.prot.oc_total_level = data[10:0];
          cfg.prot.oc_total_debounce = data[15:12];
        end
        AddrOv: begin
          cfg.prot.ov_level = data[7:0];
          cfg.prot.ov_debounce = data[11:8];
        end
        AddrOvClear: cfg.prot.ov_clear_level = data[7:0];
        AddrUv: begin
          cfg.prot.uv_level = data[7:0];
          cfg.prot.uv_debounce = data[11:8];
        end
        AddrVid: cfg.ref_gen.vid = data[10:0];
        AddrSoftStartRate: cfg.ref_gen.soft_start_rate = data;
        AddrSlewRate: cfg.ref_gen.slew_rate = data;
        AddrSoftStopRate: cfg.ref_gen.soft_stop_rate = data;
        AddrAvpHysteresis: cfg.ref_gen.avp_hysteresis = data[3:0];
        AddrCompUMin: cfg.comp.u_min = data[12:0];
        AddrCompUMax: cfg.comp.u_max = data[12:0];
        AddrCompKff: cfg.comp.kff = data;
        AddrAdcLostClocks: cfg.front_end.adc_lost_clocks = data[7:0];
        AddrDetWindow: begin
          cfg.detect.window = data[3:0];
          cfg.detect.delay = data[7:4];
          cfg.detect.confirm = data[10:8];
        end
        AddrDetStepLevel: cfg.detect.step_level = data[11:0];
        AddrDetStepExit: cfg.detect.step_exit_level = data[11:0];
        AddrDetReleaseLevel: cfg.detect.release_level = data[11:0];
        AddrDetReleaseExit: cfg.detect.release_exit_level = data[11:0];
        AddrDetRelockLevel: cfg.detect.relock_step_level = data[11:0];
        AddrDetPredict: begin
          cfg.detect.predict_shift = data[3:0];
          cfg.detect.predict_latency = data[6:4];
          cfg.detect.predict_en = data[8];
        end
        AddrFastEnable: cfg.fast.enable = data[0];
        AddrFastStepClocks: begin
          cfg.fast.step_min_clocks = data[7:0];
          cfg.fast.step_max_clocks = data[15:8];
        end
        AddrFastReleaseMax: cfg.fast.release_max_clocks = data[9:0];
        AddrFastLockout: cfg.fast.lockout_clocks = data[9:0];
        AddrFastGain: begin
          cfg.fast.step_gain = data[7:0];
          cfg.fast.slope_gain = data[15:8];
        end
        AddrFastFollow: cfg.fast.follow_margin = data[7:0];
        AddrDpwmTonMin: cfg.dpwm.ton_min = data[8:0];
        AddrDpwmToffMin: cfg.dpwm.toff_min = data[8:0];
        AddrDpwmDither: cfg.dpwm.dither_en = data[0];
        AddrDpwmPopulated: cfg.dpwm.populated = data[3:0];
        AddrBalConfig: begin
          cfg.balance.enable = data[0];
          cfg.balance.gain_shift = data[7:4];
        end
        AddrBalTrimLimit: cfg.balance.trim_limit = data[9:0];
        AddrLlConfig: begin
          cfg.load_line.enable = data[0];
          cfg.load_line.filter_shift = data[7:4];
          cfg.load_line.hysteresis = data[11:8];
        end
        AddrLlResistance: cfg.load_line.resistance = data[7:0];
        AddrPhEnable: cfg.phase.enable = data[0];
        AddrPhAddLevel: cfg.phase.add_level = data[10:0];
        AddrPhDropLevel: cfg.phase.drop_level = data[10:0];
        AddrPhDwell: cfg.phase.dwell_cycles = data;
        AddrPhDropTimeout: cfg.phase.drop_timeout_cycles = data[7:0];
        AddrPhZeroLevel: cfg.phase.zero_level = data[7:0];
        AddrPhMinActive: cfg.phase.min_active = data[3:0];
        AddrTelemConfig: cfg.telemetry.average_shift = data[3:0];
        default: ;
      endcase
    endfunction
  endclass

  localparam int SyncStages = 2;
  localparam int FilterClocks = 21;
  localparam int ConditionWindow = 48;

  typedef enum int {
    BUS_IDLE,
    BUS_ADDRESS,
    BUS_POINTER,
    BUS_WRITE_MSB,
    BUS_WRITE_LSB,
    BUS_READ_MSB,
    BUS_READ_LSB,
    BUS_IGNORE
  } bus_state_e;

  // One spec line filter: two synchronizer flops, then a level is taken
  // after the synchronized line has shown it in 21 consecutive clocks
  class line_filter;
    bit sync[SyncStages];
    bit level;
    int count;

    function new();
      reset();
    endfunction

    function void reset();
      foreach (sync[k]) sync[k] = 1'b1;
      level = 1'b1;
      count = 0;
    endfunction

    // Returns 1 when the filtered level changes at this edge
    function bit tick(bit pin);
      bit changed;

      changed = 1'b0;
      if (sync[SyncStages-1] != level) begin
        count++;
        if (count == FilterClocks) begin
          level = sync[SyncStages-1];
          count = 0;
          changed = 1'b1;
        end
      end else begin
        count = 0;
      end
      for (int k = SyncStages - 1; k > 0; k--) sync[k] = sync[k-1];
      sync[0] = pin;
      return changed;
    endfunction
  endclass

  // Passive target-side view of the bus. It filters both lines as the
  // target does, so that its bits, START and STOP fall on the same clocks
  // as the target's. tick() takes the line levels read just before each
  // rising clock edge out of reset.
  class i2c_monitor;
    i2c_addr_t  address;
    line_filter scl;
    line_filter sda;

    bus_state_e state;
    reg_addr_t  pointer;
    int         bit_count;
    logic [7:0] shift;
    logic [7:0] msb;
    int         window;
    bit         window_level;

    // Events of the last tick()
    bit         write_request;
    reg_addr_t  write_addr;
    reg_data_t  write_data;
    bit         write_answer;
    bit         write_acked;
    bit         address_answer;
    bit         address_acked;
    bit         address_matched;

    longint     starts;
    longint     stops;
    longint     writes;

    function new(i2c_addr_t target_address);
      address = target_address;
      scl = new();
      sda = new();
      starts = 0;
      stops = 0;
      writes = 0;
      reset();
    endfunction

    function void reset();
      scl.reset();
      sda.reset();
      state = BUS_IDLE;
      pointer = '0;
      bit_count = 0;
      shift = '0;
      msb = '0;
      window = 0;
      window_level = 1'b1;
      clear_events();
    endfunction

    function void clear_events();
      write_request = 1'b0;
      write_answer = 1'b0;
      address_answer = 1'b0;
    endfunction

    function bit any_event();
      return write_request || write_answer || address_answer;
    endfunction

    function void condition(bit rising);
      bit_count = 0;
      if (rising) begin
        stops++;
        state = BUS_IDLE;
      end else begin
        starts++;
        state = BUS_ADDRESS;
      end
    endfunction

    // Byte complete with its ninth bit (0 is an acknowledge)
    function void byte_done(bit ninth);
      bit ack;

      ack = !ninth;
      case (state)
        BUS_ADDRESS: begin
          address_answer = 1'b1;
          address_acked = ack;
          address_matched = shift[7:1] == address;
          if (!address_matched) state = BUS_IGNORE;
          else if (shift[0]) begin
            pointer++;
            state = BUS_READ_MSB;
          end else begin
            state = BUS_POINTER;
          end
        end
        BUS_POINTER: begin
          pointer = shift;
          state = BUS_WRITE_MSB;
        end
        BUS_WRITE_MSB: begin
          msb = shift;
          state = BUS_WRITE_LSB;
        end
        BUS_WRITE_LSB: begin
          write_answer = 1'b1;
          write_acked = ack;
          if (ack) begin
            writes++;
            pointer++;
            state = BUS_WRITE_MSB;
          end else begin
            state = BUS_IGNORE;
          end
        end
        BUS_READ_MSB: state = ack ? BUS_READ_LSB : BUS_IGNORE;
        BUS_READ_LSB: begin
          if (ack) begin
            pointer++;
            state = BUS_READ_MSB;
          end else begin
            state = BUS_IGNORE;
          end
        end
        default: ;
      endcase
    endfunction

    function void tick(bit scl_pin, bit sda_pin);
      bit scl_changed;
      bit sda_changed;

      clear_events();
      scl_changed = scl.tick(scl_pin);
      sda_changed = sda.tick(sda_pin);

      // START and STOP: an SDA change with SCL high that SCL does not follow
      // down within the window
      if (window > 0 && !scl.level) window = 0;
      if (sda_changed && scl.level && !scl_changed) begin
        window = ConditionWindow;
        window_level = sda.level;
      end else if (window > 0) begin
        window--;
        if (window == 0) condition(window_level);
      end

      if (scl_changed && scl.level && state != BUS_IDLE) begin
        if (bit_count < 8) begin
          shift = {shift[6:0], sda.level};
          bit_count++;
        end else begin
          bit_count = 0;
          byte_done(sda.level);
        end
      end

      // The request goes out with the stretch after the eighth bit
      if (scl_changed && !scl.level && state == BUS_WRITE_LSB && bit_count == 8) begin
        write_request = 1'b1;
        write_addr = pointer;
        write_data = {msb, shift};
      end
    endfunction
  endclass

endpackage
