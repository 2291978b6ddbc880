// Unit testbench of the current balance and the load line
`timescale 1ps / 1ps

// Left out of line coverage, which is reported for the RTL only
// verilator coverage_off
module tb_current_balance;
  import bvr_pkg::*;

  localparam bit StopAtFirstFailure = 1'b1;
  localparam int unsigned HalfPeriod = 1302;
  localparam longint unsigned ClockLimit = 4_000_000;

  // New trims show 20 clocks after the cycle start, and a pass must end before the next one
  localparam int PassLatency = 19;
  localparam int unsigned CycleMin = 24;
  localparam int unsigned ClearDelays[4] = '{1, 5, 12, 18};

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
  longint unsigned shares_written = 0;
  longint unsigned shares_after_fast = 0;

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

  bvr_balance_model_pkg::balance_model balance_ref = new();
  bvr_balance_model_pkg::load_line_model line_ref = new();

  // Model clock, on the same edge as the design
  always @(posedge clk) begin
    bvr_balance_model_pkg::balance_in_t in;
    int passes_before;
    bit fast_before;

    if (!dut_rst_n) begin
      balance_ref.reset();
      line_ref.reset();
    end else begin
      in.cfg = balance_cfg;
      in.state = seq_state;
      in.cycle_start = cycle_start;
      in.n = int'(active_count);
      in.dropping = dropping;
      in.fast = freeze;
      in.isense_valid = isense_valid;
      for (int k = 0; k < NumPhases; k++) in.isense[k] = int'(isense_data[k]);
      in.driven = driven;

      line_ref.tick(balance_ref.total_valid, balance_ref.total, load_line_cfg);
      passes_before = balance_ref.passes_done;
      fast_before = balance_ref.fast_seen;
      balance_ref.tick(in);
      if (balance_ref.passes_done != passes_before) begin
        passes_seen++;
        if (!in.dropping && !fast_before) shares_written++;
        if (!in.dropping && fast_before) shares_after_fast++;
        if (balance_ref.pass_saturated) saturations_seen++;
        if (balance_ref.pass_boosted && in.n > 0) boosts_seen++;
        if (balance_ref.last_mean != 0) mean_passes++;
      end
    end
    clock_count++;
  end

  // Compare after every clock
  always @(negedge clk) begin
    if (dut_rst_n) begin
      for (int k = 0; k < NumPhases; k++) begin
        if (int'(isense_latest[k]) != balance_ref.latest[k]) begin
          mismatch($sformatf("latest code of phase %0d", k), int'(isense_latest[k]),
                   balance_ref.latest[k]);
        end
        if (int'(trims[k]) != balance_ref.trims[k]) begin
          mismatch($sformatf("trim of phase %0d", k), int'(trims[k]), balance_ref.trims[k]);
        end
      end
      check(total_valid == balance_ref.total_valid, "total strobe timing");
      if (total_valid) check(int'(total) == balance_ref.total, "total value");
      if (int'(avp_offset) != line_ref.avp) mismatch("AVP offset", int'(avp_offset), line_ref.avp);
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

  // Runs cycles of the given length with random samples around a share pattern,
  // and with a nonzero fast_percent also random clocks of STEP or RELEASE
  task automatic run_cycles(input int unsigned cycles, input int unsigned length,
                            input int unsigned spread, input int unsigned base,
                            input int unsigned fast_percent = 0);
    if (length < CycleMin) length = CycleMin;
    for (int unsigned c = 0; c < cycles; c++) begin
      for (int unsigned i = 0; i < length; i++) begin
        cycle_start = i == 0;
        for (int k = 0; k < NumPhases; k++) begin
          isense_valid[k] = random_below(length) == 0;
          isense_data[k]  = isense_t'(base + k * spread + random_below(4));
        end
        if (fast_percent != 0) freeze = random_below(100) < fast_percent;
        step();
      end
    end
    cycle_start  = 1'b0;
    isense_valid = '0;
    if (fast_percent != 0) freeze = 1'b0;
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
    check(balance_ref.weight == 8, "leave weight back at 8");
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
    check(trims == '0 && total == '0 && avp_offset == '0, "outputs cleared in reset");
    rst_pin_n = 1'b1;

    // Cycle start and samples in the first clock out of reset
    wait (dut_rst_n);
    cycle_start = 1'b1;
    isense_valid = '1;
    for (int k = 0; k < NumPhases; k++) isense_data[k] = isense_t'(20 + 3 * k);
    step();
    cycle_start = 1'b0;
    isense_valid = '0;
    step(CycleMin - 1);
    run_cycles(20, 16, 5, 30);
  endtask

  // Load line with random totals and settings
  task automatic test_load_line_random();
    start_on();
    load_line_cfg.enable = 1'b1;
    for (int round = 0; round < 200; round++) begin
      if (random_below(5) == 0) load_line_cfg.resistance = resistance_t'(random_below(256));
      if (random_below(5) == 0) load_line_cfg.filter_shift = shift_t'(random_below(16));
      if (random_below(5) == 0) begin
        load_line_cfg.hysteresis = $bits(load_line_cfg.hysteresis)'(random_below(16));
      end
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
      step(CycleMin - 1);
    end
    check(avp_offset == avp_t'(160), "100 A at 1 mOhm is code 160");
  endtask

  // Every trim is cleared at a count change, and a pass in flight writes nothing
  task automatic test_count_change();
    balance_cfg.gain_shift = 4'd2;
    active_count = 4'd4;
    start_on();
    run_cycles(30, 16, 6, 40);
    check(trims != '0, "no trim moved before the count change");

    // Change three clocks after a pass starts
    cycle_start = 1'b1;
    step();
    cycle_start = 1'b0;
    step(2);
    active_count = 4'd3;
    step(3);
    check(trims == '0, "trims not cleared by the count change");
    step(PassLatency + 1);
    check(trims == '0, "the pass in flight wrote after the count change");

    // No pass starts in the clock of a change
    run_cycles(8, 16, 6, 40);
    check(trims != '0, "no trim moved at N = 3");
    active_count = 4'd5;
    cycle_start = 1'b1;
    step();
    cycle_start = 1'b0;
    step(PassLatency + 2);
    check(trims == '0, "a pass started in the clock of a count change");
    run_cycles(8, 16, 6, 40);
  endtask

  // A clear in the middle of a pass cancels it, in the mean sum and in the writes
  task automatic clear_in_pass(input int unsigned delay, input bit use_state);
    cycle_start = 1'b1;
    step();
    cycle_start = 1'b0;
    step(delay - 1);
    if (use_state) seq_state = SEQ_FAULT;
    else balance_cfg.enable = 1'b0;
    step();
    seq_state = SEQ_ON;
    balance_cfg.enable = 1'b1;
    step(PassLatency + 2 - delay);
    check(trims == '0, $sformatf("a pass wrote after a clear %0d clocks into it", delay));
  endtask

  task automatic test_clear_in_pass();
    balance_cfg.gain_shift = 4'd2;
    active_count = 4'd6;
    start_on();
    foreach (ClearDelays[i]) begin
      run_cycles(20, 24, 6, 40);
      check(trims != '0, "no trim moved before the clear");
      clear_in_pass(ClearDelays[i], i % 2 == 1);
    end
    run_cycles(20, 24, 6, 40);
  endtask

  // Hand-worked passes at g = 0 from cleared accumulators, so a pass adds e_k x 2^15 exactly
  typedef int code_list_t[NumPhases];

  // One cycle with every code strobed in its cycle-start clock, STEP or
  // RELEASE in clocks fast_first to fast_last of the cycle, and dropping in
  // the cycle-start clock and in the clocks after it as given
  task automatic share_cycle(input code_list_t codes, input int fast_first = -1,
                             input int fast_last = -1, input bit drop_first = 1'b0,
                             input bit drop_rest = 1'b0);
    for (int i = 0; i < int'(CycleMin); i++) begin
      cycle_start  = i == 0;
      isense_valid = (i == 0) ? '1 : '0;
      freeze       = i >= fast_first && i <= fast_last;
      dropping     = (i == 0) ? drop_first : drop_rest;
      if (i == 0) for (int k = 0; k < NumPhases; k++) isense_data[k] = isense_t'(codes[k]);
      step();
    end
    cycle_start  = 1'b0;
    isense_valid = '0;
    freeze       = 1'b0;
    dropping     = 1'b0;
  endtask

  // Share term q_k of a pass, the step at phase k of the rounded running sum
  function automatic int share_term(input int count, input code_list_t codes, input int index);
    /*verilator no_inline_task*/
    longint reciprocal;
    longint running;
    longint rounded;
    longint rounded_before;
    int sum;
    sum = 0;
    for (int k = 0; k < count; k++) sum += codes[k];
    reciprocal = longint'((32768 + count / 2) / count);
    running = 0;
    rounded = 0;
    rounded_before = 0;
    for (int k = 0; k <= index; k++) begin
      rounded_before = rounded;
      running += longint'(sum - count * codes[k]);
      rounded = (running * reciprocal + 8192) >>> 14;
    end
    rounded -= rounded_before;
    if (rounded > 511) rounded = 511;
    if (rounded < -511) rounded = -511;
    return int'(rounded);
  endfunction

  task automatic check_share(input int count, input code_list_t codes, input int passes,
                             input string what);
    int sum;
    longint error;
    int expected;
    sum = 0;
    for (int k = 0; k < count; k++) sum += codes[k];
    for (int k = 0; k < NumPhases; k++) begin
      error = (k < count) ? longint'(8 * sum - 8 * count * codes[k]) : 0;
      expected = int'((passes * error * 32768 + 2097152) >>> 22);
      if (k < count) expected += share_term(count, codes, k);
      if (expected > 511) expected = 511;
      if (expected < -511) expected = -511;
      if (int'(trims[k]) != expected) begin
        mismatch($sformatf("%s, trim of phase %0d", what, k), int'(trims[k]), expected);
      end
    end
  endtask

  task automatic share_at(input int count, input code_list_t codes);
    active_count = phase_count_t'(count);
    step(2);
    share_cycle(codes);
    check_share(count, codes, 1, $sformatf("first pass at N = %0d", count));
    share_cycle(codes);
    check_share(count, codes, 2, $sformatf("second pass at N = %0d", count));
  endtask

  task automatic test_share_counts();
    code_list_t three = '{10, 40, 70, 0, 0, 0, 0, 0};
    code_list_t five = '{10, 20, 30, 40, 50, 0, 0, 0};
    code_list_t six = '{0, 8, 16, 24, 32, 40, 0, 0};
    code_list_t seven = '{10, 20, 30, 40, 50, 60, 70, 0};

    balance_cfg.gain_shift = 4'd0;
    start_on();
    share_at(3, three);
    check(trims[0] > 0 && trims[2] < 0, "the phase under its share did not rise at N = 3");

    // Five phases join in the write clocks of a pass, so it writes nothing
    cycle_start = 1'b1;
    isense_valid = '1;
    for (int k = 0; k < NumPhases; k++) isense_data[k] = isense_t'(three[k]);
    step();
    cycle_start  = 1'b0;
    isense_valid = '0;
    step(12);
    active_count = 4'd8;
    step(2);
    check(trims == '0, "trims not cleared when five phases joined");
    step(CycleMin);
    check(trims == '0, "the pass in flight wrote after five phases joined");

    // The new phases still read 0 A at the first pass and rise
    share_cycle(three);
    check_share(8, three, 1, "first pass after five phases joined");

    // Five phases leave in the mean sum of a pass
    cycle_start = 1'b1;
    step();
    cycle_start = 1'b0;
    step(4);
    active_count = 4'd3;
    step(CycleMin);
    check(trims == '0, "a pass wrote after five phases left");

    share_at(5, five);
    share_at(6, six);
    share_at(7, seven);
  endtask

  // Passes at gain shift 15 keep every accumulator within half a duty LSB for
  // the few dozen passes of these tests, so the trims show q_k alone
  task automatic check_terms(input int count, input code_list_t codes, input bit written,
                             input string what);
    int expected;
    int total;
    total = 0;
    for (int k = 0; k < NumPhases; k++) begin
      expected = (written && k < count) ? share_term(count, codes, k) : 0;
      if (int'(trims[k]) != expected) begin
        mismatch($sformatf("%s, trim of phase %0d", what, k), int'(trims[k]), expected);
      end
      if (k < count) total += int'(trims[k]);
    end
    if (total != 0) mismatch($sformatf("%s, sum of the terms", what), total, 0);
  endtask

  function automatic code_list_t spread_codes(input int pass);
    code_list_t codes = '{20, 40, 60, 80, 100, 120, 140, 160};
    codes[0] = 20 + pass;
    codes[3] = 80 - pass;
    return codes;
  endfunction

  // Every clean pass at a steady count writes q_k
  task automatic test_share_every_pass();
    code_list_t single = '{255, 0, 0, 0, 0, 0, 0, 0};

    balance_cfg.gain_shift = 4'd15;
    active_count = 4'd4;
    start_on();
    for (int pass = 0; pass < 40; pass++) begin
      share_cycle(spread_codes(pass));
      check_terms(4, spread_codes(pass), 1'b1, $sformatf("pass %0d at N = 4", pass));
    end

    // Largest term, one phase at 255 of eight
    active_count = 4'd8;
    step(2);
    for (int pass = 0; pass < 3; pass++) begin
      share_cycle(single);
      check_terms(8, single, 1'b1, $sformatf("pass %0d with one phase at 255", pass));
    end
    check(trims[0] == -trim_t'(446) && trims[7] == trim_t'(64), "largest term at N = 8");
  endtask

  // A pass writes 0 after one clock of STEP or RELEASE anywhere in its previous cycle
  task automatic test_share_after_fast();
    localparam int FastClocks[4] = '{0, 1, 12, CycleMin - 1};
    code_list_t low_first = '{20, 40, 60, 80, 0, 0, 0, 0};
    code_list_t high_first = '{90, 50, 30, 10, 0, 0, 0, 0};

    balance_cfg.gain_shift = 4'd15;
    active_count = 4'd4;
    start_on();
    foreach (FastClocks[i]) begin
      string where;
      where = $sformatf("fast mode in clock %0d of the cycle before", FastClocks[i]);
      share_cycle(low_first);
      check_terms(4, low_first, 1'b1, "clean pass");

      // A fast mode in the cycle-start clock also holds that cycle's pass
      share_cycle(high_first, FastClocks[i], FastClocks[i]);
      if (FastClocks[i] == 0) check_terms(4, low_first, 1'b1, "no pass in a fast mode");
      else check_terms(4, high_first, 1'b1, "pass with a fast mode after its cycle start");

      share_cycle(low_first);
      check_terms(4, low_first, 1'b0, where);
      share_cycle(high_first);
      check_terms(4, high_first, 1'b1, "first clean pass after a fast mode");
    end

    // A fast mode across a cycle start
    freeze = 1'b1;
    step(12);
    share_cycle(low_first, 0, 12);
    check_terms(4, high_first, 1'b1, "terms held through a fast mode");
    share_cycle(low_first);
    check_terms(4, low_first, 1'b0, "first pass after a long fast mode");
    share_cycle(low_first);
    check_terms(4, low_first, 1'b1, "second pass after a long fast mode");
  endtask

  // A pass writes 0 when dropping is high in its cycle-start clock
  task automatic test_share_dropping();
    code_list_t codes = '{20, 40, 60, 80, 0, 0, 0, 0};

    balance_cfg.gain_shift = 4'd15;
    active_count = 4'd4;
    start_on();
    share_cycle(codes);
    check_terms(4, codes, 1'b1, "pass before the drop");
    for (int pass = 0; pass < 3; pass++) begin
      share_cycle(codes, -1, -1, 1'b1, 1'b1);
      check_terms(4, codes, 1'b0, $sformatf("pass %0d while dropping", pass));
    end
    share_cycle(codes);
    check_terms(4, codes, 1'b1, "pass after the drop");
    share_cycle(codes, -1, -1, 1'b1, 1'b0);
    check_terms(4, codes, 1'b0, "dropping in the cycle-start clock only");
    share_cycle(codes, -1, -1, 1'b0, 1'b1);
    check_terms(4, codes, 1'b1, "dropping in every clock but the cycle start");
  endtask

  // Passes after a rise of the count use the new N, the added phases at 0 A
  task automatic test_share_after_rise();
    code_list_t two = '{100, 110, 0, 0, 0, 0, 0, 0};
    code_list_t three = '{70, 80, 40, 0, 0, 0, 0, 0};

    balance_cfg.gain_shift = 4'd15;
    active_count = 4'd2;
    start_on();
    share_cycle(two);
    check_terms(2, two, 1'b1, "pass at N = 2");

    // Rise between passes, terms cleared with the accumulators
    active_count = 4'd4;
    step(2);
    check_terms(4, two, 1'b0, "terms cleared by the rise to 4");
    share_cycle(two);
    check_terms(4, two, 1'b1, "first pass after the rise to 4");
    for (int pass = 0; pass < 40; pass++) begin
      share_cycle(spread_codes(pass));
      check_terms(4, spread_codes(pass), 1'b1, $sformatf("pass %0d after the rise to 4", pass));
    end

    // Fall, then a rise in a cycle-start clock, which starts no pass
    active_count = 4'd3;
    step(2);
    share_cycle(three);
    check_terms(3, three, 1'b1, "first pass after the fall to 3");
    cycle_start  = 1'b1;
    active_count = 4'd6;
    step();
    cycle_start = 1'b0;
    step(PassLatency + 2);
    check_terms(6, three, 1'b0, "no pass in the clock of the rise to 6");
    share_cycle(three);
    check_terms(6, three, 1'b1, "first pass after the rise to 6");
  endtask

  // Random fast-mode clocks, drops, counts and gains against the model
  task automatic test_share_random();
    start_on();
    for (int round = 0; round < 500; round++) begin
      if (random_below(10) == 0) active_count = phase_count_t'(random_below(NumPhases + 1));
      if (random_below(4) == 0) dropping = !dropping && active_count > 1;
      if (random_below(8) == 0) balance_cfg.gain_shift = shift_t'(random_below(16));
      run_cycles(1 + random_below(4), CycleMin + random_below(24), random_below(20),
                 random_below(100), (random_below(3) == 0) ? 3 : 0);
    end
    check(shares_written > 0, "no pass wrote a share term");
    check(shares_after_fast > 0, "no pass followed a cycle with a fast mode");
  endtask

  // Hysteresis of the load line on the unrounded offset, f = 0 and R = 64
  task automatic line_total(input int total_code, input int expected, input string what);
    for (int c = 0; c < 2; c++) begin
      cycle_start  = 1'b1;
      isense_valid = '1;
      for (int k = 0; k < NumPhases; k++) begin
        isense_data[k] = isense_t'(total_code / NumPhases + (k < total_code % NumPhases ? 1 : 0));
      end
      step();
      cycle_start  = 1'b0;
      isense_valid = '0;
      step(CycleMin - 1);
    end
    if (int'(avp_offset) != expected) mismatch(what, int'(avp_offset), expected);
  endtask

  task automatic test_load_line_hysteresis();
    start_on();
    load_line_cfg.enable = 1'b1;
    load_line_cfg.filter_shift = 4'd0;
    load_line_cfg.resistance = 8'd64;
    load_line_cfg.hysteresis = 4'd4;

    // v = floor(S x 419432 / 2^17) moves c only when more than 8 + h from 16 c
    line_total(800, 160, "S = 800, v 2560");
    line_total(801, 160, "S = 801, v 2563, held");
    line_total(804, 160, "S = 804, v 2572, held");
    line_total(805, 161, "S = 805, v 2576, moved");
    line_total(800, 160, "S = 800 again, moved back");
    load_line_cfg.hysteresis = 4'd15;
    line_total(806, 160, "S = 806, v 2579, held at h = 15");
    load_line_cfg.hysteresis = 4'd4;
    line_total(806, 161, "S = 806, moved at h = 4");

    // Enable low loads 0, and after it a small offset stays at 0
    load_line_cfg.enable = 1'b0;
    step(2);
    check(avp_offset == '0, "offset not 0 with the enable low");
    load_line_cfg.enable = 1'b1;
    line_total(4, 0, "S = 4, v 12, held at 0");
    line_total(5, 1, "S = 5, v 16, moved");

    // Largest offset
    load_line_cfg.resistance = 8'd255;
    line_total(2040, 511, "S = 2040 at R = 255");
  endtask

  initial begin
    watchdog_clocks = ClockLimit;
    read_test_args("trims_random", 1);
    balance_cfg   = CfgDefault.balance;
    load_line_cfg = CfgDefault.load_line;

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
      "count_change": test_count_change();
      "clear_in_pass": test_clear_in_pass();
      "load_line_hysteresis": test_load_line_hysteresis();
      "share_counts": test_share_counts();
      "share_every_pass": test_share_every_pass();
      "share_after_fast": test_share_after_fast();
      "share_dropping": test_share_dropping();
      "share_after_rise": test_share_after_rise();
      "share_random": test_share_random();
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    step(16);
    check(checked_clocks > 0, "no clock was checked");
    $display("clocks %0d, passes %0d, saturations %0d", checked_clocks, passes_seen,
             saturations_seen);
    finish_test();
  end

endmodule
// verilator coverage_on
