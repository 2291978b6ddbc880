// Unit testbench of bvr_protection
// Left out of line coverage, which is reported for the RTL only
// verilator coverage_off
module tb_protection;

  import bvr_pkg::*;

  localparam bit StopAtFirstFailure = 1'b0;
  localparam int WatchdogClocks = 100_000;
  localparam int TotalLatency = 4;

  logic clk;
  logic rst_n;
  prot_cfg_t cfg;
  logic raw_valid;
  err_t raw_data;
  phase_mask_t isense_valid;
  isense_array_t isense_data;
  phase_mask_t driven;
  logic ov_arm;
  logic uv_arm;
  logic adc_lost;
  logic clear_req;
  logic clear_cmd;
  logic fault;
  logic hold_low;
  prot_status_t status;

  bvr_protection dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .cfg_i         (cfg),
      .raw_valid_i   (raw_valid),
      .raw_data_i    (raw_data),
      .isense_valid_i(isense_valid),
      .isense_data_i (isense_data),
      .phase_driven_i(driven),
      .ov_arm_i      (ov_arm),
      .uv_arm_i      (uv_arm),
      .adc_lost_i    (adc_lost),
      .clear_req_i   (clear_req),
      .clear_cmd_i   (clear_cmd),
      .fault_o       (fault),
      .hold_low_o    (hold_low),
      .status_o      (status)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  `include "bvr_tb_report.svh"

  // Reference model, written from the protection rules. Inputs are driven
  // after the falling edge, so the model and the design see the same values at
  // every rising edge.
  typedef struct {
    int          oc_count[NumPhases];
    int          total_count;
    int          ov_count;
    int          uv_count;
    int          latest[NumPhases];
    bit          eval_pipe[TotalLatency-1];
    int          sum_pipe[TotalLatency-1];
    int          last_err;
    bit [4:0]    latched;
    bit [4:0]    first;
    phase_mask_t oc_phases;
    bit          hold;
    bit          refused;
  } model_t;

  model_t m;

  localparam int CauseOcPhase = 0;
  localparam int CauseOcTotal = 1;
  localparam int CauseOv = 2;
  localparam int CauseUv = 3;
  localparam int CauseAdcLost = 4;

  function automatic fault_cause_t causes(bit oc_phase = 0, bit oc_total = 0, bit ov = 0,
                                          bit uv = 0, bit adc_lost = 0);
    fault_cause_t c;
    c.oc_phase = oc_phase;
    c.oc_total = oc_total;
    c.ov = ov;
    c.uv = uv;
    c.adc_lost = adc_lost;
    return c;
  endfunction

  function automatic int limit_of(int setting);
    return (setting == 0) ? 1 : setting;
  endfunction

  function automatic int bump(int count, bit beyond);
    if (!beyond) return 0;
    return (count < 15) ? count + 1 : 15;
  endfunction

  function automatic void model_reset();
    m.total_count = 0;
    m.ov_count = 0;
    m.uv_count = 0;
    m.last_err = 0;
    m.latched = '0;
    m.first = '0;
    m.oc_phases = '0;
    m.hold = 0;
    m.refused = 0;
    foreach (m.oc_count[k]) m.oc_count[k] = 0;
    foreach (m.latest[k]) m.latest[k] = 0;
    foreach (m.eval_pipe[i]) m.eval_pipe[i] = 0;
    foreach (m.sum_pipe[i]) m.sum_pipe[i] = 0;
  endfunction

  function automatic void model_clock();
    bit persist;
    bit grant;
    bit [4:0] trips;
    bit any_driven;
    int sum;

    any_driven = driven != '0;
    persist = (m.latched[CauseOv] && -m.last_err >= int'(cfg.ov_clear_level)) ||
        (m.latched[CauseAdcLost] && adc_lost) ||
        ((m.latched[CauseOcPhase] || m.latched[CauseOcTotal] || m.latched[CauseUv]) &&
         any_driven);
    grant = (clear_req || clear_cmd) && !persist;
    if (grant) begin
      m.latched = '0;
      m.first = '0;
      m.oc_phases = '0;
      m.hold = 0;
      m.refused = 0;
      foreach (m.oc_count[k]) m.oc_count[k] = 0;
      m.total_count = 0;
      m.ov_count = 0;
      m.uv_count = 0;
    end else if (clear_cmd) begin
      m.refused = 1;
    end

    trips = '0;
    for (int k = 0; k < NumPhases; k++) begin
      if (isense_valid[k]) begin
        m.oc_count[k] = bump(m.oc_count[k], int'(isense_data[k]) > int'(cfg.oc_phase_level));
        if (m.oc_count[k] >= limit_of(cfg.oc_phase_debounce)) begin
          trips[CauseOcPhase] = 1;
          m.oc_phases[k] = 1;
        end
      end
    end

    if (m.eval_pipe[TotalLatency-2]) begin
      m.total_count = bump(m.total_count, m.sum_pipe[TotalLatency-2] > int'(cfg.oc_total_level));
      if (m.total_count >= limit_of(cfg.oc_total_debounce)) trips[CauseOcTotal] = 1;
    end

    if (raw_valid) begin
      if (ov_arm) begin
        m.ov_count = bump(m.ov_count, -int'(raw_data) > int'(cfg.ov_level));
        if (m.ov_count >= limit_of(cfg.ov_debounce)) trips[CauseOv] = 1;
      end
      if (uv_arm) begin
        m.uv_count = bump(m.uv_count, int'(raw_data) > int'(cfg.uv_level));
        if (m.uv_count >= limit_of(cfg.uv_debounce)) trips[CauseUv] = 1;
      end
    end
    if (!ov_arm) m.ov_count = 0;
    if (!uv_arm) m.uv_count = 0;
    trips[CauseAdcLost] = adc_lost;

    if (trips[CauseOv] && !m.latched[CauseOv]) m.hold = 1;
    else if (raw_valid && -int'(raw_data) < int'(cfg.ov_clear_level)) m.hold = 0;
    if (m.latched == '0) m.first = trips;
    m.latched |= trips;

    // Latest codes and the delayed total
    for (int k = 0; k < NumPhases; k++) begin
      if (isense_valid[k]) m.latest[k] = int'(isense_data[k]);
      if (!driven[k]) m.latest[k] = 0;
    end
    sum = 0;
    foreach (m.latest[k]) sum += m.latest[k];
    for (int i = TotalLatency - 2; i > 0; i--) begin
      m.eval_pipe[i] = m.eval_pipe[i-1];
      m.sum_pipe[i]  = m.sum_pipe[i-1];
    end
    m.eval_pipe[0] = isense_valid != '0;
    m.sum_pipe[0]  = sum;

    if (raw_valid) m.last_err = int'(raw_data);
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) model_reset();
    else model_clock();
  end

  // Compare every clock, half a clock after the edge
  always @(negedge clk) begin
    if (rst_n) begin
      check(fault == (m.latched != '0), $sformatf("fault %0b, model latched %b", fault, m.latched));
      check(hold_low == m.hold, $sformatf("hold_low %0b, model %0b", hold_low, m.hold));
      check(status.latched == m.latched, $sformatf("latched %b, model %b", status.latched, m.latched
            ));
      check(status.first == m.first, $sformatf("first %b, model %b", status.first, m.first));
      check(status.oc_phases == m.oc_phases, $sformatf(
            "oc_phases %b, model %b", status.oc_phases, m.oc_phases));
      check(status.clear_refused == m.refused, $sformatf(
            "clear_refused %0b, model %0b", status.clear_refused, m.refused));
    end
  end

  // Stimulus, every call is one clock
  task automatic tick(int clocks = 1);
    repeat (clocks) begin
      @(negedge clk);
      raw_valid = 1'b0;
      isense_valid = '0;
      clear_cmd = 1'b0;
    end
  endtask

  task automatic raw(int e, int gap = 16);
    raw_valid = 1'b1;
    raw_data  = err_t'(e);
    tick();
    tick(gap - 1);
  endtask

  task automatic isense(int phase, int code, int gap = 4);
    isense_valid[phase] = 1'b1;
    isense_data[phase]  = isense_t'(code);
    tick();
    tick(gap - 1);
  endtask

  // All phases of a mask in one clock, same code
  task automatic isense_all(phase_mask_t mask, int code, int gap = 4);
    for (int k = 0; k < NumPhases; k++) begin
      if (mask[k]) begin
        isense_valid[k] = 1'b1;
        isense_data[k]  = isense_t'(code);
      end
    end
    tick();
    tick(gap - 1);
  endtask

  task automatic apply_reset();
    rst_n = 1'b0;
    tick(3);
    rst_n = 1'b1;
  endtask

  task automatic clear_all_by_request();
    clear_req = 1'b1;
    tick(2);
    clear_req = 1'b0;
    tick();
    check(!fault, "fault cleared by request");
  endtask

  // Tests
  task automatic test_oc_phase();
    check(cfg.oc_phase_level == 8'd250 && cfg.oc_phase_debounce == 4'd6 && cfg.ov_level == 8'd250,
          "per-phase OC and OV defaults");
    driven = 8'b0000_0100;
    // one below the debounce, then the level itself resets the count
    repeat (5) isense(2, 251);
    isense(5, 255);
    check(!fault, "five samples over the level, debounce 6");
    isense(2, 250);
    repeat (5) isense(2, 255);
    check(!fault, "sample at the level resets the count");
    // the recovery peak of the largest rated step is inside the level
    repeat (20) isense(2, 240);
    check(!fault, "30 A held on one phase");
    repeat (5) isense(2, 251);
    // at the debounce, one clock after the strobe
    isense_data[2]  = 8'd251;
    isense_valid[2] = 1'b1;
    tick();
    check(fault && status.latched.oc_phase, "per-phase OC latched the clock after the sixth");
    check(status.oc_phases == 8'b0000_0100, "only phase 2 marked");
    check(status.first == causes(.oc_phase(1'b1)), "first is oc_phase");
  endtask

  task automatic test_oc_total();
    phase_mask_t all;
    all = '1;

    // 6 x 240 is exactly the default level, the undriven phases add nothing
    driven = 8'b0011_1111;
    repeat (6) isense_all(all, 240);
    check(!fault, "total at the level with undriven phases");

    // 6 x 206 + 204 on seven phases is the level again
    driven = 8'b0111_1111;
    repeat (2) isense_all(all, 204);
    repeat (4) isense_all(8'b0011_1111, 206);
    check(!fault, "seven phases at the level");

    // three evaluations over the level, then one at it
    repeat (3) begin
      isense_data[0]  = 8'd207;
      isense_valid[0] = 1'b1;
      tick(8);
    end
    isense(0, 206, 8);
    check(!fault, "three evaluations over, debounce 4");

    // phase 0 stops being driven, so its code is dropped from the total
    isense(0, 255, 8);
    driven[0] = 1'b0;
    repeat (5) isense(1, 240, 8);
    check(!fault, "latest code cleared when phase 0 stops being driven");
    driven[0] = 1'b1;
    isense(0, 206, 8);

    // 206 * 5 + 240 + 204 = 1474 from now on, trip on the fourth evaluation
    repeat (2) isense(2, 206, 8);
    isense_valid[3] = 1'b1;
    isense_data[3]  = 8'd206;
    tick();
    for (int i = 1; i < TotalLatency; i++) begin
      check(!fault, $sformatf("total not latched %0d clocks after the strobe", i));
      tick();
    end
    check(fault && status.latched == causes(.oc_total(1'b1)),
          "total OC latched four clocks after the strobe");
  endtask

  task automatic test_ov();
    ov_arm = 1'b0;
    repeat (4) raw(-256);
    check(!fault, "OV disarmed");
    ov_arm = 1'b1;
    repeat (4) raw(-250);
    check(!fault, "OV exactly at the level");
    repeat (4) raw(-240);
    check(!fault, "150 mV overshoot of a rated release");
    raw(-251);
    raw(-249);
    raw(-251);
    check(!fault, "OV one below the debounce");
    raw_valid = 1'b1;
    raw_data  = -251;
    tick();
    check(fault && status.latched.ov && hold_low, "OV latched and hold low");
    tick(15);
    raw(-80);
    check(hold_low, "hold low kept at the clear level");
    raw_valid = 1'b1;
    raw_data  = -79;
    tick();
    check(!hold_low, "hold low released after the first sample inside the clear level");
    tick(15);
    raw(-256);
    raw(-256);
    check(!hold_low && fault, "released hold low stays released");
  endtask

  task automatic test_uv();
    uv_arm = 1'b0;
    repeat (10) raw(255);
    check(!fault, "UV disarmed");
    uv_arm = 1'b1;
    repeat (10) raw(200);
    check(!fault, "UV at the level");
    repeat (7) raw(201);
    raw(0);
    check(!fault, "UV one below the debounce");
    repeat (7) raw(201);
    check(!fault, "seven samples");
    raw_valid = 1'b1;
    raw_data  = 9'sd201;
    tick();
    check(fault && status.latched.uv && !hold_low, "UV latched on the eighth");
  endtask

  task automatic test_adc_lost();
    driven   = '0;
    adc_lost = 1'b1;
    tick();
    check(fault && status.latched.adc_lost, "ADC lost latched at once");
    clear_req = 1'b1;
    tick(5);
    check(fault, "clear refused while ADC lost persists");
    adc_lost = 1'b0;
    tick();
    check(!fault && status.latched == '0 && status.first == '0, "cleared");
    clear_req = 1'b0;
  endtask

  task automatic test_debounce_zero();
    cfg.oc_phase_debounce = '0;
    cfg.ov_debounce = '0;
    driven = 8'h01;
    ov_arm = 1'b1;
    raw(-251);
    check(fault && status.latched.ov, "OV debounce 0 acts as 1");
    driven = '0;
    raw(-10);
    clear_all_by_request();
    driven = 8'h01;
    isense(7, 251);
    check(fault && status.oc_phases == 8'h80, "OC debounce 0 acts as 1");
  endtask

  task automatic test_ov_clear();
    ov_arm = 1'b1;
    raw(-255);
    raw(-255);
    check(fault && hold_low, "OV latched");
    clear_req = 1'b1;
    raw(-120);
    raw(-80);
    check(fault, "clear refused while -e >= ov_clear_level");
    raw_valid = 1'b1;
    raw_data  = -79;
    tick();
    check(fault && !hold_low, "sample inside the clear level: hold low released");
    tick();
    check(!fault && status.latched == '0, "grant in the clock after the sample");
    clear_req = 1'b0;
  endtask

  task automatic test_oc_uv_clear();
    driven = 8'b1000_0001;
    repeat (6) isense(0, 255);
    check(fault && status.latched.oc_phase, "OC latched");
    clear_req = 1'b1;
    tick(20);
    check(fault, "OC clear refused while a phase is driven");
    clear_cmd = 1'b1;
    tick();
    check(fault && status.clear_refused, "I2C clear refused while driven");
    driven = 8'b1000_0000;
    tick(4);
    check(fault, "one phase still driven");
    driven = '0;
    tick();
    tick();
    check(!fault && !status.clear_refused, "OC cleared once no phase is driven");
    clear_req = 1'b0;

    driven = 8'h10;
    uv_arm = 1'b1;
    repeat (8) raw(230);
    check(fault && status.latched.uv && status.first.uv, "UV latched");
    uv_arm = 1'b0;
    clear_req = 1'b1;
    tick(10);
    check(fault, "UV clear refused while driven");
    driven = '0;
    tick(2);
    check(!fault, "UV cleared");
    clear_req = 1'b0;
  endtask

  task automatic test_i2c_clear();
    ov_arm = 1'b1;
    raw(-256);
    raw(-256);
    check(fault, "OV latched");
    ov_arm = 1'b0;
    clear_cmd = 1'b1;
    tick();
    check(fault && status.clear_refused, "I2C clear refused while OV persists");
    tick(10);
    check(fault && status.clear_refused, "refused flag held");
    raw(-20);
    clear_cmd = 1'b1;
    tick();
    check(!fault && !status.clear_refused && status.latched == '0, "I2C clear granted");
    tick(5);
    clear_cmd = 1'b1;
    tick();
    check(!fault && !status.clear_refused, "I2C clear with nothing latched");
  endtask

  task automatic test_multi_cause();
    driven = 8'h03;
    ov_arm = 1'b1;
    repeat (6) isense(1, 251);
    check(status.first == causes(.oc_phase(1'b1)), "OC first");
    raw(-251);
    raw(-251);
    adc_lost = 1'b1;
    tick();
    adc_lost = 1'b0;
    check(status.latched == causes(.oc_phase(1'b1), .ov(1'b1), .adc_lost(1'b1)),
          "every cause collected");
    check(status.first == causes(.oc_phase(1'b1)), "first kept");
    check(hold_low, "OV after another cause still holds low");
    driven = '0;
    raw(0);
    clear_all_by_request();

    // two causes in the same clock are both first
    driven = 8'h01;
    repeat (5) isense(0, 251);
    isense_valid[0] = 1'b1;
    isense_data[0] = 8'd251;
    adc_lost = 1'b1;
    tick();
    adc_lost = 1'b0;
    check(status.first == causes(.oc_phase(1'b1), .adc_lost(1'b1)), "simultaneous causes");
  endtask

  task automatic test_reset_mid();
    ov_arm = 1'b1;
    driven = 8'h01;
    raw(-251);
    repeat (5) isense_all(8'hff, 251, 1);
    // reset in the middle of a clock, with the total pipeline in flight
    #2;
    rst_n = 1'b0;
    tick(2);
    check(!fault && status == '0, "reset clears everything");
    rst_n = 1'b1;
    // a sample in the first clock after reset counts from zero
    raw_valid = 1'b1;
    raw_data = -251;
    tick();
    check(!fault, "first sample after reset is one of two");
    tick(15);
    raw_valid = 1'b1;
    raw_data  = -251;
    tick();
    check(fault && status.first == causes(.ov(1'b1)), "second sample after reset latches OV");
    driven = '0;
    apply_reset();
    repeat (5) isense_all(8'hff, 251, 1);
    tick(10);
    check(!fault, "per-phase counts restart after reset");
  endtask

  // UV armed through a reset, with samples beyond the level right after it
  task automatic test_reset_mid_uv();
    uv_arm = 1'b1;
    repeat (5) raw(230);
    rst_n = 1'b0;
    tick(2);
    check(!fault && status == '0, "reset clears everything");
    rst_n = 1'b1;
    raw_valid = 1'b1;
    raw_data  = 9'sd230;
    tick();
    check(!fault, "first UV sample after reset is one of eight");
    tick(15);
    repeat (6) raw(230);
    check(!fault, "seven UV samples after reset");
    raw_valid = 1'b1;
    raw_data  = 9'sd230;
    tick();
    check(fault && status.first == causes(.uv(1'b1)), "eighth UV sample after reset latches UV");
  endtask

  // UV samples in the clock of a granted clear count from the emptied count
  task automatic test_clear_counts();
    driven = '0;
    uv_arm = 1'b1;
    repeat (5) raw(230);
    adc_lost = 1'b1;
    tick();
    adc_lost = 1'b0;
    tick();
    check(fault && status.latched == causes(.adc_lost(1'b1)), "ADC lost latched over five UV samples");

    clear_cmd = 1'b1;
    raw_valid = 1'b1;
    raw_data  = 9'sd230;
    tick();
    check(!fault, "clear granted with a UV sample in its clock");
    tick(15);
    repeat (6) raw(230);
    check(!fault, "seven UV samples since the grant");
    raw(230);
    check(fault && status.first == causes(.uv(1'b1)), "eighth UV sample since the grant latches UV");
  endtask

  task automatic test_random();
    int clocks;
    int rises;
    int falls;
    int refusals;
    int releases;
    bit [4:0] seen_first;
    bit last_fault;
    bit last_refused;
    bit last_hold;
    int base;
    int level;
    clocks = 40_000;
    last_fault = 0;
    last_refused = 0;
    last_hold = 0;
    base = 0;
    rises = 0;
    falls = 0;
    refusals = 0;
    releases = 0;
    seen_first = '0;
    for (int c = 0; c < clocks; c++) begin
      rises += int'(fault && !last_fault);
      falls += int'(!fault && last_fault);
      refusals += int'(status.clear_refused && !last_refused);
      releases += int'(!hold_low && last_hold);
      last_fault = fault;
      last_refused = status.clear_refused;
      last_hold = hold_low;
      seen_first |= status.first;
      // error level wanders, so both voltage causes see runs of samples
      // Some wanders go just past the OV or the UV level, because the OV level sits near the
      // edge of the error range and a uniform pick seldom reaches it
      if ($urandom_range(255) == 0) begin
        case ($urandom_range(7))
          0: base = -(int'(CfgDefault.prot.ov_level) + 10);
          1: base = int'(CfgDefault.prot.uv_level) + 20;
          default: base = $urandom_range(480) - 240;
        endcase
      end
      if ($urandom_range(15) == 0) raw_valid = 1'b1;
      level = base + $urandom_range(30) - 15;
      raw_data = err_t'((level < -256) ? -256 : ((level > 255) ? 255 : level));
      for (int k = 0; k < NumPhases; k++) begin
        if ($urandom_range(7) == 0) begin
          isense_valid[k] = 1'b1;
          isense_data[k]  = isense_t'($urandom_range(140, 255));
        end
      end
      if ($urandom_range(63) == 0) driven = phase_mask_t'($urandom());
      if ($urandom_range(200) == 0) driven = '0;
      if ($urandom_range(127) == 0) ov_arm = ~ov_arm;
      if ($urandom_range(127) == 0) uv_arm = ~uv_arm;
      adc_lost  = $urandom_range(3000) == 0 ? 1'b1 : (adc_lost && $urandom_range(3) != 0);
      clear_req = $urandom_range(300) == 0 ? ~clear_req : clear_req;
      clear_cmd = $urandom_range(150) == 0;
      if ($urandom_range(4000) == 0) begin
        cfg.oc_phase_debounce = 4'($urandom());
        cfg.oc_total_debounce = 4'($urandom());
        cfg.ov_debounce = 4'($urandom());
        cfg.uv_debounce = 4'($urandom());
        cfg.ov_clear_level = 8'($urandom_range(40, 160));
      end
      if ($urandom_range(20000) == 0) begin
        #2;
        rst_n = 1'b0;
        tick();
        rst_n = 1'b1;
      end
      tick();
    end
    $display("random: %0d faults, %0d clears, %0d refusals, %0d hold releases, first causes %b",
             rises, falls, refusals, releases, seen_first);
    check(rises >= 20 && falls >= 20 && refusals >= 5 && releases >= 3 && seen_first == '1,
          "random run reached every cause, clear, refusal and hold release");
  endtask

  initial begin
    watchdog_clocks = WatchdogClocks;
    read_test_args("oc_phase", 11);
    void'($urandom(seed));

    cfg = CfgDefault.prot;
    rst_n = 1'b0;
    raw_valid = 1'b0;
    raw_data = '0;
    isense_valid = '0;
    isense_data = '0;
    driven = '0;
    ov_arm = 1'b0;
    uv_arm = 1'b0;
    adc_lost = 1'b0;
    clear_req = 1'b0;
    clear_cmd = 1'b0;
    model_reset();
    tick(3);
    rst_n = 1'b1;
    tick(2);

    case (test_name)
      "oc_phase": test_oc_phase();
      "oc_total": test_oc_total();
      "ov": test_ov();
      "uv": test_uv();
      "adc_lost": test_adc_lost();
      "debounce_zero": test_debounce_zero();
      "ov_clear": test_ov_clear();
      "oc_uv_clear": test_oc_uv_clear();
      "i2c_clear": test_i2c_clear();
      "multi_cause": test_multi_cause();
      "reset_mid": test_reset_mid();
      "reset_mid_uv": test_reset_mid_uv();
      "clear_counts": test_clear_counts();
      "random": test_random();
      default: begin
        if (test_name.substr(0, 5) == "random") test_random();
        else fail($sformatf("unknown test %s", test_name));
      end
    endcase
    tick(8);

    finish_test();
  end

endmodule
// verilator coverage_on
