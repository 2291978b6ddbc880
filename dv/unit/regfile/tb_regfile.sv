// Unit testbench of bvr_regfile and bvr_telemetry
// Left out of line coverage, which is reported for the RTL only
// verilator coverage_off
module tb_regfile;

  import bvr_pkg::*;

  parameter bit TELEMETRY_AVG = 1'b1;

  localparam bit StopAtFirstFailure = 1'b0;
  localparam int MaxLatency = 4;
  localparam int NumAddrs = 256;

  typedef enum int {
    KIND_NONE,
    KIND_RW,
    KIND_RO,
    KIND_CMD,
    KIND_COEF
  } reg_kind_e;

  logic clk;
  logic rst_n;

  logic req_valid;
  reg_req_t req;
  logic rsp_valid;
  reg_rsp_t rsp;
  bvr_cfg_t cfg;

  logic cycle_start;
  logic swap_req;
  logic coef_wr_valid;
  coef_write_t coef_wr;
  logic coef_wr_done;
  logic coef_wr_refused;
  logic active_bank;
  pid_coef_t [1:0] bank_coef;

  logic fault_clear;
  logic raw_valid;
  err_t raw_data;
  logic adc_lost;
  logic fault;
  logic hold_low;
  prot_status_t prot_status;

  front_end_status_t front_end_status;
  comp_status_t comp_status;
  ref_status_t ref_status;
  seq_status_t seq_status;
  detect_status_t detect_status;
  fast_status_t fast_status;
  balance_status_t balance_status;
  load_line_status_t load_line_status;
  phase_status_t phase_status;

  vref_t vref;
  isense_array_t isense_latest;
  logic total_valid;
  isense_sum_t total;
  logic duty_valid;
  duty_t duty;
  phase_count_t active_count;
  telemetry_t telemetry;

  bvr_regfile dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .req_valid_i       (req_valid),
      .req_i             (req),
      .rsp_valid_o       (rsp_valid),
      .rsp_o             (rsp),
      .cfg_o             (cfg),
      .swap_req_o        (swap_req),
      .coef_wr_valid_o   (coef_wr_valid),
      .coef_wr_o         (coef_wr),
      .coef_wr_done_i    (coef_wr_done),
      .coef_wr_refused_i (coef_wr_refused),
      .active_bank_i     (active_bank),
      .bank_coef_i       (bank_coef),
      .fault_clear_o     (fault_clear),
      .front_end_status_i(front_end_status),
      .comp_status_i     (comp_status),
      .ref_status_i      (ref_status),
      .seq_status_i      (seq_status),
      .prot_status_i     (prot_status),
      .detect_status_i   (detect_status),
      .fast_status_i     (fast_status),
      .balance_status_i  (balance_status),
      .load_line_status_i(load_line_status),
      .phase_status_i    (phase_status),
      .telemetry_i       (telemetry)
  );

  bvr_coef_bank u_coef_bank (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .cycle_start_i    (cycle_start),
      .swap_req_i       (swap_req),
      .coef_wr_valid_i  (coef_wr_valid),
      .coef_wr_i        (coef_wr),
      .coef_wr_done_o   (coef_wr_done),
      .coef_wr_refused_o(coef_wr_refused),
      .active_bank_o    (active_bank),
      .bank_coef_o      (bank_coef)
  );

  bvr_protection u_protection (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .cfg_i         (cfg.prot),
      .raw_valid_i   (raw_valid),
      .raw_data_i    (raw_data),
      .isense_valid_i('0),
      .isense_data_i ('0),
      .phase_driven_i('0),
      .ov_arm_i      (1'b0),
      .uv_arm_i      (1'b0),
      .adc_lost_i    (adc_lost),
      .clear_req_i   (1'b0),
      .clear_cmd_i   (fault_clear),
      .fault_o       (fault),
      .hold_low_o    (hold_low),
      .status_o      (prot_status)
  );

  bvr_telemetry #(
      .Average(TELEMETRY_AVG)
  ) u_telemetry (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .cfg_i          (cfg.telemetry),
      .raw_valid_i    (raw_valid),
      .raw_data_i     (raw_data),
      .vref_i         (vref),
      .isense_latest_i(isense_latest),
      .total_valid_i  (total_valid),
      .total_i        (total),
      .duty_valid_i   (duty_valid),
      .duty_i         (duty),
      .active_count_i (active_count),
      .telemetry_o    (telemetry)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  `include "bvr_tb_report.svh"

  // Request timing monitor, in clocks after the request clock
  int since_request = -1;
  int outstanding = 0;
  int swap_latency = -1;
  int clear_latency = -1;
  int coef_latency = -1;
  bvr_cfg_t cfg_seen[MaxLatency+1];

  // Counted at the rising edge so the count never races the stimulus at the falling one
  always @(posedge clk) begin
    if (swap_req) swap_latency = since_request;
    if (fault_clear) clear_latency = since_request;
    if (coef_wr_valid) coef_latency = since_request;
    if (since_request >= 0) since_request++;
  end

  always @(negedge clk) begin
    if (!rst_n) begin
      outstanding = 0;
    end else begin
      if (since_request >= 0 && since_request <= MaxLatency) cfg_seen[since_request] = cfg;
      if (rsp_valid) begin
        if (outstanding != 1) fail("response without a request");
        outstanding = 0;
      end
    end
  end

  // Specification of the map, typed from the register tables
  function automatic reg_kind_e spec_kind(reg_addr_t addr);
    /*verilator no_inline_task*/
    case (addr) inside
      8'h01, 8'h02, 8'h10, 8'h11, 8'h12, 8'h13, 8'h14, 8'h20, 8'h21, 8'h22, 8'h23, 8'h24, 8'h30,
      8'h31, 8'h32, 8'h40, [8'h48 : 8'h4E], 8'h50, [8'h51 : 8'h55], [8'h60 : 8'h63], 8'h70, 8'h71,
      8'h80, 8'h81, [8'h90 : 8'h96], 8'hA0:
      return KIND_RW;
      8'h00, 8'h03, 8'h18, 8'h19, 8'h28, 8'h29, 8'h2A, 8'h34, 8'h35, 8'h36, 8'h41, 8'h44, 8'h45,
      8'h58, 8'h59, 8'h5A, 8'h72, [8'h78 : 8'h7F], 8'h82, 8'h98, [8'hA1 : 8'hA3], [8'hA8 : 8'hAF]:
      return KIND_RO;
      8'h1A, 8'h33: return KIND_CMD;
      [8'h38 : 8'h3F]: return KIND_COEF;
      default: return KIND_NONE;
    endcase
  endfunction

  function automatic reg_data_t spec_writable(reg_addr_t addr);
    /*verilator no_inline_task*/
    case (addr)
      8'h01: return 16'h0001;
      8'h02: return 16'h0007;
      8'h10, 8'h12, 8'h14: return 16'h0FFF;
      8'h11: return 16'hF7FF;
      8'h13: return 16'h00FF;
      8'h20: return 16'h07FF;
      8'h24: return 16'h000F;
      8'h30, 8'h31: return 16'h1FFF;
      8'h40: return 16'h00FF;
      8'h48: return 16'h07FF;
      8'h49, 8'h4A, 8'h4B, 8'h4C, 8'h4D: return 16'h0FFF;
      8'h4E: return 16'h017F;
      8'h50, 8'h62, 8'h90: return 16'h0001;
      8'h52, 8'h53, 8'h71: return 16'h03FF;
      8'h60, 8'h61: return 16'h01FF;
      8'h63, 8'h96: return 16'h000F;
      8'h70: return 16'h00F1;
      8'h80: return 16'h0FF1;
      8'h55, 8'h81, 8'h94, 8'h95: return 16'h00FF;
      8'h91, 8'h92: return 16'h07FF;
      8'hA0: return 16'h000F;
      default: return 16'hFFFF;
    endcase
  endfunction

  function automatic bit in_span(int value, int low, int high);
    /*verilator no_inline_task*/
    return value >= low && value <= high;
  endfunction

  // Legal value of an RW register, by its documented ranges
  function automatic bit spec_legal(reg_addr_t addr, reg_data_t value);
    /*verilator no_inline_task*/
    if ((value & ~spec_writable(addr)) != 0) return 0;
    case (addr)
      8'h20: return in_span(value, 960, 1920);
      8'h21, 8'h22, 8'h23, 8'h93, 8'h94: return value != 0;
      8'h40: return in_span(value, 17, 255);
      8'h48: return in_span(value[3:0], 1, 8) && in_span(value[7:4], 1, 8);
      8'h49, 8'h4B, 8'h4D: return value != 0;
      8'h51: return value[7:0] != 0 && value[15:8] >= value[7:0];
      8'h52: return value != 0;
      8'h60, 8'h61: return value <= 127;
      8'h63, 8'h96: return in_span(value, 1, 8);
      8'h71: return value <= 511;
      default: return 1;
    endcase
  endfunction

  // Register image of a setting
  function automatic reg_data_t spec_image(bvr_cfg_t c, reg_addr_t addr);
    /*verilator no_inline_task*/
    case (addr)
      8'h01: return 16'(c.seq.operation);
      8'h02: return 16'(c.seq.fresh_skip);
      8'h10: return {4'b0, c.prot.oc_phase_debounce, c.prot.oc_phase_level};
      8'h11: return {c.prot.oc_total_debounce, 1'b0, c.prot.oc_total_level};
      8'h12: return {4'b0, c.prot.ov_debounce, c.prot.ov_level};
      8'h13: return 16'(c.prot.ov_clear_level);
      8'h14: return {4'b0, c.prot.uv_debounce, c.prot.uv_level};
      8'h20: return 16'(c.ref_gen.vid);
      8'h21: return c.ref_gen.soft_start_rate;
      8'h22: return c.ref_gen.slew_rate;
      8'h23: return c.ref_gen.soft_stop_rate;
      8'h24: return 16'(c.ref_gen.avp_hysteresis);
      8'h30: return 16'(c.comp.u_min);
      8'h31: return 16'(c.comp.u_max);
      8'h32: return c.comp.kff;
      8'h40: return 16'(c.front_end.adc_lost_clocks);
      8'h48: return {5'b0, c.detect.confirm, c.detect.delay, c.detect.window};
      8'h49: return 16'(c.detect.step_level);
      8'h4A: return 16'(c.detect.step_exit_level);
      8'h4B: return 16'(c.detect.release_level);
      8'h4C: return 16'(c.detect.release_exit_level);
      8'h4D: return 16'(c.detect.relock_step_level);
      8'h4E: return {7'b0, c.detect.predict_en, 1'b0, c.detect.predict_latency,
                     c.detect.predict_shift};
      8'h50: return 16'(c.fast.enable);
      8'h51: return {c.fast.step_max_clocks, c.fast.step_min_clocks};
      8'h52: return 16'(c.fast.release_max_clocks);
      8'h53: return 16'(c.fast.lockout_clocks);
      8'h54: return {c.fast.slope_gain, c.fast.step_gain};
      8'h55: return 16'(c.fast.follow_margin);
      8'h60: return 16'(c.dpwm.ton_min);
      8'h61: return 16'(c.dpwm.toff_min);
      8'h62: return 16'(c.dpwm.dither_en);
      8'h63: return 16'(c.dpwm.populated);
      8'h70: return {8'b0, c.balance.gain_shift, 3'b0, c.balance.enable};
      8'h71: return {6'b0, c.balance.trim_limit};
      8'h80:
      return {4'b0, c.load_line.hysteresis, c.load_line.filter_shift, 3'b0, c.load_line.enable};
      8'h81: return 16'(c.load_line.resistance);
      8'h90: return 16'(c.phase.enable);
      8'h91: return 16'(c.phase.add_level);
      8'h92: return 16'(c.phase.drop_level);
      8'h93: return c.phase.dwell_cycles;
      8'h94: return 16'(c.phase.drop_timeout_cycles);
      8'h95: return 16'(c.phase.zero_level);
      8'h96: return 16'(c.phase.min_active);
      8'hA0: return 16'(c.telemetry.average_shift);
      default: return 16'h0;
    endcase
  endfunction

  // Reset column of the register tables
  function automatic reg_data_t spec_reset(reg_addr_t addr);
    /*verilator no_inline_task*/
    case (addr)
      8'h01: return 16'h0001;
      8'h02: return 16'h0003;
      8'h10: return 16'h06FA;
      8'h11: return 16'h45A0;
      8'h12: return 16'h02FA;
      8'h13: return 16'h0050;
      8'h14: return 16'h08C8;
      8'h20: return 16'h0500;
      8'h21: return 16'h02AB;
      8'h22: return 16'h1555;
      8'h23: return 16'h02AB;
      8'h24: return 16'h0000;
      8'h30: return 16'h0000;
      8'h31: return 16'h07FF;
      8'h32: return 16'h6D3A;
      8'h40: return 16'h0040;
      8'h48: return 16'h0124;
      8'h49: return 16'h0010;
      8'h4A: return 16'h0006;
      8'h4B: return 16'h0014;
      8'h4C: return 16'h0000;
      8'h4D: return 16'h0018;
      8'h4E: return 16'h0125;
      8'h50: return 16'h0001;
      8'h51: return 16'h6008;
      8'h52: return 16'h03FF;
      8'h53: return 16'h00C0;
      8'h54: return 16'h0E15;
      8'h55: return 16'h000C;
      8'h60: return 16'h0008;
      8'h61: return 16'h0010;
      8'h62: return 16'h0001;
      8'h63: return 16'h0008;
      8'h70: return 16'h00A1;
      8'h71: return 16'h0040;
      8'h80: return 16'h0490;
      8'h81: return 16'h0040;
      8'h90: return 16'h0001;
      8'h91: return 16'h0060;
      8'h92: return 16'h0040;
      8'h93: return 16'h02EE;
      8'h94: return 16'h00FF;
      8'h95: return 16'h0008;
      8'h96: return 16'h0001;
      8'hA0: return 16'h0006;
      default: return 16'h0000;
    endcase
  endfunction

  // Expected settings after a legal write
  function automatic bvr_cfg_t spec_apply(bvr_cfg_t c, reg_addr_t addr, reg_data_t v);
    /*verilator no_inline_task*/
    case (addr)
      8'h01: c.seq.operation = v[0];
      8'h02: c.seq.fresh_skip = v[2:0];
      8'h10: {c.prot.oc_phase_debounce, c.prot.oc_phase_level} = v[11:0];
      8'h11: {c.prot.oc_total_debounce, c.prot.oc_total_level} = {v[15:12], v[10:0]};
      8'h12: {c.prot.ov_debounce, c.prot.ov_level} = v[11:0];
      8'h13: c.prot.ov_clear_level = v[7:0];
      8'h14: {c.prot.uv_debounce, c.prot.uv_level} = v[11:0];
      8'h20: c.ref_gen.vid = v[10:0];
      8'h21: c.ref_gen.soft_start_rate = v;
      8'h22: c.ref_gen.slew_rate = v;
      8'h23: c.ref_gen.soft_stop_rate = v;
      8'h24: c.ref_gen.avp_hysteresis = v[3:0];
      8'h30: c.comp.u_min = v[12:0];
      8'h31: c.comp.u_max = v[12:0];
      8'h32: c.comp.kff = v;
      8'h40: c.front_end.adc_lost_clocks = v[7:0];
      8'h48: {c.detect.confirm, c.detect.delay, c.detect.window} = v[10:0];
      8'h49: c.detect.step_level = v[11:0];
      8'h4A: c.detect.step_exit_level = v[11:0];
      8'h4B: c.detect.release_level = v[11:0];
      8'h4C: c.detect.release_exit_level = v[11:0];
      8'h4D: c.detect.relock_step_level = v[11:0];
      8'h4E: {c.detect.predict_en, c.detect.predict_latency, c.detect.predict_shift} =
          {v[8], v[6:0]};
      8'h50: c.fast.enable = v[0];
      8'h51: {c.fast.step_max_clocks, c.fast.step_min_clocks} = v;
      8'h52: c.fast.release_max_clocks = v[9:0];
      8'h53: c.fast.lockout_clocks = v[9:0];
      8'h54: {c.fast.slope_gain, c.fast.step_gain} = v;
      8'h55: c.fast.follow_margin = v[7:0];
      8'h60: c.dpwm.ton_min = v[8:0];
      8'h61: c.dpwm.toff_min = v[8:0];
      8'h62: c.dpwm.dither_en = v[0];
      8'h63: c.dpwm.populated = v[3:0];
      8'h70: {c.balance.gain_shift, c.balance.enable} = {v[7:4], v[0]};
      8'h71: c.balance.trim_limit = v[9:0];
      8'h80:
      {c.load_line.hysteresis, c.load_line.filter_shift, c.load_line.enable} = {v[11:8], v[7:4], v[0]};
      8'h81: c.load_line.resistance = v[7:0];
      8'h90: c.phase.enable = v[0];
      8'h91: c.phase.add_level = v[10:0];
      8'h92: c.phase.drop_level = v[10:0];
      8'h93: c.phase.dwell_cycles = v;
      8'h94: c.phase.drop_timeout_cycles = v[7:0];
      8'h95: c.phase.zero_level = v[7:0];
      8'h96: c.phase.min_active = v[3:0];
      8'hA0: c.telemetry.average_shift = v[3:0];
      default: ;
    endcase
    return c;
  endfunction

  // Expected read of a status register from the status inputs
  function automatic reg_data_t spec_status(reg_addr_t addr);
    logic [TrimW-1:0] trim;
    case (addr)
      8'h00: return 16'hB801;
      8'h03: return {10'b0, seq_status.uv_armed, seq_status.ov_armed, seq_status.switching,
                     seq_status.state};
      8'h18: return {prot_status.clear_refused, 2'b0, prot_status.first, 3'b0,
                     prot_status.latched};
      8'h19: return 16'(prot_status.oc_phases);
      8'h28: return 16'(ref_status.vref);
      8'h29: return 16'(ref_status.target);
      8'h2A: return {13'b0, ref_status.vid_range_error, ref_status.moving, ref_status.at_target};
      8'h34: return 16'(active_bank);
      8'h35: return {13'b0, comp_status.sat_high, comp_status.sat_low, comp_status.bank};
      8'h36: return 16'(comp_status.duty);
      8'h41: return {7'b0, front_end_status.adc_lost, front_end_status.spacing_errors};
      8'h44: return {{3{detect_status.d[DetectW-1]}}, detect_status.d};
      8'h45: return 16'(detect_status.filled);
      8'h58: return {13'b0, fast_status.lockout, fast_status.mode};
      8'h59: return fast_status.step_count;
      8'h5A: return fast_status.release_count;
      8'h72: return 16'(balance_status.total);
      8'h82: return 16'(load_line_status.avp_offset);
      8'h98: return {11'b0, phase_status.dropping, phase_status.active};
      8'hA1: return 16'(telemetry.vout);
      8'hA2: return 16'(telemetry.iout);
      8'hA3: return 16'(telemetry.duty);
      default: begin
        if (addr >= 8'h78 && addr <= 8'h7F) begin
          trim = balance_status.trims[addr-8'h78];
          return {{6{trim[TrimW-1]}}, trim};
        end
        if (addr >= 8'hA8 && addr <= 8'hAF) return 16'(telemetry.iphase[addr-8'hA8]);
        return 16'h0;
      end
    endcase
  endfunction

  function automatic reg_data_t spec_coef(reg_addr_t addr);
    pid_coef_t bank;
    bank = bank_coef[addr[2]];
    case (addr[1:0])
      2'd0: return bank.kp;
      2'd1: return bank.ki;
      2'd2: return bank.kd;
      default: return bank.kf;
    endcase
  endfunction

  // Stimulus helpers
  task automatic tick(int clocks = 1);
    repeat (clocks) @(negedge clk);
  endtask

  task automatic access(input bit write, input reg_addr_t addr, input reg_data_t wdata,
                        output bit error, output reg_data_t rdata, output int latency);
    @(negedge clk);
    if (outstanding != 0) fail("request while another is outstanding");
    req_valid = 1'b1;
    req = '{write: write, addr: addr, wdata: wdata};
    outstanding = 1;
    since_request = 0;
    swap_latency = -1;
    clear_latency = -1;
    coef_latency = -1;
    cfg_seen[0] = cfg;
    @(negedge clk);
    req_valid = 1'b0;
    req = '{write: 1'(next_random()), addr: 8'(next_random()), wdata: 16'(next_random())};
    latency = 1;
    while (!rsp_valid && latency <= MaxLatency) begin
      @(negedge clk);
      latency++;
    end
    if (!rsp_valid) begin
      fail($sformatf("no answer to %s of 0x%02x within %0d clocks", write ? "write" : "read",
                     addr, MaxLatency));
      error = 1'b1;
      rdata = '0;
    end else begin
      error = rsp.error;
      rdata = rsp.rdata;
    end
  endtask

  task automatic read_reg(input reg_addr_t addr, output reg_data_t value, output bit error);
    int latency;
    access(1'b0, addr, 16'h0, error, value, latency);
    if (latency != 2) mismatch($sformatf("read latency of 0x%02x", addr), latency, 2);
  endtask

  task automatic write_reg(input reg_addr_t addr, input reg_data_t value, output bit error);
    reg_data_t ignored;
    int latency;
    access(1'b1, addr, value, error, ignored, latency);
  endtask

  task automatic expect_read(reg_addr_t addr, reg_data_t expected, string what);
    reg_data_t value;
    bit error;
    read_reg(addr, value, error);
    if (error) fail($sformatf("%s: read of 0x%02x answered with error", what, addr));
    if (value !== expected) begin
      fail($sformatf("%s: read of 0x%02x gave 0x%04x, expected 0x%04x", what, addr, value,
                     expected));
    end
  endtask

  // Write one register and check the answer, cfg_o and read-back against the spec
  bvr_cfg_t expected_cfg;

  task automatic check_setting_write(reg_addr_t addr, reg_data_t value);
    bit error;
    reg_data_t ignored;
    int latency;
    bit legal;
    bvr_cfg_t previous;
    legal = spec_legal(addr, value);
    previous = expected_cfg;
    access(1'b1, addr, value, error, ignored, latency);
    if (latency != 2) mismatch($sformatf("write latency of 0x%02x", addr), latency, 2);
    if (error == legal) begin
      fail($sformatf("write 0x%04x to 0x%02x %s", value, addr, legal ? "refused" : "accepted"));
    end
    if (legal) expected_cfg = spec_apply(expected_cfg, addr, value);
    if (cfg_seen[1] !== previous) fail($sformatf("cfg changed one clock after write to 0x%02x", addr));
    if (cfg !== expected_cfg) fail($sformatf("cfg after write 0x%04x to 0x%02x", value, addr));
    if (legal) expect_read(addr, value, "read-back");
    else expect_read(addr, spec_image(expected_cfg, addr), "unchanged after refusal");
  endtask

  // Status inputs, random but fixed while they are read
  task automatic randomize_status();
    front_end_status = front_end_status_t'({next_random(), next_random()});
    comp_status = comp_status_t'({next_random(), next_random()});
    ref_status = ref_status_t'({next_random(), next_random()});
    seq_status = seq_status_t'(next_random());
    detect_status = detect_status_t'(next_random());
    fast_status = fast_status_t'({next_random(), next_random()});
    balance_status = balance_status_t'({next_random(), next_random(), next_random()});
    load_line_status = load_line_status_t'(next_random());
    phase_status = phase_status_t'(next_random());
  endtask

  task automatic apply_reset();
    @(negedge clk);
    rst_n = 1'b0;
    req_valid = 1'b0;
    tick(3);
    rst_n = 1'b1;
    expected_cfg = CfgDefault;
  endtask

  // Telemetry model
  int vout_samples[$];
  int current_samples[NumPhases+1][$];
  int duty_samples[$];

  function automatic int block_mean(int samples[$], int shift);
    /*verilator no_inline_task*/
    longint sum;
    int count;
    count = 1 << shift;
    if (samples.size() < count) return -1;
    sum = 0;
    for (int k = samples.size() - count; k < samples.size(); k++) sum += samples[k];
    if (shift == 0) return int'(sum);
    return int'((sum + (longint'(1) << (shift - 1))) >>> shift);
  endfunction

  task automatic raw_sample(int e, int reference);
    @(negedge clk);
    raw_valid = 1'b1;
    raw_data = err_t'(e);
    vref = vref_t'(reference);
    if (reference - e < 0) vout_samples.push_back(0);
    else if (reference - e > 2047) vout_samples.push_back(2047);
    else vout_samples.push_back(reference - e);
    @(negedge clk);
    raw_valid = 1'b0;
    raw_data = err_t'(next_random());
    vref = vref_t'(next_random());
    tick(14);
  endtask

  task automatic current_sample(int count, isense_array_t latest, int sum);
    @(negedge clk);
    total_valid = 1'b1;
    total = isense_sum_t'(sum);
    isense_latest = latest;
    active_count = phase_count_t'(count);
    current_samples[NumPhases].push_back(sum);
    for (int phase = 0; phase < NumPhases; phase++) begin
      current_samples[phase].push_back(phase < count ? int'(latest[phase]) : 0);
    end
    @(negedge clk);
    total_valid = 1'b0;
    isense_latest = isense_array_t'({next_random(), next_random()});
    active_count = phase_count_t'(next_random());
    tick(12);
  endtask

  task automatic duty_sample(int value);
    @(negedge clk);
    duty_valid = 1'b1;
    duty = duty_t'(value);
    duty_samples.push_back(value);
    @(negedge clk);
    duty_valid = 1'b0;
    duty = duty_t'(next_random());
  endtask

  function automatic int expected_telemetry(int samples[$], int shift, int last_value);
    /*verilator no_inline_task*/
    int mean;
    if (!TELEMETRY_AVG) return samples.size() == 0 ? 0 : samples[samples.size()-1];
    mean = block_mean(samples, shift);
    return mean < 0 ? last_value : mean;
  endfunction

  task automatic clear_telemetry_model();
    vout_samples.delete();
    for (int k = 0; k <= NumPhases; k++) current_samples[k].delete();
    duty_samples.delete();
  endtask

  task automatic check_telemetry(int shift, string what);
    tick(4);
    expect_read(8'hA1, 16'(expected_telemetry(vout_samples, shift, 0)), {what, " vout"});
    expect_read(8'hA2, 16'(expected_telemetry(current_samples[NumPhases], shift, 0)),
                {what, " iout"});
    expect_read(8'hA3, 16'(expected_telemetry(duty_samples, shift, 0)), {what, " duty"});
    for (int phase = 0; phase < NumPhases; phase++) begin
      expect_read(8'(8'hA8 + phase), 16'(expected_telemetry(current_samples[phase], shift, 0)),
                  $sformatf("%s iphase %0d", what, phase));
    end
  endtask

  // Feed whole blocks of random samples on every channel
  task automatic feed_blocks(int shift, int blocks, int e_low, int e_high, int duty_high);
    isense_array_t latest;
    int count;
    int sum;
    for (int n = 0; n < (blocks << shift); n++) begin
      raw_sample(e_low + int'(random_below(e_high - e_low + 1)), 960 + random_below(961));
      count = 1 + random_below(NumPhases);
      sum = 0;
      for (int phase = 0; phase < NumPhases; phase++) begin
        latest[phase] = isense_t'(next_random());
        if (phase < count) sum += int'(latest[phase]);
      end
      current_sample(count, latest, sum);
      duty_sample(random_below(duty_high + 1));
    end
  endtask

`include "tb_regfile_tests.svh"

  initial begin
    read_test_args("map_reset", 1);
    watchdog_clocks = 4_000_000;
    rst_n = 1'b0;
    req_valid = 1'b0;
    req = '0;
    cycle_start = 1'b0;
    raw_valid = 1'b0;
    raw_data = '0;
    adc_lost = 1'b0;
    vref = '0;
    isense_latest = '0;
    total_valid = 1'b0;
    total = '0;
    duty_valid = 1'b0;
    duty = '0;
    active_count = phase_count_t'(NumPhases);
    randomize_status();
    expected_cfg = CfgDefault;
    tick(3);
    rst_n = 1'b1;
    tick(1);

    run_test(test_name);
    tick(8);

    finish_test();
  end

endmodule
// verilator coverage_on
