// Tests of tb_regfile, included inside the testbench module

// Every address after reset, and a dump of what was read for the header check
task automatic test_map_reset();
  string outdir;
  int dump;
  reg_data_t value;
  reg_data_t expected;
  bit error;
  reg_kind_e kind;

  dump = 0;
  if ($value$plusargs("OUTDIR=%s", outdir)) begin
    dump = $fopen({outdir, "/reset_image.txt"}, "w");
    if (dump == 0) fail("cannot write reset_image.txt");
  end

  for (int addr = 0; addr < NumAddrs; addr++) begin
    kind = spec_kind(8'(addr));
    read_reg(8'(addr), value, error);
    case (kind)
      KIND_NONE: expected = '0;
      KIND_RW: expected = spec_image(CfgDefault, 8'(addr));
      KIND_RO: expected = spec_status(8'(addr));
      KIND_CMD: expected = '0;
      default: expected = spec_coef(8'(addr));
    endcase
    if (error != (kind == KIND_NONE)) begin
      fail($sformatf("read of 0x%02x answered with error %0d", addr, error));
    end
    if (value !== expected) begin
      fail($sformatf("reset read of 0x%02x gave 0x%04x, expected 0x%04x", addr, value, expected));
    end
    if (dump != 0 && kind != KIND_NONE) $fdisplay(dump, "%02x %04x", addr, value);
  end

  // Figures stated in the register tables
  // The settings of the testbench start from the package defaults, so every
  // reset value is also read against the tables to catch a default that
  // moved in the package alone.
  for (int addr = 0; addr < NumAddrs; addr++) begin
    if (spec_kind(8'(addr)) == KIND_RW) begin
      expect_read(8'(addr), spec_reset(8'(addr)), "reset value of the register table");
    end
  end
  expect_read(8'h00, 16'hB801, "identification");
  expect_read(8'h38, PidCoefDefault.kp, "bank 0 kp");
  expect_read(8'h3F, PidCoefDefault.kf, "bank 1 kf");
  expect_read(8'h96, 16'h0001, "minimum active phases");
  if (dump != 0) $fclose(dump);
endtask

// Edge values of every field and single bits of every RW register
task automatic test_map_write();
  reg_data_t edges[$];
  reg_data_t value;
  bit error;
  reg_data_t previous;

  for (int addr = 0; addr < NumAddrs; addr++) begin
    if (spec_kind(8'(addr)) != KIND_RW) continue;
    edges.delete();
    case (addr)
      8'h20: edges = '{959, 960, 1920, 1921, 2047};
      8'h21, 8'h22, 8'h23, 8'h93: edges = '{0, 1, 65535};
      8'h94: edges = '{0, 1, 255, 256};
      8'h40: edges = '{0, 16, 17, 255, 256};
      8'h48: edges = '{16'h0011, 16'h0010, 16'h0001, 16'h0088, 16'h0089, 16'h0098, 16'h0711};
      8'h49, 8'h4B, 8'h4D: edges = '{0, 1, 4095, 4096};
      8'h4A, 8'h4C: edges = '{0, 4095, 4096};
      8'h51: edges = '{16'h0101, 16'h0100, 16'hFFFF, 16'h0FFF, 16'h0F10, 16'h1010};
      8'h52: edges = '{0, 1, 1023, 1024};
      8'h53: edges = '{0, 1023, 1024};
      8'h60, 8'h61: edges = '{0, 127, 128, 511};
      8'h63: edges = '{0, 1, 8, 9};
      8'h71: edges = '{0, 511, 512};
      8'h30, 8'h31: edges = '{0, 8191, 8192};
      default: edges = '{0, spec_writable(8'(addr)), 16'hFFFF};
    endcase
    for (int bit_index = 0; bit_index < 16; bit_index++) edges.push_back(16'(1 << bit_index));
    for (int k = 0; k < 4; k++) begin
      do value = 16'(next_random()) & spec_writable(8'(addr)); while (!spec_legal(8'(addr), value));
      edges.push_back(value);
    end
    edges.push_back(spec_image(CfgDefault, 8'(addr)));
    foreach (edges[k]) check_setting_write(8'(addr), edges[k]);
  end

  // Read-only, unmapped and command writes
  for (int addr = 0; addr < NumAddrs; addr++) begin
    case (spec_kind(8'(addr)))
      KIND_RO: begin
        write_reg(8'(addr), 16'(next_random()), error);
        if (!error) fail($sformatf("write to read-only 0x%02x accepted", addr));
      end
      KIND_NONE: begin
        write_reg(8'(addr), 16'(next_random()), error);
        if (!error) fail($sformatf("write to unmapped 0x%02x accepted", addr));
      end
      KIND_CMD: begin
        edges = '{0, 2, 3, 16'hFFFF, 16'h8001};
        foreach (edges[k]) begin
          write_reg(8'(addr), edges[k], error);
          tick(1);
          if (!error) fail($sformatf("command 0x%04x to 0x%02x accepted", edges[k], addr));
          if (swap_latency >= 0 || clear_latency >= 0) fail("refused command reached a unit");
        end
      end
      default: ;
    endcase
  end
  if (cfg !== expected_cfg) fail("settings changed by refused writes");
  previous = spec_coef(8'h38);
  expect_read(8'h38, previous, "bank 0 after refused writes");
endtask

// Status registers against random status inputs
task automatic test_status();
  reg_data_t value;
  bit error;
  for (int round = 0; round < 20; round++) begin
    randomize_status();
    for (int addr = 0; addr < NumAddrs; addr++) begin
      if (spec_kind(8'(addr)) != KIND_RO) continue;
      read_reg(8'(addr), value, error);
      if (error || value !== spec_status(8'(addr))) begin
        fail($sformatf("status 0x%02x read 0x%04x error %0d, expected 0x%04x", addr, value, error,
                       spec_status(8'(addr))));
      end
    end
  end

  // Sign extension written out by hand
  detect_status.d = detect_t'(-5);
  expect_read(8'h44, 16'hFFFB, "negative d");
  balance_status.trims[3] = trim_t'(-160);
  expect_read(8'h7B, 16'hFF60, "negative trim");
  balance_status.trims[7] = trim_t'(511);
  expect_read(8'h7F, 16'h01FF, "positive trim");
endtask

// A counter read in the clock in which the counter moves
task automatic test_read_timing();
  @(negedge clk);
  fast_status.step_count = 16'd100;
  req_valid = 1'b1;
  req = '{write: 1'b0, addr: 8'h59, wdata: 16'h0};
  outstanding = 1;
  since_request = 0;
  @(negedge clk);
  req_valid = 1'b0;
  fast_status.step_count = 16'd101;
  @(negedge clk);
  fast_status.step_count = 16'd102;
  if (!rsp_valid) fail("read answer not in the second clock");
  else if (rsp.rdata != 16'd101) mismatch("counter read", int'(rsp.rdata), 101);
  @(negedge clk);
  if (rsp_valid) fail("second answer strobe");
endtask

// Coefficient writes, the active-bank rule and the swap command
task automatic test_coef();
  bit error;
  reg_data_t ignored;
  int latency;
  reg_data_t value;

  for (int sel = 0; sel < 4; sel++) begin
    value = 16'(next_random());
    access(1'b1, 8'(8'h3C + sel), value, error, ignored, latency);
    if (error) fail("write to inactive bank 1 refused");
    if (latency != 4) mismatch("coefficient write latency", latency, 4);
    if (coef_latency != 2) mismatch("coefficient write reaches the bank at", coef_latency, 2);
    expect_read(8'(8'h3C + sel), value, "bank 1 read-back");

    access(1'b1, 8'(8'h38 + sel), ~value, error, ignored, latency);
    if (!error) fail("write to active bank 0 accepted");
    if (latency != 4) mismatch("refused coefficient write latency", latency, 4);
    expect_read(8'(8'h38 + sel), spec_coef(8'(8'h38 + sel)), "bank 0 unchanged");
  end
  if (bank_coef[0] !== PidCoefDefault) fail("bank 0 changed");

  // Swap at the next cycle start
  access(1'b1, 8'h33, 16'h0001, error, ignored, latency);
  if (error) fail("swap command refused");
  if (latency != 2) mismatch("swap latency", latency, 2);
  tick(1);
  if (swap_latency != 2) mismatch("swap request at", swap_latency, 2);
  expect_read(8'h34, 16'h0000, "bank before cycle start");
  @(negedge clk);
  cycle_start = 1'b1;
  @(negedge clk);
  cycle_start = 1'b0;
  expect_read(8'h34, 16'h0001, "bank after cycle start");

  access(1'b1, 8'h38, 16'h1234, error, ignored, latency);
  if (error) fail("write to bank 0 refused after the swap");
  access(1'b1, 8'h3C, 16'h1234, error, ignored, latency);
  if (!error) fail("write to bank 1 accepted after the swap");
  expect_read(8'h38, 16'h1234, "bank 0 after the swap");
endtask

// Fault clear granted and refused by the protection rules
task automatic test_fault_clear();
  bit error;
  reg_data_t ignored;
  int latency;

  access(1'b1, 8'h1A, 16'h0001, error, ignored, latency);
  if (error) fail("clear with nothing latched refused");
  if (latency != 4) mismatch("clear latency", latency, 4);
  if (clear_latency != 2) mismatch("clear command at", clear_latency, 2);

  @(negedge clk);
  adc_lost = 1'b1;
  tick(3);
  expect_read(8'h18, 16'h1010, "ADC lost latched");

  access(1'b1, 8'h1A, 16'h0001, error, ignored, latency);
  if (!error) fail("clear granted while ADC lost persists");
  if (latency != 4) mismatch("refused clear latency", latency, 4);
  expect_read(8'h18, 16'h9010, "clear refused");

  @(negedge clk);
  adc_lost = 1'b0;
  tick(2);
  access(1'b1, 8'h1A, 16'h0001, error, ignored, latency);
  if (error) fail("clear refused after ADC lost dropped");
  expect_read(8'h18, 16'h0000, "latch cleared");
  if (fault) fail("fault still latched");
endtask

// Reset with a request in flight, then a request in the first clock after reset
task automatic test_reset_mid();
  bit error;
  reg_data_t value;

  write_reg(8'h20, 16'd1500, error);
  write_reg(8'hA0, 16'd2, error);
  if (cfg.ref_gen.vid != 11'd1500) fail("VID not written");

  @(negedge clk);
  req_valid = 1'b1;
  req = '{write: 1'b1, addr: 8'h3C, wdata: 16'h5555};
  @(negedge clk);
  req_valid = 1'b0;
  @(negedge clk);
  rst_n = 1'b0;
  tick(2);
  if (rsp_valid) fail("answer during reset");
  @(negedge clk);
  rst_n = 1'b1;
  expected_cfg = CfgDefault;
  outstanding = 0;

  // First clock after reset
  req_valid = 1'b1;
  req = '{write: 1'b0, addr: 8'h20, wdata: 16'h0};
  outstanding = 1;
  since_request = 0;
  @(negedge clk);
  req_valid = 1'b0;
  tick(1);
  if (!rsp_valid) fail("no answer to the first request after reset");
  else if (rsp.error || rsp.rdata != 16'(BootVid)) fail("VID not back at its reset value");
  tick(4);
  if (rsp_valid) fail("answer to the request cut by reset");
  if (cfg !== CfgDefault) fail("settings not reset");
  if (bank_coef[1] !== PidCoefDefault) fail("coefficient write cut by reset reached the bank");
  read_reg(8'h3C, value, error);
  if (value != PidCoefDefault.kp) fail("bank 1 kp after reset");
endtask

// Random requests against the map
task automatic test_random();
  bit error;
  reg_data_t rdata;
  int latency;
  reg_addr_t addr;
  reg_data_t wdata;
  bit write;
  reg_kind_e kind;
  bit expect_error;
  reg_data_t expected;
  int expect_latency;

  for (int n = 0; n < 3000; n++) begin
    if (random_below(4) == 0) addr = 8'(next_random());
    else begin
      do addr = 8'(next_random()); while (spec_kind(addr) == KIND_NONE);
    end
    kind = spec_kind(addr);
    write = random_below(2) == 1;
    case (random_below(3))
      0: wdata = 16'(next_random());
      1: wdata = 16'(next_random()) & spec_writable(addr);
      default: wdata = 16'(random_below(4));
    endcase
    if (random_below(50) == 0) randomize_status();
    if (random_below(20) == 0) begin
      @(negedge clk);
      cycle_start = 1'b1;
      @(negedge clk);
      cycle_start = 1'b0;
    end

    expected = '0;
    expect_latency = 2;
    if (!write) begin
      expect_error = kind == KIND_NONE;
      case (kind)
        KIND_RW: expected = spec_image(expected_cfg, addr);
        KIND_RO: expected = spec_status(addr);
        KIND_COEF: expected = spec_coef(addr);
        default: expected = '0;
      endcase
    end else begin
      case (kind)
        KIND_RW: expect_error = !spec_legal(addr, wdata);
        KIND_CMD: begin
          expect_error = wdata != 16'h0001;
          if (!expect_error && addr == 8'h1A) expect_latency = 4;
        end
        KIND_COEF: begin
          expect_error = addr[2] == active_bank;
          expect_latency = 4;
        end
        default: expect_error = 1'b1;
      endcase
    end

    access(write, addr, wdata, error, rdata, latency);
    if (write && kind == KIND_RW && !expect_error) expected_cfg = spec_apply(expected_cfg, addr, wdata);
    if (error != expect_error) begin
      fail($sformatf("%s 0x%04x at 0x%02x answered error %0d", write ? "write" : "read", wdata,
                     addr, error));
    end
    if (latency != expect_latency) mismatch($sformatf("latency at 0x%02x", addr), latency,
                                            expect_latency);
    if (!write && rdata !== expected) begin
      fail($sformatf("read 0x%02x gave 0x%04x, expected 0x%04x", addr, rdata, expected));
    end
    if (cfg !== expected_cfg) fail($sformatf("settings after request %0d", n));
  end
endtask

// Telemetry averages, or latest samples in the stripped build
task automatic test_telemetry();
  bit error;
  int shift;
  isense_array_t latest;

  // Reset values and the default block length
  check_telemetry(6, "reset");
  shift = int'(CfgDefault.telemetry.average_shift);
  feed_blocks(shift, 2, -40, 40, 2047);
  check_telemetry(shift, "default");

  // Block of one sample
  write_reg(8'hA0, 16'd0, error);
  clear_telemetry_model();
  feed_blocks(0, 3, -256, 255, 8191);
  check_telemetry(0, "shift 0");

  // A change of shift discards the samples taken before it
  write_reg(8'hA0, 16'd3, error);
  clear_telemetry_model();
  for (int n = 0; n < 5; n++) raw_sample(int'(random_below(200)) - 100, 1280);
  write_reg(8'hA0, 16'd2, error);
  clear_telemetry_model();
  feed_blocks(2, 1, -100, 100, 4000);
  check_telemetry(2, "after a shift change");

  // Rounding of halves, mean of 0 and 1 is 0.5 and goes up
  write_reg(8'hA0, 16'd1, error);
  clear_telemetry_model();
  raw_sample(0, 1000);
  raw_sample(-1, 1000);
  tick(4);
  expect_read(8'hA1, 16'd1001, "rounded vout");

  // Limits of the output voltage sample
  write_reg(8'hA0, 16'd0, error);
  clear_telemetry_model();
  raw_sample(5, 0);
  tick(4);
  expect_read(8'hA1, 16'd0, "vout floor");
  raw_sample(-256, 2000);
  tick(4);
  expect_read(8'hA1, 16'd2047, "vout ceiling");

  // Longest block at full scale, which must neither wrap nor exceed the range
  write_reg(8'hA0, 16'd15, error);
  clear_telemetry_model();
  for (int phase = 0; phase < NumPhases; phase++) latest[phase] = '1;
  for (int n = 0; n < (1 << 15); n++) begin
    raw_sample(-256, 1920);
    current_sample(NumPhases, latest, 2047);
    duty_sample(8191);
  end
  check_telemetry(15, "full scale");
  expect_read(8'hA1, 16'd2047, "full-scale vout");
  expect_read(8'hA2, 16'd2047, "full-scale iout");
  expect_read(8'hA3, 16'd8191, "full-scale duty");
endtask

// Telemetry register timing against the strobe that completes a block
// A read request in clock t takes its data in clock t + 1, so a request one
// clock before the update must return the old value and one in the update
// clock's predecessor the new one.
localparam int TelemTimingShift = 2;

task automatic strobe_channel(int channel, int value, bit on);
  isense_array_t latest;
  for (int phase = 0; phase < NumPhases; phase++) latest[phase] = isense_t'(value);
  case (channel)
    0: begin
      raw_valid = on;
      raw_data = on ? err_t'(-value) : err_t'(next_random());
      vref = on ? vref_t'(1000) : vref_t'(next_random());
    end
    1, 3: begin
      total_valid = on;
      total = on ? isense_sum_t'(NumPhases * value) : isense_sum_t'(next_random());
      isense_latest = on ? latest : isense_array_t'({next_random(), next_random()});
      active_count = on ? phase_count_t'(NumPhases) : phase_count_t'(next_random());
    end
    default: begin
      duty_valid = on;
      duty = on ? duty_t'(value) : duty_t'(next_random());
    end
  endcase
endtask

task automatic model_sample(int channel, int value);
  case (channel)
    0: vout_samples.push_back(1000 + value);
    1, 3: begin
      current_samples[NumPhases].push_back(NumPhases * value);
      for (int phase = 0; phase < NumPhases; phase++) current_samples[phase].push_back(value);
    end
    default: duty_samples.push_back(value);
  endcase
endtask

task automatic feed_channel(int channel, int value);
  isense_array_t latest;
  case (channel)
    0: raw_sample(-value, 1000);
    1, 3: begin
      for (int phase = 0; phase < NumPhases; phase++) latest[phase] = isense_t'(value);
      current_sample(NumPhases, latest, NumPhases * value);
    end
    default: duty_sample(value);
  endcase
endtask

function automatic int channel_expected(int channel, int shift);
  /*verilator no_inline_task*/
  case (channel)
    0: return expected_telemetry(vout_samples, shift, 0);
    1: return expected_telemetry(current_samples[NumPhases], shift, 0);
    2: return expected_telemetry(duty_samples, shift, 0);
    default: return expected_telemetry(current_samples[3], shift, 0);
  endcase
endfunction

task automatic timed_read(int channel, int value, int delay, int expected, string what);
  reg_addr_t addr;
  int waited;
  addr = channel == 3 ? 8'hAB : 8'(8'hA1 + channel);
  for (int i = 0; i <= delay; i++) begin
    @(negedge clk);
    if (i == 0) strobe_channel(channel, value, 1'b1);
    if (i == 1) strobe_channel(channel, value, 1'b0);
    if (i == delay) begin
      req_valid = 1'b1;
      req = '{write: 1'b0, addr: addr, wdata: 16'h0};
      outstanding = 1;
      since_request = 0;
    end
  end
  @(negedge clk);
  if (delay == 0) strobe_channel(channel, value, 1'b0);
  req_valid = 1'b0;
  waited = 1;
  while (!rsp_valid && waited <= MaxLatency) begin
    @(negedge clk);
    waited++;
  end
  if (!rsp_valid) fail($sformatf("%s: no answer to the read of 0x%02x", what, addr));
  else if (rsp.rdata != 16'(expected))
    fail($sformatf("%s: read of 0x%02x requested %0d clocks after the strobe gave %0d, expected %0d",
                   what, addr, delay, rsp.rdata, expected));
  tick(16);
endtask

task automatic test_telemetry_timing();
  bit error;
  int shift;
  int update_delay;
  int partial;
  int old_value;
  int new_value;
  int value;
  string name;
  isense_array_t latest;

  shift = TELEMETRY_AVG ? TelemTimingShift : 0;
  partial = (1 << shift) - 1;
  write_reg(8'hA0, 16'(TelemTimingShift), error);
  clear_telemetry_model();
  feed_blocks(shift, 1, -40, 40, 2047);
  check_telemetry(shift, "aligned blocks");

  for (int channel = 0; channel < 4; channel++) begin
    name = channel == 0 ? "vout" : channel == 1 ? "iout" : channel == 2 ? "duty" : "iphase 3";
    // Phase 3 is the fifth of the nine current channels through the shared adder
    update_delay = TELEMETRY_AVG ? (channel == 3 ? 6 : 2) : 1;
    for (int delay = update_delay - 1; delay <= update_delay; delay++) begin
      old_value = channel_expected(channel, shift);
      value = 20 + int'(random_below(80));
      if (value == old_value) value++;
      for (int n = 0; n < partial; n++) feed_channel(channel, value);
      if (partial > 0)
        expect_read(channel == 3 ? 8'hAB : 8'(8'hA1 + channel), 16'(old_value),
                    $sformatf("%s held in mid-block", name));
      model_sample(channel, value);
      new_value = channel_expected(channel, shift);
      timed_read(channel, value, delay, delay < update_delay ? old_value : new_value,
                 $sformatf("%s timing", name));
    end
  end

  // A shift change drops the blocks in progress on every channel
  for (int n = 0; n < 3; n++) begin
    raw_sample(int'(random_below(80)) - 40, 1200);
    for (int phase = 0; phase < NumPhases; phase++) latest[phase] = isense_t'(next_random());
    current_sample(5, latest, 1000);
    duty_sample(random_below(2048));
  end
  write_reg(8'hA0, 16'(TelemTimingShift + 1), error);
  clear_telemetry_model();
  shift = TELEMETRY_AVG ? TelemTimingShift + 1 : 0;
  feed_blocks(shift, 1, -40, 40, 2047);
  check_telemetry(shift, "after a shift change with every channel in mid-block");
endtask

// A floor of 0 is refused whatever floor is in force
task automatic test_min_active_zero();
  int floors[3] = '{1, 5, 8};
  bit error;
  foreach (floors[k]) begin
    check_setting_write(8'h96, reg_data_t'(floors[k]));
    write_reg(8'h96, 16'h0000, error);
    tick(1);
    if (!error) fail("floor of 0 accepted");
    if (cfg.phase.min_active !== 4'(floors[k])) fail("floor changed by a refused write of 0");
    expect_read(8'h96, reg_data_t'(floors[k]), "floor after a refused write of 0");
  end
  check_setting_write(8'h96, 16'h0000);
  if (cfg !== expected_cfg) fail("settings changed by a refused floor");
endtask

task automatic run_test(string name);
  case (name)
    "map_reset": test_map_reset();
    "map_write": test_map_write();
    "min_active_zero": test_min_active_zero();
    "status": test_status();
    "read_timing": test_read_timing();
    "coef": test_coef();
    "fault_clear": test_fault_clear();
    "reset_mid": test_reset_mid();
    "random": test_random();
    "telemetry": test_telemetry();
    "telemetry_timing": test_telemetry_timing();
    default: fail($sformatf("unknown test %s", name));
  endcase
endtask
