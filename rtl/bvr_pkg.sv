// Shared widths, types, settings and defaults of Bourges-VRC
package bvr_pkg;

  // Timing frame
  localparam int unsigned NumPhases = 8;
  localparam int unsigned PhaseIdxW = 3;
  localparam int unsigned PhaseCountW = 4;
  localparam int unsigned CarrierCounts = 512;
  localparam int unsigned CarrierW = 9;
  localparam int unsigned SampleSpacing = 16;
  localparam int unsigned DecimFactor = 4;

  // Lowest floor the phase manager can be set to
  localparam int unsigned MinActivePhases = 1;

  // Data widths
  localparam int unsigned ErrW = 9;
  localparam int unsigned DecW = 11;
  localparam int unsigned IsenseW = 8;
  localparam int unsigned IsenseSumW = 11;
  localparam int unsigned VrefW = 11;
  localparam int unsigned DutyW = 13;
  localparam int unsigned DutyFracW = 4;
  localparam int unsigned TrimW = 10;
  localparam int unsigned CoefW = 16;
  localparam int unsigned RateW = 16;
  localparam int unsigned DetectW = 13;
  localparam int unsigned DetectSumW = 15;
  localparam int unsigned DetectSlopeW = 16;
  localparam int unsigned SlewScaleW = 9;
  localparam int unsigned SlewScaleFracW = 5;
  localparam int unsigned ThreshW = 12;
  localparam int unsigned AvpW = 9;
  localparam int unsigned I2cAddrW = 7;

  // Setting widths
  localparam int unsigned DebounceW = 4;
  localparam int unsigned ErrLevelW = 8;
  localparam int unsigned SkipW = 3;
  localparam int unsigned TimeoutW = 8;
  localparam int unsigned HysteresisW = 4;
  localparam int unsigned WindowW = 4;
  localparam int unsigned ConfirmW = 3;
  localparam int unsigned ShiftW = 4;
  localparam int unsigned LatencyW = 3;
  localparam int unsigned ShortClocksW = 8;
  localparam int unsigned LongClocksW = 10;
  localparam int unsigned GainW = 8;
  localparam int unsigned ResistanceW = 8;
  localparam int unsigned DwellW = 16;
  localparam int unsigned ErrorCountW = 8;
  localparam int unsigned EventCountW = 16;

  // Compensator internal formats (fraction bits, u LSB units)
  localparam int unsigned KpFracW = 12;
  localparam int unsigned KiFracW = 16;
  localparam int unsigned KdFracW = 8;
  localparam int unsigned KfFracW = 16;
  localparam int unsigned KffFracW = 16;
  localparam int unsigned AccFracW = 16;
  localparam int unsigned AccW = 32;
  localparam int unsigned DerivW = 16;
  localparam int unsigned DerivFracW = 4;
  localparam int unsigned CompLatency = 9;
  localparam int unsigned HandbackShift = 2;
  localparam int unsigned GainShiftW = 2;
  localparam int unsigned CreditW = 12;
  localparam int unsigned CreditRepayMax = 64;

  typedef logic signed [ErrW-1:0] err_t;
  typedef logic signed [DecW-1:0] dec_t;
  typedef logic [IsenseW-1:0] isense_t;
  typedef logic [IsenseSumW-1:0] isense_sum_t;
  typedef logic [VrefW-1:0] vref_t;
  typedef logic [DutyW-1:0] duty_t;
  typedef logic signed [TrimW-1:0] trim_t;
  typedef logic [CoefW-1:0] coef_t;
  typedef logic [RateW-1:0] rate_t;
  typedef logic [CarrierW-1:0] count_t;
  typedef logic [PhaseIdxW-1:0] phase_idx_t;
  typedef logic [PhaseCountW-1:0] phase_count_t;
  typedef logic [NumPhases-1:0] phase_mask_t;
  typedef logic signed [DetectW-1:0] detect_t;
  typedef logic signed [DetectSumW-1:0] sum_t;
  typedef logic signed [DetectSlopeW-1:0] slope_t;
  typedef logic [SlewScaleW-1:0] slew_scale_t;
  typedef logic [GainShiftW-1:0] gain_shift_t;
  typedef logic [ThreshW-1:0] thresh_t;
  typedef logic [AvpW-1:0] avp_t;
  typedef logic signed [AccW-1:0] acc_t;
  typedef logic [I2cAddrW-1:0] i2c_addr_t;
  typedef logic signed [CreditW-1:0] credit_t;

  typedef logic [DebounceW-1:0] debounce_t;
  typedef logic [ErrLevelW-1:0] err_level_t;
  typedef logic [SkipW-1:0] skip_t;
  typedef logic [TimeoutW-1:0] timeout_t;
  typedef logic [HysteresisW-1:0] hysteresis_t;
  typedef logic [WindowW-1:0] window_t;
  typedef logic [ConfirmW-1:0] confirm_t;
  typedef logic [ShiftW-1:0] shift_t;
  typedef logic [LatencyW-1:0] latency_t;
  typedef logic [ShortClocksW-1:0] short_clocks_t;
  typedef logic [LongClocksW-1:0] long_clocks_t;
  typedef logic [GainW-1:0] gain_t;
  typedef logic [ResistanceW-1:0] resistance_t;
  typedef logic [DwellW-1:0] dwell_t;
  typedef logic [ErrorCountW-1:0] error_count_t;
  typedef logic [EventCountW-1:0] event_count_t;

  typedef isense_t [NumPhases-1:0] isense_array_t;
  typedef trim_t [NumPhases-1:0] trim_array_t;

  // States and modes
  typedef enum logic [2:0] {
    SEQ_OFF        = 3'd0,
    SEQ_SOFT_START = 3'd1,
    SEQ_ON         = 3'd2,
    SEQ_SOFT_STOP  = 3'd3,
    SEQ_FAULT      = 3'd4
  } seq_state_e;

  typedef enum logic [1:0] {
    MODE_LINEAR  = 2'd0,
    MODE_STEP    = 2'd1,
    MODE_RELEASE = 2'd2
  } fast_mode_e;

  typedef enum logic [1:0] {
    COEF_KP = 2'd0,
    COEF_KI = 2'd1,
    COEF_KD = 2'd2,
    COEF_KF = 2'd3
  } coef_sel_e;

  // Reference generator command from the sequencer
  typedef enum logic [2:0] {
    REF_ZERO = 3'd0,
    REF_SOFT_START = 3'd1,
    REF_TRACK = 3'd2,
    REF_SOFT_STOP = 3'd3,
    REF_HOLD = 3'd4
  } ref_cmd_e;

  // I2C target, the byte in progress
  typedef enum logic [2:0] {
    I2C_IDLE      = 3'd0,
    I2C_ADDRESS   = 3'd1,
    I2C_POINTER   = 3'd2,
    I2C_WRITE_MSB = 3'd3,
    I2C_WRITE_LSB = 3'd4,
    I2C_READ_MSB  = 3'd5,
    I2C_READ_LSB  = 3'd6
  } i2c_state_e;

  typedef struct packed {
    logic adc_lost;
    logic uv;
    logic ov;
    logic oc_total;
    logic oc_phase;
  } fault_cause_t;

  // Compensator coefficients, one bank
  typedef struct packed {
    coef_t kp;
    coef_t ki;
    coef_t kd;
    coef_t kf;
  } pid_coef_t;

  typedef struct packed {
    logic      bank;
    coef_sel_e sel;
    coef_t     data;
  } coef_write_t;

  // Unit settings
  typedef struct packed {timeout_t adc_lost_clocks;} front_end_cfg_t;

  typedef struct packed {
    duty_t u_min;
    duty_t u_max;
    coef_t kff;
  } comp_cfg_t;

  typedef struct packed {
    vref_t       vid;
    rate_t       soft_start_rate;
    rate_t       slew_rate;
    rate_t       soft_stop_rate;
    hysteresis_t avp_hysteresis;
  } ref_cfg_t;

  typedef struct packed {
    logic  operation;
    skip_t fresh_skip;
  } seq_cfg_t;

  typedef struct packed {
    isense_t     oc_phase_level;
    debounce_t   oc_phase_debounce;
    isense_sum_t oc_total_level;
    debounce_t   oc_total_debounce;
    err_level_t  ov_level;
    err_level_t  ov_clear_level;
    debounce_t   ov_debounce;
    err_level_t  uv_level;
    debounce_t   uv_debounce;
  } prot_cfg_t;

  typedef struct packed {
    count_t       ton_min;
    count_t       toff_min;
    logic         dither_en;
    phase_count_t populated;
  } dpwm_cfg_t;

  typedef struct packed {
    window_t  window;
    window_t  delay;
    confirm_t confirm;
    thresh_t  step_level;
    thresh_t  step_exit_level;
    thresh_t  release_level;
    thresh_t  release_exit_level;
    thresh_t  relock_step_level;
    shift_t   predict_shift;
    latency_t predict_latency;
    logic     predict_en;
  } detect_cfg_t;

  typedef struct packed {
    logic          enable;
    short_clocks_t step_min_clocks;
    short_clocks_t step_max_clocks;
    long_clocks_t  release_max_clocks;
    long_clocks_t  lockout_clocks;
    gain_t         step_gain;
    gain_t         slope_gain;
    short_clocks_t follow_margin;
  } fast_cfg_t;

  typedef struct packed {
    logic   enable;
    shift_t gain_shift;
    trim_t  trim_limit;
  } balance_cfg_t;

  typedef struct packed {
    logic        enable;
    resistance_t resistance;
    shift_t      filter_shift;
    hysteresis_t hysteresis;
  } load_line_cfg_t;

  typedef struct packed {
    logic         enable;
    isense_sum_t  add_level;
    isense_sum_t  drop_level;
    dwell_t       dwell_cycles;
    timeout_t     drop_timeout_cycles;
    isense_t      zero_level;
    phase_count_t min_active;
  } phase_cfg_t;

  typedef struct packed {shift_t average_shift;} telemetry_cfg_t;

  typedef struct packed {
    front_end_cfg_t front_end;
    comp_cfg_t      comp;
    ref_cfg_t       ref_gen;
    seq_cfg_t       seq;
    prot_cfg_t      prot;
    dpwm_cfg_t      dpwm;
    detect_cfg_t    detect;
    fast_cfg_t      fast;
    balance_cfg_t   balance;
    load_line_cfg_t load_line;
    phase_cfg_t     phase;
    telemetry_cfg_t telemetry;
  } bvr_cfg_t;

  // Unit status
  typedef struct packed {
    error_count_t spacing_errors;
    logic         adc_lost;
  } front_end_status_t;

  typedef struct packed {
    duty_t duty;
    logic  sat_high;
    logic  sat_low;
    logic  bank;
  } comp_status_t;

  typedef struct packed {
    vref_t vref;
    vref_t target;
    logic  at_target;
    logic  moving;
    logic  vid_range_error;
  } ref_status_t;

  typedef struct packed {
    seq_state_e state;
    logic       switching;
    logic       ov_armed;
    logic       uv_armed;
  } seq_status_t;

  typedef struct packed {
    fault_cause_t latched;
    fault_cause_t first;
    phase_mask_t  oc_phases;
    logic         clear_refused;
  } prot_status_t;

  typedef struct packed {
    detect_t d;
    logic    filled;
  } detect_status_t;

  // Per-sample result from the detector to the sequencer
  typedef struct packed {
    logic   step_event;
    logic   release_event;
    logic   relock;
    logic   step_return;
    logic   release_return;
    sum_t   sum;
    sum_t   past;
    slope_t slope;
  } detect_sample_t;

  typedef struct packed {
    fast_mode_e   mode;
    logic         lockout;
    event_count_t step_count;
    event_count_t release_count;
  } fast_status_t;

  typedef struct packed {
    trim_array_t trims;
    isense_sum_t total;
  } balance_status_t;

  typedef struct packed {avp_t avp_offset;} load_line_status_t;

  typedef struct packed {
    phase_count_t active;
    logic         dropping;
  } phase_status_t;

  // Register access between the I2C target and the register file
  localparam int unsigned RegAddrW = 8;
  localparam int unsigned RegDataW = 16;

  typedef logic [RegAddrW-1:0] reg_addr_t;
  typedef logic [RegDataW-1:0] reg_data_t;

  typedef struct packed {
    logic      write;
    reg_addr_t addr;
    reg_data_t wdata;
  } reg_req_t;

  typedef struct packed {
    logic      error;
    reg_data_t rdata;
  } reg_rsp_t;

  // Register defaults
  localparam vref_t BootVid = 11'd1280;
  localparam coef_t KffDefault = 16'd27962;
  localparam pid_coef_t PidCoefDefault = '{
      kp: 16'd5120,
      ki: 16'd1475,
      kd: 16'd3328,
      kf: 16'd39322
  };

  localparam bvr_cfg_t CfgDefault = '{
      front_end: '{adc_lost_clocks: 8'd64},
      comp: '{u_min: 13'd0, u_max: 13'd2047, kff: KffDefault},
      ref_gen: '{
          vid: BootVid,
          soft_start_rate: 16'd683,
          slew_rate: 16'd5461,
          soft_stop_rate: 16'd683,
          avp_hysteresis: 4'd0
      },
      seq: '{operation: 1'b1, fresh_skip: 3'd3},
      prot: '{
          oc_phase_level: 8'd250,
          oc_phase_debounce: 4'd6,
          oc_total_level: 11'd1440,
          oc_total_debounce: 4'd4,
          ov_level: 8'd250,
          ov_clear_level: 8'd80,
          ov_debounce: 4'd2,
          uv_level: 8'd200,
          uv_debounce: 4'd8
      },
      dpwm: '{ton_min: 9'd8, toff_min: 9'd16, dither_en: 1'b1, populated: 4'd8},
      detect: '{
          window: 4'd4,
          delay: 4'd2,
          confirm: 3'd1,
          step_level: 12'd16,
          step_exit_level: 12'd6,
          release_level: 12'd20,
          release_exit_level: 12'd0,
          relock_step_level: 12'd24,
          predict_shift: 4'd5,
          predict_latency: 3'd2,
          predict_en: 1'b1
      },
      fast: '{
          enable: 1'b1,
          step_min_clocks: 8'd8,
          step_max_clocks: 8'd96,
          release_max_clocks: 10'd1023,
          lockout_clocks: 10'd192,
          step_gain: 8'd21,
          slope_gain: 8'd14,
          follow_margin: 8'd12
      },
      balance: '{enable: 1'b1, gain_shift: 4'd10, trim_limit: 10'sd64},
      load_line: '{enable: 1'b0, resistance: 8'd64, filter_shift: 4'd9, hysteresis: 4'd4},
      phase: '{
          enable: 1'b1,
          add_level: 11'd96,
          drop_level: 11'd64,
          dwell_cycles: 16'd750,
          drop_timeout_cycles: 8'd255,
          zero_level: 8'd8,
          min_active: 4'd1
      },
      telemetry: '{average_shift: 4'd6}
  };

  // Interleave offsets, round(k * 512 / n) for phase k of n active phases
  typedef count_t [NumPhases-1:0] offset_row_t;
  localparam offset_row_t [NumPhases:1] PhaseOffsetTable = '{
      '{9'd448, 9'd384, 9'd320, 9'd256, 9'd192, 9'd128, 9'd64, 9'd0},
      '{9'd0, 9'd439, 9'd366, 9'd293, 9'd219, 9'd146, 9'd73, 9'd0},
      '{9'd0, 9'd0, 9'd427, 9'd341, 9'd256, 9'd171, 9'd85, 9'd0},
      '{9'd0, 9'd0, 9'd0, 9'd410, 9'd307, 9'd205, 9'd102, 9'd0},
      '{9'd0, 9'd0, 9'd0, 9'd0, 9'd384, 9'd256, 9'd128, 9'd0},
      '{9'd0, 9'd0, 9'd0, 9'd0, 9'd0, 9'd341, 9'd171, 9'd0},
      '{9'd0, 9'd0, 9'd0, 9'd0, 9'd0, 9'd0, 9'd256, 9'd0},
      '{9'd0, 9'd0, 9'd0, 9'd0, 9'd0, 9'd0, 9'd0, 9'd0}
  };

  // Register map. include/bvr_regs.h is generated from the constants named
  // Addr*, Reset*, Field*, Min* and Max*, so software sees exactly these.
  // Several of them serve only the header, hence the lint waiver.
  /* verilator lint_off UNUSEDPARAM */

  localparam logic [7:0] DeviceId = 8'hB8;
  localparam logic [7:0] DeviceRevision = 8'h01;

  // Identification and sequencer
  localparam reg_addr_t AddrId = 8'h00;
  localparam reg_addr_t AddrOperation = 8'h01;
  localparam reg_addr_t AddrSeqConfig = 8'h02;
  localparam reg_addr_t AddrSeqStatus = 8'h03;

  // Protection
  localparam reg_addr_t AddrOcPhase = 8'h10;
  localparam reg_addr_t AddrOcTotal = 8'h11;
  localparam reg_addr_t AddrOv = 8'h12;
  localparam reg_addr_t AddrOvClear = 8'h13;
  localparam reg_addr_t AddrUv = 8'h14;
  localparam reg_addr_t AddrFaultStatus = 8'h18;
  localparam reg_addr_t AddrFaultOcPhases = 8'h19;
  localparam reg_addr_t AddrFaultClear = 8'h1A;

  // Reference generator
  localparam reg_addr_t AddrVid = 8'h20;
  localparam reg_addr_t AddrSoftStartRate = 8'h21;
  localparam reg_addr_t AddrSlewRate = 8'h22;
  localparam reg_addr_t AddrSoftStopRate = 8'h23;
  localparam reg_addr_t AddrAvpHysteresis = 8'h24;
  localparam reg_addr_t AddrRefVref = 8'h28;
  localparam reg_addr_t AddrRefTarget = 8'h29;
  localparam reg_addr_t AddrRefStatus = 8'h2A;

  // Compensator and coefficient banks
  localparam reg_addr_t AddrCompUMin = 8'h30;
  localparam reg_addr_t AddrCompUMax = 8'h31;
  localparam reg_addr_t AddrCompKff = 8'h32;
  localparam reg_addr_t AddrBankSwap = 8'h33;
  localparam reg_addr_t AddrBankStatus = 8'h34;
  localparam reg_addr_t AddrCompStatus = 8'h35;
  localparam reg_addr_t AddrCompDuty = 8'h36;
  localparam reg_addr_t AddrCoef0Kp = 8'h38;
  localparam reg_addr_t AddrCoef0Ki = 8'h39;
  localparam reg_addr_t AddrCoef0Kd = 8'h3A;
  localparam reg_addr_t AddrCoef0Kf = 8'h3B;
  localparam reg_addr_t AddrCoef1Kp = 8'h3C;
  localparam reg_addr_t AddrCoef1Ki = 8'h3D;
  localparam reg_addr_t AddrCoef1Kd = 8'h3E;
  localparam reg_addr_t AddrCoef1Kf = 8'h3F;

  // Front end and load-step detector
  localparam reg_addr_t AddrAdcLostClocks = 8'h40;
  localparam reg_addr_t AddrFrontEndStatus = 8'h41;
  localparam reg_addr_t AddrDetD = 8'h44;
  localparam reg_addr_t AddrDetStatus = 8'h45;
  localparam reg_addr_t AddrDetWindow = 8'h48;
  localparam reg_addr_t AddrDetStepLevel = 8'h49;
  localparam reg_addr_t AddrDetStepExit = 8'h4A;
  localparam reg_addr_t AddrDetReleaseLevel = 8'h4B;
  localparam reg_addr_t AddrDetReleaseExit = 8'h4C;
  localparam reg_addr_t AddrDetRelockLevel = 8'h4D;
  localparam reg_addr_t AddrDetPredict = 8'h4E;

  // Fast response
  localparam reg_addr_t AddrFastEnable = 8'h50;
  localparam reg_addr_t AddrFastStepClocks = 8'h51;
  localparam reg_addr_t AddrFastReleaseMax = 8'h52;
  localparam reg_addr_t AddrFastLockout = 8'h53;
  localparam reg_addr_t AddrFastGain = 8'h54;
  localparam reg_addr_t AddrFastFollow = 8'h55;
  localparam reg_addr_t AddrFastStatus = 8'h58;
  localparam reg_addr_t AddrFastStepCount = 8'h59;
  localparam reg_addr_t AddrFastReleaseCount = 8'h5A;

  // DPWM
  localparam reg_addr_t AddrDpwmTonMin = 8'h60;
  localparam reg_addr_t AddrDpwmToffMin = 8'h61;
  localparam reg_addr_t AddrDpwmDither = 8'h62;
  localparam reg_addr_t AddrDpwmPopulated = 8'h63;

  // Current balance, eight trims from AddrBalTrim0 up
  localparam reg_addr_t AddrBalConfig = 8'h70;
  localparam reg_addr_t AddrBalTrimLimit = 8'h71;
  localparam reg_addr_t AddrBalTotal = 8'h72;
  localparam reg_addr_t AddrBalTrim0 = 8'h78;

  // Load line
  localparam reg_addr_t AddrLlConfig = 8'h80;
  localparam reg_addr_t AddrLlResistance = 8'h81;
  localparam reg_addr_t AddrLlAvp = 8'h82;

  // Phase management
  localparam reg_addr_t AddrPhEnable = 8'h90;
  localparam reg_addr_t AddrPhAddLevel = 8'h91;
  localparam reg_addr_t AddrPhDropLevel = 8'h92;
  localparam reg_addr_t AddrPhDwell = 8'h93;
  localparam reg_addr_t AddrPhDropTimeout = 8'h94;
  localparam reg_addr_t AddrPhZeroLevel = 8'h95;
  localparam reg_addr_t AddrPhMinActive = 8'h96;
  localparam reg_addr_t AddrPhStatus = 8'h98;

  // Telemetry, eight phase currents from AddrTelemIphase0 up
  localparam reg_addr_t AddrTelemConfig = 8'hA0;
  localparam reg_addr_t AddrTelemVout = 8'hA1;
  localparam reg_addr_t AddrTelemIout = 8'hA2;
  localparam reg_addr_t AddrTelemDuty = 8'hA3;
  localparam reg_addr_t AddrTelemIphase0 = 8'hA8;

  // Field positions and widths
  localparam int unsigned FieldIdRevisionLsb = 0;
  localparam int unsigned FieldIdRevisionW = 8;
  localparam int unsigned FieldIdDeviceLsb = 8;
  localparam int unsigned FieldIdDeviceW = 8;
  localparam int unsigned FieldOperationOnLsb = 0;
  localparam int unsigned FieldOperationOnW = 1;
  localparam int unsigned FieldSeqConfigFreshSkipLsb = 0;
  localparam int unsigned FieldSeqConfigFreshSkipW = SkipW;
  localparam int unsigned FieldSeqStatusStateLsb = 0;
  localparam int unsigned FieldSeqStatusStateW = 3;
  localparam int unsigned FieldSeqStatusSwitchingLsb = 3;
  localparam int unsigned FieldSeqStatusSwitchingW = 1;
  localparam int unsigned FieldSeqStatusOvArmedLsb = 4;
  localparam int unsigned FieldSeqStatusOvArmedW = 1;
  localparam int unsigned FieldSeqStatusUvArmedLsb = 5;
  localparam int unsigned FieldSeqStatusUvArmedW = 1;

  localparam int unsigned FieldOcPhaseLevelLsb = 0;
  localparam int unsigned FieldOcPhaseLevelW = IsenseW;
  localparam int unsigned FieldOcPhaseDebounceLsb = 8;
  localparam int unsigned FieldOcPhaseDebounceW = DebounceW;
  localparam int unsigned FieldOcTotalLevelLsb = 0;
  localparam int unsigned FieldOcTotalLevelW = IsenseSumW;
  localparam int unsigned FieldOcTotalDebounceLsb = 12;
  localparam int unsigned FieldOcTotalDebounceW = DebounceW;
  localparam int unsigned FieldOvLevelLsb = 0;
  localparam int unsigned FieldOvLevelW = ErrLevelW;
  localparam int unsigned FieldOvDebounceLsb = 8;
  localparam int unsigned FieldOvDebounceW = DebounceW;
  localparam int unsigned FieldOvClearLevelLsb = 0;
  localparam int unsigned FieldOvClearLevelW = ErrLevelW;
  localparam int unsigned FieldUvLevelLsb = 0;
  localparam int unsigned FieldUvLevelW = ErrLevelW;
  localparam int unsigned FieldUvDebounceLsb = 8;
  localparam int unsigned FieldUvDebounceW = DebounceW;
  localparam int unsigned FieldFaultStatusLatchedLsb = 0;
  localparam int unsigned FieldFaultStatusLatchedW = 5;
  localparam int unsigned FieldFaultStatusFirstLsb = 8;
  localparam int unsigned FieldFaultStatusFirstW = 5;
  localparam int unsigned FieldFaultStatusClearRefusedLsb = 15;
  localparam int unsigned FieldFaultStatusClearRefusedW = 1;
  localparam int unsigned FieldFaultOcPhasesLsb = 0;
  localparam int unsigned FieldFaultOcPhasesW = NumPhases;
  localparam int unsigned FieldFaultClearLsb = 0;
  localparam int unsigned FieldFaultClearW = 1;

  // Fault cause bits, in FaultStatus.Latched and FaultStatus.First
  localparam int unsigned FieldCauseOcPhaseLsb = 0;
  localparam int unsigned FieldCauseOcPhaseW = 1;
  localparam int unsigned FieldCauseOcTotalLsb = 1;
  localparam int unsigned FieldCauseOcTotalW = 1;
  localparam int unsigned FieldCauseOvLsb = 2;
  localparam int unsigned FieldCauseOvW = 1;
  localparam int unsigned FieldCauseUvLsb = 3;
  localparam int unsigned FieldCauseUvW = 1;
  localparam int unsigned FieldCauseAdcLostLsb = 4;
  localparam int unsigned FieldCauseAdcLostW = 1;

  localparam int unsigned FieldVidLsb = 0;
  localparam int unsigned FieldVidW = VrefW;
  localparam int unsigned FieldSoftStartRateLsb = 0;
  localparam int unsigned FieldSoftStartRateW = RateW;
  localparam int unsigned FieldSlewRateLsb = 0;
  localparam int unsigned FieldSlewRateW = RateW;
  localparam int unsigned FieldSoftStopRateLsb = 0;
  localparam int unsigned FieldSoftStopRateW = RateW;
  localparam int unsigned FieldAvpHysteresisLsb = 0;
  localparam int unsigned FieldAvpHysteresisW = HysteresisW;
  localparam int unsigned FieldRefVrefLsb = 0;
  localparam int unsigned FieldRefVrefW = VrefW;
  localparam int unsigned FieldRefTargetLsb = 0;
  localparam int unsigned FieldRefTargetW = VrefW;
  localparam int unsigned FieldRefStatusAtTargetLsb = 0;
  localparam int unsigned FieldRefStatusAtTargetW = 1;
  localparam int unsigned FieldRefStatusMovingLsb = 1;
  localparam int unsigned FieldRefStatusMovingW = 1;
  localparam int unsigned FieldRefStatusVidRangeErrorLsb = 2;
  localparam int unsigned FieldRefStatusVidRangeErrorW = 1;

  localparam int unsigned FieldCompUMinLsb = 0;
  localparam int unsigned FieldCompUMinW = DutyW;
  localparam int unsigned FieldCompUMaxLsb = 0;
  localparam int unsigned FieldCompUMaxW = DutyW;
  localparam int unsigned FieldCompKffLsb = 0;
  localparam int unsigned FieldCompKffW = CoefW;
  localparam int unsigned FieldBankSwapLsb = 0;
  localparam int unsigned FieldBankSwapW = 1;
  localparam int unsigned FieldBankStatusActiveLsb = 0;
  localparam int unsigned FieldBankStatusActiveW = 1;
  localparam int unsigned FieldCompStatusBankLsb = 0;
  localparam int unsigned FieldCompStatusBankW = 1;
  localparam int unsigned FieldCompStatusSatLowLsb = 1;
  localparam int unsigned FieldCompStatusSatLowW = 1;
  localparam int unsigned FieldCompStatusSatHighLsb = 2;
  localparam int unsigned FieldCompStatusSatHighW = 1;
  localparam int unsigned FieldCompDutyLsb = 0;
  localparam int unsigned FieldCompDutyW = DutyW;
  localparam int unsigned FieldCoefLsb = 0;
  localparam int unsigned FieldCoefW = CoefW;

  localparam int unsigned FieldAdcLostClocksLsb = 0;
  localparam int unsigned FieldAdcLostClocksW = TimeoutW;
  localparam int unsigned FieldFrontEndStatusSpacingErrorsLsb = 0;
  localparam int unsigned FieldFrontEndStatusSpacingErrorsW = ErrorCountW;
  localparam int unsigned FieldFrontEndStatusAdcLostLsb = 8;
  localparam int unsigned FieldFrontEndStatusAdcLostW = 1;
  localparam int unsigned FieldDetDLsb = 0;
  localparam int unsigned FieldDetDW = RegDataW;
  localparam int unsigned FieldDetStatusFilledLsb = 0;
  localparam int unsigned FieldDetStatusFilledW = 1;
  localparam int unsigned FieldDetWindowWindowLsb = 0;
  localparam int unsigned FieldDetWindowWindowW = WindowW;
  localparam int unsigned FieldDetWindowDelayLsb = 4;
  localparam int unsigned FieldDetWindowDelayW = WindowW;
  localparam int unsigned FieldDetWindowConfirmLsb = 8;
  localparam int unsigned FieldDetWindowConfirmW = ConfirmW;
  localparam int unsigned FieldDetLevelLsb = 0;
  localparam int unsigned FieldDetLevelW = ThreshW;
  localparam int unsigned FieldDetPredictShiftLsb = 0;
  localparam int unsigned FieldDetPredictShiftW = ShiftW;
  localparam int unsigned FieldDetPredictLatencyLsb = 4;
  localparam int unsigned FieldDetPredictLatencyW = LatencyW;
  localparam int unsigned FieldDetPredictEnableLsb = 8;
  localparam int unsigned FieldDetPredictEnableW = 1;

  localparam int unsigned FieldFastEnableLsb = 0;
  localparam int unsigned FieldFastEnableW = 1;
  localparam int unsigned FieldFastStepClocksMinLsb = 0;
  localparam int unsigned FieldFastStepClocksMinW = ShortClocksW;
  localparam int unsigned FieldFastStepClocksMaxLsb = 8;
  localparam int unsigned FieldFastStepClocksMaxW = ShortClocksW;
  localparam int unsigned FieldFastReleaseMaxLsb = 0;
  localparam int unsigned FieldFastReleaseMaxW = LongClocksW;
  localparam int unsigned FieldFastLockoutLsb = 0;
  localparam int unsigned FieldFastLockoutW = LongClocksW;
  localparam int unsigned FieldFastGainStepLsb = 0;
  localparam int unsigned FieldFastGainStepW = GainW;
  localparam int unsigned FieldFastGainSlopeLsb = 8;
  localparam int unsigned FieldFastGainSlopeW = GainW;
  localparam int unsigned FieldFastFollowMarginLsb = 0;
  localparam int unsigned FieldFastFollowMarginW = ShortClocksW;
  localparam int unsigned FieldFastStatusModeLsb = 0;
  localparam int unsigned FieldFastStatusModeW = 2;
  localparam int unsigned FieldFastStatusLockoutLsb = 2;
  localparam int unsigned FieldFastStatusLockoutW = 1;
  localparam int unsigned FieldFastCountLsb = 0;
  localparam int unsigned FieldFastCountW = EventCountW;

  localparam int unsigned FieldDpwmTonMinLsb = 0;
  localparam int unsigned FieldDpwmTonMinW = CarrierW;
  localparam int unsigned FieldDpwmToffMinLsb = 0;
  localparam int unsigned FieldDpwmToffMinW = CarrierW;
  localparam int unsigned FieldDpwmDitherLsb = 0;
  localparam int unsigned FieldDpwmDitherW = 1;
  localparam int unsigned FieldDpwmPopulatedLsb = 0;
  localparam int unsigned FieldDpwmPopulatedW = PhaseCountW;

  localparam int unsigned FieldBalConfigEnableLsb = 0;
  localparam int unsigned FieldBalConfigEnableW = 1;
  localparam int unsigned FieldBalConfigGainShiftLsb = 4;
  localparam int unsigned FieldBalConfigGainShiftW = ShiftW;
  localparam int unsigned FieldBalTrimLimitLsb = 0;
  localparam int unsigned FieldBalTrimLimitW = TrimW;
  localparam int unsigned FieldBalTotalLsb = 0;
  localparam int unsigned FieldBalTotalW = IsenseSumW;
  localparam int unsigned FieldBalTrimLsb = 0;
  localparam int unsigned FieldBalTrimW = RegDataW;

  localparam int unsigned FieldLlConfigEnableLsb = 0;
  localparam int unsigned FieldLlConfigEnableW = 1;
  localparam int unsigned FieldLlConfigFilterShiftLsb = 4;
  localparam int unsigned FieldLlConfigFilterShiftW = ShiftW;
  localparam int unsigned FieldLlConfigHysteresisLsb = 8;
  localparam int unsigned FieldLlConfigHysteresisW = HysteresisW;
  localparam int unsigned FieldLlResistanceLsb = 0;
  localparam int unsigned FieldLlResistanceW = ResistanceW;
  localparam int unsigned FieldLlAvpLsb = 0;
  localparam int unsigned FieldLlAvpW = AvpW;

  localparam int unsigned FieldPhEnableLsb = 0;
  localparam int unsigned FieldPhEnableW = 1;
  localparam int unsigned FieldPhAddLevelLsb = 0;
  localparam int unsigned FieldPhAddLevelW = IsenseSumW;
  localparam int unsigned FieldPhDropLevelLsb = 0;
  localparam int unsigned FieldPhDropLevelW = IsenseSumW;
  localparam int unsigned FieldPhDwellLsb = 0;
  localparam int unsigned FieldPhDwellW = DwellW;
  localparam int unsigned FieldPhDropTimeoutLsb = 0;
  localparam int unsigned FieldPhDropTimeoutW = TimeoutW;
  localparam int unsigned FieldPhZeroLevelLsb = 0;
  localparam int unsigned FieldPhZeroLevelW = IsenseW;
  localparam int unsigned FieldPhMinActiveLsb = 0;
  localparam int unsigned FieldPhMinActiveW = PhaseCountW;
  localparam int unsigned FieldPhStatusActiveLsb = 0;
  localparam int unsigned FieldPhStatusActiveW = PhaseCountW;
  localparam int unsigned FieldPhStatusDroppingLsb = 4;
  localparam int unsigned FieldPhStatusDroppingW = 1;

  localparam int unsigned FieldTelemConfigAverageShiftLsb = 0;
  localparam int unsigned FieldTelemConfigAverageShiftW = ShiftW;
  localparam int unsigned FieldTelemVoutLsb = 0;
  localparam int unsigned FieldTelemVoutW = VrefW;
  localparam int unsigned FieldTelemIoutLsb = 0;
  localparam int unsigned FieldTelemIoutW = IsenseSumW;
  localparam int unsigned FieldTelemDutyLsb = 0;
  localparam int unsigned FieldTelemDutyW = DutyW;
  localparam int unsigned FieldTelemIphaseLsb = 0;
  localparam int unsigned FieldTelemIphaseW = IsenseW;

  // Legal ranges where a field does not take every value of its width
  localparam int unsigned MinAdcLostClocks = 17;
  localparam int unsigned MaxAdcLostClocks = 255;
  localparam int unsigned MinVid = 960;
  localparam int unsigned MaxVid = 1920;
  localparam int unsigned MinRate = 1;
  localparam int unsigned MaxRate = 65535;
  localparam int unsigned MinDetWindow = 1;
  localparam int unsigned MaxDetWindow = 8;
  localparam int unsigned MinDetLevel = 1;
  localparam int unsigned MaxDetLevel = 4095;
  localparam int unsigned MinFastStepClocks = 1;
  localparam int unsigned MaxFastStepClocks = 255;
  localparam int unsigned MinFastReleaseMax = 1;
  localparam int unsigned MaxFastReleaseMax = 1023;
  localparam int unsigned MinDpwmMinTime = 0;
  localparam int unsigned MaxDpwmMinTime = 127;
  localparam int unsigned MinDpwmPopulated = 1;
  localparam int unsigned MaxDpwmPopulated = NumPhases;
  localparam int unsigned MinBalTrimLimit = 0;
  localparam int unsigned MaxBalTrimLimit = 511;
  localparam int unsigned MinPhDwell = 1;
  localparam int unsigned MaxPhDwell = 65535;
  localparam int unsigned MinPhDropTimeout = 1;
  localparam int unsigned MaxPhDropTimeout = 255;
  localparam int unsigned MinPhMinActive = MinActivePhases;
  localparam int unsigned MaxPhMinActive = NumPhases;
  localparam int unsigned CommandValue = 1;

  // Reset values, taken from CfgDefault and PidCoefDefault
  localparam reg_data_t ResetId = {DeviceId, DeviceRevision};
  localparam reg_data_t ResetOperation = reg_data_t'(CfgDefault.seq.operation);
  localparam reg_data_t ResetSeqConfig = reg_data_t'(CfgDefault.seq.fresh_skip);
  localparam reg_data_t ResetOcPhase = reg_data_t'({
    CfgDefault.prot.oc_phase_debounce, CfgDefault.prot.oc_phase_level
  });
  localparam reg_data_t ResetOcTotal = reg_data_t'({
    CfgDefault.prot.oc_total_debounce, 1'b0, CfgDefault.prot.oc_total_level
  });
  localparam reg_data_t ResetOv = reg_data_t'({
    CfgDefault.prot.ov_debounce, CfgDefault.prot.ov_level
  });
  localparam reg_data_t ResetOvClear = reg_data_t'(CfgDefault.prot.ov_clear_level);
  localparam reg_data_t ResetUv = reg_data_t'({
    CfgDefault.prot.uv_debounce, CfgDefault.prot.uv_level
  });
  localparam reg_data_t ResetVid = reg_data_t'(CfgDefault.ref_gen.vid);
  localparam reg_data_t ResetSoftStartRate = reg_data_t'(CfgDefault.ref_gen.soft_start_rate);
  localparam reg_data_t ResetSlewRate = reg_data_t'(CfgDefault.ref_gen.slew_rate);
  localparam reg_data_t ResetSoftStopRate = reg_data_t'(CfgDefault.ref_gen.soft_stop_rate);
  localparam reg_data_t ResetAvpHysteresis = reg_data_t'(CfgDefault.ref_gen.avp_hysteresis);
  localparam reg_data_t ResetCompUMin = reg_data_t'(CfgDefault.comp.u_min);
  localparam reg_data_t ResetCompUMax = reg_data_t'(CfgDefault.comp.u_max);
  localparam reg_data_t ResetCompKff = reg_data_t'(CfgDefault.comp.kff);
  localparam reg_data_t ResetCoefKp = reg_data_t'(PidCoefDefault.kp);
  localparam reg_data_t ResetCoefKi = reg_data_t'(PidCoefDefault.ki);
  localparam reg_data_t ResetCoefKd = reg_data_t'(PidCoefDefault.kd);
  localparam reg_data_t ResetCoefKf = reg_data_t'(PidCoefDefault.kf);
  localparam reg_data_t ResetAdcLostClocks = reg_data_t'(CfgDefault.front_end.adc_lost_clocks);
  localparam reg_data_t ResetDetWindow = reg_data_t'({
    1'b0, CfgDefault.detect.confirm, CfgDefault.detect.delay, CfgDefault.detect.window
  });
  localparam reg_data_t ResetDetStepLevel = reg_data_t'(CfgDefault.detect.step_level);
  localparam reg_data_t ResetDetStepExit = reg_data_t'(CfgDefault.detect.step_exit_level);
  localparam reg_data_t ResetDetReleaseLevel = reg_data_t'(CfgDefault.detect.release_level);
  localparam reg_data_t ResetDetReleaseExit = reg_data_t'(CfgDefault.detect.release_exit_level);
  localparam reg_data_t ResetDetRelockLevel = reg_data_t'(CfgDefault.detect.relock_step_level);
  localparam reg_data_t ResetDetPredict = reg_data_t'({
    CfgDefault.detect.predict_en,
    1'b0,
    CfgDefault.detect.predict_latency,
    CfgDefault.detect.predict_shift
  });
  localparam reg_data_t ResetFastEnable = reg_data_t'(CfgDefault.fast.enable);
  localparam reg_data_t ResetFastStepClocks = reg_data_t'({
    CfgDefault.fast.step_max_clocks, CfgDefault.fast.step_min_clocks
  });
  localparam reg_data_t ResetFastReleaseMax = reg_data_t'(CfgDefault.fast.release_max_clocks);
  localparam reg_data_t ResetFastLockout = reg_data_t'(CfgDefault.fast.lockout_clocks);
  localparam reg_data_t ResetFastGain = reg_data_t'({
    CfgDefault.fast.slope_gain, CfgDefault.fast.step_gain
  });
  localparam reg_data_t ResetFastFollow = reg_data_t'(CfgDefault.fast.follow_margin);
  localparam reg_data_t ResetDpwmTonMin = reg_data_t'(CfgDefault.dpwm.ton_min);
  localparam reg_data_t ResetDpwmToffMin = reg_data_t'(CfgDefault.dpwm.toff_min);
  localparam reg_data_t ResetDpwmDither = reg_data_t'(CfgDefault.dpwm.dither_en);
  localparam reg_data_t ResetDpwmPopulated = reg_data_t'(CfgDefault.dpwm.populated);
  localparam reg_data_t ResetBalConfig = reg_data_t'({
    CfgDefault.balance.gain_shift, 3'b000, CfgDefault.balance.enable
  });
  localparam reg_data_t ResetBalTrimLimit = reg_data_t'(CfgDefault.balance.trim_limit);
  localparam reg_data_t ResetLlConfig = reg_data_t'({
    CfgDefault.load_line.hysteresis,
    CfgDefault.load_line.filter_shift,
    3'b000,
    CfgDefault.load_line.enable
  });
  localparam reg_data_t ResetLlResistance = reg_data_t'(CfgDefault.load_line.resistance);
  localparam reg_data_t ResetPhEnable = reg_data_t'(CfgDefault.phase.enable);
  localparam reg_data_t ResetPhAddLevel = reg_data_t'(CfgDefault.phase.add_level);
  localparam reg_data_t ResetPhDropLevel = reg_data_t'(CfgDefault.phase.drop_level);
  localparam reg_data_t ResetPhDwell = reg_data_t'(CfgDefault.phase.dwell_cycles);
  localparam reg_data_t ResetPhDropTimeout = reg_data_t'(CfgDefault.phase.drop_timeout_cycles);
  localparam reg_data_t ResetPhZeroLevel = reg_data_t'(CfgDefault.phase.zero_level);
  localparam reg_data_t ResetPhMinActive = reg_data_t'(CfgDefault.phase.min_active);
  localparam reg_data_t ResetTelemConfig = reg_data_t'(CfgDefault.telemetry.average_shift);

  /* verilator lint_on UNUSEDPARAM */

  // Telemetry values, averaged or latest
  typedef struct packed {
    vref_t         vout;
    isense_sum_t   iout;
    duty_t         duty;
    isense_array_t iphase;
  } telemetry_t;

  // Telemetry channels of the shared averaging datapath, in service order
  localparam int unsigned TelemChannelCount = 3 + NumPhases;
  localparam int unsigned TelemChannelW = $clog2(TelemChannelCount);
  localparam int unsigned TelemValueW = DutyW;
  typedef logic [TelemChannelW-1:0] telem_channel_t;
  typedef logic [TelemValueW-1:0] telem_value_t;
  typedef telem_value_t [TelemChannelCount-1:0] telem_value_array_t;
  typedef logic [TelemChannelCount-1:0] telem_mask_t;

  // Block position and shift of a sample waiting for the shared adder
  typedef struct packed {
    logic   first;
    logic   last;
    shift_t shift;
  } telem_tag_t;
  localparam telem_channel_t TelemChannelVout = telem_channel_t'(0);
  localparam telem_channel_t TelemChannelDuty = telem_channel_t'(1);
  localparam telem_channel_t TelemChannelIout = telem_channel_t'(2);
  localparam telem_channel_t TelemChannelIphase = telem_channel_t'(3);

  function automatic int unsigned telem_width(int unsigned channel);
    if (channel == int'(TelemChannelVout)) return VrefW;
    if (channel == int'(TelemChannelDuty)) return DutyW;
    if (channel == int'(TelemChannelIout)) return IsenseSumW;
    return IsenseW;
  endfunction

  // STEP length factor 8 / N for N populated phases, 5 fraction bits. The sizing gains are set
  // for eight phases, and N phases need 8 / N times as many clocks of all-on slew.
  function automatic slew_scale_t slew_scale(phase_count_t populated);
    unique case (populated)
      4'd0, 4'd1: return 9'd256;
      4'd2: return 9'd128;
      4'd3: return 9'd85;
      4'd4: return 9'd64;
      4'd5: return 9'd51;
      4'd6: return 9'd43;
      4'd7: return 9'd37;
      default: return 9'd32;
    endcase
  endfunction

  // Compensator gain shift for N active phases, so that N * 2^shift lies between 5 and 8. The
  // duty-to-output gain above the LC resonance grows with N, and the default design is set for 8.
  function automatic gain_shift_t comp_gain_shift(phase_count_t active);
    unique case (active)
      4'd0, 4'd1: return 2'd3;
      4'd2: return 2'd2;
      4'd3, 4'd4: return 2'd1;
      default: return 2'd0;
    endcase
  endfunction

  // round(2^15 / N) for N = 1 to 8 phases, 0 otherwise: the factor that turns a sum over N phases
  // into its mean with a product and a 15-bit shift. Only a constant table.
  localparam int unsigned RecipW = 16;
  typedef logic [RecipW-1:0] recip_t;

  function automatic recip_t phase_reciprocal(phase_count_t count);
    case (count)
      4'd1: return recip_t'(32768);
      4'd2: return recip_t'(16384);
      4'd3: return recip_t'(10923);
      4'd4: return recip_t'(8192);
      4'd5: return recip_t'(6554);
      4'd6: return recip_t'(5461);
      4'd7: return recip_t'(4681);
      4'd8: return recip_t'(4096);
      default: return '0;
    endcase
  endfunction

endpackage
