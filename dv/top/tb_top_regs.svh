// Register access through the I2C pins, and the register tests of tb_top

initial u_i2c.target_address = I2cAddress;

// Bus rate in kHz (100, 400 or 1000, the default)
task automatic set_i2c_rate(input int unsigned khz);
  u_i2c.set_rate(khz);
endtask

// Timing faults the controller saw during one transfer
task automatic check_i2c_transfer(input int unsigned errors_before, input string what);
  if (u_i2c.error_count != errors_before) fail($sformatf("%s: %s", what, u_i2c.last_error));
endtask

task automatic reg_write_ack(input logic [7:0] addr, input logic [15:0] value, output bit ack);
  int unsigned errors;
  errors = u_i2c.error_count;
  u_i2c.write_register(addr, value, ack);
  check_i2c_transfer(errors, $sformatf("I2C write of 0x%04h to 0x%02h", value, addr));
endtask

task automatic reg_write(input logic [7:0] addr, input logic [15:0] value);
  bit ack;
  reg_write_ack(addr, value, ack);
  if (!ack)
    fail($sformatf(
         "I2C write of 0x%04h to 0x%02h refused at byte %0d", value, addr, u_i2c.nack_byte));
endtask

task automatic reg_read_ack(input logic [7:0] addr, output logic [15:0] value, output bit ack);
  int unsigned errors;
  errors = u_i2c.error_count;
  u_i2c.read_register(addr, value, ack);
  check_i2c_transfer(errors, $sformatf("I2C read of 0x%02h", addr));
endtask

task automatic reg_read(input logic [7:0] addr, output logic [15:0] value);
  bit ack;
  reg_read_ack(addr, value, ack);
  if (!ack) fail($sformatf("I2C read of 0x%02h refused at byte %0d", addr, u_i2c.nack_byte));
endtask

// Bursts from one pointer, with auto-increment
task automatic reg_write_burst(input logic [7:0] addr, input logic [15:0] values[], output bit ack);
  int unsigned errors;
  errors = u_i2c.error_count;
  u_i2c.write_registers(addr, values, ack);
  check_i2c_transfer(errors, $sformatf("I2C burst write from 0x%02h", addr));
endtask

task automatic reg_read_burst(input logic [7:0] addr, input int count, output logic [15:0] values[],
                              output bit ack);
  int unsigned errors;
  errors = u_i2c.error_count;
  u_i2c.read_registers(addr, count, values, ack);
  check_i2c_transfer(errors, $sformatf("I2C burst read from 0x%02h", addr));
endtask
