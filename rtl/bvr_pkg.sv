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
  localparam int unsigned SumW = 15;
  localparam int unsigned SlopeW = 16;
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
  localparam int unsigned CompLatency = 12;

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
  typedef logic signed [SumW-1:0] sum_t;
  typedef logic signed [SlopeW-1:0] slope_t;
  typedef logic [ThreshW-1:0] thresh_t;
  typedef logic [AvpW-1:0] avp_t;
  typedef logic signed [AccW-1:0] acc_t;
  typedef logic [I2cAddrW-1:0] i2c_addr_t;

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
  } load_line_cfg_t;

  typedef struct packed {
    logic        enable;
    isense_sum_t add_level;
    isense_sum_t drop_level;
    dwell_t      dwell_cycles;
    timeout_t    drop_timeout_cycles;
    isense_t     zero_level;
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
          avp_hysteresis: 4'd1
      },
      seq: '{operation: 1'b1, fresh_skip: 3'd3},
      prot: '{
          oc_phase_level: 8'd240,
          oc_phase_debounce: 4'd3,
          oc_total_level: 11'd1200,
          oc_total_debounce: 4'd4,
          ov_level: 8'd160,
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
          release_exit_level: 12'd8,
          relock_step_level: 12'd24,
          predict_shift: 4'd3,
          predict_latency: 3'd2,
          predict_en: 1'b1
      },
      fast: '{
          enable: 1'b1,
          step_min_clocks: 8'd8,
          step_max_clocks: 8'd96,
          release_max_clocks: 10'd384,
          lockout_clocks: 10'd192,
          step_gain: 8'd21,
          slope_gain: 8'd14
      },
      balance: '{enable: 1'b1, gain_shift: 4'd6, trim_limit: 10'sd160},
      load_line: '{enable: 1'b0, resistance: 8'd0, filter_shift: 4'd6},
      phase: '{
          enable: 1'b1,
          add_level: 11'd0,
          drop_level: 11'd0,
          dwell_cycles: 16'd750,
          drop_timeout_cycles: 8'd16,
          zero_level: 8'd8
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

endpackage
