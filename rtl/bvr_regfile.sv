// Register file behind the I2C target
//
// A request is registered, decoded in the next clock and answered from a
// flop one clock later. Settings live here and drive cfg_o. Coefficient
// writes and fault clears are passed on to the unit that owns the state,
// and their answer waits for that unit's verdict two clocks further on.
module bvr_regfile
  import bvr_pkg::*;
(
    input  logic                    clk_i,
    /* verilator lint_off SYNCASYNCNET */  // disable iff of the assertion macros
    input  logic                    rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                    req_valid_i,
    input  reg_req_t                req_i,
    output logic                    rsp_valid_o,
    output reg_rsp_t                rsp_o,
    output bvr_cfg_t                cfg_o,
    output logic                    swap_req_o,
    output logic                    coef_wr_valid_o,
    output coef_write_t             coef_wr_o,
    input  logic                    coef_wr_done_i,
    input  logic                    coef_wr_refused_i,
    input  logic                    active_bank_i,
    input  pid_coef_t         [1:0] bank_coef_i,
    output logic                    fault_clear_o,
    input  front_end_status_t       front_end_status_i,
    input  comp_status_t            comp_status_i,
    input  ref_status_t             ref_status_i,
    input  seq_status_t             seq_status_i,
    input  prot_status_t            prot_status_i,
    input  detect_status_t          detect_status_i,
    input  fast_status_t            fast_status_i,
    input  balance_status_t         balance_status_i,
    input  load_line_status_t       load_line_status_i,
    input  phase_status_t           phase_status_i,
    input  telemetry_t              telemetry_i
);

  `include "bvr_assert.svh"

  localparam int unsigned BlockIdxW = 3;
  localparam reg_addr_t CoefBankBit = 8'h04;
  localparam reg_addr_t CoefBase = AddrCoef0Kp;

  typedef logic [BlockIdxW-1:0] block_idx_t;
  typedef logic [RegAddrW-BlockIdxW-1:0] block_base_t;

  // Field helpers
  function automatic reg_data_t mask(int unsigned lsb, int unsigned width);
    return reg_data_t'(((32'd1 << width) - 1) << lsb);
  endfunction

  function automatic logic in_range(int unsigned value, int unsigned low, int unsigned high);
    return value >= low && value <= high;
  endfunction

  // Request stage
  logic req_valid_q;
  reg_req_t req_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      req_q <= '0;
    end else begin
      req_valid_q <= req_valid_i;
      if (req_valid_i) req_q <= req_i;
    end
  end

  reg_addr_t addr;
  reg_data_t wdata;
  logic write_req;
  logic read_req;

  assign addr = req_q.addr;
  assign wdata = req_q.wdata;
  assign write_req = req_valid_q && req_q.write;
  assign read_req = req_valid_q && !req_q.write;

  // Settings writes
  bvr_cfg_t cfg_q, cfg_d;
  bvr_cfg_t cfg_next;
  reg_data_t writable;
  logic fields_legal;
  logic is_setting;
  logic setting_legal;

  always_comb begin
    cfg_next = cfg_q;
    writable = '0;
    fields_legal = 1'b1;
    is_setting = 1'b1;
    unique case (addr)
      AddrOperation: begin
        writable = mask(FieldOperationOnLsb, FieldOperationOnW);
        cfg_next.seq.operation = wdata[FieldOperationOnLsb+:FieldOperationOnW];
      end
      AddrSeqConfig: begin
        writable = mask(FieldSeqConfigFreshSkipLsb, FieldSeqConfigFreshSkipW);
        cfg_next.seq.fresh_skip = wdata[FieldSeqConfigFreshSkipLsb+:FieldSeqConfigFreshSkipW];
      end
      AddrOcPhase: begin
        writable = mask(FieldOcPhaseLevelLsb, FieldOcPhaseLevelW) |
            mask(FieldOcPhaseDebounceLsb, FieldOcPhaseDebounceW);
        cfg_next.prot.oc_phase_level = wdata[FieldOcPhaseLevelLsb+:FieldOcPhaseLevelW];
        cfg_next.prot.oc_phase_debounce = wdata[FieldOcPhaseDebounceLsb+:FieldOcPhaseDebounceW];
      end
      AddrOcTotal: begin
        writable = mask(FieldOcTotalLevelLsb, FieldOcTotalLevelW) |
            mask(FieldOcTotalDebounceLsb, FieldOcTotalDebounceW);
        cfg_next.prot.oc_total_level = wdata[FieldOcTotalLevelLsb+:FieldOcTotalLevelW];
        cfg_next.prot.oc_total_debounce = wdata[FieldOcTotalDebounceLsb+:FieldOcTotalDebounceW];
      end
      AddrOv: begin
        writable = mask(FieldOvLevelLsb, FieldOvLevelW) |
            mask(FieldOvDebounceLsb, FieldOvDebounceW);
        cfg_next.prot.ov_level = wdata[FieldOvLevelLsb+:FieldOvLevelW];
        cfg_next.prot.ov_debounce = wdata[FieldOvDebounceLsb+:FieldOvDebounceW];
      end
      AddrOvClear: begin
        writable = mask(FieldOvClearLevelLsb, FieldOvClearLevelW);
        cfg_next.prot.ov_clear_level = wdata[FieldOvClearLevelLsb+:FieldOvClearLevelW];
      end
      AddrUv: begin
        writable = mask(FieldUvLevelLsb, FieldUvLevelW) |
            mask(FieldUvDebounceLsb, FieldUvDebounceW);
        cfg_next.prot.uv_level = wdata[FieldUvLevelLsb+:FieldUvLevelW];
        cfg_next.prot.uv_debounce = wdata[FieldUvDebounceLsb+:FieldUvDebounceW];
      end
      AddrVid: begin
        writable = mask(FieldVidLsb, FieldVidW);
        fields_legal = fields_legal &&
            in_range(int'(wdata[FieldVidLsb+:FieldVidW]), MinVid, MaxVid);
        cfg_next.ref_gen.vid = wdata[FieldVidLsb+:FieldVidW];
      end
      AddrSoftStartRate: begin
        writable = mask(FieldSoftStartRateLsb, FieldSoftStartRateW);
        fields_legal = fields_legal &&
            in_range(int'(wdata[FieldSoftStartRateLsb+:FieldSoftStartRateW]), MinRate, MaxRate);
        cfg_next.ref_gen.soft_start_rate = wdata[FieldSoftStartRateLsb+:FieldSoftStartRateW];
      end
      AddrSlewRate: begin
        writable = mask(FieldSlewRateLsb, FieldSlewRateW);
        fields_legal = fields_legal &&
            in_range(int'(wdata[FieldSlewRateLsb+:FieldSlewRateW]), MinRate, MaxRate);
        cfg_next.ref_gen.slew_rate = wdata[FieldSlewRateLsb+:FieldSlewRateW];
      end
      AddrSoftStopRate: begin
        writable = mask(FieldSoftStopRateLsb, FieldSoftStopRateW);
        fields_legal = fields_legal &&
            in_range(int'(wdata[FieldSoftStopRateLsb+:FieldSoftStopRateW]), MinRate, MaxRate);
        cfg_next.ref_gen.soft_stop_rate = wdata[FieldSoftStopRateLsb+:FieldSoftStopRateW];
      end
      AddrAvpHysteresis: begin
        writable = mask(FieldAvpHysteresisLsb, FieldAvpHysteresisW);
        cfg_next.ref_gen.avp_hysteresis = wdata[FieldAvpHysteresisLsb+:FieldAvpHysteresisW];
      end
      AddrCompUMin: begin
        writable = mask(FieldCompUMinLsb, FieldCompUMinW);
        cfg_next.comp.u_min = wdata[FieldCompUMinLsb+:FieldCompUMinW];
      end
      AddrCompUMax: begin
        writable = mask(FieldCompUMaxLsb, FieldCompUMaxW);
        cfg_next.comp.u_max = wdata[FieldCompUMaxLsb+:FieldCompUMaxW];
      end
      AddrCompKff: begin
        writable = mask(FieldCompKffLsb, FieldCompKffW);
        cfg_next.comp.kff = wdata[FieldCompKffLsb+:FieldCompKffW];
      end
      AddrAdcLostClocks: begin
        writable = mask(FieldAdcLostClocksLsb, FieldAdcLostClocksW);
        fields_legal = fields_legal && in_range(
          int'(wdata[FieldAdcLostClocksLsb+:FieldAdcLostClocksW]),
          MinAdcLostClocks,
          MaxAdcLostClocks
        );
        cfg_next.front_end.adc_lost_clocks = wdata[FieldAdcLostClocksLsb+:FieldAdcLostClocksW];
      end
      AddrDetWindow: begin
        writable = mask(FieldDetWindowWindowLsb, FieldDetWindowWindowW) |
            mask(FieldDetWindowDelayLsb, FieldDetWindowDelayW) |
            mask(FieldDetWindowConfirmLsb, FieldDetWindowConfirmW);
        fields_legal = fields_legal &&
            in_range(int'(wdata[FieldDetWindowWindowLsb+:FieldDetWindowWindowW]), MinDetWindow,
                     MaxDetWindow);
        fields_legal = fields_legal && in_range(
            int'(wdata[FieldDetWindowDelayLsb+:FieldDetWindowDelayW]), MinDetWindow, MaxDetWindow);
        cfg_next.detect.window = wdata[FieldDetWindowWindowLsb+:FieldDetWindowWindowW];
        cfg_next.detect.delay = wdata[FieldDetWindowDelayLsb+:FieldDetWindowDelayW];
        cfg_next.detect.confirm = wdata[FieldDetWindowConfirmLsb+:FieldDetWindowConfirmW];
      end
      AddrDetStepLevel: begin
        writable = mask(FieldDetLevelLsb, FieldDetLevelW);
        fields_legal = fields_legal &&
            in_range(int'(wdata[FieldDetLevelLsb+:FieldDetLevelW]), MinDetLevel, MaxDetLevel);
        cfg_next.detect.step_level = wdata[FieldDetLevelLsb+:FieldDetLevelW];
      end
      AddrDetStepExit: begin
        writable = mask(FieldDetLevelLsb, FieldDetLevelW);
        cfg_next.detect.step_exit_level = wdata[FieldDetLevelLsb+:FieldDetLevelW];
      end
      AddrDetReleaseLevel: begin
        writable = mask(FieldDetLevelLsb, FieldDetLevelW);
        fields_legal = fields_legal &&
            in_range(int'(wdata[FieldDetLevelLsb+:FieldDetLevelW]), MinDetLevel, MaxDetLevel);
        cfg_next.detect.release_level = wdata[FieldDetLevelLsb+:FieldDetLevelW];
      end
      AddrDetReleaseExit: begin
        writable = mask(FieldDetLevelLsb, FieldDetLevelW);
        cfg_next.detect.release_exit_level = wdata[FieldDetLevelLsb+:FieldDetLevelW];
      end
      AddrDetRelockLevel: begin
        writable = mask(FieldDetLevelLsb, FieldDetLevelW);
        fields_legal = fields_legal &&
            in_range(int'(wdata[FieldDetLevelLsb+:FieldDetLevelW]), MinDetLevel, MaxDetLevel);
        cfg_next.detect.relock_step_level = wdata[FieldDetLevelLsb+:FieldDetLevelW];
      end
      AddrDetPredict: begin
        writable = mask(FieldDetPredictShiftLsb, FieldDetPredictShiftW) |
            mask(FieldDetPredictLatencyLsb, FieldDetPredictLatencyW) |
            mask(FieldDetPredictEnableLsb, FieldDetPredictEnableW);
        cfg_next.detect.predict_shift = wdata[FieldDetPredictShiftLsb+:FieldDetPredictShiftW];
        cfg_next.detect.predict_latency = wdata[FieldDetPredictLatencyLsb+:FieldDetPredictLatencyW];
        cfg_next.detect.predict_en = wdata[FieldDetPredictEnableLsb+:FieldDetPredictEnableW];
      end
      AddrFastEnable: begin
        writable = mask(FieldFastEnableLsb, FieldFastEnableW);
        cfg_next.fast.enable = wdata[FieldFastEnableLsb+:FieldFastEnableW];
      end
      AddrFastStepClocks: begin
        writable = mask(FieldFastStepClocksMinLsb, FieldFastStepClocksMinW) |
            mask(FieldFastStepClocksMaxLsb, FieldFastStepClocksMaxW);
        fields_legal = fields_legal && in_range(
          int'(wdata[FieldFastStepClocksMinLsb+:FieldFastStepClocksMinW]),
          MinFastStepClocks,
          MaxFastStepClocks
        );
        fields_legal = fields_legal
            && wdata[FieldFastStepClocksMaxLsb+:FieldFastStepClocksMaxW]
               >= wdata[FieldFastStepClocksMinLsb+:FieldFastStepClocksMinW];
        cfg_next.fast.step_min_clocks = wdata[FieldFastStepClocksMinLsb+:FieldFastStepClocksMinW];
        cfg_next.fast.step_max_clocks = wdata[FieldFastStepClocksMaxLsb+:FieldFastStepClocksMaxW];
      end
      AddrFastReleaseMax: begin
        writable = mask(FieldFastReleaseMaxLsb, FieldFastReleaseMaxW);
        fields_legal = fields_legal && in_range(
          int'(wdata[FieldFastReleaseMaxLsb+:FieldFastReleaseMaxW]),
          MinFastReleaseMax,
          MaxFastReleaseMax
        );
        cfg_next.fast.release_max_clocks = wdata[FieldFastReleaseMaxLsb+:FieldFastReleaseMaxW];
      end
      AddrFastLockout: begin
        writable = mask(FieldFastLockoutLsb, FieldFastLockoutW);
        cfg_next.fast.lockout_clocks = wdata[FieldFastLockoutLsb+:FieldFastLockoutW];
      end
      AddrFastGain: begin
        writable = mask(FieldFastGainStepLsb, FieldFastGainStepW) |
            mask(FieldFastGainSlopeLsb, FieldFastGainSlopeW);
        cfg_next.fast.step_gain = wdata[FieldFastGainStepLsb+:FieldFastGainStepW];
        cfg_next.fast.slope_gain = wdata[FieldFastGainSlopeLsb+:FieldFastGainSlopeW];
      end
      AddrFastFollow: begin
        writable = mask(FieldFastFollowMarginLsb, FieldFastFollowMarginW);
        cfg_next.fast.follow_margin = wdata[FieldFastFollowMarginLsb+:FieldFastFollowMarginW];
      end
      AddrDpwmTonMin: begin
        writable = mask(FieldDpwmTonMinLsb, FieldDpwmTonMinW);
        fields_legal = fields_legal && in_range(int'(wdata[FieldDpwmTonMinLsb+:FieldDpwmTonMinW]),
                                                MinDpwmMinTime, MaxDpwmMinTime);
        cfg_next.dpwm.ton_min = wdata[FieldDpwmTonMinLsb+:FieldDpwmTonMinW];
      end
      AddrDpwmToffMin: begin
        writable = mask(FieldDpwmToffMinLsb, FieldDpwmToffMinW);
        fields_legal = fields_legal && in_range(int'(wdata[FieldDpwmToffMinLsb+:FieldDpwmToffMinW]),
                                                MinDpwmMinTime, MaxDpwmMinTime);
        cfg_next.dpwm.toff_min = wdata[FieldDpwmToffMinLsb+:FieldDpwmToffMinW];
      end
      AddrDpwmDither: begin
        writable = mask(FieldDpwmDitherLsb, FieldDpwmDitherW);
        cfg_next.dpwm.dither_en = wdata[FieldDpwmDitherLsb+:FieldDpwmDitherW];
      end
      AddrDpwmPopulated: begin
        writable = mask(FieldDpwmPopulatedLsb, FieldDpwmPopulatedW);
        fields_legal = fields_legal && in_range(
          int'(wdata[FieldDpwmPopulatedLsb+:FieldDpwmPopulatedW]),
          MinDpwmPopulated,
          MaxDpwmPopulated
        );
        cfg_next.dpwm.populated = wdata[FieldDpwmPopulatedLsb+:FieldDpwmPopulatedW];
      end
      AddrBalConfig: begin
        writable = mask(FieldBalConfigEnableLsb, FieldBalConfigEnableW) |
            mask(FieldBalConfigGainShiftLsb, FieldBalConfigGainShiftW);
        cfg_next.balance.enable = wdata[FieldBalConfigEnableLsb+:FieldBalConfigEnableW];
        cfg_next.balance.gain_shift = wdata[FieldBalConfigGainShiftLsb+:FieldBalConfigGainShiftW];
      end
      AddrBalTrimLimit: begin
        writable = mask(FieldBalTrimLimitLsb, FieldBalTrimLimitW);
        fields_legal = fields_legal && in_range(int'(wdata[FieldBalTrimLimitLsb+:FieldBalTrimLimitW]
                                                ), MinBalTrimLimit, MaxBalTrimLimit);
        cfg_next.balance.trim_limit = wdata[FieldBalTrimLimitLsb+:FieldBalTrimLimitW];
      end
      AddrLlConfig: begin
        writable = mask(FieldLlConfigEnableLsb, FieldLlConfigEnableW) |
            mask(FieldLlConfigFilterShiftLsb, FieldLlConfigFilterShiftW) |
            mask(FieldLlConfigHysteresisLsb, FieldLlConfigHysteresisW);
        cfg_next.load_line.enable = wdata[FieldLlConfigEnableLsb+:FieldLlConfigEnableW];
        cfg_next.load_line.filter_shift =
            wdata[FieldLlConfigFilterShiftLsb+:FieldLlConfigFilterShiftW];
        cfg_next.load_line.hysteresis = wdata[FieldLlConfigHysteresisLsb+:FieldLlConfigHysteresisW];
      end
      AddrLlResistance: begin
        writable = mask(FieldLlResistanceLsb, FieldLlResistanceW);
        cfg_next.load_line.resistance = wdata[FieldLlResistanceLsb+:FieldLlResistanceW];
      end
      AddrPhEnable: begin
        writable = mask(FieldPhEnableLsb, FieldPhEnableW);
        cfg_next.phase.enable = wdata[FieldPhEnableLsb+:FieldPhEnableW];
      end
      AddrPhAddLevel: begin
        writable = mask(FieldPhAddLevelLsb, FieldPhAddLevelW);
        cfg_next.phase.add_level = wdata[FieldPhAddLevelLsb+:FieldPhAddLevelW];
      end
      AddrPhDropLevel: begin
        writable = mask(FieldPhDropLevelLsb, FieldPhDropLevelW);
        cfg_next.phase.drop_level = wdata[FieldPhDropLevelLsb+:FieldPhDropLevelW];
      end
      AddrPhDwell: begin
        writable = mask(FieldPhDwellLsb, FieldPhDwellW);
        fields_legal = fields_legal &&
            in_range(int'(wdata[FieldPhDwellLsb+:FieldPhDwellW]), MinPhDwell, MaxPhDwell);
        cfg_next.phase.dwell_cycles = wdata[FieldPhDwellLsb+:FieldPhDwellW];
      end
      AddrPhDropTimeout: begin
        writable = mask(FieldPhDropTimeoutLsb, FieldPhDropTimeoutW);
        fields_legal = fields_legal && in_range(
          int'(wdata[FieldPhDropTimeoutLsb+:FieldPhDropTimeoutW]),
          MinPhDropTimeout,
          MaxPhDropTimeout
        );
        cfg_next.phase.drop_timeout_cycles = wdata[FieldPhDropTimeoutLsb+:FieldPhDropTimeoutW];
      end
      AddrPhZeroLevel: begin
        writable = mask(FieldPhZeroLevelLsb, FieldPhZeroLevelW);
        cfg_next.phase.zero_level = wdata[FieldPhZeroLevelLsb+:FieldPhZeroLevelW];
      end
      AddrPhMinActive: begin
        writable = mask(FieldPhMinActiveLsb, FieldPhMinActiveW);
        fields_legal = fields_legal && in_range(int'(wdata[FieldPhMinActiveLsb+:FieldPhMinActiveW]),
                                                MinPhMinActive, MaxPhMinActive);
        cfg_next.phase.min_active = wdata[FieldPhMinActiveLsb+:FieldPhMinActiveW];
      end
      AddrTelemConfig: begin
        writable = mask(FieldTelemConfigAverageShiftLsb, FieldTelemConfigAverageShiftW);
        cfg_next.telemetry.average_shift =
            wdata[FieldTelemConfigAverageShiftLsb+:FieldTelemConfigAverageShiftW];
      end
      default: is_setting = 1'b0;
    endcase
  end

  assign setting_legal = (wdata & ~writable) == '0 && fields_legal;

  // Commands and coefficients
  logic is_coef;
  logic is_swap;
  logic is_clear;

  assign is_coef  = addr[RegAddrW-1:BlockIdxW] == block_base_t'(CoefBase >> BlockIdxW);
  assign is_swap  = addr == AddrBankSwap;
  assign is_clear = addr == AddrFaultClear;

  logic command_legal;
  logic setting_write;
  logic coef_write;
  logic swap_write;
  logic clear_write;
  logic write_refused;

  assign command_legal = wdata == reg_data_t'(CommandValue);
  assign setting_write = write_req && is_setting && setting_legal;
  assign coef_write = write_req && is_coef;
  assign swap_write = write_req && is_swap && command_legal;
  assign clear_write = write_req && is_clear && command_legal;
  assign write_refused = write_req && !setting_write && !coef_write && !swap_write && !clear_write;

  assign cfg_d = setting_write ? cfg_next : cfg_q;

  logic swap_q;
  logic clear_q;
  logic clear_check_q;
  logic coef_valid_q;
  coef_write_t coef_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q <= CfgDefault;
      swap_q <= 1'b0;
      clear_q <= 1'b0;
      clear_check_q <= 1'b0;
      coef_valid_q <= 1'b0;
      coef_q <= '0;
    end else begin
      cfg_q <= cfg_d;
      swap_q <= swap_write;
      clear_q <= clear_write;
      clear_check_q <= clear_q;
      coef_valid_q <= coef_write;
      if (coef_write) begin
        coef_q <= '{bank: (addr & CoefBankBit) != '0, sel: coef_sel_e'(addr[1:0]), data: wdata};
      end
    end
  end

  assign cfg_o = cfg_q;
  assign swap_req_o = swap_q;
  assign fault_clear_o = clear_q;
  assign coef_wr_valid_o = coef_valid_q;
  assign coef_wr_o = coef_q;

  // Read multiplexer
  reg_data_t read_data;
  logic read_mapped;
  block_idx_t block_idx;
  pid_coef_t read_bank;
  reg_data_t read_coef;

  assign block_idx = addr[BlockIdxW-1:0];
  assign read_bank = bank_coef_i[(addr&CoefBankBit)!='0];

  always_comb begin
    unique case (addr[1:0])
      2'd0: read_coef = read_bank.kp;
      2'd1: read_coef = read_bank.ki;
      2'd2: read_coef = read_bank.kd;
      default: read_coef = read_bank.kf;
    endcase
  end

  always_comb begin
    read_data   = '0;
    read_mapped = 1'b1;
    unique case (addr)
      AddrId: read_data = ResetId;
      AddrOperation: read_data[FieldOperationOnLsb+:FieldOperationOnW] = cfg_q.seq.operation;
      AddrSeqConfig:
      read_data[FieldSeqConfigFreshSkipLsb+:FieldSeqConfigFreshSkipW] = cfg_q.seq.fresh_skip;
      AddrSeqStatus: begin
        read_data[FieldSeqStatusStateLsb+:FieldSeqStatusStateW] = seq_status_i.state;
        read_data[FieldSeqStatusSwitchingLsb+:FieldSeqStatusSwitchingW] = seq_status_i.switching;
        read_data[FieldSeqStatusOvArmedLsb+:FieldSeqStatusOvArmedW] = seq_status_i.ov_armed;
        read_data[FieldSeqStatusUvArmedLsb+:FieldSeqStatusUvArmedW] = seq_status_i.uv_armed;
      end

      AddrOcPhase: begin
        read_data[FieldOcPhaseLevelLsb+:FieldOcPhaseLevelW] = cfg_q.prot.oc_phase_level;
        read_data[FieldOcPhaseDebounceLsb+:FieldOcPhaseDebounceW] = cfg_q.prot.oc_phase_debounce;
      end
      AddrOcTotal: begin
        read_data[FieldOcTotalLevelLsb+:FieldOcTotalLevelW] = cfg_q.prot.oc_total_level;
        read_data[FieldOcTotalDebounceLsb+:FieldOcTotalDebounceW] = cfg_q.prot.oc_total_debounce;
      end
      AddrOv: begin
        read_data[FieldOvLevelLsb+:FieldOvLevelW] = cfg_q.prot.ov_level;
        read_data[FieldOvDebounceLsb+:FieldOvDebounceW] = cfg_q.prot.ov_debounce;
      end
      AddrOvClear: read_data[FieldOvClearLevelLsb+:FieldOvClearLevelW] = cfg_q.prot.ov_clear_level;
      AddrUv: begin
        read_data[FieldUvLevelLsb+:FieldUvLevelW] = cfg_q.prot.uv_level;
        read_data[FieldUvDebounceLsb+:FieldUvDebounceW] = cfg_q.prot.uv_debounce;
      end
      AddrFaultStatus: begin
        read_data[FieldFaultStatusLatchedLsb+:FieldFaultStatusLatchedW] = prot_status_i.latched;
        read_data[FieldFaultStatusFirstLsb+:FieldFaultStatusFirstW] = prot_status_i.first;
        read_data[FieldFaultStatusClearRefusedLsb+:FieldFaultStatusClearRefusedW] =
            prot_status_i.clear_refused;
      end
      AddrFaultOcPhases:
      read_data[FieldFaultOcPhasesLsb+:FieldFaultOcPhasesW] = prot_status_i.oc_phases;
      AddrFaultClear: read_data = '0;

      AddrVid: read_data[FieldVidLsb+:FieldVidW] = cfg_q.ref_gen.vid;
      AddrSoftStartRate: read_data = cfg_q.ref_gen.soft_start_rate;
      AddrSlewRate: read_data = cfg_q.ref_gen.slew_rate;
      AddrSoftStopRate: read_data = cfg_q.ref_gen.soft_stop_rate;
      AddrAvpHysteresis:
      read_data[FieldAvpHysteresisLsb+:FieldAvpHysteresisW] = cfg_q.ref_gen.avp_hysteresis;
      AddrRefVref: read_data[FieldRefVrefLsb+:FieldRefVrefW] = ref_status_i.vref;
      AddrRefTarget: read_data[FieldRefTargetLsb+:FieldRefTargetW] = ref_status_i.target;
      AddrRefStatus: begin
        read_data[FieldRefStatusAtTargetLsb+:FieldRefStatusAtTargetW] = ref_status_i.at_target;
        read_data[FieldRefStatusMovingLsb+:FieldRefStatusMovingW] = ref_status_i.moving;
        read_data[FieldRefStatusVidRangeErrorLsb+:FieldRefStatusVidRangeErrorW] =
            ref_status_i.vid_range_error;
      end

      AddrCompUMin: read_data[FieldCompUMinLsb+:FieldCompUMinW] = cfg_q.comp.u_min;
      AddrCompUMax: read_data[FieldCompUMaxLsb+:FieldCompUMaxW] = cfg_q.comp.u_max;
      AddrCompKff: read_data = cfg_q.comp.kff;
      AddrBankSwap: read_data = '0;
      AddrBankStatus: read_data[FieldBankStatusActiveLsb+:FieldBankStatusActiveW] = active_bank_i;
      AddrCompStatus: begin
        read_data[FieldCompStatusBankLsb+:FieldCompStatusBankW] = comp_status_i.bank;
        read_data[FieldCompStatusSatLowLsb+:FieldCompStatusSatLowW] = comp_status_i.sat_low;
        read_data[FieldCompStatusSatHighLsb+:FieldCompStatusSatHighW] = comp_status_i.sat_high;
      end
      AddrCompDuty: read_data[FieldCompDutyLsb+:FieldCompDutyW] = comp_status_i.duty;

      AddrAdcLostClocks:
      read_data[FieldAdcLostClocksLsb+:FieldAdcLostClocksW] = cfg_q.front_end.adc_lost_clocks;
      AddrFrontEndStatus: begin
        read_data[FieldFrontEndStatusSpacingErrorsLsb+:FieldFrontEndStatusSpacingErrorsW] =
            front_end_status_i.spacing_errors;
        read_data[FieldFrontEndStatusAdcLostLsb+:FieldFrontEndStatusAdcLostW] =
            front_end_status_i.adc_lost;
      end
      AddrDetD: read_data = reg_data_t'(detect_status_i.d);
      AddrDetStatus:
      read_data[FieldDetStatusFilledLsb+:FieldDetStatusFilledW] = detect_status_i.filled;
      AddrDetWindow: begin
        read_data[FieldDetWindowWindowLsb+:FieldDetWindowWindowW] = cfg_q.detect.window;
        read_data[FieldDetWindowDelayLsb+:FieldDetWindowDelayW] = cfg_q.detect.delay;
        read_data[FieldDetWindowConfirmLsb+:FieldDetWindowConfirmW] = cfg_q.detect.confirm;
      end
      AddrDetStepLevel: read_data[FieldDetLevelLsb+:FieldDetLevelW] = cfg_q.detect.step_level;
      AddrDetStepExit: read_data[FieldDetLevelLsb+:FieldDetLevelW] = cfg_q.detect.step_exit_level;
      AddrDetReleaseLevel: read_data[FieldDetLevelLsb+:FieldDetLevelW] = cfg_q.detect.release_level;
      AddrDetReleaseExit:
      read_data[FieldDetLevelLsb+:FieldDetLevelW] = cfg_q.detect.release_exit_level;
      AddrDetRelockLevel:
      read_data[FieldDetLevelLsb+:FieldDetLevelW] = cfg_q.detect.relock_step_level;
      AddrDetPredict: begin
        read_data[FieldDetPredictShiftLsb+:FieldDetPredictShiftW] = cfg_q.detect.predict_shift;
        read_data[FieldDetPredictLatencyLsb+:FieldDetPredictLatencyW] =
            cfg_q.detect.predict_latency;
        read_data[FieldDetPredictEnableLsb+:FieldDetPredictEnableW] = cfg_q.detect.predict_en;
      end

      AddrFastEnable: read_data[FieldFastEnableLsb+:FieldFastEnableW] = cfg_q.fast.enable;
      AddrFastStepClocks: begin
        read_data[FieldFastStepClocksMinLsb+:FieldFastStepClocksMinW] = cfg_q.fast.step_min_clocks;
        read_data[FieldFastStepClocksMaxLsb+:FieldFastStepClocksMaxW] = cfg_q.fast.step_max_clocks;
      end
      AddrFastReleaseMax:
      read_data[FieldFastReleaseMaxLsb+:FieldFastReleaseMaxW] = cfg_q.fast.release_max_clocks;
      AddrFastLockout:
      read_data[FieldFastLockoutLsb+:FieldFastLockoutW] = cfg_q.fast.lockout_clocks;
      AddrFastGain: begin
        read_data[FieldFastGainStepLsb+:FieldFastGainStepW]   = cfg_q.fast.step_gain;
        read_data[FieldFastGainSlopeLsb+:FieldFastGainSlopeW] = cfg_q.fast.slope_gain;
      end
      AddrFastFollow:
      read_data[FieldFastFollowMarginLsb+:FieldFastFollowMarginW] = cfg_q.fast.follow_margin;
      AddrFastStatus: begin
        read_data[FieldFastStatusModeLsb+:FieldFastStatusModeW] = fast_status_i.mode;
        read_data[FieldFastStatusLockoutLsb+:FieldFastStatusLockoutW] = fast_status_i.lockout;
      end
      AddrFastStepCount: read_data = fast_status_i.step_count;
      AddrFastReleaseCount: read_data = fast_status_i.release_count;

      AddrDpwmTonMin: read_data[FieldDpwmTonMinLsb+:FieldDpwmTonMinW] = cfg_q.dpwm.ton_min;
      AddrDpwmToffMin: read_data[FieldDpwmToffMinLsb+:FieldDpwmToffMinW] = cfg_q.dpwm.toff_min;
      AddrDpwmDither: read_data[FieldDpwmDitherLsb+:FieldDpwmDitherW] = cfg_q.dpwm.dither_en;
      AddrDpwmPopulated:
      read_data[FieldDpwmPopulatedLsb+:FieldDpwmPopulatedW] = cfg_q.dpwm.populated;

      AddrBalConfig: begin
        read_data[FieldBalConfigEnableLsb+:FieldBalConfigEnableW] = cfg_q.balance.enable;
        read_data[FieldBalConfigGainShiftLsb+:FieldBalConfigGainShiftW] = cfg_q.balance.gain_shift;
      end
      AddrBalTrimLimit:
      read_data[FieldBalTrimLimitLsb+:FieldBalTrimLimitW] = cfg_q.balance.trim_limit;
      AddrBalTotal: read_data[FieldBalTotalLsb+:FieldBalTotalW] = balance_status_i.total;
      AddrLlConfig: begin
        read_data[FieldLlConfigEnableLsb+:FieldLlConfigEnableW] = cfg_q.load_line.enable;
        read_data[FieldLlConfigFilterShiftLsb+:FieldLlConfigFilterShiftW] =
            cfg_q.load_line.filter_shift;
        read_data[FieldLlConfigHysteresisLsb+:FieldLlConfigHysteresisW] =
            cfg_q.load_line.hysteresis;
      end
      AddrLlResistance:
      read_data[FieldLlResistanceLsb+:FieldLlResistanceW] = cfg_q.load_line.resistance;
      AddrLlAvp: read_data[FieldLlAvpLsb+:FieldLlAvpW] = load_line_status_i.avp_offset;

      AddrPhEnable: read_data[FieldPhEnableLsb+:FieldPhEnableW] = cfg_q.phase.enable;
      AddrPhAddLevel: read_data[FieldPhAddLevelLsb+:FieldPhAddLevelW] = cfg_q.phase.add_level;
      AddrPhDropLevel: read_data[FieldPhDropLevelLsb+:FieldPhDropLevelW] = cfg_q.phase.drop_level;
      AddrPhDwell: read_data = cfg_q.phase.dwell_cycles;
      AddrPhDropTimeout:
      read_data[FieldPhDropTimeoutLsb+:FieldPhDropTimeoutW] = cfg_q.phase.drop_timeout_cycles;
      AddrPhZeroLevel: read_data[FieldPhZeroLevelLsb+:FieldPhZeroLevelW] = cfg_q.phase.zero_level;
      AddrPhMinActive: read_data[FieldPhMinActiveLsb+:FieldPhMinActiveW] = cfg_q.phase.min_active;
      AddrPhStatus: begin
        read_data[FieldPhStatusActiveLsb+:FieldPhStatusActiveW] = phase_status_i.active;
        read_data[FieldPhStatusDroppingLsb+:FieldPhStatusDroppingW] = phase_status_i.dropping;
      end

      AddrTelemConfig:
      read_data[FieldTelemConfigAverageShiftLsb+:FieldTelemConfigAverageShiftW] =
          cfg_q.telemetry.average_shift;
      AddrTelemVout: read_data[FieldTelemVoutLsb+:FieldTelemVoutW] = telemetry_i.vout;
      AddrTelemIout: read_data[FieldTelemIoutLsb+:FieldTelemIoutW] = telemetry_i.iout;
      AddrTelemDuty: read_data[FieldTelemDutyLsb+:FieldTelemDutyW] = telemetry_i.duty;

      default: begin
        if (is_coef) begin
          read_data = read_coef;
        end else if (addr[RegAddrW-1:BlockIdxW] == block_base_t'(AddrBalTrim0 >> BlockIdxW)) begin
          read_data = reg_data_t'(balance_status_i.trims[block_idx]);
        end else if (addr[RegAddrW-1:BlockIdxW] == block_base_t'(AddrTelemIphase0 >> BlockIdxW))
        begin
          read_data[FieldTelemIphaseLsb+:FieldTelemIphaseW] = telemetry_i.iphase[block_idx];
        end else begin
          read_mapped = 1'b0;
        end
      end
    endcase
  end

  // Response
  logic rsp_valid_q, rsp_valid_d;
  reg_rsp_t rsp_q, rsp_d;
  logic immediate;

  assign immediate = read_req || setting_write || swap_write || write_refused;

  always_comb begin
    rsp_valid_d = 1'b0;
    rsp_d = '0;
    if (read_req) begin
      rsp_valid_d = 1'b1;
      rsp_d = '{error: !read_mapped, rdata: read_mapped ? read_data : '0};
    end else if (immediate) begin
      rsp_valid_d = 1'b1;
      rsp_d.error = write_refused;
    end else if (coef_wr_done_i || coef_wr_refused_i) begin
      rsp_valid_d = 1'b1;
      rsp_d.error = coef_wr_refused_i;
    end else if (clear_check_q) begin
      rsp_valid_d = 1'b1;
      rsp_d.error = prot_status_i.clear_refused;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
      rsp_q <= '0;
    end else begin
      rsp_valid_q <= rsp_valid_d;
      if (rsp_valid_d) rsp_q <= rsp_d;
    end
  end

  assign rsp_valid_o = rsp_valid_q;
  assign rsp_o = rsp_q;

  // One request at a time
  logic busy_q, busy_d;

  assign busy_d = req_valid_i || (busy_q && !rsp_valid_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) busy_q <= 1'b0;
    else busy_q <= busy_d;
  end

  // Assertions
  `BVR_ASSERT_INIT(a_trim_block_aligned, (AddrBalTrim0 & reg_addr_t'(NumPhases - 1)) == '0)
  `BVR_ASSERT_INIT(a_iphase_block_aligned, (AddrTelemIphase0 & reg_addr_t'(NumPhases - 1)) == '0)
  `BVR_ASSERT_INIT(a_coef_block_aligned, (CoefBase & reg_addr_t'(NumPhases - 1)) == '0)

  `BVR_ASSERT_KNOWN(a_req_valid_known, req_valid_i)
  `BVR_ASSERT(a_req_known, req_valid_i |-> !$isunknown(req_i))
  `BVR_ASSERT(a_one_outstanding, req_valid_i |-> !busy_q || rsp_valid_q)
  `BVR_ASSERT(a_answer_bound, req_valid_i |-> ##[1:4] rsp_valid_o)
  `BVR_ASSERT(a_no_answer_idle, rsp_valid_o |-> busy_q)
  `BVR_ASSERT(a_one_command, $onehot0({swap_req_o, fault_clear_o, coef_wr_valid_o}))
  `BVR_ASSERT(a_coef_answer_expected, (coef_wr_done_i || coef_wr_refused_i) |-> $past
                                      (coef_wr_valid_o))
  `BVR_ASSERT_KNOWN(a_outputs_known, {
                    rsp_valid_o, swap_req_o, fault_clear_o, coef_wr_valid_o, cfg_o})

endmodule
