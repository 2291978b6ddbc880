// Register access through the I2C pins, and the register tests of tb_top

initial u_i2c.target_address = I2cAddress;

// Bus rate in kHz (100, 400 or 1000, the default)
task automatic set_i2c_rate(input int unsigned khz);
  /*verilator no_inline_task*/
  u_i2c.set_rate(khz);
endtask

// Timing faults the controller saw during one transfer
task automatic check_i2c_transfer(input int unsigned errors_before, input string what);
  /*verilator no_inline_task*/
  if (u_i2c.error_count != errors_before) fail($sformatf("%s: %s", what, u_i2c.last_error));
endtask

// Transfer server. Every register task hands its transfer to this one
// process, so Verilator expands the controller's tasks once instead of at
// every call site, which kept the top-level build from finishing.
typedef enum {
  TRANSFER_WRITE,
  TRANSFER_READ,
  TRANSFER_WRITE_BURST,
  TRANSFER_READ_BURST
} transfer_kind_e;

transfer_kind_e transfer_kind;
logic [7:0] transfer_addr;
int transfer_count;
logic [15:0] transfer_values[];
bit transfer_ack;
bit transfer_busy = 1'b0;
bit transfer_pending = 1'b0;
bit transfer_finished = 1'b0;

initial begin
  logic [15:0] value;
  forever begin
    wait (transfer_pending);
    transfer_pending = 1'b0;
    unique case (transfer_kind)
      TRANSFER_WRITE: u_i2c.write_register(transfer_addr, transfer_values[0], transfer_ack);
      TRANSFER_READ: begin
        u_i2c.read_register(transfer_addr, value, transfer_ack);
        transfer_values = new[1];
        transfer_values[0] = value;
      end
      TRANSFER_WRITE_BURST: u_i2c.write_registers(transfer_addr, transfer_values, transfer_ack);
      TRANSFER_READ_BURST:
      u_i2c.read_registers(transfer_addr, transfer_count, transfer_values, transfer_ack);
    endcase
    transfer_finished = 1'b1;
  end
end

task automatic run_transfer(input transfer_kind_e kind, input logic [7:0] addr, input int count,
                            inout logic [15:0] values[], output bit ack, input string what);
  /*verilator no_inline_task*/
  int unsigned errors;
  wait (!transfer_busy);
  transfer_busy = 1'b1;
  errors = u_i2c.error_count;
  transfer_kind = kind;
  transfer_addr = addr;
  transfer_count = count;
  transfer_values = values;
  transfer_finished = 1'b0;
  transfer_pending = 1'b1;
  wait (transfer_finished);
  values = transfer_values;
  ack = transfer_ack;
  transfer_busy = 1'b0;
  check_i2c_transfer(errors, what);
endtask

task automatic reg_write_ack(input logic [7:0] addr, input logic [15:0] value, output bit ack);
  /*verilator no_inline_task*/
  logic [15:0] values[];
  values = new[1];
  values[0] = value;
  run_transfer(TRANSFER_WRITE, addr, 1, values, ack,
               $sformatf("I2C write of 0x%04h to 0x%02h", value, addr));
endtask

task automatic reg_write(input logic [7:0] addr, input logic [15:0] value);
  /*verilator no_inline_task*/
  bit ack;
  reg_write_ack(addr, value, ack);
  if (!ack)
    fail($sformatf(
         "I2C write of 0x%04h to 0x%02h refused at byte %0d", value, addr, u_i2c.nack_byte));
endtask

task automatic reg_read_ack(input logic [7:0] addr, output logic [15:0] value, output bit ack);
  /*verilator no_inline_task*/
  logic [15:0] values[];
  run_transfer(TRANSFER_READ, addr, 1, values, ack, $sformatf("I2C read of 0x%02h", addr));
  value = values[0];
endtask

task automatic reg_read(input logic [7:0] addr, output logic [15:0] value);
  /*verilator no_inline_task*/
  bit ack;
  reg_read_ack(addr, value, ack);
  if (!ack) fail($sformatf("I2C read of 0x%02h refused at byte %0d", addr, u_i2c.nack_byte));
endtask

// Bursts from one pointer, with auto-increment
task automatic reg_write_burst(input logic [7:0] addr, input logic [15:0] values[], output bit ack);
  /*verilator no_inline_task*/
  logic [15:0] copy[];
  copy = values;
  run_transfer(TRANSFER_WRITE_BURST, addr, values.size(), copy, ack,
               $sformatf("I2C burst write from 0x%02h", addr));
endtask

task automatic reg_read_burst(input logic [7:0] addr, input int count, output logic [15:0] values[],
                              output bit ack);
  /*verilator no_inline_task*/
  logic [15:0] copy[];
  run_transfer(TRANSFER_READ_BURST, addr, count, copy, ack,
               $sformatf("I2C burst read from 0x%02h", addr));
  values = copy;
endtask

// Register map as the specification states it
localparam int RegCount = 256;

typedef enum int {
  REG_NONE,
  REG_RW,
  REG_RO,
  REG_CMD
} reg_kind_e;

reg_kind_e spec_kind[RegCount];
int spec_reset[RegCount];
string spec_name[RegCount];
int field_addr[$];
int field_lsb[$];
int field_width[$];
int field_min[$];
int field_max[$];
bit register_map_defined = 1'b0;

function automatic void spec_register(input int addr, input string name, input reg_kind_e kind,
                                      input int reset = 0);
  spec_kind[addr]  = kind;
  spec_name[addr]  = name;
  spec_reset[addr] = reset;
endfunction

// A field without a range takes every value of its width
function automatic void spec_field(input int addr, input int lsb, input int width,
                                   input int low = 0, input int high = -1);
  field_addr.push_back(addr);
  field_lsb.push_back(lsb);
  field_width.push_back(width);
  field_min.push_back(low);
  field_max.push_back(high < 0 ? (1 << width) - 1 : high);
endfunction

function automatic void define_register_map();
  string coefficient[4] = '{"KP", "KI", "KD", "KF"};
  int coefficient_reset[4] = '{'h1400, 'h05C3, 'h0D00, 'h999A};

  if (register_map_defined) return;
  register_map_defined = 1'b1;
  for (int a = 0; a < RegCount; a++) spec_register(a, "", REG_NONE);

  // Identification and sequencer
  spec_register('h00, "ID", REG_RO, 'hB801);
  spec_register('h01, "OPERATION", REG_RW, 'h0001);
  spec_field('h01, 0, 1);
  spec_register('h02, "SEQ_CONFIG", REG_RW, 'h0003);
  spec_field('h02, 0, 3);
  spec_register('h03, "SEQ_STATUS", REG_RO);

  // Protection
  spec_register('h10, "OC_PHASE", REG_RW, 'h06FA);
  spec_field('h10, 0, 8);
  spec_field('h10, 8, 4);
  spec_register('h11, "OC_TOTAL", REG_RW, 'h45A0);
  spec_field('h11, 0, 11);
  spec_field('h11, 12, 4);
  spec_register('h12, "OV", REG_RW, 'h02FA);
  spec_field('h12, 0, 8);
  spec_field('h12, 8, 4);
  spec_register('h13, "OV_CLEAR", REG_RW, 'h0050);
  spec_field('h13, 0, 8);
  spec_register('h14, "UV", REG_RW, 'h08C8);
  spec_field('h14, 0, 8);
  spec_field('h14, 8, 4);
  spec_register('h18, "FAULT_STATUS", REG_RO);
  spec_register('h19, "FAULT_OC_PHASES", REG_RO);
  spec_register('h1A, "FAULT_CLEAR", REG_CMD);

  // Reference generator
  spec_register('h20, "VID", REG_RW, 'h0500);
  spec_field('h20, 0, 11, 960, 1920);
  spec_register('h21, "SOFT_START_RATE", REG_RW, 'h02AB);
  spec_field('h21, 0, 16, 1);
  spec_register('h22, "SLEW_RATE", REG_RW, 'h1555);
  spec_field('h22, 0, 16, 1);
  spec_register('h23, "SOFT_STOP_RATE", REG_RW, 'h02AB);
  spec_field('h23, 0, 16, 1);
  spec_register('h24, "AVP_HYSTERESIS", REG_RW, 'h0000);
  spec_field('h24, 0, 4);
  spec_register('h28, "REF_VREF", REG_RO);
  spec_register('h29, "REF_TARGET", REG_RO, 'h0500);
  spec_register('h2A, "REF_STATUS", REG_RO);

  // Compensator and coefficient banks
  spec_register('h30, "COMP_U_MIN", REG_RW, 'h0000);
  spec_field('h30, 0, 13);
  spec_register('h31, "COMP_U_MAX", REG_RW, 'h07FF);
  spec_field('h31, 0, 13);
  spec_register('h32, "COMP_KFF", REG_RW, 'h6D3A);
  spec_field('h32, 0, 16);
  spec_register('h33, "BANK_SWAP", REG_CMD);
  spec_register('h34, "BANK_STATUS", REG_RO);
  spec_register('h35, "COMP_STATUS", REG_RO);
  spec_register('h36, "COMP_DUTY", REG_RO);
  for (int bank = 0; bank < 2; bank++)
  for (int c = 0; c < 4; c++) begin
    spec_register('h38 + 4 * bank + c, $sformatf("COEF%0d_%s", bank, coefficient[c]), REG_RW,
                  coefficient_reset[c]);
    spec_field('h38 + 4 * bank + c, 0, 16);
  end

  // Front end and load-step detector
  spec_register('h40, "ADC_LOST_CLOCKS", REG_RW, 'h0040);
  spec_field('h40, 0, 8, 17, 255);
  spec_register('h41, "FRONT_END_STATUS", REG_RO);
  spec_register('h44, "DET_D", REG_RO);
  spec_register('h45, "DET_STATUS", REG_RO);
  spec_register('h48, "DET_WINDOW", REG_RW, 'h0124);
  spec_field('h48, 0, 4, 1, 8);
  spec_field('h48, 4, 4, 1, 8);
  spec_field('h48, 8, 3);
  spec_register('h49, "DET_STEP_LEVEL", REG_RW, 'h0010);
  spec_field('h49, 0, 12, 1);
  spec_register('h4A, "DET_STEP_EXIT", REG_RW, 'h0006);
  spec_field('h4A, 0, 12);
  spec_register('h4B, "DET_RELEASE_LEVEL", REG_RW, 'h0014);
  spec_field('h4B, 0, 12, 1);
  spec_register('h4C, "DET_RELEASE_EXIT", REG_RW, 'h0000);
  spec_field('h4C, 0, 12);
  spec_register('h4D, "DET_RELOCK_LEVEL", REG_RW, 'h0018);
  spec_field('h4D, 0, 12, 1);
  spec_register('h4E, "DET_PREDICT", REG_RW, 'h0125);
  spec_field('h4E, 0, 4);
  spec_field('h4E, 4, 3);
  spec_field('h4E, 8, 1);

  // Fast response. The maximum step time must be at least the minimum, which
  // is 8 while the other field keeps its reset value.
  spec_register('h50, "FAST_ENABLE", REG_RW, 'h0001);
  spec_field('h50, 0, 1);
  spec_register('h51, "FAST_STEP_CLOCKS", REG_RW, 'h6008);
  spec_field('h51, 0, 8, 1, 'h60);
  spec_field('h51, 8, 8, 8, 255);
  spec_register('h52, "FAST_RELEASE_MAX", REG_RW, 'h03FF);
  spec_field('h52, 0, 10, 1);
  spec_register('h53, "FAST_LOCKOUT", REG_RW, 'h00C0);
  spec_field('h53, 0, 10);
  spec_register('h54, "FAST_GAIN", REG_RW, 'h0E15);
  spec_field('h54, 0, 8);
  spec_field('h54, 8, 8);
  spec_register('h55, "FAST_FOLLOW", REG_RW, 'h000C);
  spec_field('h55, 0, 8);
  spec_register('h58, "FAST_STATUS", REG_RO);
  spec_register('h59, "FAST_STEP_COUNT", REG_RO);
  spec_register('h5A, "FAST_RELEASE_COUNT", REG_RO);

  // DPWM
  spec_register('h60, "DPWM_TON_MIN", REG_RW, 'h0008);
  spec_field('h60, 0, 9, 0, 127);
  spec_register('h61, "DPWM_TOFF_MIN", REG_RW, 'h0010);
  spec_field('h61, 0, 9, 0, 127);
  spec_register('h62, "DPWM_DITHER", REG_RW, 'h0001);
  spec_field('h62, 0, 1);
  spec_register('h63, "DPWM_POPULATED", REG_RW, 'h0008);
  spec_field('h63, 0, 4, 1, 8);

  // Current balance and load line
  spec_register('h70, "BAL_CONFIG", REG_RW, 'h00A1);
  spec_field('h70, 0, 1);
  spec_field('h70, 4, 4);
  spec_register('h71, "BAL_TRIM_LIMIT", REG_RW, 'h0040);
  spec_field('h71, 0, 10, 0, 511);
  spec_register('h72, "BAL_TOTAL", REG_RO);
  for (int k = 0; k < NumPhases; k++) spec_register('h78 + k, $sformatf("BAL_TRIM%0d", k), REG_RO);
  spec_register('h80, "LL_CONFIG", REG_RW, 'h0490);
  spec_field('h80, 0, 1);
  spec_field('h80, 4, 4);
  spec_field('h80, 8, 4);
  spec_register('h81, "LL_RESISTANCE", REG_RW, 'h0040);
  spec_field('h81, 0, 8);
  spec_register('h82, "LL_AVP", REG_RO);

  // Phase management, present in every build
  spec_register('h90, "PH_ENABLE", REG_RW, 'h0001);
  spec_field('h90, 0, 1);
  spec_register('h91, "PH_ADD_LEVEL", REG_RW, 'h0060);
  spec_field('h91, 0, 11);
  spec_register('h92, "PH_DROP_LEVEL", REG_RW, 'h0040);
  spec_field('h92, 0, 11);
  spec_register('h93, "PH_DWELL", REG_RW, 'h02EE);
  spec_field('h93, 0, 16, 1);
  spec_register('h94, "PH_DROP_TIMEOUT", REG_RW, 'h00FF);
  spec_field('h94, 0, 8, 1);
  spec_register('h95, "PH_ZERO_LEVEL", REG_RW, 'h0008);
  spec_field('h95, 0, 8);
  spec_register('h96, "PH_MIN_ACTIVE", REG_RW, 'h0001);
  spec_field('h96, 0, 4, 1, 8);
  spec_register('h98, "PH_STATUS", REG_RO, 'h0008);

  // Telemetry
  spec_register('hA0, "TELEM_CONFIG", REG_RW, 'h0006);
  spec_field('hA0, 0, 4);
  spec_register('hA1, "TELEM_VOUT", REG_RO);
  spec_register('hA2, "TELEM_IOUT", REG_RO);
  spec_register('hA3, "TELEM_DUTY", REG_RO);
  for (int k = 0; k < NumPhases; k++)
    spec_register('hA8 + k, $sformatf("TELEM_IPHASE%0d", k), REG_RO);
endfunction

// Built once at time zero, outside the timed test process, so the table does
// not get expanded into every test that reads it
initial define_register_map();

function automatic int field_mask(input int index);
  return ((1 << field_width[index]) - 1) << field_lsb[index];
endfunction

function automatic int with_field(input int value, input int index, input int field);
  return (value & ~field_mask(index)) | ((field << field_lsb[index]) & field_mask(index));
endfunction

function automatic int reserved_mask(input int addr);
  int used;
  used = 0;
  foreach (field_addr[i]) if (field_addr[i] == addr) used |= field_mask(i);
  return ~used & 'hFFFF;
endfunction

// Register values after reset, as a read must return them
function automatic int read_value_after_reset(input int addr);
  return spec_kind[addr] == REG_RO || spec_kind[addr] == REG_RW ? spec_reset[addr] : 0;
endfunction

// Start with en low and the ADC stopped, so every status register keeps its
// reset value. The ADC-lost timer only starts at the first strobe.
task automatic begin_register_test(input longint unsigned limit);
  /*verilator no_inline_task*/
  wait (register_map_defined);
  reset_shadow();
  u_adc.strobes_stopped = 1'b1;
  begin_test(limit);
endtask

// Let the ADC run for a while, so the scoreboard has samples to compare
task automatic end_register_test();
  /*verilator no_inline_task*/
  u_adc.strobes_stopped = 1'b0;
  wait_us(20);
endtask

// Register contents as the writes so far leave them
int reg_shadow[RegCount];

function automatic void reset_shadow();
  for (int a = 0; a < RegCount; a++) reg_shadow[a] = read_value_after_reset(a);
endfunction

// A write that the target must refuse, leaving the register as it was
task automatic expect_refused(input int addr, input int value, input string why);
  /*verilator no_inline_task*/
  bit ack;
  logic [15:0] after_value;
  reg_write_ack(addr[7:0], value[15:0], ack);
  check(!ack, $sformatf("%s: write of 0x%04h to %s (0x%02h) acknowledged", why, value,
                        spec_name[addr], addr));
  check(ack || u_i2c.nack_byte == 3, $sformatf(
        "%s: write to 0x%02h refused at byte %0d, not the last", why, addr, u_i2c.nack_byte));
  reg_read(addr[7:0], after_value);
  check(after_value == reg_shadow[addr][15:0], $sformatf(
        "%s: %s reads 0x%04h after a refused write, expected 0x%04h", why, spec_name[addr],
        after_value, reg_shadow[addr]));
endtask

task automatic expect_written(input int addr, input int value);
  /*verilator no_inline_task*/
  logic [15:0] read_back;
  reg_write(addr[7:0], value[15:0]);
  reg_read(addr[7:0], read_back);
  reg_shadow[addr] = value;
  check(read_back == value[15:0], $sformatf("%s reads 0x%04h after writing 0x%04h",
                                            spec_name[addr], read_back, value));
endtask

// Header for software, when it exists, against the specification
task automatic check_register_header();
  /*verilator no_inline_task*/
  string path;
  string line;
  string name;
  string base;
  int value;
  int file;
  int header_addr[string];
  int header_reset[string];

  path = "include/bvr_regs.h";
  file = $fopen(path, "r");
  if (file == 0) begin
    fail($sformatf("register header %s not found", path));
    return;
  end
  while (!$feof(file)) begin
    line = "";
    void'($fgets(line, file));
    if ($sscanf(line, "#define BVR_%s 0x%h", name, value) == 2) begin
      if (name.len() > 5 && name.substr(name.len() - 5, name.len() - 1) == "_ADDR")
        header_addr[name.substr(0, name.len()-6)] = value;
      else if (name.len() > 6 && name.substr(name.len() - 6, name.len() - 1) == "_RESET")
        header_reset[name.substr(0, name.len()-7)] = value;
    end
  end
  $fclose(file);

  // Every address in the header names the register the specification puts there
  foreach (header_addr[key]) begin
    check(header_addr[key] < RegCount && spec_name[header_addr[key]] == key, $sformatf(
          "header puts %s at 0x%02h, the specification has %s there", key, header_addr[key],
          header_addr[key] < RegCount ? spec_name[header_addr[key]] : "nothing"));
  end

  // Every writable register has the specified reset value in the header
  for (int a = 0; a < RegCount; a++) begin
    if (spec_kind[a] != REG_RW) continue;
    base = spec_name[a];
    if (base.len() > 6 && base.substr(0, 3) == "COEF")
      base = {"COEF", base.substr(5, base.len() - 1)};
    if (!header_reset.exists(base)) begin
      fail($sformatf("header has no reset value for %s", spec_name[a]));
      continue;
    end
    check(header_reset[base] == spec_reset[a], $sformatf(
          "header reset of %s is 0x%04h, the specification says 0x%04h", spec_name[a],
          header_reset[base], spec_reset[a]));
  end
  foreach (header_reset[key])
    check(header_addr.exists(key) || key.substr(0, 4) == "COEF_", $sformatf(
          "header reset value %s belongs to no register", key));
  note($sformatf("register header: %0d addresses and %0d reset values compared",
                 header_addr.num(), header_reset.num()));
endtask

// Every register read through the pins after reset, as one burst from 0x00
// to 0xFF, so unmapped addresses read 0 and the pointer wraps
task automatic test_regs_reset();
  /*verilator no_inline_task*/
  logic [15:0] values[];
  logic [15:0] value;
  bit ack;

  begin_register_test(3_000_000);
  reg_read_burst(8'h00, RegCount, values, ack);
  check(ack, "burst read of the whole map refused");
  for (int a = 0; a < RegCount && ack; a++)
    check(values[a] == read_value_after_reset(a), $sformatf(
          "0x%02h %s reads 0x%04h after reset, expected 0x%04h", a, spec_name[a], values[a],
          read_value_after_reset(a)));

  // Across the wrap
  reg_read_burst(8'hFF, 2, values, ack);
  check(ack && values[0] == 16'h0000 && values[1] == 16'hB801,
        "burst read across 0xFF to 0x00 wrong");
  reg_read(8'h00, value);
  check(value == 16'hB801, $sformatf("ID reads 0x%04h", value));

  check_register_header();
  end_register_test();
endtask

// Every writable register at both ends of each field's range and just
// outside it, reserved bits, the coefficient bank rule and the commands
task automatic test_regs_write_read();
  /*verilator no_inline_task*/
  int low;
  int high;
  int reserved;

  begin_register_test(40_000_000);
  for (int i = 0; i < field_addr.size(); i++) begin
    int addr;
    addr = field_addr[i];
    if (addr >= 'h38 && addr <= 'h3F) continue;
    low  = field_min[i];
    high = field_max[i];
    expect_written(addr, with_field(spec_reset[addr], i, low));
    expect_written(addr, with_field(spec_reset[addr], i, high));
    if (low > 0) expect_refused(addr, with_field(spec_reset[addr], i, low - 1), "below the range");
    if (high < (1 << field_width[i]) - 1)
      expect_refused(addr, with_field(spec_reset[addr], i, high + 1), "above the range");
    expect_written(addr, spec_reset[addr]);
  end

  // Reserved bits, lowest and highest of each writable register
  for (int a = 0; a < RegCount; a++) begin
    if (spec_kind[a] != REG_RW) continue;
    reserved = reserved_mask(a);
    if (reserved == 0) continue;
    for (int b = 0; b < 16; b++)
    if (reserved[b]) begin
      expect_refused(a, spec_reset[a] | (1 << b), "reserved bit");
      break;
    end
    for (int b = 15; b >= 0; b--)
    if (reserved[b]) begin
      expect_refused(a, spec_reset[a] | (1 << b), "reserved bit");
      break;
    end
  end

  // Step times: the minimum alone at both ends, the maximum below the minimum
  expect_written('h51, 'h0101);
  expect_written('h51, 'hFFFF);
  expect_written('h51, 'hFF01);
  expect_refused('h51, 'h0708, "maximum step time below the minimum");
  expect_refused('h51, 'hFEFF, "maximum step time below the minimum");
  expect_written('h51, spec_reset['h51]);

  // Limits in either order are legal
  expect_written('h30, 'h1000);
  expect_written('h30, spec_reset['h30]);

  // Bank 0 is active after reset, so only bank 1 takes writes
  for (int c = 0; c < 4; c++) begin
    expect_refused('h38 + c, 'h1234, "coefficient of the active bank");
    expect_written('h3C + c, 'h0000);
    expect_written('h3C + c, 'hFFFF);
    expect_written('h3C + c, spec_reset['h3C+c]);
  end

  // Commands take 1 only, and read 0
  expect_refused('h33, 'h0000, "command value 0");
  expect_refused('h33, 'h0002, "command reserved bit");
  expect_refused('h1A, 'h0000, "command value 0");
  expect_refused('h1A, 'h8001, "command reserved bit");
  reg_write(8'h1A, 16'h0001);
  check_read('h1A, 'h0000, "FAULT_CLEAR after a granted clear");
  end_register_test();
endtask

task automatic check_read(input int addr, input int expected, input string what);
  /*verilator no_inline_task*/
  logic [15:0] value;
  reg_read(addr[7:0], value);
  check(value == expected[15:0], $sformatf("%s: %s reads 0x%04h, expected 0x%04h", what,
                                           spec_name[addr], value, expected));
endtask

// Read-only and unmapped addresses refuse every write, and unmapped ones read 0
task automatic test_regs_refused();
  /*verilator no_inline_task*/
  begin_register_test(20_000_000);
  for (int a = 0; a < RegCount; a++) begin
    if (spec_kind[a] == REG_RO) expect_refused(a, 'hFFFF, "read-only register");
    else if (spec_kind[a] == REG_NONE) expect_refused(a, 'h0001, "unmapped address");
  end
  end_register_test();
endtask

// Every access at 100 kHz, 400 kHz and the fastest rate
task automatic test_regs_rates();
  /*verilator no_inline_task*/
  int unsigned rates[3] = '{100, 400, 1000};
  logic [15:0] values[];
  logic [15:0] read_back[];
  bit ack;

  begin_register_test(4_000_000);
  foreach (rates[r]) begin
    set_i2c_rate(rates[r]);
    check_read('h00, 'hB801, $sformatf("%0d kHz", rates[r]));
    values = new[3];
    values[0] = 16'(1000 + r);
    values[1] = 16'(2000 + r);
    values[2] = 16'(3000 + r);
    reg_write_burst(8'h21, values, ack);
    check(ack, $sformatf("burst write at %0d kHz refused", rates[r]));
    reg_read_burst(8'h20, 4, read_back, ack);
    check(ack && read_back[0] == 16'h0500 && read_back[1] == values[0] &&
            read_back[2] == values[1] && read_back[3] == values[2], $sformatf(
          "burst read at %0d kHz wrong", rates[r]));
    expect_refused('h20, 959, $sformatf("%0d kHz", rates[r]));
  end
  set_i2c_rate(1000);
  end_register_test();
endtask

// Reference code changes at the pins while the reference slews to `code`
// From an integer reference r0, r moves by rate / 2^16 each clock, so going
// up code r0 + k first shows after ceil(k * 2^16 / rate) clocks and going
// down code r0 - k after floor((k - 1) * 2^16 / rate) + 1 clocks.
task automatic slew_to(input int code);
  /*verilator no_inline_task*/
  int start_code;
  int rate;
  int last;
  int step;
  int errors;
  longint unsigned first_clock;
  longint unsigned expected_clock;
  longint unsigned expected_first;
  longint unsigned deadline;

  start_code = int'(vref);
  rate = spec_reset['h22];
  last = start_code;
  errors = 0;
  first_clock = 0;
  deadline = clock_count + 200_000;
  fork
    reg_write(8'h20, code[15:0]);
    while (int'(vref) != code && clock_count < deadline) begin
      @(negedge clk);
      if (int'(vref) != last) begin
        step = code > start_code ? int'(vref) - start_code : start_code - int'(vref);
        if (code > start_code) begin
          expected_first = (longint'(65536) + rate - 1) / rate;
          expected_clock = (longint'(step) * 65536 + rate - 1) / rate;
        end else begin
          expected_first = 1;
          expected_clock = longint'(step - 1) * 65536 / rate + 1;
        end
        if (first_clock == 0) first_clock = clock_count;
        if (int'(vref) != last + (code > start_code ? 1 : -1) ||
            clock_count - first_clock != expected_clock - expected_first)
          errors++;
        last = int'(vref);
      end
    end
  join
  note($sformatf("slew from %0d to %0d in %0d clocks, %0d codes off their clock", start_code,
                 code, clock_count - first_clock, errors));
  check(int'(vref) == code, $sformatf("reference at %0d, not at the new VID %0d", vref, code));
  check(errors == 0, $sformatf("%0d reference codes off the slew rate on the way to %0d", errors,
                               code));
endtask

// Target 2 at the present VID
task automatic measure_regulation(input string what);
  /*verilator no_inline_task*/
  real sum;
  real error_lsb;
  longint unsigned count;
  int file;
  sum = 0.0;
  count = 0;
  repeat (1000 * ClocksPerCycle) begin
    @(negedge clk);
    sum += u_plant.vout - setpoint();
    count++;
  end
  error_lsb = sum / count / AdcLsb;
  note($sformatf("%s: average vout - setpoint %.3f LSB over 1000 cycles", what, error_lsb));
  file = $fopen({out_dir, "/regulation.txt"}, "a");
  if (file != 0) begin
    $fdisplay(file, "%s average_error_lsb %.4f", what, error_lsb);
    $fclose(file);
  end
  check(error_lsb >= -1.0 && error_lsb <= 1.0, $sformatf(
        "%s: average output error %.3f LSB outside +-1 LSB", what, error_lsb));
endtask

task automatic test_regs_vid_slew();
  /*verilator no_inline_task*/
  bit ok;
  real load;
  wait (register_map_defined);
  reset_shadow();
  if (!$value$plusargs("LOAD=%f", load)) load = 20.0;
  begin_test(3_500_000);
  u_plant.set_load(5.0);
  start_rail(ok);
  check(ok, "rail did not reach ON");
  u_plant.set_load(load, 2.0);
  wait_us(load / 2.0 + 20.0);

  slew_to(960);
  wait_us(150);
  measure_regulation("0.6 V");
  check_read('h29, 960, "after the slew");

  slew_to(1920);
  wait_us(150);
  measure_regulation("1.2 V");
  check(pgood === 1'b1 && fault === 1'b0, "rail not good after the slews");
endtask

// Fault cleared over I2C, and refused while its cause persists
task automatic test_regs_fault_clear();
  /*verilator no_inline_task*/
  bit ok;
  bit ack;
  logic [15:0] status;
  longint unsigned start;

  wait (register_map_defined);
  begin_test(2_500_000);
  u_plant.set_load(10.0);
  start_rail(ok);
  check(ok, "rail did not reach ON");
  fault_expected = 1'b1;

  // ADC lost, which persists while the strobes stay away
  u_adc.strobes_stopped = 1'b1;
  wait_fault(2000, ok);
  check(ok && prot_status.first.adc_lost, "ADC lost did not latch");
  reg_read(8'h18, status);
  check(status == 16'h1010, $sformatf("FAULT_STATUS 0x%04h with ADC lost latched", status));
  reg_write_ack(8'h1A, 16'h0001, ack);
  check(!ack, "clear acknowledged while the ADC is still lost");
  check(fault === 1'b1, "fault_o fell on a refused clear");
  reg_read(8'h18, status);
  check(status == 16'h9010, $sformatf("FAULT_STATUS 0x%04h after a refused clear", status));

  // Strobes back, so the cause has ended
  u_adc.strobes_stopped = 1'b0;
  wait_us(5);
  reg_write_ack(8'h1A, 16'h0001, ack);
  check(ack, "clear refused after the ADC came back");
  start = clock_count;
  while (fault === 1'b1 && clock_count - start < 100) @(negedge clk);
  check(fault === 1'b0, "fault_o still high after a granted clear");
  reg_read(8'h18, status);
  check(status == 16'h0000, $sformatf("FAULT_STATUS 0x%04h after the clear", status));

  // Still enabled, so the rail comes back by itself
  wait_pgood(SoftStartClocks + 20_000, ok);
  check(ok, "rail did not restart after the clear");

  // Overvoltage that the ADC keeps reporting, at most the ADC's full scale
  u_adc.pin(1'b1, OvLevel + 40 > 256 ? -256 : -(OvLevel + 40));
  wait_fault(2000, ok);
  check(ok && prot_status.first.ov, "OV did not latch");
  reg_write_ack(8'h1A, 16'h0001, ack);
  check(!ack && fault === 1'b1, "clear granted while the ADC still reports OV");
  u_adc.pin(1'b0);
  wait_us(5);
  reg_read(8'h18, status);
  check(status == 16'h8404, $sformatf("FAULT_STATUS 0x%04h with OV latched and a clear refused",
                                      status));
  reg_write_ack(8'h1A, 16'h0001, ack);
  check(ack, "clear refused after the overvoltage ended");
  wait_pgood(SoftStartClocks + 40_000, ok);
  check(ok, $sformatf("rail did not restart after the OV clear (state %s, causes %b)",
                      seq_status.state.name(), prot_status.latched));

  // Nothing latched: granted, and only the refused flag is reset
  reg_write_ack(8'h1A, 16'h0001, ack);
  check(ack && fault === 1'b0 && pgood === 1'b1, "clear with nothing latched not a no-op");
  fault_expected = 1'b0;
endtask

// Compensator banks: updates in order, with the bank each one carried
bit bank_of_entry[$];
bit update_bank = 1'b0;
bit update_seen = 1'b0;
int update_duty = 0;
int swap_preloads = 0;
int swap_worst_step = 0;

always @(negedge clk) begin
  int step;
  bit bank;
  if (!rst_n || clock_count < logic_start_clock) begin
    bank_of_entry.delete();
    update_bank = 1'b0;
    update_seen = 1'b0;
  end else begin
    if (u_dut.u_compensator.x_valid_i === 1'b1)
      bank_of_entry.push_back(u_dut.u_compensator.active_bank_i);
    if (duty_valid === 1'b1 && bank_of_entry.size() != 0) begin
      bank = bank_of_entry.pop_front();
      if (update_seen && bank != update_bank && u_dut.u_compensator.run_i === 1'b1) begin
        step = int'(duty) - update_duty;
        if (step < 0) step = -step;
        swap_preloads++;
        if (step > swap_worst_step) swap_worst_step = step;
        note($sformatf("swap to bank %0d, u %0d after %0d", bank, duty, update_duty));
      end
      update_bank = bank;
      update_duty = int'(duty);
      update_seen = 1'b1;
    end
  end
end

task automatic swap_banks(input int bank);
  /*verilator no_inline_task*/
  logic [15:0] status;
  int polls;
  reg_write(8'h33, 16'h0001);
  polls = 0;
  do begin
    reg_read(8'h34, status);
    polls++;
  end while (status != bank && polls < 4);
  check(status == bank, $sformatf("BANK_STATUS %0d after a swap request, expected %0d", status,
                                  bank));
endtask

task automatic test_regs_bank_swap();
  /*verilator no_inline_task*/
  bit ok;
  int preloads;
  wait (register_map_defined);
  reset_shadow();
  begin_test(2_000_000);
  u_plant.set_load(5.0);
  start_rail(ok);
  check(ok, "rail did not reach ON");
  u_plant.set_load(40.0, 2.0);
  wait_us(40);

  // Bank 1 gets a quarter more proportional gain and half the derivative
  expect_refused('h38, 'h1900, "coefficient of the active bank");
  expect_written('h3C, 'h1900);
  expect_written('h3E, 'h0680);

  preloads = swap_preloads;
  swap_banks(1);
  wait_us(5);
  check(swap_preloads == preloads + 1, $sformatf("%0d swap updates seen, expected 1",
                                                 swap_preloads - preloads));
  check(swap_worst_step <= 1, $sformatf("u stepped by %0d at the swap", swap_worst_step));

  // Now bank 0 is the one to write
  expect_refused('h3C, 'h1400, "coefficient of the active bank");
  expect_written('h38, 'h1000);
  u_plant.set_load(20.0, 5.0);
  wait_us(20);

  swap_banks(0);
  wait_us(5);
  check(swap_preloads == preloads + 2, "second swap not seen");
  check(swap_worst_step <= 1, $sformatf("u stepped by %0d at a swap", swap_worst_step));
  track_output(20 * ClocksPerUs, 10e-3, "after the swaps");
endtask

// Telemetry registers, replayed from the samples each channel takes
// Every sample is kept with its strobe clock, and a read is judged against
// the value that the averaging rules leave in force in the clock the read
// takes its data.
localparam int TelemVout = 0;
localparam int TelemIout = 1;
localparam int TelemDuty = 2;
localparam int TelemIphase = 3;
localparam int TelemChannels = TelemIphase + NumPhases;
localparam int TelemDefaultShift = CfgDefault.telemetry.average_shift;
localparam int TelemHistory = 8;

typedef struct {
  longint unsigned clock;
  longint unsigned served;
  int value;
  int other;
} telem_sample_t;

typedef struct {
  int channel;
  int index;
} telem_slot_t;

typedef struct {
  longint unsigned clock;
  int shift;
} telem_shift_t;

telem_sample_t telem_samples[TelemChannels][$];
telem_shift_t telem_shifts[$];
int telem_reads = 0;
int telem_total_errors = 0;
int telem_snapshot_differs = 0;
int telem_pairing_differs = 0;

// Latest code per phase as the balance must hold it, from the pins
int latest_model[NumPhases];
int latest_ring[TelemHistory][NumPhases];
int active_ring[TelemHistory];
bit vout_pending = 1'b0;
telem_sample_t vout_waiting;
int vout_error = 0;

// Samples waiting for the shared adder, in its order of service
telem_slot_t adder_vout[$];
telem_slot_t adder_duty[$];
telem_slot_t adder_current[$];

longint unsigned scl_stretch_clock = 0;
longint unsigned stretch_clocks[$];
logic scl_oe_q_telem = 1'b0;

// Plant currents averaged over each switching cycle, for the sanity check of
// the total against the rail
localparam int CycleHistory = 160;

real cycle_current[NumPhases][$];
longint unsigned cycle_end[$];
real cycle_sum[NumPhases];
int cycle_clocks = 0;

always @(negedge clk) begin
  for (int k = 0; k < NumPhases; k++) cycle_sum[k] += u_plant.il[k];
  cycle_clocks++;
  if (cycle_clocks == ClocksPerCycle) begin
    for (int k = 0; k < NumPhases; k++) begin
      cycle_current[k].push_back(cycle_sum[k] / ClocksPerCycle);
      cycle_sum[k] = 0.0;
      if (cycle_current[k].size() > CycleHistory) void'(cycle_current[k].pop_front());
    end
    cycle_end.push_back(clock_count);
    if (cycle_end.size() > CycleHistory) void'(cycle_end.pop_front());
    cycle_clocks = 0;
  end
end

initial for (int k = 0; k < NumPhases; k++) cycle_sum[k] = 0.0;

// Total current register against every run of `span` plant cycles that ends
// in the span before the read
function automatic bit current_matches(input int code, input longint unsigned read, input int span,
                                       input real tolerance);
  int last;
  real sum;
  last = -1;
  foreach (cycle_end[i]) if (cycle_end[i] <= read) last = i;
  for (int finish = last; finish >= span - 1 && finish >= last - span; finish--) begin
    sum = 0.0;
    for (int i = finish - span + 1; i <= finish; i++)
      for (int k = 0; k < NumPhases; k++) sum += cycle_current[k][i];
    sum = sum / span;
    if (real'(code) * 0.125 >= sum - tolerance * 0.125 &&
        real'(code) * 0.125 <= sum + tolerance * 0.125)
      return 1'b1;
  end
  return 1'b0;
endfunction

function automatic int clamp_code(input int value, input int high);
  if (value < 0) return 0;
  if (value > high) return high;
  return value;
endfunction

// Sample recorder
// The reference paired with an error sample is the code that vref_o shows in
// the clock after the raw_valid_o strobe, so that sample is completed one
// clock late. `other` holds the sample under a second reading, used only to
// say what a wrong register value matches: vref_o of the strobe clock for
// the output voltage, the balance total for the total, and the cycle-start
// snapshot for the phase currents.
always @(negedge clk) begin
  int next_code[NumPhases];
  int start_slot;
  int active_now;
  int active_start;
  int total;
  telem_sample_t sample;

  if (!rst_n || clock_count < logic_start_clock) begin
    foreach (telem_samples[i]) telem_samples[i].delete();
    telem_shifts.delete();
    adder_vout.delete();
    adder_duty.delete();
    adder_current.delete();
    for (int k = 0; k < NumPhases; k++) latest_model[k] = 0;
    foreach (active_ring[i]) active_ring[i] = NumPhases;
    foreach (latest_ring[i, k]) latest_ring[i][k] = 0;
    vout_pending = 1'b0;
    telem_total_errors = 0;
    telem_snapshot_differs = 0;
    telem_pairing_differs = 0;
  end else begin
    active_now = int'(u_dut.u_dpwm.active_count_i);
    for (int k = 0; k < NumPhases; k++) begin
      if (pwm_oe[k] !== 1'b1) next_code[k] = 0;
      else if (isense_valid[k] === 1'b1) next_code[k] = int'(isense_data[k]);
      else next_code[k] = latest_model[k];
      latest_ring[clock_count%TelemHistory][k] = next_code[k];
    end
    active_ring[clock_count%TelemHistory] = active_now;

    if (vout_pending) begin
      vout_waiting.value = clamp_code(int'(vref) - vout_error, 2047);
      if (vout_waiting.value != vout_waiting.other) telem_pairing_differs++;
      adder_vout.push_back('{TelemVout, telem_samples[TelemVout].size()});
      telem_samples[TelemVout].push_back(vout_waiting);
      vout_pending = 1'b0;
    end
    if (raw_valid === 1'b1) begin
      vout_waiting.clock = clock_count;
      vout_waiting.served = 0;
      vout_waiting.other = clamp_code(int'(vref) - int'(raw_data), 2047);
      vout_error = int'(raw_data);
      vout_pending = 1'b1;
    end

    sample.served = 0;
    if (duty_valid === 1'b1) begin
      sample.clock = clock_count;
      sample.value = int'(duty);
      sample.other = int'(duty);
      adder_duty.push_back('{TelemDuty, telem_samples[TelemDuty].size()});
      telem_samples[TelemDuty].push_back(sample);
    end

    // The total strobe comes 4 clocks after the cycle start of its snapshot
    if (u_dut.u_current_balance.total_valid_o === 1'b1) begin
      start_slot = int'((clock_count - 4) % TelemHistory);
      active_start = active_ring[start_slot];
      total = 0;
      for (int k = 0; k < active_start; k++) total += latest_ring[start_slot][k];
      sample.clock = clock_count;
      sample.value = total;
      sample.other = int'(u_dut.u_current_balance.total_o);
      telem_samples[TelemIout].push_back(sample);
      if (sample.other != total) telem_total_errors++;
      adder_current.push_back('{TelemIout, telem_samples[TelemIout].size() - 1});
      for (int k = 0; k < NumPhases; k++) begin
        sample.value = k < active_now ? latest_model[k] : 0;
        sample.other = k < active_start ? latest_ring[start_slot][k] : 0;
        if (sample.other != sample.value) telem_snapshot_differs++;
        adder_current.push_back('{TelemIphase + k, telem_samples[TelemIphase+k].size()});
        telem_samples[TelemIphase+k].push_back(sample);
      end
    end

    // One sample per clock enters the adder, from the clock after its strobe
    if (adder_vout.size() > 0) begin
      telem_samples[TelemVout][adder_vout[0].index].served = clock_count;
      void'(adder_vout.pop_front());
    end else if (adder_duty.size() > 0 &&
                 telem_samples[TelemDuty][adder_duty[0].index].clock < clock_count) begin
      telem_samples[TelemDuty][adder_duty[0].index].served = clock_count;
      void'(adder_duty.pop_front());
    end else if (adder_current.size() > 0 &&
                 telem_samples[adder_current[0].channel][adder_current[0].index].clock < clock_count)
    begin
      // Written through constant channel indices, because a write through a
      // variable one builds a spare queue in every clock
      for (int channel = 0; channel < TelemChannels; channel++) begin
        if (channel == adder_current[0].channel)
          telem_samples[channel][adder_current[0].index].served = clock_count;
      end
      void'(adder_current.pop_front());
    end

    for (int k = 0; k < NumPhases; k++) latest_model[k] = next_code[k];
  end

  if (scl_oe === 1'b1 && scl_oe_q_telem !== 1'b1) begin
    scl_stretch_clock = clock_count;
    stretch_clocks.push_back(clock_count);
  end
  scl_oe_q_telem = scl_oe;
end

// Register value in force in clock `at`
// A completed block shows two clocks after its last sample entered the
// adder, and a one-sample block (k = 0) skips the adder and shows three
// clocks after its strobe. Blocks are counted from reset. For a shift change requested in clock t, a
// sample strobed in t or earlier still counts under the old shift and a block
// it completes is shown, a sample strobed in t + 1 is lost with its block,
// and the new blocks start with the first sample strobed in t + 2 or later.
function automatic int telemetry_expected(input int channel, input longint unsigned at,
                                          input bit other);
  int value;
  longint sum;
  int count;
  int shift;
  int next_shift;
  longint unsigned clock;
  bit lost;

  value = 0;
  sum = 0;
  count = 0;
  shift = TelemDefaultShift;
  next_shift = 0;
  foreach (telem_samples[channel][i]) begin
    clock = telem_samples[channel][i].clock;
    if (clock > at) break;
    lost = 1'b0;
    while (next_shift < telem_shifts.size() && telem_shifts[next_shift].clock < clock) begin
      shift = telem_shifts[next_shift].shift;
      sum = 0;
      count = 0;
      lost = clock == telem_shifts[next_shift].clock + 1;
      next_shift++;
    end
    if (!TELEMETRY_AVG) begin
      if (clock + 2 <= at)
        value = other ? telem_samples[channel][i].other : telem_samples[channel][i].value;
    end else if (!lost) begin
      sum += other ? telem_samples[channel][i].other : telem_samples[channel][i].value;
      count++;
      if (count == 1 << shift) begin
        if (shift == 0 ? clock + 3 <= at
            : telem_samples[channel][i].served != 0 && telem_samples[channel][i].served + 2 <= at)
          value = int'((sum + ((longint'(1) << shift) >> 1)) >> shift);
        sum = 0;
        count = 0;
      end
    end
  end
  return value;
endfunction

function automatic string telemetry_name(input int channel);
  case (channel)
    TelemVout: return "TELEM_VOUT";
    TelemIout: return "TELEM_IOUT";
    TelemDuty: return "TELEM_DUTY";
    default: return $sformatf("TELEM_IPHASE%0d", channel - TelemIphase);
  endcase
endfunction

// A read request in clock t takes its data in clock t + 1, and the request
// leaves the target in the clock in which it starts to stretch SCL
task automatic check_telemetry_read(input int channel, input int value, input longint unsigned request,
                                    input string what);
  /*verilator no_inline_task*/
  int expected;
  telem_reads++;
  expected = telemetry_expected(channel, request + 1, 1'b0);
  if (value == expected) return;
  fail($sformatf(
       "%s: %s reads %0d, expected %0d (in force a clock earlier %0d, a clock later %0d, %0d from the second reading of its samples)",
       what,
       telemetry_name(channel),
       value,
       expected,
       telemetry_expected(channel, request, 1'b0),
       telemetry_expected(channel, request + 2, 1'b0),
       telemetry_expected(channel, request + 1, 1'b1)
       ));
endtask

task automatic set_telemetry_shift(input int shift);
  /*verilator no_inline_task*/
  telem_shift_t change;
  stretch_clocks.delete();
  reg_write(8'hA0, 16'(shift));
  check(stretch_clocks.size() == 1, "TELEM_CONFIG write without its one clock stretch");
  if (stretch_clocks.size() == 0) return;
  change.clock = stretch_clocks[0];
  change.shift = shift;
  telem_shifts.push_back(change);
endtask

task automatic read_telemetry_channel(input int channel, input string what, output int value);
  /*verilator no_inline_task*/
  logic [15:0] word;
  stretch_clocks.delete();
  reg_read(8'(8'hA1 + channel), word);
  value = int'(word);
  check(stretch_clocks.size() == 1, $sformatf("%s read without its one clock stretch",
                                              telemetry_name(channel)));
  if (stretch_clocks.size() > 0) check_telemetry_read(channel, value, stretch_clocks[0], what);
endtask

// One read of every telemetry register, the phases in one burst
task automatic read_telemetry_round(input string what, input bit against_rail);
  /*verilator no_inline_task*/
  logic [15:0] phases[];
  bit ack;
  int value;
  real vout_sum;
  longint unsigned samples;
  real vout_codes;
  real tolerance;

  vout_sum = 0.0;
  samples = 0;
  if (against_rail) begin
    repeat ((1 << TelemDefaultShift) * SampleSpacing) begin
      @(negedge clk);
      vout_sum += u_plant.vout;
      samples++;
    end
  end
  read_telemetry_channel(TelemVout, what, value);
  if (against_rail) begin
    tolerance = TELEMETRY_AVG ? 2.0 : 3.5;
    vout_codes = vout_sum / samples / AdcLsb;
    note($sformatf("%s: TELEM_VOUT %0d, plant %.2f codes", what, value, vout_codes));
    check(real'(value) > vout_codes - tolerance && real'(value) < vout_codes + tolerance,
          $sformatf("%s: TELEM_VOUT %0d against %.2f codes at the plant", what, value, vout_codes));
  end

  read_telemetry_channel(TelemDuty, what, value);
  read_telemetry_channel(TelemIout, what, value);
  note($sformatf("%s: TELEM_IOUT %0d (%.2f A), %0d phases active", what, value, value * 0.125,
                 int'(u_dut.u_dpwm.active_count_i)));
  if (against_rail)
    check(current_matches(value, scl_stretch_clock, TELEMETRY_AVG ? 1 << TelemDefaultShift : 1, 12.0),
          $sformatf("%s: TELEM_IOUT %0d (%.2f A) matches no plant average", what, value,
                    value * 0.125));

  stretch_clocks.delete();
  reg_read_burst(8'hA8, NumPhases, phases, ack);
  check(ack && stretch_clocks.size() == NumPhases, "phase current burst refused");
  for (int k = 0; k < NumPhases && ack && k < stretch_clocks.size(); k++)
    check_telemetry_read(TelemIphase + k, int'(phases[k]), stretch_clocks[k], what);
endtask

task automatic test_regs_telemetry();
  /*verilator no_inline_task*/
  bit ok;
  real load;
  int value;

  wait (register_map_defined);
  if (!$value$plusargs("LOAD=%f", load)) load = 40.0;
  begin_test(3_500_000);
  u_plant.set_load(5.0);
  start_rail(ok);
  check(ok, "rail did not reach ON");
  u_plant.set_load(load, 2.0);
  wait_us(load / 2.0 + 100.0);

  // Default blocks of 64, steady load
  repeat (2) read_telemetry_round($sformatf("%.0f A, k = %0d", load, TelemDefaultShift), 1'b1);

  // Every sample its own block, then blocks of 8
  set_telemetry_shift(0);
  read_telemetry_round("k = 0", 1'b0);
  set_telemetry_shift(3);
  read_telemetry_round("k = 3", 1'b0);

  // Reference ramp at 1 mV/us, where each error sample must be paired with
  // the reference of its own clock
  set_telemetry_shift(0);
  reg_write(8'h22, 16'd273);
  reg_write(8'h20, 16'd1600);
  repeat (2) read_telemetry_channel(TelemVout, "VID ramp, k = 0", value);
  set_telemetry_shift(TelemDefaultShift);
  repeat (2) read_telemetry_channel(TelemVout, "VID ramp, k = 6", value);
  read_telemetry_round("after the ramp", 1'b0);

  note($sformatf(
       "%0d reads judged, %0d totals off the pins' latest codes, %0d phase samples off the cycle-start snapshot, %0d error samples off vref_o of their strobe clock",
       telem_reads,
       telem_total_errors,
       telem_snapshot_differs,
       telem_pairing_differs
       ));
  check(telem_total_errors == 0, "balance total differs from the latest codes at its cycle start");
endtask

// Pin reset in the middle of an I2C transfer, and transfers in the first
// clocks after reset
task automatic test_regs_reset_mid_transfer();
  /*verilator no_inline_task*/
  logic [15:0] values[];
  logic [15:0] read_back[];
  bit ack;
  bit ambiguous;
  real transfer_ns;
  real reset_at_ns;
  int clocks;

  begin_register_test(8_000_000);
  values = new[4];
  values[0] = 16'd1000;
  values[1] = 16'd1001;
  values[2] = 16'd1002;
  values[3] = 16'd1003;
  transfer_ns = 11.0 * 9.0 * 1000.0;

  for (int n = 0; n < 8; n++) begin
    reset_at_ns = real'(random_range(int'(transfer_ns * 0.9)));
    clocks = 1 + random_range(20);
    ambiguous = 1'b0;
    fork
      reg_write_burst(8'h20, values, ack);
      begin
        #(reset_at_ns * 1ns);
        assert_reset();
        wait_clocks(clocks);
        @(negedge clk);
        rst_n = 1'b1;
        logic_start_clock = clock_count + 2;
        repeat (4) begin
          if (u_i2c.sda_line === 1'b0 && u_i2c.scl_line === 1'b1) ambiguous = 1'b1;
          @(negedge clk);
        end
      end
    join
    note($sformatf("reset %.1f us into a burst write, for %0d clocks%s", reset_at_ns / 1000.0,
                   clocks, ambiguous ? ", ended with SDA low and SCL high" : ""));

    // Reset brought every register back, and the target is ready
    if (ambiguous) continue;
    reg_read_burst(8'h20, 5, read_back, ack);
    check(ack, "read after a reset in mid-transfer refused");
    for (int i = 0; i < 5 && ack; i++)
      check(read_back[i] == spec_reset['h20+i], $sformatf(
            "%s reads 0x%04h after a reset in mid-transfer", spec_name['h20+i], read_back[i]));
  end

  // No transfer is taken while the logic is in reset
  assert_reset();
  wait_clocks(4);
  reg_write_ack(8'h20, 16'd1500, ack);
  check(!ack && u_i2c.nack_byte == 0, "address acknowledged during reset");
  release_reset();

  // A START in each of the first clocks after reset
  for (int delay = 0; delay < 4; delay++) begin
    assert_reset();
    wait_clocks(8);
    @(negedge clk);
    rst_n = 1'b1;
    logic_start_clock = clock_count + 2;
    wait_clocks(delay);
    reg_write(8'h20, 16'(1000 + delay));
    check_read('h20, 1000 + delay, $sformatf("write starting %0d clocks after reset", delay));
  end
  end_register_test();
endtask

task automatic run_regs_test(input string name, output bit found);
  /*verilator no_inline_task*/
  found = 1'b1;
  case (name)
    "regs_reset": test_regs_reset();
    "regs_write_read": test_regs_write_read();
    "regs_refused": test_regs_refused();
    "regs_rates": test_regs_rates();
    "regs_vid_slew": test_regs_vid_slew();
    "regs_fault_clear": test_regs_fault_clear();
    "regs_bank_swap": test_regs_bank_swap();
    "regs_telemetry": test_regs_telemetry();
    "regs_reset_mid_transfer": test_regs_reset_mid_transfer();
    default: found = 1'b0;
  endcase
endtask
