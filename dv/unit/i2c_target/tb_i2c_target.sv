// Unit testbench of bvr_i2c_target, with a register stand-in behind its request port
// Left out of line coverage, which is reported for the RTL only
// verilator coverage_off
module tb_i2c_target;

  import bvr_pkg::*;

  localparam bit StopAtFirstFailure = 1'b0;
  localparam int HalfPeriodPs = 1302;
  localparam i2c_addr_t TargetAddress = 7'h40;

  // Edge counts from the first clock edge that sees SCL low
  localparam int StretchEdge = 23;
  localparam int DataEdge = 70;
  localparam int ReleaseClocks = 480;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic scl;
  logic sda;
  logic scl_oe;
  logic sda_oe;
  logic req_valid;
  reg_req_t req;
  logic rsp_valid = 1'b0;
  reg_rsp_t rsp = '0;
  logic rsp_answer = 1'b0;

  always #(HalfPeriodPs) clk = ~clk;

  bvr_i2c_target dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .scl_i      (scl),
      .sda_i      (sda),
      .scl_oe_o   (scl_oe),
      .sda_oe_o   (sda_oe),
      .addr_i     (TargetAddress),
      .req_valid_o(req_valid),
      .req_o      (req),
      .rsp_valid_i(rsp_valid),
      .rsp_i      (rsp)
  );

  bvr_tb_i2c_ctrl u_i2c (
      .rst_ni  (rst_n),
      .scl_oe_i(scl_oe),
      .sda_oe_i(sda_oe),
      .scl_o   (scl),
      .sda_o   (sda)
  );

  `include "bvr_tb_report.svh"

  longint unsigned edge_count = 0;
  int pointer_model = 0;

  // Register stand-in
  // It answers each request after a random delay, refuses writes to the
  // addresses marked in refused, and sets error on reads at random, which the
  // target must ignore. Every request is checked against the queue of requests
  // that the transfers sent so far call for.
  reg_data_t memory[256];
  bit refused[256];
  int unsigned delay_min = 0;
  int unsigned delay_max = 3;
  bit spurious_responses = 1'b0;
  bit record_only = 1'b0;

  reg_req_t expected_requests[$];
  reg_req_t recorded_requests[$];
  longint unsigned recorded_edges[$];
  int unsigned requests_seen = 0;

  bit pending = 1'b0;
  reg_req_t pending_request;
  longint unsigned pending_due = 0;
  reg_req_t last_request;
  bit request_seen_since_reset = 1'b0;

  function automatic string request_text(input reg_req_t r);
    if (r.write) return $sformatf("write 0x%04h to 0x%02h", r.wdata, r.addr);
    return $sformatf("read of 0x%02h", r.addr);
  endfunction

  task automatic take_request();
    reg_req_t wanted;
    requests_seen++;
    if (pending) fail($sformatf("%s before the answer to the last request", request_text(req)));
    if (!req.write && req.wdata != '0) fail($sformatf("wdata 0x%04h on a read", req.wdata));
    if (record_only) begin
      recorded_requests.push_back(req);
      recorded_edges.push_back(edge_count);
    end else if (expected_requests.size() == 0) begin
      fail($sformatf("unexpected %s", request_text(req)));
    end else begin
      wanted = expected_requests.pop_front();
      if (req.write != wanted.write || req.addr != wanted.addr ||
          (req.write && req.wdata != wanted.wdata))
        fail($sformatf("request %s, expected %s", request_text(req), request_text(wanted)));
    end
    pending = 1'b1;
    pending_request = req;
    pending_due = clocks_run + delay_min + random_below(delay_max - delay_min + 1);
  endtask

  // Stray strobes land at random, and near edge 23 of every SCL low phase
  // so that some fall in the clock of the request strobe itself
  int unsigned low_clocks = 0;
  int unsigned strays = 0;
  int unsigned strays_with_request = 0;
  int unsigned strays_after_answer = 0;

  always @(posedge clk) begin
    if (u_i2c.scl_line === 1'b1) low_clocks = 0;
    else low_clocks++;
  end

  function automatic bit stray_now();
    if (!spurious_responses) return 1'b0;
    if (low_clocks >= StretchEdge - 1 && low_clocks <= StretchEdge) return random_below(2) == 0;
    return random_below(64) == 0;
  endfunction

  always @(negedge clk) begin
    if (rst_n === 1'b1 && rsp_valid === 1'b1 && rsp_answer !== 1'b1) begin
      strays++;
      if (req_valid === 1'b1) strays_with_request++;
      if (scl_oe === 1'b1 && req_valid !== 1'b1) strays_after_answer++;
    end
  end

  always @(posedge clk) begin
    rsp_valid  <= 1'b0;
    rsp_answer <= 1'b0;
    if (rst_n !== 1'b1) begin
      pending = 1'b0;
      request_seen_since_reset = 1'b0;
    end else begin
      if (req_valid === 1'b1) begin
        take_request();
        request_seen_since_reset = 1'b1;
      end else if (request_seen_since_reset && req !== last_request) begin
        fail("req_o changed without a strobe");
      end
      last_request = req;

      if (pending && clocks_run >= pending_due) begin
        rsp_valid  <= 1'b1;
        rsp_answer <= 1'b1;
        if (pending_request.write) begin
          rsp.error <= refused[pending_request.addr];
          rsp.rdata <= reg_data_t'(next_random());
          if (!refused[pending_request.addr]) memory[pending_request.addr] = pending_request.wdata;
        end else begin
          rsp.error <= next_random() % 2 == 0;
          rsp.rdata <= memory[pending_request.addr];
        end
        pending = 1'b0;
      end else if (!pending && stray_now()) begin
        rsp_valid <= 1'b1;
        rsp <= reg_rsp_t'(next_random());
      end
    end
  end

  // Edge timing of the target's outputs
  // Edges are counted from the first clock edge that sees the clean SCL line
  // low. A flop that changes on edge n shows at the falling clock edge after it.
  bit timing_watch = 1'b1;
  longint unsigned fall_edge = 0;
  bit fall_seen = 1'b0;
  logic scl_sampled = 1'b1;
  int response_edge = -1;
  bit answer_edges_seen[128];
  logic scl_oe_q = 1'b0;
  logic sda_oe_q = 1'b0;
  int unsigned stretch_points = 0;
  int unsigned timing_errors = 0;

  function automatic void timing_error(input string what);
    timing_errors++;
    if (timing_errors <= 10) fail(what);
  endfunction

  function automatic int answer_by(input int response);
    return response + 1 > DataEdge ? response + 1 : DataEdge;
  endfunction

  // A fall in the same time step as a clock edge may be taken by that edge or
  // the next, so either count is accepted then.
  realtime edge_time = 0;
  int fall_slack = 0;

  always @(posedge clk) begin
    edge_count++;
    if (rst_n !== 1'b1) begin
      fall_seen = 1'b0;
      scl_sampled = 1'b1;
    end else begin
      if (scl_sampled === 1'b1 && u_i2c.scl_line === 1'b0) begin
        fall_edge  = edge_count;
        fall_slack = u_i2c.scl_fall_time == $realtime ? 1 : 0;
        if (u_i2c.scl_fall_time == edge_time) begin
          fall_edge  = edge_count - 1;
          fall_slack = 1;
        end
        fall_seen = 1'b1;
        response_edge = -1;
      end
      scl_sampled = u_i2c.scl_line;
      // Only the answer to the pending request times the release, a stray
      // strobe is ignored by the target
      if (rsp_answer === 1'b1 && fall_seen) begin
        response_edge = int'(edge_count - 1 - fall_edge);
        if (response_edge >= 0 && response_edge < 128) answer_edges_seen[response_edge] = 1'b1;
      end
    end
    edge_time = $realtime;
  end

  function automatic bit at_edge(input int n, input int expected);
    return n == expected || (fall_slack == 1 && n == expected + 1);
  endfunction

  always @(negedge clk) begin
    int n;
    if (rst_n === 1'b1 && timing_watch && fall_seen) begin
      n = int'(edge_count - fall_edge);
      if (scl_oe === 1'b1 && scl_oe_q !== 1'b1) begin
        stretch_points++;
        if (!at_edge(n, StretchEdge))
          timing_error($sformatf("SCL stretch began on edge %0d, not %0d", n, StretchEdge));
        if (req_valid !== 1'b1) timing_error("SCL stretch began without a request");
      end
      if (req_valid === 1'b1 && !(scl_oe === 1'b1 && scl_oe_q !== 1'b1))
        timing_error($sformatf("request on edge %0d without a new SCL stretch", n));
      if (sda_oe !== sda_oe_q) begin
        if (scl_oe_q === 1'b1) begin
          if (response_edge < 0) timing_error("SDA moved in a stretch before the answer");
          else if (!at_edge(n, answer_by(response_edge)))
            timing_error($sformatf("SDA moved on edge %0d of a stretch answered on edge %0d", n,
                                   response_edge));
        end else if (!at_edge(n, DataEdge)) begin
          timing_error($sformatf("SDA moved on edge %0d, not %0d", n, DataEdge));
        end
      end
      if (scl_oe !== 1'b1 && scl_oe_q === 1'b1) begin
        if (response_edge < 0) timing_error("SCL released before the answer");
        else if (!at_edge(n, answer_by(response_edge) + ReleaseClocks))
          timing_error($sformatf("SCL released on edge %0d, expected %0d", n,
                                 answer_by(response_edge) + ReleaseClocks));
      end
    end
    scl_oe_q = scl_oe;
    sda_oe_q = sda_oe;
  end

  // Stop early once failures pile up, because a target that holds SCL makes
  // every bit wait for the controller's stretch limit
  always @(posedge clk) begin
    if (failures >= 20 || u_i2c.error_count >= 20) begin
      check(u_i2c.error_count == 0, $sformatf("I2C controller: %0d errors, first: %s",
                                             u_i2c.error_count, u_i2c.first_error));
      finish_test();
    end
  end

  // Outputs at rest in reset
  // The first edge is skipped because reset is already low at time zero, so
  // the asynchronous reset sees no falling edge until the clock runs.
  always @(posedge clk) begin
    if (clocks_run > 1 && rst_n === 1'b0 &&
        (scl_oe !== 1'b0 || sda_oe !== 1'b0 || req_valid !== 1'b0))
      fail("target output active in reset");
  end

  // Reset, with the stand-in keeping its memory
  task automatic reset_target(input int clocks);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (clocks) @(negedge clk);
    rst_n = 1'b1;
    pointer_model = 0;
  endtask

  // Transfers with their expected requests and the pointer they leave

  function automatic void expect_request(input bit write, input int addr, input reg_data_t data);
    reg_req_t r;
    r.write = write;
    r.addr  = reg_addr_t'(addr);
    r.wdata = write ? data : '0;
    expected_requests.push_back(r);
  endfunction

  task automatic settle(input string what);
    repeat (8) @(posedge clk);
    while (pending) @(posedge clk);
    if (expected_requests.size() != 0) begin
      fail($sformatf("%s: %0d expected requests never came, first %s", what,
                     expected_requests.size(), request_text(expected_requests[0])));
      expected_requests.delete();
    end
  endtask

  function automatic reg_addr_t wrap(input int addr);
    return reg_addr_t'(addr);
  endfunction

  task automatic do_write_transfer(input int pointer, input reg_data_t values[]);
    bit ack;
    int refused_at;
    reg_data_t previous[];

    refused_at = -1;
    previous = new[values.size()];
    foreach (values[i]) previous[i] = memory[wrap(pointer+i)];
    foreach (values[i]) begin
      expect_request(1'b1, pointer + i, values[i]);
      if (refused[wrap(pointer+i)]) begin
        refused_at = i;
        break;
      end
    end

    u_i2c.write_registers(wrap(pointer), values, ack);
    settle($sformatf("write of %0d registers at 0x%02h", values.size(), pointer));

    if (refused_at < 0) begin
      check(ack, $sformatf("write at 0x%02h refused at byte %0d", pointer, u_i2c.nack_byte));
      pointer_model = (pointer + values.size()) % 256;
    end else begin
      check(!ack && u_i2c.nack_byte == 3 + 2 * refused_at, $sformatf(
            "refused write at 0x%02h: NACK at byte %0d, expected %0d", pointer + refused_at,
            u_i2c.nack_byte, 3 + 2 * refused_at));
      pointer_model = (pointer + refused_at) % 256;
    end
    foreach (values[i]) begin
      if (refused_at < 0 || i < refused_at)
        check(memory[wrap(pointer+i)] == values[i], $sformatf(
              "register 0x%02h holds 0x%04h after writing 0x%04h", wrap(pointer + i),
              memory[wrap(pointer+i)], values[i]));
      else
        check(memory[wrap(pointer+i)] == previous[i], $sformatf(
              "register 0x%02h changed by a refused write", wrap(pointer + i)));
    end
  endtask

  task automatic check_read(input int first, input reg_data_t values[], input bit ack,
                            input string what);
    check(ack, $sformatf("%s: NACK at byte %0d", what, u_i2c.nack_byte));
    foreach (values[i])
      check(values[i] == memory[wrap(first+i)], $sformatf(
            "%s: register 0x%02h read 0x%04h, holds 0x%04h", what, wrap(first + i), values[i],
            memory[wrap(first+i)]));
  endtask

  task automatic do_read_transfer(input int pointer, input int count);
    bit ack;
    reg_data_t values[];
    for (int i = 0; i < count; i++) expect_request(1'b0, pointer + i, '0);
    u_i2c.read_registers(wrap(pointer), count, values, ack);
    settle($sformatf("read of %0d registers at 0x%02h", count, pointer));
    check_read(pointer, values, ack, "read");
    pointer_model = (pointer + count) % 256;
  endtask

  task automatic do_read_here(input int count);
    bit ack;
    reg_data_t values[];
    int first;
    first = pointer_model;
    for (int i = 0; i < count; i++) expect_request(1'b0, first + i, '0);
    u_i2c.read_current(count, values, ack);
    settle($sformatf("read of %0d registers at the pointer 0x%02h", count, first));
    check_read(first, values, ack, "read at the pointer");
    pointer_model = (first + count) % 256;
  endtask

  task automatic do_set_pointer(input int pointer);
    bit ack;
    reg_data_t none[];
    none = new[0];
    u_i2c.write_registers(wrap(pointer), none, ack);
    settle("pointer write");
    check(ack, "pointer write not acknowledged");
    pointer_model = pointer;
  endtask

  function automatic void random_values(ref reg_data_t values[], input int count);
    values = new[count];
    foreach (values[i]) values[i] = reg_data_t'(next_random());
  endfunction

  // Check that a write and a read still work
  task automatic do_access_works(input string what);
    reg_data_t values[];
    int pointer;
    int errors;
    errors = failures;
    pointer = 8 + random_below(200);
    random_values(values, 2);
    do_write_transfer(pointer, values);
    do_read_transfer(pointer, 2);
    check(failures == errors, $sformatf("access failed after %s", what));
  endtask

  // Transfer server
  // The tests post their transfers to this one process, and the controller
  // posts its bus operations to its own. Verilator inlines a task at every
  // call site, so calling these from the tests directly multiplied the
  // model's size by the number of call sites.
  typedef enum {
    TRANSFER_WRITE,
    TRANSFER_READ,
    TRANSFER_READ_HERE,
    TRANSFER_SET_POINTER,
    TRANSFER_ACCESS_WORKS
  } transfer_e;

  transfer_e transfer_kind;
  int transfer_pointer;
  int transfer_count;
  reg_data_t transfer_values[];
  string transfer_what;
  bit transfer_busy = 1'b0;
  bit transfer_posted = 1'b0;
  bit transfer_done = 1'b0;

  initial begin
    forever begin
      wait (transfer_posted);
      transfer_posted = 1'b0;
      case (transfer_kind)
        TRANSFER_WRITE: do_write_transfer(transfer_pointer, transfer_values);
        TRANSFER_READ: do_read_transfer(transfer_pointer, transfer_count);
        TRANSFER_READ_HERE: do_read_here(transfer_count);
        TRANSFER_SET_POINTER: do_set_pointer(transfer_pointer);
        TRANSFER_ACCESS_WORKS: do_access_works(transfer_what);
        default: fail("unknown transfer");
      endcase
      transfer_done = 1'b1;
    end
  end

  task automatic run_transfer(input transfer_e kind);
    transfer_kind = kind;
    transfer_done = 1'b0;
    transfer_posted = 1'b1;
    wait (transfer_done);
    transfer_busy = 1'b0;
  endtask

  task automatic claim_transfer();
    wait (!transfer_busy);
    transfer_busy = 1'b1;
  endtask

  task automatic write_transfer(input int pointer, input reg_data_t values[]);
    claim_transfer();
    transfer_pointer = pointer;
    transfer_values  = values;
    run_transfer(TRANSFER_WRITE);
  endtask

  task automatic read_transfer(input int pointer, input int count);
    claim_transfer();
    transfer_pointer = pointer;
    transfer_count   = count;
    run_transfer(TRANSFER_READ);
  endtask

  task automatic read_here(input int count);
    claim_transfer();
    transfer_count = count;
    run_transfer(TRANSFER_READ_HERE);
  endtask

  task automatic set_pointer(input int pointer);
    claim_transfer();
    transfer_pointer = pointer;
    run_transfer(TRANSFER_SET_POINTER);
  endtask

  task automatic access_works(input string what);
    claim_transfer();
    transfer_what = what;
    run_transfer(TRANSFER_ACCESS_WORKS);
  endtask

  // Tests

  task automatic test_address();
    bit ack;
    int unsigned sda_pulls;
    int unsigned scl_pulls;
    i2c_addr_t wrong[$];
    reg_data_t values[];

    for (int b = 0; b < I2cAddrW; b++) wrong.push_back(TargetAddress ^ (7'd1 << b));
    wrong.push_back(7'h00);
    wrong.push_back(7'h7f);

    access_works("start");
    foreach (wrong[i]) begin
      u_i2c.target_address = wrong[i];
      sda_pulls = u_i2c.target_sda_pulls;
      scl_pulls = u_i2c.target_scl_pulls;
      random_values(values, 2);
      u_i2c.write_registers(8'h10, values, ack);
      check(!ack && u_i2c.nack_byte == 0, $sformatf("address 0x%02h acknowledged for a write",
                                                     wrong[i]));
      u_i2c.read_registers(8'h10, 1, values, ack);
      check(!ack && u_i2c.nack_byte == 0, $sformatf("address 0x%02h acknowledged for a read",
                                                     wrong[i]));
      u_i2c.read_current(1, values, ack);
      check(!ack && u_i2c.nack_byte == 0, $sformatf("address 0x%02h acknowledged for a read",
                                                     wrong[i]));
      settle("wrong address");
      check(u_i2c.target_sda_pulls == sda_pulls && u_i2c.target_scl_pulls == scl_pulls,
            $sformatf("target pulled a line on a transfer to 0x%02h", wrong[i]));
    end
    u_i2c.target_address = TargetAddress;
    check(requests_seen == 4, $sformatf("%0d requests, expected the 4 of the good accesses",
                                        requests_seen));
    read_here(1);
  endtask

  task automatic test_write_single();
    reg_data_t values[];
    for (int n = 0; n < 6; n++) begin
      random_values(values, 1);
      write_transfer(random_below(256), values);
      read_here(1);
      read_transfer(pointer_model - 2, 1);
    end
    values = new[1];
    values[0] = 16'h0000;
    write_transfer(8'h00, values);
    values[0] = 16'hffff;
    write_transfer(8'hff, values);
    read_transfer(8'hff, 2);
  endtask

  task automatic test_write_burst();
    reg_data_t values[];
    for (int n = 0; n < 4; n++) begin
      random_values(values, 2 + random_below(7));
      write_transfer(random_below(240), values);
      read_transfer(pointer_model - values.size(), values.size());
    end

    // Across the pointer wrap
    random_values(values, 5);
    write_transfer(8'hfd, values);
    check(pointer_model == 2, "pointer did not wrap past 0xff");
    read_transfer(8'hfd, 5);
  endtask

  task automatic test_read_single();
    for (int n = 0; n < 8; n++) read_transfer(random_below(256), 1);
    set_pointer(8'h33);
    read_here(1);
    read_here(1);
    check(pointer_model == 8'h35, "pointer model off");
  endtask

  task automatic test_read_burst();
    for (int n = 0; n < 4; n++) read_transfer(random_below(256), 2 + random_below(7));
    read_transfer(8'hfe, 4);
    read_here(3);
  endtask

  // Repeated START with every direction change
  task automatic test_repeated_start();
    bit ack;
    logic [7:0] high_byte;
    logic [7:0] low_byte;
    reg_data_t value;
    int first;

    // Read, then write
    first = pointer_model;
    value = reg_data_t'(next_random());
    expect_request(1'b0, first, '0);
    expect_request(1'b1, 8'h21, value);
    u_i2c.start_condition();
    u_i2c.write_byte({TargetAddress, 1'b1}, ack);
    check(ack, "read address not acknowledged");
    u_i2c.read_byte(high_byte, 1'b1);
    u_i2c.read_byte(low_byte, 1'b0);
    check({high_byte, low_byte} == memory[wrap(first)], "read before the repeated START wrong");
    u_i2c.start_condition();
    u_i2c.write_byte({TargetAddress, 1'b0}, ack);
    check(ack, "write address after the repeated START not acknowledged");
    u_i2c.write_byte(8'h21, ack);
    u_i2c.write_byte(value[15:8], ack);
    u_i2c.write_byte(value[7:0], ack);
    check(ack, "write after the repeated START not acknowledged");
    u_i2c.stop_condition();
    settle("read, repeated START, write");
    check(memory[8'h21] == value, "write after the repeated START not taken");
    pointer_model = 8'h22;

    // Write, then write
    value = reg_data_t'(next_random());
    expect_request(1'b1, 8'h22, value);
    expect_request(1'b1, 8'h40, ~value);
    u_i2c.start_condition();
    u_i2c.write_byte({TargetAddress, 1'b0}, ack);
    u_i2c.write_byte(8'h22, ack);
    u_i2c.write_byte(value[15:8], ack);
    u_i2c.write_byte(value[7:0], ack);
    u_i2c.start_condition();
    u_i2c.write_byte({TargetAddress, 1'b0}, ack);
    u_i2c.write_byte(8'h40, ack);
    u_i2c.write_byte(~value[15:8], ack);
    u_i2c.write_byte(~value[7:0], ack);
    check(ack, "second write not acknowledged");
    u_i2c.stop_condition();
    settle("write, repeated START, write");
    pointer_model = 8'h41;

    // Read, then read
    expect_request(1'b0, 8'h41, '0);
    expect_request(1'b0, 8'h42, '0);
    u_i2c.start_condition();
    u_i2c.write_byte({TargetAddress, 1'b1}, ack);
    u_i2c.read_byte(high_byte, 1'b1);
    u_i2c.read_byte(low_byte, 1'b0);
    check({high_byte, low_byte} == memory[8'h41], "first read wrong");
    u_i2c.start_condition();
    u_i2c.write_byte({TargetAddress, 1'b1}, ack);
    u_i2c.read_byte(high_byte, 1'b1);
    u_i2c.read_byte(low_byte, 1'b0);
    check({high_byte, low_byte} == memory[8'h42], "second read wrong");
    u_i2c.stop_condition();
    settle("read, repeated START, read");
    pointer_model = 8'h43;

    // Write, then read (the normal read)
    read_transfer(8'h21, 2);
  endtask

  // Refused writes: NACK on the second byte, the rest of the transfer ignored
  task automatic test_nack();
    bit ack;
    reg_data_t values[];
    reg_data_t kept;
    int unsigned seen;

    refused[8'h51] = 1'b1;
    refused[8'h54] = 1'b1;
    random_values(values, 1);
    write_transfer(8'h51, values);
    read_here(1);
    random_values(values, 6);
    write_transfer(8'h50, values);
    check(pointer_model == 8'h51, "pointer model off");
    read_here(1);

    // Bytes after the NACK are neither acknowledged nor passed on
    kept = memory[8'h55];
    expect_request(1'b1, 8'h54, 16'h1234);
    u_i2c.start_condition();
    u_i2c.write_byte({TargetAddress, 1'b0}, ack);
    u_i2c.write_byte(8'h54, ack);
    u_i2c.write_byte(8'h12, ack);
    check(ack, "first byte of a refused register not acknowledged");
    u_i2c.write_byte(8'h34, ack);
    check(!ack, "refused register acknowledged");
    seen = requests_seen;
    for (int i = 0; i < 4; i++) begin
      u_i2c.write_byte(8'h00, ack);
      check(!ack, "byte after a refused register acknowledged");
    end
    u_i2c.stop_condition();
    settle("bytes after a refused register");
    check(requests_seen == seen, "request after a refused register");
    check(memory[8'h55] == kept, "register after a refused one written");
    pointer_model = 8'h54;
    read_here(1);

    // A refusal does not outlive its transfer
    refused[8'h54] = 1'b0;
    random_values(values, 2);
    write_transfer(8'h54, values);
    read_transfer(8'h54, 2);
  endtask

  // The controller acknowledges the last byte it wanted
  task automatic test_read_ack_last();
    bit ack;
    logic [7:0] high_byte;
    logic [7:0] low_byte;
    logic [7:0] extra_byte;

    memory[8'h61] = 16'h00ff;
    expect_request(1'b0, 8'h60, '0);
    expect_request(1'b0, 8'h61, '0);
    u_i2c.start_condition();
    u_i2c.write_byte({TargetAddress, 1'b0}, ack);
    u_i2c.write_byte(8'h60, ack);
    u_i2c.start_condition();
    u_i2c.write_byte({TargetAddress, 1'b1}, ack);
    u_i2c.read_byte(high_byte, 1'b1);
    u_i2c.read_byte(low_byte, 1'b1);
    check({high_byte, low_byte} == memory[8'h60], "read wrong");
    u_i2c.read_byte(extra_byte, 1'b0);
    check(extra_byte == 8'h00, "first byte of the next register wrong");
    u_i2c.stop_condition();
    settle("read with the last byte acknowledged");
    pointer_model = 8'h62;
    read_here(1);
  endtask

  // Responses without a request are ignored
  task automatic test_spurious_response();
    spurious_responses = 1'b1;
    for (int n = 0; n < 4; n++) begin
      access_works("spurious responses");
      read_here(2);
    end
    spurious_responses = 1'b0;
    $display("%0d stray strobes, %0d in a request clock, %0d while SCL was held after the answer",
             strays, strays_with_request, strays_after_answer);
    check(strays_with_request > 0, "no stray strobe fell in the clock of a request");
    check(strays_after_answer > 0, "no stray strobe fell in a stretch after its answer");
  endtask

  // Register file slower than the controller's low time, so the controller
  // sees every access stretched
  task automatic test_stretch();
    reg_data_t values[];
    int unsigned points;
    delay_min = int'(u_i2c.low_ns / 2.604);
    delay_max = delay_min + 3000;
    points = stretch_points;
    random_values(values, 4);
    write_transfer(8'h70, values);
    check(stretch_points == points + 4, $sformatf("%0d stretches for 4 register writes",
                                                  stretch_points - points));
    points = stretch_points;
    read_transfer(8'h70, 4);
    check(stretch_points == points + 4, $sformatf("%0d stretches for 4 register reads",
                                                  stretch_points - points));
    check(u_i2c.stretches >= 8, $sformatf("controller saw %0d stretches for 8 accesses",
                                          u_i2c.stretches));
    delay_min = 0;
    delay_max = 0;
    points = stretch_points;
    access_works("fast answers");
    check(stretch_points == points + 4, "a fast answer did not stretch");
  endtask

  // Spikes under the filter width, away from the real edges
  localparam real SpikeMargin = 70.0;

  bit spiking = 1'b0;
  int unsigned spikes_sent = 0;

  task automatic spiker(input real min_width, input real max_width);
    real width;
    real phase;
    real offset;
    bit on_scl;
    while (spiking) begin
      @(u_i2c.scl_line);
      if (random_below(2) == 0) continue;
      width = min_width + real'(random_below(int'(max_width - min_width) + 1));
      phase = u_i2c.scl_line === 1'b1 ? u_i2c.high_ns : u_i2c.low_ns;
      if (phase < 2 * SpikeMargin + width) continue;
      offset = SpikeMargin + real'(random_below(int'(phase - 2 * SpikeMargin - width)));
      on_scl = random_below(2) == 0;
      u_i2c.wait_ns(offset);
      if (!spiking) break;
      if (on_scl) u_i2c.spike_scl(width);
      else u_i2c.spike_sda(width);
      spikes_sent++;
    end
  endtask

  task automatic test_spikes();
    reg_data_t values[];
    spiking = 1'b1;
    fork
      spiker(2.0, 50.0);
    join_none
    for (int n = 0; n < 6; n++) begin
      random_values(values, 1 + random_below(4));
      write_transfer(random_below(256), values);
      read_transfer(pointer_model - values.size(), values.size());
      read_here(1);
    end
    spiking = 1'b0;
    u_i2c.wait_ns(2 * u_i2c.high_ns + 2 * u_i2c.low_ns);
    $display("%0d spikes of 2 to 50 ns", spikes_sent);
    check(spikes_sent > 50, "too few spikes sent");
  endtask

  // Register write sent bit by bit, with a pulse on one line in the high
  // phase of bit `position` of the low data byte
  task automatic write_with_pulse(input int pointer, input reg_data_t value, input bit on_scl,
                                  input real width, input int position, input real offset,
                                  output bit ack);
    u_i2c.start_condition();
    u_i2c.write_byte({TargetAddress, 1'b0}, ack);
    u_i2c.write_byte(wrap(pointer), ack);
    u_i2c.write_byte(value[15:8], ack);
    for (int i = 7; i >= 0; i--) begin
      if (7 - i == position)
        fork
          begin
            @(posedge u_i2c.scl_line);
            u_i2c.wait_ns(100.0 + offset);
            if (on_scl) u_i2c.spike_scl(width);
            else u_i2c.spike_sda(width);
          end
        join_none
      u_i2c.write_bit(value[i]);
    end
    u_i2c.read_bit(ack);
    ack = !ack;
    u_i2c.stop_condition();
  endtask

  // The eight bits a receiver takes when bit `position` is clocked twice
  function automatic logic [7:0] twice(input logic [7:0] data, input int position);
    logic [15:0] stream;
    stream = '0;
    for (int i = 0; i < 8; i++) begin
      stream = {stream[14:0], data[7-i]};
      if (i == position) stream = {stream[14:0], data[7-i]};
    end
    return stream[8:1];
  endfunction

  // One pulse of each kind in bit `position` of the low data byte, the short
  // one under the filter's limit and the long one over it
  task automatic pulse_cases(input int position, input real short_width, input real long_width,
                             input real offset);
    bit ack;
    reg_data_t value;
    reg_data_t taken;
    reg_data_t previous;

    // SDA high in a 0 bit: ignored
    value = {8'(next_random()), 8'h00};
    expect_request(1'b1, 8'h80 + position, value);
    write_with_pulse(8'h80 + position, value, 1'b0, short_width, position, offset, ack);
    settle("short SDA pulse");
    check(ack && memory[8'h80+position] == value, $sformatf(
          "%.1f ns SDA pulse in bit %0d disturbed the write", short_width, position));

    // SDA high for longer: a repeated START, so the register is not written
    previous = memory[8'h90+position];
    write_with_pulse(8'h90 + position, ~value & 16'hff00, 1'b0, long_width, position, offset, ack);
    settle("long SDA pulse");
    check(!ack && memory[8'h90+position] == previous, $sformatf(
          "%.1f ns SDA pulse in bit %0d not taken for a START", long_width, position));

    // SCL low: ignored
    value = {8'(next_random()), 8'(next_random()) & 8'hfe};
    expect_request(1'b1, 8'ha0 + position, value);
    write_with_pulse(8'ha0 + position, value, 1'b1, short_width, position, offset, ack);
    settle("short SCL pulse");
    check(ack && memory[8'ha0+position] == value, $sformatf(
          "%.1f ns SCL pulse in bit %0d disturbed the write", short_width, position));

    // SCL low for longer: one more clock, so the bit is taken twice and the
    // target acknowledges in place of the last data bit
    taken = {value[15:8], twice(value[7:0], position)};
    expect_request(1'b1, 8'hb0 + position, taken);
    write_with_pulse(8'hb0 + position, value, 1'b1, long_width, position, offset, ack);
    settle("long SCL pulse");
    check(!ack && memory[8'hb0+position] == taken, $sformatf(
          "%.1f ns SCL pulse in bit %0d: register holds 0x%04h, expected 0x%04h", long_width,
          position, memory[8'hb0+position], taken));
  endtask

  task automatic test_pulse_width();
    timing_watch = 1'b0;
    for (int position = 1; position <= 5; position++) pulse_cases(position, 45.0, 65.0, 0.0);
    pointer_model = 0;
    set_pointer(0);
    timing_watch = 1'b1;
    access_works("pulses");
  endtask

  // Pulses at the filter's stated limits, 51.9 ns always ignored and 60 ns
  // always taken, started at nine phases across one clock period
  task automatic test_filter_limits();
    timing_watch = 1'b0;
    for (int phase = 0; phase < 9; phase++)
      pulse_cases(1 + phase % 5, 51.9, 60.0, real'(phase) * 0.29);
    pointer_model = 0;
    set_pointer(0);
    timing_watch = 1'b1;
    access_works("pulses at the filter limits");
  endtask

  // START or STOP after `bits` bits of byte `index` of a register write
  task automatic cut_write(input int index, input int bits, input bit restart);
    bit ack;
    logic [7:0] bytes[4];
    reg_data_t value;
    reg_data_t previous;
    int pointer;

    pointer = 8'hc0 + random_below(32);
    value = reg_data_t'(next_random());
    previous = memory[pointer];
    bytes = '{{TargetAddress, 1'b0}, 8'(pointer), value[15:8], value[7:0]};

    u_i2c.start_condition();
    for (int b = 0; b < index; b++) begin
      u_i2c.write_byte(bytes[b], ack);
      check(ack, "byte before the cut not acknowledged");
    end
    for (int i = 7; i > 7 - bits; i--) u_i2c.write_bit(bytes[index][i]);

    if (index >= 2) pointer_model = pointer;
    if (restart) begin
      // The target must expect an address after the repeated START
      u_i2c.start_condition();
      expect_request(1'b0, pointer_model, '0);
      u_i2c.write_byte({TargetAddress, 1'b1}, ack);
      check(ack, $sformatf("address after a START in bit %0d of byte %0d not acknowledged", bits,
                           index));
      if (ack) begin
        reg_data_t values[];
        u_i2c.read_data(1, values);
        check_read(pointer_model, values, ack, "read after a cut");
      end
      pointer_model = (pointer_model + 1) % 256;
    end
    u_i2c.stop_condition();
    settle($sformatf("%s in bit %0d of byte %0d", restart ? "START" : "STOP", bits, index));
    check(memory[pointer] == previous, $sformatf(
          "register written by a transfer cut in bit %0d of byte %0d", bits, index));
    read_here(1);
  endtask

  // START or STOP after `bits` bits of byte `index` of a register read
  task automatic cut_read(input int index, input int bits, input bit restart);
    bit ack;
    logic [7:0] data;
    bit level;
    int pointer;

    // All ones, so that the target leaves SDA to the controller
    pointer = 8'he0 + random_below(16);
    memory[pointer] = 16'hffff;
    expect_request(1'b0, pointer, '0);
    u_i2c.start_condition();
    u_i2c.write_byte({TargetAddress, 1'b0}, ack);
    u_i2c.write_byte(wrap(pointer), ack);
    u_i2c.start_condition();
    u_i2c.write_byte({TargetAddress, 1'b1}, ack);
    if (index == 1) u_i2c.read_byte(data, 1'b1);
    for (int i = 0; i < bits; i++) u_i2c.read_bit(level);
    if (restart) u_i2c.start_condition();
    u_i2c.stop_condition();
    settle($sformatf("%s in bit %0d of read byte %0d", restart ? "START" : "STOP", bits, index));
    pointer_model = (pointer + 1) % 256;
    read_here(1);
  endtask

  task automatic test_start_stop_positions();
    for (int restart = 0; restart < 2; restart++) begin
      for (int index = 0; index < 4; index++)
      for (int bits = 0; bits < 8; bits++) cut_write(index, bits, restart[0]);
      for (int index = 0; index < 2; index++)
      for (int bits = 0; bits < 8; bits++) cut_read(index, bits, restart[0]);
    end
    access_works("cut transfers");
  endtask

  // Register write in which SDA moves `early` ns before SCL falls, in the
  // high phase of data bit `bit_index` of the low byte, toward the next bit
  task automatic write_with_early_change(input int pointer, input reg_data_t value,
                                         input int bit_index, input real early, output bit ack);
    u_i2c.start_condition();
    u_i2c.write_byte({TargetAddress, 1'b0}, ack);
    u_i2c.write_byte(wrap(pointer), ack);
    u_i2c.write_byte(value[15:8], ack);
    for (int i = 7; i >= 0; i--) begin
      if (i == bit_index)
        fork
          begin
            // A released line rises only after the pull-up rise time
            @(posedge u_i2c.scl_line);
            if (value[bit_index-1]) u_i2c.wait_ns(u_i2c.high_ns - early - u_i2c.rise_ns);
            else u_i2c.wait_ns(u_i2c.high_ns - early);
            u_i2c.condition_pending = 1'b1;
            u_i2c.controller_sda_low = !value[bit_index-1];
            @(negedge u_i2c.scl_line);
            u_i2c.condition_pending = 1'b0;
          end
        join_none
      u_i2c.write_bit(value[i]);
    end
    u_i2c.read_bit(ack);
    ack = !ack;
    u_i2c.stop_condition();
  endtask

  // START and STOP qualification at the pins: an SDA change 120 ns before
  // SCL falls is data, one 140 ns before (the START hold limit) is a
  // condition
  task automatic test_condition_window();
    bit ack;
    reg_data_t value;
    reg_data_t previous;
    int pointer;
    int bit_index;
    string change;
    string condition;

    for (int n = 0; n < 12; n++) begin
      bit_index = 1 + 3 * (n % 3);
      pointer = 8'hd0 + n;
      value = reg_data_t'(next_random());
      value[bit_index] = n % 6 < 3;
      value[bit_index-1] = !value[bit_index];
      change = "rise";
      condition = "STOP";
      if (value[bit_index]) begin
        change = "fall";
        condition = "START";
      end

      expect_request(1'b1, pointer, value);
      write_with_early_change(pointer, value, bit_index, 120.0, ack);
      settle("early data change");
      check(ack && memory[pointer] == value, $sformatf(
            "SDA %s 120 ns before SCL fell in bit %0d not taken as data", change, bit_index));

      previous = memory[pointer+16];
      write_with_early_change(pointer + 16, value, bit_index, 140.0, ack);
      settle("condition");
      check(!ack && memory[pointer+16] == previous, $sformatf(
            "SDA %s 140 ns before SCL fell in bit %0d not taken for a %s", change, bit_index,
            condition));
      pointer_model = pointer + 16;
    end
    access_works("conditions in mid-byte");
  endtask

  // Reset at random points of a burst write
  task automatic test_reset_mid_transfer();
    reg_data_t values[];
    reg_data_t previous[];
    bit ack;
    int pointer;
    real transfer_ns;
    real reset_at_ns;
    int clocks;
    longint unsigned reset_edge;
    int written;
    bit ambiguous;

    transfer_ns = 12.0 * 9.0 * (u_i2c.low_ns + u_i2c.high_ns + u_i2c.rise_ns);
    for (int n = 0; n < 12; n++) begin
      pointer = 8'h10 * (n % 8) + 2;
      random_values(values, 5);
      previous = new[5];
      foreach (values[i]) previous[i] = memory[pointer+i];
      record_only = 1'b1;
      recorded_requests.delete();
      recorded_edges.delete();
      reset_at_ns = real'(random_below(int'(transfer_ns * 0.8)));
      clocks = 1 + random_below(40);
      fork
        u_i2c.write_registers(wrap(pointer), values, ack);
        begin
          u_i2c.wait_ns(reset_at_ns);
          reset_edge = edge_count;
          reset_target(clocks);
          ambiguous = u_i2c.sda_line === 1'b0 && u_i2c.scl_line === 1'b1;
        end
      join
      repeat (8) @(posedge clk);
      while (pending) @(posedge clk);
      record_only = 1'b0;

      // Reset that ends with SDA low and SCL high looks like a START to the
      // target, which may then take part of the burst, as specified
      if (ambiguous) begin
        $display("reset ended with SDA low and SCL high, the burst is not judged");
        set_pointer(0);
        pointer_model = 0;
        continue;
      end

      // What was asked for before the reset is a prefix of the burst, and
      // nothing came after it
      written = 0;
      foreach (recorded_requests[i]) begin
        check(recorded_edges[i] <= reset_edge + 1, "request after the reset");
        check(recorded_requests[i].write && recorded_requests[i].addr == pointer + i &&
                recorded_requests[i].wdata == values[i], $sformatf(
              "request %s in a burst cut by reset", request_text(recorded_requests[i])));
        written++;
      end
      foreach (values[i])
        if (i >= written)
          check(memory[pointer+i] == previous[i], $sformatf(
                "register 0x%02h written after the reset", pointer + i));
      $display("reset %0d ns into the burst for %0d clocks, %0d registers written", int'(
               reset_at_ns), clocks, written);

      // The pointer is back at 0
      read_here(1);
      access_works("a reset in mid-transfer");
    end
  endtask

  // START in the first clock after reset
  task automatic test_reset_first_clock();
    reg_data_t values[];
    for (int n = 0; n < 4; n++) begin
      @(negedge clk);
      rst_n = 1'b0;
      repeat (5) @(negedge clk);
      if (n % 2 == 1) u_i2c.wait_ns(0.5);
      rst_n = 1'b1;
      pointer_model = 0;
      random_values(values, 2);
      write_transfer(8'h30 + n, values);
      read_here(1);
      read_transfer(8'h30 + n, 2);
    end

    // A START that began just before the reset ended
    @(negedge clk);
    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    pointer_model = 0;
    fork
      begin
        u_i2c.wait_ns(30.0);
        rst_n = 1'b1;
      end
      read_here(1);
    join
  endtask

  // Reset with the bus idle, and transfers tried while reset is held
  task automatic test_reset_idle();
    bit ack;
    reg_data_t values[];
    int unsigned seen;

    for (int n = 0; n < 4; n++) begin
      set_pointer(8'h20 + 8 * n);
      reset_target(n == 0 ? 1 : 7 * n);
      read_here(1);
    end

    @(negedge clk);
    rst_n = 1'b0;
    seen = requests_seen;
    random_values(values, 2);
    u_i2c.write_registers(8'h24, values, ack);
    check(!ack && u_i2c.nack_byte == 0, "write address acknowledged in reset");
    u_i2c.read_current(1, values, ack);
    check(!ack && u_i2c.nack_byte == 0, "read address acknowledged in reset");
    u_i2c.read_registers(8'h24, 1, values, ack);
    check(!ack && u_i2c.nack_byte == 0, "address acknowledged in reset");
    check(requests_seen == seen, "request sent in reset");
    @(negedge clk);
    rst_n = 1'b1;
    pointer_model = 0;
    read_here(1);
    access_works("transfers refused in reset");
  endtask

  // Reset at random points of the data phase of a burst read, some of them
  // in a stretch with the read request outstanding
  task automatic test_reset_mid_read();
    reg_data_t values[];
    bit ack;
    int pointer;
    real data_ns;
    real reset_at_ns;
    int clocks;
    longint unsigned reset_edge;
    bit ambiguous;

    data_ns = 10.0 * 9.0 * (u_i2c.low_ns + u_i2c.high_ns + u_i2c.rise_ns);
    for (int n = 0; n < 12; n++) begin
      pointer = 8'h10 * (n % 8) + 4;
      delay_min = n % 3 == 0 ? 200 : 0;
      delay_max = n % 3 == 0 ? 3000 : 3;
      record_only = 1'b1;
      recorded_requests.delete();
      recorded_edges.delete();
      reset_at_ns = real'(random_below(int'(data_ns * 0.9)));
      clocks = 1 + random_below(40);
      fork
        u_i2c.read_registers(wrap(pointer), 5, values, ack);
        begin
          wait (req_valid === 1'b1);
          u_i2c.wait_ns(reset_at_ns);
          reset_edge = edge_count;
          reset_target(clocks);
          ambiguous = u_i2c.sda_line === 1'b0 && u_i2c.scl_line === 1'b1;
        end
      join
      repeat (8) @(posedge clk);
      while (pending) @(posedge clk);
      record_only = 1'b0;
      delay_min = 0;
      delay_max = 3;

      if (ambiguous) begin
        $display("reset ended with SDA low and SCL high, the read is not judged");
        set_pointer(0);
        pointer_model = 0;
        continue;
      end

      check(recorded_requests.size() >= 1, "no read request before the reset");
      foreach (recorded_requests[i]) begin
        check(recorded_edges[i] <= reset_edge + 1, "request after the reset");
        check(!recorded_requests[i].write && recorded_requests[i].addr == wrap(pointer + i),
              $sformatf("request %s in a read cut by reset", request_text(recorded_requests[i])));
      end
      $display("reset %0d ns into the data of a read for %0d clocks, %0d registers requested",
               int'(reset_at_ns), clocks, recorded_requests.size());

      read_here(1);
      access_works("a reset in mid-read");
    end
  endtask

  // Reset while the target holds SCL with a request outstanding, then an
  // access from the first clock after reset
  task automatic test_reset_in_stretch();
    reg_data_t values[];
    bit ack;
    int pointer;
    int unsigned seen;

    for (int n = 0; n < 8; n++) begin
      pointer = 8'h40 + 4 * n;
      delay_min = 2000;
      delay_max = 2000;
      random_values(values, 2);
      seen = requests_seen;
      record_only = 1'b1;
      fork
        begin
          if (n % 2 == 0) u_i2c.write_registers(wrap(pointer), values, ack);
          else u_i2c.read_registers(wrap(pointer), 2, values, ack);
        end
        begin
          wait (req_valid === 1'b1);
          repeat (1 + random_below(1500)) @(posedge clk);
          check(scl_oe === 1'b1 && pending, "no stretch with a request outstanding");
          reset_target(1 + random_below(8));
        end
      join
      record_only = 1'b0;
      delay_min = 0;
      delay_max = 3;
      check(requests_seen == seen + 1, $sformatf("%0d requests for a transfer cut in its first stretch",
                                                 requests_seen - seen));
      check(!pending, "request still outstanding after reset");
      read_here(1);
      access_works("a reset in a stretch");
    end
  endtask

  // STOP or repeated START in the controller's acknowledge slot of a read
  task automatic test_start_stop_ack_slot();
    for (int restart = 0; restart < 2; restart++)
    for (int index = 0; index < 2; index++) cut_read(index, 8, restart[0]);
    access_works("cuts in the acknowledge slot");
  endtask

  // Every answer delay from the earliest (edge 24) to past edge 70

  task automatic test_answer_timing();
    reg_data_t values[];
    for (int delay = 0; delay <= 52; delay++) begin
      delay_min = delay;
      delay_max = delay;
      random_values(values, 1);
      write_transfer(8'h30 + delay, values);
      read_transfer(8'h30 + delay, 1);
    end
    delay_min = 0;
    delay_max = 3;
    for (int edge_number = StretchEdge + 1; edge_number <= DataEdge + 6; edge_number++)
      check(answer_edges_seen[edge_number], $sformatf("no answer timed on edge %0d", edge_number));
  endtask

  // Random transfers, answer delays and refusals
  task automatic test_random();
    reg_data_t values[];
    int pointer;
    int choice;
    delay_max = 40;
    for (int n = 0; n < 60; n++) begin
      foreach (refused[i]) refused[i] = random_below(16) == 0;
      pointer = random_below(256);
      choice = random_below(6);
      case (choice)
        0, 1: begin
          random_values(values, 1 + random_below(6));
          write_transfer(pointer, values);
        end
        2: read_transfer(pointer, 1 + random_below(6));
        3: read_here(1 + random_below(3));
        4: set_pointer(pointer);
        default: begin
          delay_max = random_below(2) == 0 ? 3 : 1500;
          access_works("random delays");
        end
      endcase
    end
    foreach (refused[i]) refused[i] = 1'b0;
  endtask

  // Test processes
  // Each test runs in a process of its own, so that Verilator builds one
  // C++ function per test rather than one that holds every test.
  bit test_started = 1'b0;
  bit test_found = 1'b0;
  bit test_ended = 1'b0;

`define BVR_I2C_TEST(NAME) \
  initial begin \
    wait (test_started); \
    if (test_name == `"NAME`") begin \
      test_found = 1'b1; \
      test_``NAME(); \
      test_ended = 1'b1; \
    end \
  end

  `BVR_I2C_TEST(address)
  `BVR_I2C_TEST(write_single)
  `BVR_I2C_TEST(write_burst)
  `BVR_I2C_TEST(read_single)
  `BVR_I2C_TEST(read_burst)
  `BVR_I2C_TEST(repeated_start)
  `BVR_I2C_TEST(nack)
  `BVR_I2C_TEST(read_ack_last)
  `BVR_I2C_TEST(spurious_response)
  `BVR_I2C_TEST(stretch)
  `BVR_I2C_TEST(spikes)
  `BVR_I2C_TEST(pulse_width)
  `BVR_I2C_TEST(start_stop_positions)
  `BVR_I2C_TEST(condition_window)
  `BVR_I2C_TEST(reset_mid_transfer)
  `BVR_I2C_TEST(reset_first_clock)
  `BVR_I2C_TEST(filter_limits)
  `BVR_I2C_TEST(reset_idle)
  `BVR_I2C_TEST(reset_mid_read)
  `BVR_I2C_TEST(reset_in_stretch)
  `BVR_I2C_TEST(start_stop_ack_slot)
  `BVR_I2C_TEST(answer_timing)
  `BVR_I2C_TEST(random)

`undef BVR_I2C_TEST

  // Test selection
  initial begin
    int unsigned rate;
    int unsigned hold;
    read_test_args("write_single", 1);
    if (!$value$plusargs("RATE=%d", rate)) rate = 1000;
    u_i2c.set_rate(rate);
    if ($value$plusargs("HOLD=%d", hold)) u_i2c.hold_ns = real'(hold);
    u_i2c.target_address = TargetAddress;
    watchdog_clocks = 400_000_000;
    foreach (memory[i]) begin
      memory[i]  = reg_data_t'(next_random());
      refused[i] = 1'b0;
    end
    $display("tb_i2c_target: test %s, seed %0d, %0d kHz, controller data hold %.0f ns", test_name,
             seed, rate, u_i2c.hold_ns);

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);

    test_started = 1'b1;
    @(negedge clk);
    if (!test_found) fail($sformatf("unknown test %s", test_name));
    else wait (test_ended);

    settle("end of test");
    check(u_i2c.error_count == 0, $sformatf("I2C controller: %0d errors, first: %s",
                                           u_i2c.error_count, u_i2c.first_error));
    $display("%0d transfers, %0d requests, %0d stretch points, longest stretch %.0f ns",
             u_i2c.transfers, requests_seen, stretch_points, u_i2c.longest_stretch_ns);
    finish_test();
  end

endmodule
// verilator coverage_on
