// Cover points of the register file
module bvr_cov_regfile
  import bvr_pkg::*;
(
    input logic     clk_i,
    input logic     rst_ni,
    input logic     req_valid_i,
    input reg_req_t req_i,
    input logic     rsp_valid_o,
    input reg_rsp_t rsp_o
);

  // Register map, settings and coefficients read back
  localparam int unsigned SettingsCount = 45;
  localparam reg_addr_t Settings[SettingsCount] = '{
      AddrOperation,
      AddrSeqConfig,
      AddrOcPhase,
      AddrOcTotal,
      AddrOv,
      AddrOvClear,
      AddrUv,
      AddrVid,
      AddrSoftStartRate,
      AddrSlewRate,
      AddrSoftStopRate,
      AddrAvpHysteresis,
      AddrCompUMin,
      AddrCompUMax,
      AddrCompKff,
      AddrAdcLostClocks,
      AddrDetWindow,
      AddrDetStepLevel,
      AddrDetStepExit,
      AddrDetReleaseLevel,
      AddrDetReleaseExit,
      AddrDetRelockLevel,
      AddrDetPredict,
      AddrFastEnable,
      AddrFastStepClocks,
      AddrFastReleaseMax,
      AddrFastLockout,
      AddrFastGain,
      AddrFastFollow,
      AddrDpwmTonMin,
      AddrDpwmToffMin,
      AddrDpwmDither,
      AddrDpwmPopulated,
      AddrBalConfig,
      AddrBalTrimLimit,
      AddrLlConfig,
      AddrLlResistance,
      AddrPhEnable,
      AddrPhAddLevel,
      AddrPhDropLevel,
      AddrPhDwell,
      AddrPhDropTimeout,
      AddrPhZeroLevel,
      AddrPhMinActive,
      AddrTelemConfig
  };

  localparam int unsigned ReadOnlyCount = 40;
  localparam reg_addr_t ReadOnly[ReadOnlyCount] = '{
      AddrId,
      AddrSeqStatus,
      AddrFaultStatus,
      AddrFaultOcPhases,
      AddrFaultClear,
      AddrRefVref,
      AddrRefTarget,
      AddrRefStatus,
      AddrBankSwap,
      AddrBankStatus,
      AddrCompStatus,
      AddrCompDuty,
      AddrFrontEndStatus,
      AddrDetD,
      AddrDetStatus,
      AddrFastStatus,
      AddrFastStepCount,
      AddrFastReleaseCount,
      AddrBalTotal,
      AddrLlAvp,
      AddrPhStatus,
      AddrTelemVout,
      AddrTelemIout,
      AddrTelemDuty,
      AddrBalTrim0 + 8'd0,
      AddrBalTrim0 + 8'd1,
      AddrBalTrim0 + 8'd2,
      AddrBalTrim0 + 8'd3,
      AddrBalTrim0 + 8'd4,
      AddrBalTrim0 + 8'd5,
      AddrBalTrim0 + 8'd6,
      AddrBalTrim0 + 8'd7,
      AddrTelemIphase0 + 8'd0,
      AddrTelemIphase0 + 8'd1,
      AddrTelemIphase0 + 8'd2,
      AddrTelemIphase0 + 8'd3,
      AddrTelemIphase0 + 8'd4,
      AddrTelemIphase0 + 8'd5,
      AddrTelemIphase0 + 8'd6,
      AddrTelemIphase0 + 8'd7
  };

  localparam int unsigned CoefsCount = 8;
  localparam reg_addr_t Coefs[CoefsCount] = '{
      AddrCoef0Kp,
      AddrCoef0Ki,
      AddrCoef0Kd,
      AddrCoef0Kf,
      AddrCoef1Kp,
      AddrCoef1Ki,
      AddrCoef1Kd,
      AddrCoef1Kf
  };

  // Request in flight
  reg_req_t req_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) req_q <= '0;
    else if (req_valid_i) req_q <= req_i;
  end

  logic read_done;
  logic write_done;
  logic write_refused;
  logic is_setting;
  logic is_read_only;
  logic is_coef;
  logic is_command;
  logic command_value;

  assign read_done = rsp_valid_o && !req_q.write && !rsp_o.error;
  assign write_done = rsp_valid_o && req_q.write && !rsp_o.error;
  assign write_refused = rsp_valid_o && req_q.write && rsp_o.error;
  assign is_setting = req_q.addr inside {Settings};
  assign is_read_only = req_q.addr inside {ReadOnly};
  assign is_coef = req_q.addr inside {Coefs};
  assign is_command = req_q.addr inside {AddrBankSwap, AddrFaultClear};
  assign command_value = req_q.wdata == reg_data_t'(CommandValue);

  // Every register read and written, one line per point so that each keeps its own count
`define BVR_COV_READ(label, address) \
  c_read_``label : cover property (@(posedge clk_i) disable iff (!rst_ni) \
    read_done && req_q.addr == (address));
`define BVR_COV_WRITTEN(label, address) \
  c_written_``label : cover property (@(posedge clk_i) disable iff (!rst_ni) \
    write_done && req_q.addr == (address));

  `BVR_COV_READ(Operation, AddrOperation)
  `BVR_COV_WRITTEN(Operation, AddrOperation)
  `BVR_COV_READ(SeqConfig, AddrSeqConfig)
  `BVR_COV_WRITTEN(SeqConfig, AddrSeqConfig)
  `BVR_COV_READ(OcPhase, AddrOcPhase)
  `BVR_COV_WRITTEN(OcPhase, AddrOcPhase)
  `BVR_COV_READ(OcTotal, AddrOcTotal)
  `BVR_COV_WRITTEN(OcTotal, AddrOcTotal)
  `BVR_COV_READ(Ov, AddrOv)
  `BVR_COV_WRITTEN(Ov, AddrOv)
  `BVR_COV_READ(OvClear, AddrOvClear)
  `BVR_COV_WRITTEN(OvClear, AddrOvClear)
  `BVR_COV_READ(Uv, AddrUv)
  `BVR_COV_WRITTEN(Uv, AddrUv)
  `BVR_COV_READ(Vid, AddrVid)
  `BVR_COV_WRITTEN(Vid, AddrVid)
  `BVR_COV_READ(SoftStartRate, AddrSoftStartRate)
  `BVR_COV_WRITTEN(SoftStartRate, AddrSoftStartRate)
  `BVR_COV_READ(SlewRate, AddrSlewRate)
  `BVR_COV_WRITTEN(SlewRate, AddrSlewRate)
  `BVR_COV_READ(SoftStopRate, AddrSoftStopRate)
  `BVR_COV_WRITTEN(SoftStopRate, AddrSoftStopRate)
  `BVR_COV_READ(AvpHysteresis, AddrAvpHysteresis)
  `BVR_COV_WRITTEN(AvpHysteresis, AddrAvpHysteresis)
  `BVR_COV_READ(CompUMin, AddrCompUMin)
  `BVR_COV_WRITTEN(CompUMin, AddrCompUMin)
  `BVR_COV_READ(CompUMax, AddrCompUMax)
  `BVR_COV_WRITTEN(CompUMax, AddrCompUMax)
  `BVR_COV_READ(CompKff, AddrCompKff)
  `BVR_COV_WRITTEN(CompKff, AddrCompKff)
  `BVR_COV_READ(AdcLostClocks, AddrAdcLostClocks)
  `BVR_COV_WRITTEN(AdcLostClocks, AddrAdcLostClocks)
  `BVR_COV_READ(DetWindow, AddrDetWindow)
  `BVR_COV_WRITTEN(DetWindow, AddrDetWindow)
  `BVR_COV_READ(DetStepLevel, AddrDetStepLevel)
  `BVR_COV_WRITTEN(DetStepLevel, AddrDetStepLevel)
  `BVR_COV_READ(DetStepExit, AddrDetStepExit)
  `BVR_COV_WRITTEN(DetStepExit, AddrDetStepExit)
  `BVR_COV_READ(DetReleaseLevel, AddrDetReleaseLevel)
  `BVR_COV_WRITTEN(DetReleaseLevel, AddrDetReleaseLevel)
  `BVR_COV_READ(DetReleaseExit, AddrDetReleaseExit)
  `BVR_COV_WRITTEN(DetReleaseExit, AddrDetReleaseExit)
  `BVR_COV_READ(DetRelockLevel, AddrDetRelockLevel)
  `BVR_COV_WRITTEN(DetRelockLevel, AddrDetRelockLevel)
  `BVR_COV_READ(DetPredict, AddrDetPredict)
  `BVR_COV_WRITTEN(DetPredict, AddrDetPredict)
  `BVR_COV_READ(FastEnable, AddrFastEnable)
  `BVR_COV_WRITTEN(FastEnable, AddrFastEnable)
  `BVR_COV_READ(FastStepClocks, AddrFastStepClocks)
  `BVR_COV_WRITTEN(FastStepClocks, AddrFastStepClocks)
  `BVR_COV_READ(FastReleaseMax, AddrFastReleaseMax)
  `BVR_COV_WRITTEN(FastReleaseMax, AddrFastReleaseMax)
  `BVR_COV_READ(FastLockout, AddrFastLockout)
  `BVR_COV_WRITTEN(FastLockout, AddrFastLockout)
  `BVR_COV_READ(FastGain, AddrFastGain)
  `BVR_COV_WRITTEN(FastGain, AddrFastGain)
  `BVR_COV_READ(FastFollow, AddrFastFollow)
  `BVR_COV_WRITTEN(FastFollow, AddrFastFollow)
  `BVR_COV_READ(DpwmTonMin, AddrDpwmTonMin)
  `BVR_COV_WRITTEN(DpwmTonMin, AddrDpwmTonMin)
  `BVR_COV_READ(DpwmToffMin, AddrDpwmToffMin)
  `BVR_COV_WRITTEN(DpwmToffMin, AddrDpwmToffMin)
  `BVR_COV_READ(DpwmDither, AddrDpwmDither)
  `BVR_COV_WRITTEN(DpwmDither, AddrDpwmDither)
  `BVR_COV_READ(DpwmPopulated, AddrDpwmPopulated)
  `BVR_COV_WRITTEN(DpwmPopulated, AddrDpwmPopulated)
  `BVR_COV_READ(BalConfig, AddrBalConfig)
  `BVR_COV_WRITTEN(BalConfig, AddrBalConfig)
  `BVR_COV_READ(BalTrimLimit, AddrBalTrimLimit)
  `BVR_COV_WRITTEN(BalTrimLimit, AddrBalTrimLimit)
  `BVR_COV_READ(LlConfig, AddrLlConfig)
  `BVR_COV_WRITTEN(LlConfig, AddrLlConfig)
  `BVR_COV_READ(LlResistance, AddrLlResistance)
  `BVR_COV_WRITTEN(LlResistance, AddrLlResistance)
  `BVR_COV_READ(PhEnable, AddrPhEnable)
  `BVR_COV_WRITTEN(PhEnable, AddrPhEnable)
  `BVR_COV_READ(PhAddLevel, AddrPhAddLevel)
  `BVR_COV_WRITTEN(PhAddLevel, AddrPhAddLevel)
  `BVR_COV_READ(PhDropLevel, AddrPhDropLevel)
  `BVR_COV_WRITTEN(PhDropLevel, AddrPhDropLevel)
  `BVR_COV_READ(PhDwell, AddrPhDwell)
  `BVR_COV_WRITTEN(PhDwell, AddrPhDwell)
  `BVR_COV_READ(PhDropTimeout, AddrPhDropTimeout)
  `BVR_COV_WRITTEN(PhDropTimeout, AddrPhDropTimeout)
  `BVR_COV_READ(PhZeroLevel, AddrPhZeroLevel)
  `BVR_COV_WRITTEN(PhZeroLevel, AddrPhZeroLevel)
  `BVR_COV_READ(PhMinActive, AddrPhMinActive)
  `BVR_COV_WRITTEN(PhMinActive, AddrPhMinActive)
  `BVR_COV_READ(TelemConfig, AddrTelemConfig)
  `BVR_COV_WRITTEN(TelemConfig, AddrTelemConfig)
  `BVR_COV_READ(Coef0Kp, AddrCoef0Kp)
  `BVR_COV_WRITTEN(Coef0Kp, AddrCoef0Kp)
  `BVR_COV_READ(Coef0Ki, AddrCoef0Ki)
  `BVR_COV_WRITTEN(Coef0Ki, AddrCoef0Ki)
  `BVR_COV_READ(Coef0Kd, AddrCoef0Kd)
  `BVR_COV_WRITTEN(Coef0Kd, AddrCoef0Kd)
  `BVR_COV_READ(Coef0Kf, AddrCoef0Kf)
  `BVR_COV_WRITTEN(Coef0Kf, AddrCoef0Kf)
  `BVR_COV_READ(Coef1Kp, AddrCoef1Kp)
  `BVR_COV_WRITTEN(Coef1Kp, AddrCoef1Kp)
  `BVR_COV_READ(Coef1Ki, AddrCoef1Ki)
  `BVR_COV_WRITTEN(Coef1Ki, AddrCoef1Ki)
  `BVR_COV_READ(Coef1Kd, AddrCoef1Kd)
  `BVR_COV_WRITTEN(Coef1Kd, AddrCoef1Kd)
  `BVR_COV_READ(Coef1Kf, AddrCoef1Kf)
  `BVR_COV_WRITTEN(Coef1Kf, AddrCoef1Kf)
  `BVR_COV_READ(Id, AddrId)
  `BVR_COV_READ(SeqStatus, AddrSeqStatus)
  `BVR_COV_READ(FaultStatus, AddrFaultStatus)
  `BVR_COV_READ(FaultOcPhases, AddrFaultOcPhases)
  `BVR_COV_READ(FaultClear, AddrFaultClear)
  `BVR_COV_READ(RefVref, AddrRefVref)
  `BVR_COV_READ(RefTarget, AddrRefTarget)
  `BVR_COV_READ(RefStatus, AddrRefStatus)
  `BVR_COV_READ(BankSwap, AddrBankSwap)
  `BVR_COV_READ(BankStatus, AddrBankStatus)
  `BVR_COV_READ(CompStatus, AddrCompStatus)
  `BVR_COV_READ(CompDuty, AddrCompDuty)
  `BVR_COV_READ(FrontEndStatus, AddrFrontEndStatus)
  `BVR_COV_READ(DetD, AddrDetD)
  `BVR_COV_READ(DetStatus, AddrDetStatus)
  `BVR_COV_READ(FastStatus, AddrFastStatus)
  `BVR_COV_READ(FastStepCount, AddrFastStepCount)
  `BVR_COV_READ(FastReleaseCount, AddrFastReleaseCount)
  `BVR_COV_READ(BalTotal, AddrBalTotal)
  `BVR_COV_READ(LlAvp, AddrLlAvp)
  `BVR_COV_READ(PhStatus, AddrPhStatus)
  `BVR_COV_READ(TelemVout, AddrTelemVout)
  `BVR_COV_READ(TelemIout, AddrTelemIout)
  `BVR_COV_READ(TelemDuty, AddrTelemDuty)
  `BVR_COV_READ(BalTrim0, AddrBalTrim0 + 8'd0)
  `BVR_COV_READ(BalTrim1, AddrBalTrim0 + 8'd1)
  `BVR_COV_READ(BalTrim2, AddrBalTrim0 + 8'd2)
  `BVR_COV_READ(BalTrim3, AddrBalTrim0 + 8'd3)
  `BVR_COV_READ(BalTrim4, AddrBalTrim0 + 8'd4)
  `BVR_COV_READ(BalTrim5, AddrBalTrim0 + 8'd5)
  `BVR_COV_READ(BalTrim6, AddrBalTrim0 + 8'd6)
  `BVR_COV_READ(BalTrim7, AddrBalTrim0 + 8'd7)
  `BVR_COV_READ(TelemIphase0, AddrTelemIphase0 + 8'd0)
  `BVR_COV_READ(TelemIphase1, AddrTelemIphase0 + 8'd1)
  `BVR_COV_READ(TelemIphase2, AddrTelemIphase0 + 8'd2)
  `BVR_COV_READ(TelemIphase3, AddrTelemIphase0 + 8'd3)
  `BVR_COV_READ(TelemIphase4, AddrTelemIphase0 + 8'd4)
  `BVR_COV_READ(TelemIphase5, AddrTelemIphase0 + 8'd5)
  `BVR_COV_READ(TelemIphase6, AddrTelemIphase0 + 8'd6)
  `BVR_COV_READ(TelemIphase7, AddrTelemIphase0 + 8'd7)

`undef BVR_COV_READ
`undef BVR_COV_WRITTEN

  c_swap_written : cover property (@(posedge clk_i) disable iff (!rst_ni)
    write_done && req_q.addr == AddrBankSwap);
  c_clear_written : cover property (@(posedge clk_i) disable iff (!rst_ni)
    write_done && req_q.addr == AddrFaultClear);

  // Refused writes, by kind
  c_refused_unmapped : cover property (@(posedge clk_i) disable iff (!rst_ni)
    write_refused && !is_setting && !is_read_only && !is_coef);
  c_refused_read_only : cover property (@(posedge clk_i) disable iff (!rst_ni)
    write_refused && is_read_only && !is_command);
  c_refused_setting_value : cover property (@(posedge clk_i) disable iff (!rst_ni)
    write_refused && is_setting);
  c_refused_min_active : cover property (@(posedge clk_i) disable iff (!rst_ni)
    write_refused && req_q.addr == AddrPhMinActive);
  c_refused_command_value : cover property (@(posedge clk_i) disable iff (!rst_ni)
    write_refused && is_command && !command_value);
  c_refused_clear : cover property (@(posedge clk_i) disable iff (!rst_ni)
    write_refused && req_q.addr == AddrFaultClear && command_value);
  c_refused_coef : cover property (@(posedge clk_i) disable iff (!rst_ni)
    write_refused && is_coef);
  c_read_unmapped : cover property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_valid_o && !req_q.write && rsp_o.error);

endmodule

bind bvr_regfile bvr_cov_regfile u_cov_regfile (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .req_valid_i(req_valid_i),
    .req_i      (req_i),
    .rsp_valid_o(rsp_valid_o),
    .rsp_o      (rsp_o)
);
