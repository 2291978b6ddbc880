// Unit testbench of the current balance and the load line
`timescale 1ps / 1ps

module tb_current_balance;
  import bvr_pkg::*;

  localparam bit StopAtFirstFailure = 1'b1;
  localparam int unsigned HalfPeriod = 1302;
  localparam longint unsigned ClockLimit = 2_000_000;
  localparam int TrimShift = 22;
  localparam int PassLatency = 6;
  localparam int TotalLatency = 4;
  localparam int AvpLatency = 5;

  logic clk = 1'b0;
  logic rst_pin_n = 1'b0;
  logic dut_rst_n;

  balance_cfg_t balance_cfg;
  load_line_cfg_t load_line_cfg;
  seq_state_e seq_state = SEQ_OFF;
  logic cycle_start = 1'b0;
  phase_mask_t isense_valid = '0;
  isense_array_t isense_data = '0;
  phase_mask_t driven = '1;
  phase_count_t active_count = 4'd8;
  logic dropping = 1'b0;
  logic freeze = 1'b0;

  isense_array_t isense_latest;
  isense_sum_t total;
  logic total_valid;
  trim_array_t trims;
  balance_status_t balance_status;
  avp_t avp_offset;
  load_line_status_t load_line_status;

  longint unsigned clock_count = 0;
  longint unsigned checked_clocks = 0;
  longint unsigned passes_seen = 0;
  longint unsigned saturations_seen = 0;
  longint unsigned boosts_seen = 0;
  longint unsigned mean_passes = 0;

  always #(HalfPeriod) clk = ~clk;

  bvr_rst_sync u_rst_sync (
      .clk_i (clk),
      .rst_ni(rst_pin_n),
      .rst_no(dut_rst_n)
  );

  bvr_current_balance u_balance (
      .clk_i          (clk),
      .rst_ni         (dut_rst_n),
      .cfg_i          (balance_cfg),
      .seq_state_i    (seq_state),
      .cycle_start_i  (cycle_start),
      .isense_valid_i (isense_valid),
      .isense_data_i  (isense_data),
      .driven_i       (driven),
      .active_count_i (active_count),
      .dropping_i     (dropping),
      .freeze_i       (freeze),
      .isense_latest_o(isense_latest),
      .total_o        (total),
      .total_valid_o  (total_valid),
      .trims_o        (trims),
      .status_o       (balance_status)
  );

  bvr_load_line u_load_line (
      .clk_i        (clk),
      .rst_ni       (dut_rst_n),
      .cfg_i        (load_line_cfg),
      .total_valid_i(total_valid),
      .total_i      (total),
      .avp_offset_o (avp_offset),
      .status_o     (load_line_status)
  );

  `include "bvr_tb_report.svh"

  // Model of the balance, written from the specification
  longint model_latest[NumPhases];
  longint model_acc[NumPhases];
  longint model_trim[NumPhases];
  int model_weight = 8;
  int model_count_prev = 0;
  longint total_due = -1;
  longint total_value = 0;

  // Pass in flight
  bit pass_pending = 1'b0;
  longint pass_write_clock = 0;
  int pass_count = 0;
  longint pass_limit = 0;
  longint pass_delta[NumPhases];

  // Model of the load line
  longint filter = 0;
  longint filter_diff = 0;
  int filter_shift = 0;
  longint line_product = 0;
  longint line_scaled = 0;
  longint model_avp = 0;
  bit [AvpLatency-1:0] line_stage = '0;

  function automatic longint reciprocal(int count);
    case (count)
      1: return 32768;
      2: return 16384;
      3: return 10923;
      4: return 8192;
      5: return 6554;
      6: return 5461;
      7: return 4681;
      8: return 4096;
      default: return 0;
    endcase
  endfunction

  function automatic longint floor_shift(longint value, int places);
    return value >>> places;
  endfunction

  // Start of a pass, from the state of the cycle-start clock
  task automatic model_pass(input longint snapshot[NumPhases], input longint sum, input int count,
                            input int weight);
    longint share_weight;
    longint total_weight;
    longint acc_sum;
    longint mean;
    longint share_error;
    int gain;
    int shift;
    gain = int'(balance_cfg.gain_shift);
    total_weight = (count == 0) ? 0 : 8 * (count - 1) + weight;
    acc_sum = 0;
    for (int k = 0; k < count; k++) acc_sum += model_acc[k];
    mean = (floor_shift(acc_sum, 19) * reciprocal(count)) <<< 4;
    if (mean != 0) mean_passes++;
    for (int k = 0; k < NumPhases; k++) begin
      share_weight = (k == count - 1) ? weight : 8;
      share_error = share_weight * sum - total_weight * snapshot[k];
      if (dropping && k == count - 1 && snapshot[k] == 0) share_error = weight * sum + total_weight * 8;
      shift = 15 - gain;
      if (dropping && k == count - 1) begin
        shift = (19 - gain > 15) ? 15 : 19 - gain;
        boosts_seen++;
      end
      pass_delta[k] = (share_error <<< shift) - mean;
    end
    pass_pending = 1'b1;
    pass_write_clock = clock_count + PassLatency;
    pass_count = count;
    pass_limit = balance_cfg.trim_limit[TrimW-1] ? 0 : longint'(balance_cfg.trim_limit);
    passes_seen++;
  endtask

  // Model clock, on the same edge as the design
  always @(posedge clk) begin
    if (dut_rst_n) begin
      longint latest_next[NumPhases];
      longint snapshot[NumPhases];
      longint sum;
      longint next_acc;
      bit running;
      bit clear_all;
      bit pass_start;
      int weight_next;

      running = seq_state == SEQ_ON;
      clear_all = !balance_cfg.enable || !(seq_state inside {SEQ_ON, SEQ_SOFT_STOP});
      pass_start = cycle_start && running && balance_cfg.enable && !freeze;

      for (int k = 0; k < NumPhases; k++) begin
        latest_next[k] = model_latest[k];
        if (isense_valid[k]) latest_next[k] = isense_data[k];
        if (!driven[k]) latest_next[k] = 0;
      end

      weight_next = model_weight;
      if (pass_start) begin
        if (dropping) weight_next = (model_weight > 0) ? model_weight - 1 : 0;
        else weight_next = (model_weight < 8) ? model_weight + 1 : 8;
      end
      if (int'(active_count) != model_count_prev || !running) weight_next = 8;

      if (cycle_start) begin
        sum = 0;
        for (int k = 0; k < NumPhases; k++) begin
          snapshot[k] = (k < int'(active_count)) ? latest_next[k] : 0;
          sum += snapshot[k];
        end
        total_due   = clock_count + TotalLatency;
        total_value = sum;
        if (pass_start) model_pass(snapshot, sum, int'(active_count), weight_next);
      end

      // Trim from the accumulator of this clock, then the accumulator write and the clears
      for (int k = 0; k < NumPhases; k++) begin
        model_trim[k] = floor_shift(model_acc[k] + (longint'(1) <<< (TrimShift - 1)), TrimShift);
      end
      for (int k = 0; k < NumPhases; k++) begin
        next_acc = model_acc[k];
        if (pass_pending && clock_count == pass_write_clock && k < pass_count) begin
          next_acc = model_acc[k] + pass_delta[k];
          if (next_acc > (pass_limit <<< TrimShift)) begin
            next_acc = pass_limit <<< TrimShift;
            saturations_seen++;
          end else if (next_acc < -(pass_limit <<< TrimShift)) begin
            next_acc = -(pass_limit <<< TrimShift);
            saturations_seen++;
          end
        end
        if (clear_all || k >= int'(active_count)) next_acc = 0;
        model_acc[k] = next_acc;
      end
      if (pass_pending && clock_count == pass_write_clock) pass_pending = 1'b0;

      for (int k = 0; k < NumPhases; k++) model_latest[k] = latest_next[k];
      model_weight = weight_next;
      model_count_prev = int'(active_count);

      // Load line stages
      if (!load_line_cfg.enable) model_avp = 0;
      else if (line_stage[3]) begin
        model_avp = (line_scaled + (longint'(1) <<< 20)) >>> 21;
        if (model_avp > 511) model_avp = 511;
      end
      if (line_stage[2]) line_scaled = (line_product >>> 7) * 52429;
      if (line_stage[1]) line_product = (filter >>> 11) * longint'(load_line_cfg.resistance);
      if (line_stage[0]) filter = filter + floor_shift(filter_diff, filter_shift);
      if (total_valid) begin
        filter_diff  = (longint'(total) <<< 15) - filter;
        filter_shift = int'(load_line_cfg.filter_shift);
      end
      line_stage = {line_stage[AvpLatency-2:0], total_valid};
    end
    clock_count++;
  end

  // Compare after every clock
  always @(negedge clk) begin
    if (dut_rst_n) begin
      for (int k = 0; k < NumPhases; k++) begin
        if (longint'(isense_latest[k]) != model_latest[k]) begin
          mismatch($sformatf("latest code of phase %0d", k), int'(isense_latest[k]),
                   int'(model_latest[k]));
        end
        // The fraction bits are compared too, because most faults of the mean stay below 1 LSB
        if (longint'(u_balance.acc_q[k]) != model_acc[k]) begin
          fail($sformatf(
               "accumulator of phase %0d is %0d, expected %0d",
               k,
               longint'(u_balance.acc_q[k]),
               model_acc[k]
               ));
        end
        if (longint'(trims[k]) != model_trim[k]) begin
          mismatch($sformatf("trim of phase %0d", k), int'(trims[k]), int'(model_trim[k]));
        end
      end
      check(total_valid == (clock_count == total_due), "total strobe timing");
      if (total_valid) check(longint'(total) == total_value, "total value");
      if (longint'(avp_offset) != model_avp)
        mismatch("AVP offset", int'(avp_offset), int'(model_avp));
      check(balance_status.trims == trims && balance_status.total == total, "balance status");
      check(load_line_status.avp_offset == avp_offset, "load-line status");
      checked_clocks++;
    end
  end

  // Stimulus
  task automatic step(input int unsigned clocks = 1);
    repeat (clocks) @(negedge clk);
  endtask

  task automatic random_samples(input int unsigned percent);
    for (int k = 0; k < NumPhases; k++) begin
      isense_valid[k] = random_below(100) < percent;
      isense_data[k]  = isense_t'(random_below(256));
    end
  endtask

  // Runs cycles of the given length with random samples around a share pattern
  task automatic run_cycles(input int unsigned cycles, input int unsigned length,
                            input int unsigned spread, input int unsigned base);
    for (int unsigned c = 0; c < cycles; c++) begin
      for (int unsigned i = 0; i < length; i++) begin
        cycle_start = i == 0;
        for (int k = 0; k < NumPhases; k++) begin
          isense_valid[k] = random_below(length) == 0;
          isense_data[k]  = isense_t'(base + k * spread + random_below(4));
        end
        step();
      end
    end
    cycle_start  = 1'b0;
    isense_valid = '0;
  endtask

  task automatic start_on();
    seq_state = SEQ_ON;
    step(2);
  endtask

  // Trims converge against a fixed imbalance and saturate at the limit
  task automatic test_trims_fixed();
    balance_cfg.gain_shift = 4'd2;
    start_on();
    run_cycles(400, 24, 6, 40);
    check(saturations_seen > 0, "no trim reached the limit");
  endtask

  // Random counts, drops, freezes, states and settings
  task automatic test_trims_random();
    start_on();
    for (int round = 0; round < 1200; round++) begin
      if (random_below(6) == 0) active_count = phase_count_t'(random_below(NumPhases + 1));
      if (random_below(3) == 0) dropping = !dropping && active_count > 1;
      freeze = random_below(8) == 0;
      driven = ~phase_mask_t'(random_below(8) == 0 ? random_below(256) : 0);
      if (random_below(8) == 0) begin
        balance_cfg.gain_shift = shift_t'(random_below(16));
        balance_cfg.trim_limit = trim_t'(random_below(1024));
      end
      seq_state = SEQ_ON;
      if (random_below(40) == 0) begin
        case (random_below(
            4
        ))
          0: seq_state = SEQ_OFF;
          1: seq_state = SEQ_SOFT_START;
          2: seq_state = SEQ_SOFT_STOP;
          default: seq_state = SEQ_FAULT;
        endcase
      end
      balance_cfg.enable = random_below(50) != 0;
      run_cycles(1 + random_below(6), 8 + random_below(40), random_below(20), random_below(100));
    end
    check(saturations_seen > 0, "no saturation was exercised");
    check(boosts_seen > 0, "no boosted pass was exercised");
    check(mean_passes > 0, "no pass removed a nonzero mean");
  endtask

  // Drop steering of the top phase, checked against the model every clock
  task automatic test_drop_weight();
    balance_cfg.gain_shift = 4'd8;
    active_count = 4'd5;
    start_on();
    dropping = 1'b1;
    run_cycles(12, 16, 0, 80);
    dropping = 1'b0;
    run_cycles(12, 16, 0, 80);
    check(model_weight == 8, "leave weight back at 8");
  endtask

  // Reset in the middle of a pass
  task automatic test_reset_mid();
    start_on();
    run_cycles(20, 16, 5, 30);
    cycle_start = 1'b1;
    step();
    cycle_start = 1'b0;
    step(3);
    rst_pin_n = 1'b0;
    step(2);
    for (int k = 0; k < NumPhases; k++) begin
      model_latest[k] = 0;
      model_acc[k] = 0;
      model_trim[k] = 0;
    end
    model_weight = 8;
    model_count_prev = 0;
    total_due = -1;
    pass_pending = 1'b0;
    filter = 0;
    line_stage = '0;
    model_avp = 0;
    line_product = 0;
    line_scaled = 0;
    check(trims == '0 && total == '0 && avp_offset == '0, "outputs cleared in reset");
    rst_pin_n = 1'b1;
    wait (dut_rst_n);
    run_cycles(20, 16, 5, 30);
  endtask

  // Load line with random totals and settings
  task automatic test_load_line_random();
    start_on();
    load_line_cfg.enable = 1'b1;
    for (int round = 0; round < 200; round++) begin
      if (random_below(5) == 0) load_line_cfg.resistance = resistance_t'(random_below(256));
      if (random_below(5) == 0) load_line_cfg.filter_shift = shift_t'(random_below(16));
      if (random_below(10) == 0) load_line_cfg.enable = !load_line_cfg.enable;
      run_cycles(1 + random_below(8), 8 + random_below(20), random_below(30), random_below(200));
    end
  endtask

  // The worked example: 100 A at 1 mOhm gives 160
  task automatic test_load_line_example();
    start_on();
    load_line_cfg.enable = 1'b1;
    load_line_cfg.filter_shift = 4'd0;
    load_line_cfg.resistance = 8'd64;
    for (int c = 0; c < 4; c++) begin
      cycle_start  = 1'b1;
      isense_valid = '1;
      for (int k = 0; k < NumPhases; k++) isense_data[k] = 8'd100;
      step();
      cycle_start  = 1'b0;
      isense_valid = '0;
      step(15);
    end
    check(avp_offset == avp_t'(160), "100 A at 1 mOhm is code 160");
  endtask

  initial begin
    watchdog_clocks = ClockLimit;
    read_test_args("trims_random", 1);
    balance_cfg   = CfgDefault.balance;
    load_line_cfg = CfgDefault.load_line;
    for (int k = 0; k < NumPhases; k++) begin
      model_latest[k] = 0;
      model_acc[k] = 0;
      model_trim[k] = 0;
    end

    repeat (3) @(negedge clk);
    rst_pin_n = 1'b1;
    wait (dut_rst_n);
    step();

    case (test_name)
      "trims_fixed": test_trims_fixed();
      "trims_random": test_trims_random();
      "drop_weight": test_drop_weight();
      "reset_mid": test_reset_mid();
      "load_line_random": test_load_line_random();
      "load_line_example": test_load_line_example();
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    step(16);
    check(checked_clocks > 0, "no clock was checked");
    $display("clocks %0d, passes %0d, saturations %0d", checked_clocks, passes_seen,
             saturations_seen);
    finish_test();
  end

endmodule
