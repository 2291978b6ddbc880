// I2C target for register access. Both lines are filtered, bits are taken on
// the filtered SCL rise, and an SDA edge while SCL is high becomes START or
// STOP only if SCL is still high 48 clocks later. Every SDA change is made 48
// clocks after a filtered SCL fall. Before the ninth bit of a write and before
// the first bit of a read, SCL is held low until the register file answers
// and for 480 clocks after SDA has taken the answer.
module bvr_i2c_target
  import bvr_pkg::*;
(
    input  logic      clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertions also read the reset, in disable iff
    input  logic      rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic      scl_i,
    input  logic      sda_i,
    output logic      scl_oe_o,
    output logic      sda_oe_o,
    input  i2c_addr_t addr_i,
    output logic      req_valid_o,
    output reg_req_t  req_o,
    input  logic      rsp_valid_i,
    input  reg_rsp_t  rsp_i
);

  `include "bvr_assert.svh"

  localparam int unsigned QualifyClocks = 48;
  localparam int unsigned DriveClocks = 48;
  localparam int unsigned ReleaseClocks = 480;
  localparam int unsigned ByteBits = 8;

  localparam int unsigned QualifyW = $clog2(QualifyClocks);
  localparam int unsigned TimerW = $clog2(ReleaseClocks + 1);
  localparam int unsigned BitCountW = $clog2(ByteBits + 1);

  typedef logic [QualifyW-1:0] window_t;
  typedef logic [TimerW-1:0] timer_t;
  typedef logic [BitCountW-1:0] bit_count_t;
  typedef logic [ByteBits-1:0] byte_t;
  typedef logic [$clog2(RegDataW)-1:0] data_index_t;

  localparam window_t WindowLast = window_t'(QualifyClocks - 1);
  localparam timer_t DriveReady = timer_t'(DriveClocks - 1);
  localparam timer_t ReleaseDone = timer_t'(ReleaseClocks);
  localparam timer_t TimerMax = '1;
  localparam bit_count_t LastDataBit = bit_count_t'(ByteBits);
  localparam i2c_addr_t GeneralCall = '0;

  logic scl_level;
  logic scl_rise;
  logic scl_fall;
  logic sda_level;
  logic sda_rise;
  logic sda_fall;

  logic window_q, window_d;
  logic window_start_q, window_start_d;
  window_t window_count_q, window_count_d;
  logic start_seen;
  logic stop_seen;

  i2c_state_e state_q, state_d;
  bit_count_t bits_q, bits_d;
  byte_t shift_q, shift_d;
  byte_t msb_q, msb_d;
  reg_addr_t pointer_q, pointer_d;
  reg_data_t read_data_q, read_data_d;
  logic address_match;
  data_index_t send_index;

  logic outstanding_q, outstanding_d;
  logic req_valid_q, req_valid_d;
  reg_req_t req_q, req_d;

  timer_t timer_q, timer_d;
  logic drive_pending_q, drive_pending_d;
  logic drive_value_q, drive_value_d;
  logic drive_on_rsp_q, drive_on_rsp_d;
  logic drive_now;
  logic drive_value;
  logic rsp_drive_value;
  logic releasing_q, releasing_d;
  logic scl_oe_q, scl_oe_d;
  logic sda_oe_q, sda_oe_d;

  // Line filters
  bvr_i2c_filter u_scl_filter (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .line_i (scl_i),
      .level_o(scl_level),
      .rise_o (scl_rise),
      .fall_o (scl_fall)
  );

  bvr_i2c_filter u_sda_filter (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .line_i (sda_i),
      .level_o(sda_level),
      .rise_o (sda_rise),
      .fall_o (sda_fall)
  );

  // START and STOP qualification
  always_comb begin
    window_d       = window_q;
    window_start_d = window_start_q;
    window_count_d = window_count_q;
    start_seen     = 1'b0;
    stop_seen      = 1'b0;
    if ((sda_rise || sda_fall) && scl_level) begin
      window_d       = 1'b1;
      window_start_d = sda_fall;
      window_count_d = '0;
    end else if (window_q) begin
      if (!scl_level) begin
        window_d = 1'b0;
      end else if (window_count_q == WindowLast) begin
        window_d   = 1'b0;
        start_seen = window_start_q;
        stop_seen  = !window_start_q;
      end else begin
        window_count_d = window_count_q + window_t'(1);
      end
    end
  end

  assign address_match = shift_q[ByteBits-1:1] == addr_i && addr_i != GeneralCall;

  // Bit of the read data for the bit that follows the current fall
  always_comb begin
    send_index = data_index_t'(ByteBits - 1) - data_index_t'(bits_q);
    if (state_q == I2C_READ_MSB) begin
      send_index = send_index + data_index_t'(ByteBits);
    end
  end

  // Byte engine
  always_comb begin
    state_d         = state_q;
    bits_d          = bits_q;
    shift_d         = shift_q;
    msb_d           = msb_q;
    pointer_d       = pointer_q;
    read_data_d     = read_data_q;
    outstanding_d   = outstanding_q;
    req_valid_d     = 1'b0;
    req_d           = req_q;
    drive_pending_d = drive_pending_q;
    drive_value_d   = drive_value_q;
    drive_on_rsp_d  = drive_on_rsp_q;
    scl_oe_d        = scl_oe_q;
    releasing_d     = releasing_q;
    sda_oe_d        = sda_oe_q;

    if (timer_q != TimerMax) begin
      timer_d = timer_q + timer_t'(1);
    end else begin
      timer_d = timer_q;
    end

    // Register file response
    if (rsp_valid_i && outstanding_q) begin
      outstanding_d = 1'b0;
      if (!req_q.write) begin
        read_data_d = rsp_i.rdata;
        pointer_d   = pointer_q + reg_addr_t'(1);
      end else if (!rsp_i.error) begin
        pointer_d = pointer_q + reg_addr_t'(1);
      end else if (state_q == I2C_WRITE_LSB) begin
        state_d = I2C_IDLE;
      end
    end

    // SDA change, 48 clocks after the fall or when the answer comes
    rsp_drive_value = req_q.write ? !rsp_i.error : !rsp_i.rdata[RegDataW-1];
    drive_value = drive_on_rsp_q ? rsp_drive_value : drive_value_q;
    drive_now = drive_pending_q && !scl_level && timer_q >= DriveReady &&
        (!drive_on_rsp_q || rsp_valid_i);
    if (drive_on_rsp_q && rsp_valid_i && !drive_now) begin
      drive_value_d  = rsp_drive_value;
      drive_on_rsp_d = 1'b0;
    end
    if (drive_now) begin
      sda_oe_d        = drive_value;
      drive_pending_d = 1'b0;
      drive_on_rsp_d  = 1'b0;
      if (scl_oe_q) begin
        releasing_d = 1'b1;
        timer_d     = timer_t'(1);
      end
    end

    // SCL release after the set-up time
    if (releasing_q && timer_q == ReleaseDone) begin
      releasing_d = 1'b0;
      scl_oe_d    = 1'b0;
    end

    // Bit sampling on the rise
    if (scl_rise && state_q != I2C_IDLE) begin
      // A late drive would change SDA with SCL high, so it is dropped
      drive_pending_d = 1'b0;
      if (bits_q != LastDataBit) begin
        shift_d = {shift_q[ByteBits-2:0], sda_level};
        bits_d  = bits_q + bit_count_t'(1);
      end else begin
        bits_d = '0;
        unique case (state_q)
          I2C_ADDRESS:   state_d = shift_q[0] ? I2C_READ_MSB : I2C_POINTER;
          I2C_POINTER:   state_d = I2C_WRITE_MSB;
          I2C_WRITE_MSB: state_d = I2C_WRITE_LSB;
          I2C_WRITE_LSB: state_d = I2C_WRITE_MSB;
          I2C_READ_MSB:  state_d = sda_level ? I2C_IDLE : I2C_READ_LSB;
          I2C_READ_LSB:  state_d = sda_level ? I2C_IDLE : I2C_READ_MSB;
          default:       state_d = I2C_IDLE;
        endcase
      end
    end

    // Next bit on the fall
    if (scl_fall && state_q != I2C_IDLE) begin
      drive_pending_d = 1'b1;
      drive_value_d   = 1'b0;
      drive_on_rsp_d  = 1'b0;
      timer_d         = timer_t'(1);
      if (bits_q == LastDataBit) begin
        unique case (state_q)
          I2C_ADDRESS: begin
            if (address_match) begin
              drive_value_d = 1'b1;
            end else begin
              state_d         = I2C_IDLE;
              drive_pending_d = 1'b0;
            end
          end
          I2C_POINTER: begin
            pointer_d     = shift_q;
            drive_value_d = 1'b1;
          end
          I2C_WRITE_MSB: begin
            msb_d         = shift_q;
            drive_value_d = 1'b1;
          end
          I2C_WRITE_LSB: begin
            scl_oe_d       = 1'b1;
            drive_on_rsp_d = 1'b1;
            req_valid_d    = 1'b1;
            outstanding_d  = 1'b1;
            req_d          = '{write: 1'b1, addr: pointer_q, wdata: {msb_q, shift_q}};
          end
          default: ;
        endcase
      end else if (state_q == I2C_READ_MSB && bits_q == '0) begin
        scl_oe_d       = 1'b1;
        drive_on_rsp_d = 1'b1;
        req_valid_d    = 1'b1;
        outstanding_d  = 1'b1;
        req_d          = '{write: 1'b0, addr: pointer_q, wdata: '0};
      end else if (state_q == I2C_READ_MSB || state_q == I2C_READ_LSB) begin
        drive_value_d = !read_data_q[send_index];
      end
    end

    // START and STOP end any transfer and free both lines
    if (start_seen || stop_seen) begin
      state_d         = start_seen ? I2C_ADDRESS : I2C_IDLE;
      bits_d          = '0;
      drive_pending_d = 1'b0;
      drive_on_rsp_d  = 1'b0;
      releasing_d     = 1'b0;
      scl_oe_d        = 1'b0;
      sda_oe_d        = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_q        <= 1'b0;
      window_start_q  <= 1'b0;
      window_count_q  <= '0;
      state_q         <= I2C_IDLE;
      bits_q          <= '0;
      shift_q         <= '0;
      msb_q           <= '0;
      pointer_q       <= '0;
      read_data_q     <= '0;
      outstanding_q   <= 1'b0;
      req_valid_q     <= 1'b0;
      req_q           <= '0;
      timer_q         <= '0;
      drive_pending_q <= 1'b0;
      drive_value_q   <= 1'b0;
      drive_on_rsp_q  <= 1'b0;
      releasing_q     <= 1'b0;
      scl_oe_q        <= 1'b0;
      sda_oe_q        <= 1'b0;
    end else begin
      window_q        <= window_d;
      window_start_q  <= window_start_d;
      window_count_q  <= window_count_d;
      state_q         <= state_d;
      bits_q          <= bits_d;
      shift_q         <= shift_d;
      msb_q           <= msb_d;
      pointer_q       <= pointer_d;
      read_data_q     <= read_data_d;
      outstanding_q   <= outstanding_d;
      req_valid_q     <= req_valid_d;
      req_q           <= req_d;
      timer_q         <= timer_d;
      drive_pending_q <= drive_pending_d;
      drive_value_q   <= drive_value_d;
      drive_on_rsp_q  <= drive_on_rsp_d;
      releasing_q     <= releasing_d;
      scl_oe_q        <= scl_oe_d;
      sda_oe_q        <= sda_oe_d;
    end
  end

  assign scl_oe_o    = scl_oe_q;
  assign sda_oe_o    = sda_oe_q;
  assign req_valid_o = req_valid_q;
  assign req_o       = req_q;

  // Checks
  `BVR_ASSERT_INIT(a_timer_fits, ReleaseClocks < (1 << TimerW) - 1)
  `BVR_ASSERT_INIT(a_drive_before_release, DriveClocks < ReleaseClocks)
  `BVR_ASSERT(a_one_outstanding, req_valid_d |-> !outstanding_q)
  `BVR_ASSERT(a_response_expected, rsp_valid_i |-> outstanding_q)
  `BVR_ASSERT(a_request_strobe, req_valid_o |=> !req_valid_o)
  `BVR_ASSERT(a_stretch_while_outstanding, outstanding_q |-> scl_oe_q)
  `BVR_ASSERT(a_sda_changes_scl_low, sda_oe_d != sda_oe_q |-> !scl_level)
  `BVR_ASSERT(a_no_condition_while_stretching, scl_oe_q |-> !(start_seen || stop_seen))
  `BVR_ASSERT_KNOWN(a_lines_known, {scl_oe_o, sda_oe_o, req_valid_o})
  `BVR_ASSERT_KNOWN(a_request_known, req_o, clk_i, rst_ni && req_valid_o)
  `BVR_COVER(c_write_refused, rsp_valid_i && req_q.write && rsp_i.error)
  `BVR_COVER(c_start_in_window, start_seen && state_q != I2C_IDLE)

endmodule
