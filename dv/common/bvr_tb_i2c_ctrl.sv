// I2C controller bus-functional model with its own open-drain bus
module bvr_tb_i2c_ctrl
  import bvr_pkg::*;
(
    input  logic rst_ni,
    input  logic scl_oe_i,
    input  logic sda_oe_i,
    output logic scl_o,
    output logic sda_o
);

  // Tasks are compiled out of line, and Verilator reports those that use
  // module variables as IMPURE
  // verilator lint_off IMPURE

  localparam realtime Nanosecond = 1ns;

  // Bus timing in ns, set by set_rate
  int unsigned rate_khz;
  real low_ns;
  real high_ns;
  real hold_ns;
  real setup_ns;
  real start_setup_ns;
  real start_hold_ns;
  real stop_setup_ns;
  real bus_free_ns;
  real rise_ns;

  // Limits the target must meet, in ns
  // The target moves SDA 70 or 71 clocks after the first clock edge that sees
  // SCL low, and that edge comes up to one clock (2.6 ns) after the line fell.
  real valid_max_ns;
  real target_hold_min_ns = 182.0;
  real target_valid_max_ns = 188.0;
  real stretch_limit_ns = 100_000.0;

  i2c_addr_t target_address = 7'h2a;

  // Results
  int unsigned error_count = 0;
  string first_error = "";
  string last_error = "";
  int unsigned transfers = 0;
  int unsigned stretches = 0;
  real longest_stretch_ns = 0.0;
  int nack_byte = -1;
  int unsigned target_sda_pulls = 0;
  int unsigned target_scl_pulls = 0;

  // Bus
  bit controller_scl_low = 1'b0;
  bit controller_sda_low = 1'b0;
  bit scl_spike = 1'b0;
  bit sda_spike = 1'b0;
  logic scl_line = 1'b1;
  logic sda_line = 1'b1;
  logic scl_pulled;
  logic sda_pulled;
  int unsigned scl_generation = 0;
  int unsigned sda_generation = 0;

  assign scl_pulled = controller_scl_low || scl_oe_i === 1'b1;
  assign sda_pulled = controller_sda_low || sda_oe_i === 1'b1;
  assign scl_o = scl_line ^ scl_spike;
  assign sda_o = sda_line ^ sda_spike;

  // A pulled line falls at once, a released one rises after the pull-up rise time
  task automatic rise_scl(input int unsigned generation);
    /*verilator no_inline_task*/
    #(rise_ns * Nanosecond);
    if (generation == scl_generation) scl_line = 1'b1;
  endtask

  task automatic rise_sda(input int unsigned generation);
    /*verilator no_inline_task*/
    #(rise_ns * Nanosecond);
    if (generation == sda_generation) sda_line = 1'b1;
  endtask

  always @(scl_pulled) begin
    scl_generation++;
    if (scl_pulled) scl_line = 1'b0;
    else if (scl_line !== 1'b1)
      fork
        rise_scl(scl_generation);
      join_none
  end

  always @(sda_pulled) begin
    sda_generation++;
    if (sda_pulled) sda_line = 1'b0;
    else if (sda_line !== 1'b1)
      fork
        rise_sda(sda_generation);
      join_none
  end

  // Reporting
  function automatic void error(input string what);
    error_count++;
    last_error = what;
    if (first_error == "") first_error = what;
    if (error_count <= 20) $display("%t i2c: ERROR %s", $realtime, what);
  endfunction

  // Errors seen outside a transfer still fail the test
  final begin
    if (error_count != 0)
      $display("TEST FAILED: I2C controller saw %0d errors, first: %s", error_count, first_error);
  end

  // Timing watch
  realtime scl_fall_time = 0;
  realtime sda_change_time = 0;
  realtime reset_time = 0;
  bit condition_pending = 1'b0;

  function automatic real since_ns(input realtime moment);
    return ($realtime - moment) / Nanosecond;
  endfunction

  // Target checks pause in reset and while its released lines settle after it
  function automatic bit target_checked();
    return rst_ni === 1'b1 && since_ns(reset_time) > rise_ns + 1.0;
  endfunction

  always @(negedge rst_ni) reset_time = $realtime;
  always @(posedge rst_ni) reset_time = $realtime;

  // An SDA change counts against the set-up time only when it came while the
  // target was checked, since reset releases a data bit at any moment
  bit sda_change_checked = 1'b1;

  always @(scl_line) begin
    if (scl_line === 1'b1) begin
      if (since_ns(sda_change_time) < setup_ns && sda_change_checked && target_checked())
        error($sformatf("SDA changed %.1f ns before SCL rose, set-up is %.0f ns",
                        since_ns(sda_change_time), setup_ns));
    end else begin
      scl_fall_time = $realtime;
    end
  end

  always @(sda_line) begin
    sda_change_time = $realtime;
    sda_change_checked = target_checked();
    if (scl_line === 1'b1 && !condition_pending && target_checked())
      error("SDA changed while SCL was high, outside a controller START or STOP");
  end

  always @(sda_oe_i) begin
    if (target_checked()) begin
      if (sda_oe_i === 1'b1) target_sda_pulls++;
      if (scl_line === 1'b1) error("target moved SDA while SCL was high");
      else if (since_ns(scl_fall_time) < target_hold_min_ns)
        error($sformatf("target moved SDA %.1f ns after SCL fell, hold is %.0f ns",
                        since_ns(scl_fall_time), target_hold_min_ns));
      else if (scl_oe_i !== 1'b1 && since_ns(scl_fall_time) > target_valid_max_ns)
        error($sformatf("target moved SDA %.1f ns after SCL fell, limit %.0f ns",
                        since_ns(scl_fall_time), target_valid_max_ns));
    end
  end

  always @(posedge scl_oe_i) begin
    if (target_checked()) begin
      target_scl_pulls++;
      if (scl_line === 1'b1) error("target pulled SCL low while it was high");
    end
  end

  // Timing sets, standard values with the high time padded to the rate
  task automatic set_rate(input int unsigned khz);
    /*verilator no_inline_task*/
    real period_ns;
    rate_khz = khz;
    period_ns = 1.0e6 / real'(khz);
    case (khz)
      100: begin
        low_ns = 4700.0;
        setup_ns = 250.0;
        start_setup_ns = 4700.0;
        start_hold_ns = 4000.0;
        stop_setup_ns = 4000.0;
        bus_free_ns = 4700.0;
        valid_max_ns = 3450.0;
        rise_ns = 300.0;
      end
      400: begin
        low_ns = 1300.0;
        setup_ns = 100.0;
        start_setup_ns = 600.0;
        start_hold_ns = 600.0;
        stop_setup_ns = 600.0;
        bus_free_ns = 1300.0;
        valid_max_ns = 900.0;
        rise_ns = 150.0;
      end
      1000: begin
        low_ns = 500.0;
        setup_ns = 50.0;
        start_setup_ns = 260.0;
        start_hold_ns = 260.0;
        stop_setup_ns = 260.0;
        bus_free_ns = 500.0;
        valid_max_ns = 450.0;
        rise_ns = 60.0;
      end
      default: begin
        error($sformatf("no timing set for %0d kHz", khz));
        set_rate(1000);
        return;
      end
    endcase
    high_ns = period_ns - low_ns - rise_ns;
    hold_ns = low_ns / 4.0;
  endtask

  initial set_rate(1000);

  task automatic wait_ns(input real ns);
    /*verilator no_inline_task*/
    #(ns * Nanosecond);
  endtask

  // Release SCL and wait for it to rise, however long the target stretches
  bit stretch_expired = 1'b0;
  int unsigned stretch_generation = 0;

  task automatic stretch_timer(input int unsigned generation);
    /*verilator no_inline_task*/
    #(stretch_limit_ns * Nanosecond);
    if (generation == stretch_generation) stretch_expired = 1'b1;
  endtask

  task automatic release_scl(output bit stretched);
    /*verilator no_inline_task*/
    realtime released;
    real waited;
    released = $realtime;
    stretch_generation++;
    stretch_expired = 1'b0;
    controller_scl_low = 1'b0;
    fork
      stretch_timer(stretch_generation);
    join_none
    wait (scl_line === 1'b1 || stretch_expired);
    stretch_generation++;
    waited = since_ns(released);
    stretched = waited > rise_ns + 1.0;
    if (stretched) begin
      stretches++;
      if (waited - rise_ns > longest_stretch_ns) longest_stretch_ns = waited - rise_ns;
    end
    if (scl_line !== 1'b1) error($sformatf("SCL held low for more than %.0f ns", stretch_limit_ns));
  endtask

  // Spike of one line to the opposite level, for the target's filter
  task automatic spike_scl(input real width_ns);
    /*verilator no_inline_task*/
    scl_spike = 1'b1;
    wait_ns(width_ns);
    scl_spike = 1'b0;
  endtask

  task automatic spike_sda(input real width_ns);
    /*verilator no_inline_task*/
    sda_spike = 1'b1;
    wait_ns(width_ns);
    sda_spike = 1'b0;
  endtask

  // Bits, entered and left with SCL low and held by the controller
  bit bus_owned = 1'b0;
  realtime stop_time = 0;

  task automatic bus_write_bit(input bit value);
    /*verilator no_inline_task*/
    bit stretched;
    wait_ns(hold_ns);
    controller_sda_low = !value;
    wait_ns(low_ns - hold_ns);
    release_scl(stretched);
    if (value && sda_line !== 1'b1 && target_checked())
      error("SDA held low by the target while the controller sent a 1");
    wait_ns(high_ns);
    controller_scl_low = 1'b1;
  endtask

  task automatic bus_read_bit(output bit value);
    /*verilator no_inline_task*/
    bit stretched;
    realtime fall;
    wait_ns(hold_ns);
    fall = scl_fall_time;
    controller_sda_low = 1'b0;
    wait_ns(low_ns - hold_ns);
    release_scl(stretched);
    if (!stretched && sda_change_time > fall && target_checked() && reset_time < fall &&
        (sda_change_time - fall) / Nanosecond > valid_max_ns)
      error($sformatf("target data valid %.1f ns after SCL fell, limit %.0f ns",
                      (sda_change_time - fall) / Nanosecond, valid_max_ns));
    value = sda_line === 1'b1;
    wait_ns(high_ns);
    controller_scl_low = 1'b1;
  endtask

  // START, repeated START and STOP
  task automatic bus_start();
    /*verilator no_inline_task*/
    bit stretched;
    if (!bus_owned) begin
      if (since_ns(stop_time) < bus_free_ns) wait_ns(bus_free_ns - since_ns(stop_time));
      if (scl_line !== 1'b1 || sda_line !== 1'b1) error("bus not idle at START");
    end else begin
      wait_ns(hold_ns);
      controller_sda_low = 1'b0;
      wait_ns(low_ns - hold_ns);
      release_scl(stretched);
      if (sda_line !== 1'b1) error("SDA held low by the target before a repeated START");
      wait_ns(start_setup_ns);
    end
    condition_pending = 1'b1;
    controller_sda_low = 1'b1;
    wait_ns(start_hold_ns);
    condition_pending = 1'b0;
    controller_scl_low = 1'b1;
    bus_owned = 1'b1;
  endtask

  task automatic bus_stop();
    /*verilator no_inline_task*/
    bit stretched;
    wait_ns(hold_ns);
    controller_sda_low = 1'b1;
    wait_ns(low_ns - hold_ns);
    release_scl(stretched);
    wait_ns(stop_setup_ns);
    condition_pending = 1'b1;
    controller_sda_low = 1'b0;
    wait_ns(rise_ns + 1.0);
    condition_pending = 1'b0;
    if (sda_line !== 1'b1) error("SDA held low by the target at STOP");
    stop_time = $realtime;
    bus_owned = 1'b0;
  endtask

  // Bytes, most significant bit first
  task automatic bus_write_byte(input logic [7:0] data, output bit ack);
    /*verilator no_inline_task*/
    bit level;
    for (int i = 7; i >= 0; i--) bus_write_bit(data[i]);
    bus_read_bit(level);
    ack = !level;
  endtask

  task automatic bus_read_byte(output logic [7:0] data, input bit ack);
    /*verilator no_inline_task*/
    bit level;
    for (int i = 7; i >= 0; i--) begin
      bus_read_bit(level);
      data[i] = level;
    end
    bus_write_bit(!ack);
  endtask

  // Register transfers: 8-bit pointer, 16-bit registers, high byte first
  // A NACK ends the transfer with a STOP, and nack_byte is the index of the
  // refused byte (0 address, 1 pointer, then data bytes).
  task automatic bus_write_registers(input reg_addr_t pointer, input reg_data_t values[],
                                     output bit ack);
    /*verilator no_inline_task*/
    logic [7:0] bytes[$];
    bytes.push_back({target_address, 1'b0});
    bytes.push_back(pointer);
    foreach (values[i]) begin
      bytes.push_back(values[i][15:8]);
      bytes.push_back(values[i][7:0]);
    end
    transfers++;
    nack_byte = -1;
    bus_start();
    ack = 1'b1;
    foreach (bytes[i]) begin
      bus_write_byte(bytes[i], ack);
      if (!ack) begin
        nack_byte = i;
        break;
      end
    end
    bus_stop();
  endtask

  // Reads after an acknowledged read address, the last byte not acknowledged
  task automatic bus_read_data(input int count, output reg_data_t values[]);
    /*verilator no_inline_task*/
    logic [7:0] high_byte;
    logic [7:0] low_byte;
    values = new[count];
    for (int i = 0; i < count; i++) begin
      bus_read_byte(high_byte, 1'b1);
      bus_read_byte(low_byte, i < count - 1);
      values[i] = {high_byte, low_byte};
    end
  endtask

  task automatic bus_read_registers(input reg_addr_t pointer, input int count,
                                    output reg_data_t values[], output bit ack);
    /*verilator no_inline_task*/
    values = new[count];
    transfers++;
    nack_byte = -1;
    bus_start();
    bus_write_byte({target_address, 1'b0}, ack);
    if (!ack) nack_byte = 0;
    if (ack) begin
      bus_write_byte(pointer, ack);
      if (!ack) nack_byte = 1;
    end
    if (ack) begin
      bus_start();
      bus_write_byte({target_address, 1'b1}, ack);
      if (!ack) nack_byte = 2;
    end
    if (ack) bus_read_data(count, values);
    bus_stop();
  endtask

  // Read from wherever the target's pointer stands
  task automatic bus_read_current(input int count, output reg_data_t values[], output bit ack);
    /*verilator no_inline_task*/
    values = new[count];
    transfers++;
    nack_byte = -1;
    bus_start();
    bus_write_byte({target_address, 1'b1}, ack);
    if (!ack) nack_byte = 0;
    else bus_read_data(count, values);
    bus_stop();
  endtask

  // Operation server
  // The tasks below only post an operation to this one process and wait for it
  typedef enum {
    OP_START,
    OP_STOP,
    OP_WRITE_BIT,
    OP_READ_BIT,
    OP_WRITE_BYTE,
    OP_READ_BYTE,
    OP_READ_DATA,
    OP_WRITE_REGISTERS,
    OP_READ_REGISTERS,
    OP_READ_CURRENT
  } operation_e;

  operation_e operation;
  reg_addr_t operation_pointer;
  int operation_count;
  logic [7:0] operation_byte;
  bit operation_flag;
  reg_data_t operation_values[];
  bit operation_busy = 1'b0;
  bit operation_posted = 1'b0;
  bit operation_done = 1'b0;

  initial begin
    forever begin
      wait (operation_posted);
      operation_posted = 1'b0;
      case (operation)
        OP_START: bus_start();
        OP_STOP: bus_stop();
        OP_WRITE_BIT: bus_write_bit(operation_flag);
        OP_READ_BIT: bus_read_bit(operation_flag);
        OP_WRITE_BYTE: bus_write_byte(operation_byte, operation_flag);
        OP_READ_BYTE: bus_read_byte(operation_byte, operation_flag);
        OP_READ_DATA: bus_read_data(operation_count, operation_values);
        OP_WRITE_REGISTERS:
        bus_write_registers(operation_pointer, operation_values, operation_flag);
        OP_READ_REGISTERS:
        bus_read_registers(operation_pointer, operation_count, operation_values, operation_flag);
        OP_READ_CURRENT: bus_read_current(operation_count, operation_values, operation_flag);
        default: error("unknown bus operation");
      endcase
      operation_done = 1'b1;
    end
  end

  // Callers queue on operation_busy, so two processes never share the bus
  task automatic run_operation(input operation_e kind);
    /*verilator no_inline_task*/
    operation = kind;
    operation_done = 1'b0;
    operation_posted = 1'b1;
    wait (operation_done);
  endtask

  task automatic claim_bus();
    /*verilator no_inline_task*/
    wait (!operation_busy);
    operation_busy = 1'b1;
  endtask

  // Public bus tasks
  task automatic start_condition();
    /*verilator no_inline_task*/
    claim_bus();
    run_operation(OP_START);
    operation_busy = 1'b0;
  endtask

  task automatic stop_condition();
    /*verilator no_inline_task*/
    claim_bus();
    run_operation(OP_STOP);
    operation_busy = 1'b0;
  endtask

  task automatic write_bit(input bit value);
    /*verilator no_inline_task*/
    claim_bus();
    operation_flag = value;
    run_operation(OP_WRITE_BIT);
    operation_busy = 1'b0;
  endtask

  task automatic read_bit(output bit value);
    /*verilator no_inline_task*/
    claim_bus();
    run_operation(OP_READ_BIT);
    value = operation_flag;
    operation_busy = 1'b0;
  endtask

  task automatic write_byte(input logic [7:0] data, output bit ack);
    /*verilator no_inline_task*/
    claim_bus();
    operation_byte = data;
    run_operation(OP_WRITE_BYTE);
    ack = operation_flag;
    operation_busy = 1'b0;
  endtask

  task automatic read_byte(output logic [7:0] data, input bit ack);
    /*verilator no_inline_task*/
    claim_bus();
    operation_flag = ack;
    run_operation(OP_READ_BYTE);
    data = operation_byte;
    operation_busy = 1'b0;
  endtask

  task automatic read_data(input int count, output reg_data_t values[]);
    /*verilator no_inline_task*/
    claim_bus();
    operation_count = count;
    run_operation(OP_READ_DATA);
    values = operation_values;
    operation_busy = 1'b0;
  endtask

  task automatic write_registers(input reg_addr_t pointer, input reg_data_t values[],
                                 output bit ack);
    /*verilator no_inline_task*/
    claim_bus();
    operation_pointer = pointer;
    operation_values = values;
    run_operation(OP_WRITE_REGISTERS);
    ack = operation_flag;
    operation_busy = 1'b0;
  endtask

  task automatic read_registers(input reg_addr_t pointer, input int count,
                                output reg_data_t values[], output bit ack);
    /*verilator no_inline_task*/
    claim_bus();
    operation_pointer = pointer;
    operation_count = count;
    run_operation(OP_READ_REGISTERS);
    values = operation_values;
    ack = operation_flag;
    operation_busy = 1'b0;
  endtask

  task automatic read_current(input int count, output reg_data_t values[], output bit ack);
    /*verilator no_inline_task*/
    claim_bus();
    operation_count = count;
    run_operation(OP_READ_CURRENT);
    values = operation_values;
    ack = operation_flag;
    operation_busy = 1'b0;
  endtask

  task automatic write_register(input reg_addr_t pointer, input reg_data_t value, output bit ack);
    /*verilator no_inline_task*/
    reg_data_t values[];
    values = new[1];
    values[0] = value;
    write_registers(pointer, values, ack);
  endtask

  task automatic read_register(input reg_addr_t pointer, output reg_data_t value, output bit ack);
    /*verilator no_inline_task*/
    reg_data_t values[];
    read_registers(pointer, 1, values, ack);
    value = values[0];
  endtask

endmodule
