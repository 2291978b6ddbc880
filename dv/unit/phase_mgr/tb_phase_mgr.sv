// Unit testbench of bvr_phase_mgr
// Left out of line coverage, which is reported for the RTL only
// verilator coverage_off
module tb_phase_mgr;

  import bvr_pkg::*;
  import bvr_balance_model_pkg::*;

  localparam bit StopAtFirstFailure = 1'b0;
  localparam int DefaultWatchdog = 2_000_000;
  localparam int TotalDelay = 4;
  localparam int DemandLatency = 2;
  localparam int DemandLevel = 256;
  localparam int DemandVid = 970;
  localparam int FallHoldClocks = 4095;

  logic clk;
  logic rst_n = 1'b1;
  phase_cfg_t cfg;
  phase_count_t populated;
  seq_state_e seq_state;
  logic cycle_start;
  logic total_valid;
  isense_sum_t total;
  phase_mask_t isense_valid;
  isense_array_t isense_data;
  logic set_all;
  logic freeze;
  logic vid_rise;
  logic duty_valid;
  duty_t duty;
  vref_t vref;
  coef_t kff;
  logic fast_enable;
  phase_count_t active_count;
  logic dropping;
  phase_status_t status;

  bvr_phase_mgr dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .cfg_i         (cfg),
      .populated_i   (populated),
      .seq_state_i   (seq_state),
      .cycle_start_i (cycle_start),
      .total_valid_i (total_valid),
      .total_i       (total),
      .isense_valid_i(isense_valid),
      .isense_data_i (isense_data),
      .set_all_i     (set_all),
      .freeze_i      (freeze),
      .vid_rise_i    (vid_rise),
      .duty_valid_i  (duty_valid),
      .duty_i        (duty),
      .vref_i        (vref),
      .kff_i         (kff),
      .fast_enable_i (fast_enable),
      .active_count_o(active_count),
      .dropping_o    (dropping),
      .status_o      (status)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  `include "bvr_tb_report.svh"

  // Model and comparison
  // Inputs change only after the falling edge. At the rising edge the
  // outputs still show the registers of the ending clock (the count output
  // also depends on that clock's inputs), so they are compared there and
  // then the model takes the same inputs the design takes.
  phase_mgr_model model = new();
  longint unsigned tick_count = 0;
  longint unsigned compared = 0;
  int mismatches = 0;

  // Events seen by the model, for the directed checks and the coverage totals
  int adds = 0;
  int drops = 0;
  int drop_starts = 0;
  int timeouts = 0;
  int cancels = 0;
  int set_alls = 0;
  int freezes = 0;
  int rise_clocks = 0;
  int bounds = 0;
  longint unsigned last_drop_start = 0;
  longint unsigned last_count_change = 0;
  int cycle_index = 0;
  int drop_start_cycle = 0;
  int change_cycle = 0;
  int shortest_dwell = 1 << 30;

  function automatic phase_in_t sample_inputs();
    phase_in_t in;
    in.cfg = cfg;
    in.populated = int'(populated);
    in.state = seq_state;
    in.cycle_start = cycle_start;
    in.total_valid = total_valid;
    in.total = int'(total);
    in.isense_valid = isense_valid;
    foreach (in.isense[k]) in.isense[k] = int'(isense_data[k]);
    // Rule 1 takes a VID rise as it takes a set-all
    in.set_all = set_all || vid_rise;
    in.freeze = freeze;
    in.duty_valid = duty_valid;
    in.duty = int'(duty);
    in.vref = int'(vref);
    in.kff = int'(kff);
    in.fast_enable = fast_enable;
    return in;
  endfunction

  always @(posedge clk) begin
    phase_in_t in;
    int previous;
    int expected;
    string where;

    in = sample_inputs();
    where = rst_n ? "" : "in reset, ";
    if (!rst_n) model.reset();
    expected = model.active(in);
    compared++;
    if (int'(active_count) != expected || dropping !== model.dropping ||
        int'(status.active) != expected || status.dropping !== model.dropping) begin
      mismatches++;
      fail($sformatf(
           "%scount %0d dropping %0b (status %0d %0b), model %0d %0b after rule %0d",
           where,
           active_count,
           dropping,
           status.active,
           status.dropping,
           expected,
           model.dropping,
           model.rule
           ));
    end

    if (rst_n) begin
      previous = model.n;
      if (cycle_start) cycle_index++;
      model.tick(in);
      // Adds and drops told apart by the count
      if (model.n != previous) begin
        if (model.rule > 4 && model.n > previous) adds++;
        if (model.rule > 4 && model.n < previous) begin
          drops++;
          if (model.drop_timed_out) timeouts++;
        end
        last_count_change = tick_count;
        change_cycle = cycle_index;
      end
      if (model.rule == 1 && set_all) set_alls++;
      if (model.rule == 1 && vid_rise) rise_clocks++;
      if (model.rule == 3) bounds++;
      if (model.rule == 4) freezes++;
      if (model.drop_cancelled) cancels++;
      if (model.drop_started) begin
        drop_starts++;
        if (cycle_index - change_cycle < shortest_dwell) shortest_dwell = cycle_index - change_cycle;
        last_drop_start = tick_count;
        drop_start_cycle = cycle_index;
      end
    end
    tick_count++;
  end

  // Demand flag of the specification, apart from the model, for the directed tests
  // demand_pipe[0] is the flag that the rules use in this clock.
  longint demand_filter = 0;
  bit demand_pipe[DemandLatency];
  longint demand_value = 0;

  int fall_hold = 0;
  int vref_before = 0;

  always @(posedge clk) begin
    longint feedforward;
    bit fell;
    if (!rst_n) begin
      demand_filter = 0;
      fall_hold = 0;
      vref_before = 0;
      foreach (demand_pipe[i]) demand_pipe[i] = 1'b0;
    end else begin
      feedforward = (longint'(vref) * longint'(kff)) >>> 16;
      demand_value = (demand_filter >>> 8) - feedforward;
      fell = int'(vref) < vref_before;
      for (int i = 0; i < DemandLatency - 1; i++) demand_pipe[i] = demand_pipe[i+1];
      demand_pipe[DemandLatency-1] = fast_enable && !fell && fall_hold == 0 &&
          demand_value > DemandLevel;
      if (duty_valid) demand_filter += ((longint'(duty) <<< 8) - demand_filter) >>> 2;
      if (fell) fall_hold = FallHoldClocks;
      else if (fall_hold > 0) fall_hold--;
      vref_before = int'(vref);
    end
  end

  // Stimulus
  // Tests advance time only through step(), which sets the inputs of the
  // next rising edge. With cycles_on, a cycle start comes every
  // cycle_clocks clocks with a total strobe four clocks later, as the
  // balance sends it, and every active phase gets one current sample per
  // cycle. The one-shot requests add strobes of their own.
  int cycle_clocks = 24;
  bit cycles_on = 1'b0;
  bit totals_on = 1'b1;
  bit samples_on = 1'b1;
  int total_code = 0;
  int phase_code[NumPhases];
  int phase_jitter = 0;
  int cycle_phase = 0;

  bit request_cycle_start = 1'b0;
  bit request_total = 1'b0;
  int request_total_code = 0;
  phase_mask_t request_sample = '0;
  int request_code[NumPhases];

  initial
    foreach (phase_code[k]) begin
      phase_code[k] = 40;
      request_code[k] = 0;
    end

  task automatic idle_inputs();
    cfg = CfgDefault.phase;
    cfg.dwell_cycles = 16'd4;
    cfg.drop_timeout_cycles = 8'd8;
    populated = phase_count_t'(NumPhases);
    seq_state = SEQ_ON;
    cycle_start = 1'b0;
    total_valid = 1'b0;
    total = '0;
    isense_valid = '0;
    isense_data = '0;
    set_all = 1'b0;
    freeze = 1'b0;
    vid_rise = 1'b0;
    duty_valid = 1'b0;
    duty = '0;
    vref = vref_t'(DemandVid);
    kff = KffDefault;
    fast_enable = 1'b1;
  endtask

  function automatic int clip_code(int value);
    if (value < 0) return 0;
    if (value > 255) return 255;
    return value;
  endfunction

  // Inputs of the next clock
  // They are worked out in a process of their own, which step() wakes just
  // before it waits. Verilator inlines a task at every call, and with the
  // helpers inlined too step() has over a thousand calls. The process runs
  // after inputs that the test has just written have reached the count
  // output, so step() hands it the count that the test saw.
  event next_inputs;
  phase_count_t count_at_step;

  always @(next_inputs) begin
    int code;
    cycle_start = 1'b0;
    total_valid = 1'b0;
    isense_valid = '0;
    if (cycles_on) begin
      cycle_phase = (cycle_phase + 1) % cycle_clocks;
      if (cycle_phase == 0) cycle_start = 1'b1;
      if (cycle_phase == TotalDelay && totals_on) begin
        total_valid = 1'b1;
        total = isense_sum_t'(total_code);
      end
      if (samples_on)
        for (int k = 0; k < NumPhases; k++)
        if (k < int'(count_at_step) && cycle_phase == (3 * k + 7) % cycle_clocks) begin
          code = phase_code[k];
          if (phase_jitter > 0) code += int'(random_below(2 * phase_jitter + 1)) - phase_jitter;
          isense_valid[k] = 1'b1;
          isense_data[k]  = isense_t'(clip_code(code));
        end
    end
    if (request_cycle_start) cycle_start = 1'b1;
    if (request_total) begin
      total_valid = 1'b1;
      total = isense_sum_t'(request_total_code);
    end
    for (int k = 0; k < NumPhases; k++)
    if (request_sample[k]) begin
      isense_valid[k] = 1'b1;
      isense_data[k]  = isense_t'(request_code[k]);
    end
    request_cycle_start = 1'b0;
    request_total = 1'b0;
    request_sample = '0;
  end

  task automatic step();
    count_at_step = active_count;
    -> next_inputs;
    @(negedge clk);
  endtask

  task automatic wait_clocks(int count);
    repeat (count) step();
  endtask

  // Steps up to and including the next cycle-start clock
  task automatic wait_cycle_start();
    do step(); while (cycle_start !== 1'b1);
  endtask

  task automatic wait_cycles(int count);
    repeat (count) wait_cycle_start();
  endtask

  // Reset pin low for some clocks. The inputs of the first clock after reset
  // are whatever the caller requests before its next step.
  task automatic pin_reset(int clocks = 3);
    rst_n = 1'b0;
    repeat (clocks) step();
    rst_n = 1'b1;
    cycle_phase = cycle_clocks - 1;
  endtask

  // Reset, one clock in OFF so the count starts at the populated count, then ON
  task automatic restart();
    seq_state = SEQ_OFF;
    pin_reset();
    step();
    seq_state = SEQ_ON;
    step();
  endtask

  // Filtered current settled to an exact code, without cycle starts
  // From below the filter stops short of its input, so it is driven one
  // code above the target until it gets there. Later strobes of the target
  // itself keep it there.
  task automatic settle_filter(int target);
    int guard;
    bit was_on;
    was_on = cycles_on;
    cycles_on = 1'b0;
    guard = 0;
    while (model.filtered() != target && guard < 2000) begin
      request_total = 1'b1;
      request_total_code = (model.filtered() < target) ? target + 1 : target;
      step();
      step();
      guard++;
    end
    check(model.filtered() == target, $sformatf(
          "filter did not settle at %0d (at %0d)", target, model.filtered()));

    // Last strobe at exactly the target, so adds see it as the latest total
    // The filter stays put because it can only fall toward the target here.
    request_total = 1'b1;
    request_total_code = target;
    step();
    step();
    check(model.filtered() == target && model.latest_total == target, $sformatf(
          "latest total %0d and filter %0d, expected %0d", model.latest_total, model.filtered(), target));
    present_prediction(target);
    total_code = target;
    cycle_phase = cycle_clocks - 1;
    cycles_on = was_on;
  endtask

  // Sample strobes that leave the predicted total A at target. The active
  // codes first move to their background values by at most 8 codes a
  // strobe, so nothing adds on the way, and then all of them step in one
  // clock to codes whose sum and rise give the target.
  task automatic present_prediction(int target);
    int count;
    int level;
    int start_sum;
    int remainder;
    int guard;
    bit moving;
    count = model.n;
    if (count < 1) return;
    guard = 0;
    do begin
      moving = 1'b0;
      request_sample = phase_mask_t'((1 << count) - 1);
      for (int k = 0; k < count; k++) begin
        request_code[k] = clip_code(phase_code[k]);
        if (request_code[k] > model.code[k] + 8) request_code[k] = model.code[k] + 8;
        if (request_code[k] != model.code[k]) moving = 1'b1;
      end
      repeat (3) step();
      guard++;
    end while (moving && guard < 40);

    // Above that the codes fall to 0 first, which never adds, and phase 0
    // rises by a few codes where the sum must change by a multiple of
    // RiseFactor + 1
    start_sum = 0;
    for (int k = 0; k < count; k++) start_sum += model.code[k];
    if (target > start_sum + RiseAllowance * count) begin
      request_sample = phase_mask_t'((1 << count) - 1);
      foreach (request_code[k]) request_code[k] = 0;
      repeat (3) step();
      start_sum = 0;
    end
    remainder = (target + RiseFactor * (start_sum + RiseAllowance * count)) % (RiseFactor + 1);
    if (target > start_sum + RiseAllowance * count && remainder != 0) begin
      request_sample = phase_mask_t'(1);
      request_code[0] = model.code[0] + remainder;
      repeat (3) step();
      start_sum = 0;
      for (int k = 0; k < count; k++) start_sum += model.code[k];
    end
    if (target > start_sum + RiseAllowance * count)
      level = (target + RiseFactor * (start_sum + RiseAllowance * count)) / (RiseFactor + 1);
    else level = target;
    request_sample = phase_mask_t'((1 << count) - 1);
    for (int k = 0; k < count; k++) begin
      request_code[k] = clip_code(level / count + (k < level % count ? 1 : 0));
    end
    repeat (3) step();

    // Past 255 a phase the target is out of reach, and the highest prediction stands in
    if (level <= 255 * count)
      check(model.predict(count) == target || int'(active_count) != count, $sformatf(
            "predicted total %0d, expected %0d", model.predict(count), target));
  endtask

  // One cycle start alone, with no strobe around it
  task automatic single_cycle_start();
    bit was_on;
    was_on = cycles_on;
    cycles_on = 1'b0;
    request_cycle_start = 1'b1;
    step();
    step();
    cycles_on = was_on;
  endtask

  // Bring the count to n through quick adds or drops
  // Below the floor of the drop rule the count is reached by lowering the
  // populated count for a clock, which leaves it there until a cycle start.
  task automatic reach_count(int n);
    phase_cfg_t saved;
    phase_count_t saved_populated;
    bit saved_samples;
    int guard;
    saved = cfg;
    saved_samples = samples_on;
    samples_on = 1'b0;
    if (n < int'(MinActivePhases)) begin
      saved_populated = populated;
      populated = phase_count_t'(n);
      step();
      populated = saved_populated;
      step();
    end
    // A total just above the add level of n - 1 phases makes the add land on n
    if (model.n < n) begin
      settle_filter((n - 1) * int'(cfg.add_level) + 1);
      cycles_on = 1'b1;
      guard = 0;
      while (model.n < n && guard < 64) begin
        wait_cycle_start();
        step();
        guard++;
      end
    end
    if (model.n > n) begin
      cfg.dwell_cycles = 16'd1;
      cfg.drop_timeout_cycles = 8'd1;
      settle_filter(0);
      cycles_on = 1'b1;
      guard = 0;
      while (model.n > n && guard < 200) begin
        wait_cycle_start();
        step();
        guard++;
      end
    end
    cycles_on = 1'b0;
    cfg = saved;
    samples_on = saved_samples;
    wait_clocks(2);
    check(model.n == n, $sformatf("could not reach %0d phases (at %0d)", n, model.n));
  endtask

  `include "tb_phase_mgr_tests.svh"

  initial begin
    read_test_args("add_drop_levels", 1);
    if (!$value$plusargs("WATCHDOG=%d", watchdog_clocks)) watchdog_clocks = DefaultWatchdog;
    rst_n = 1'b0;
    idle_inputs();
    @(negedge clk);
    restart();

    run_test(test_name);

    wait_clocks(4);
    $display("%0d clocks compared, %0d mismatches", compared, mismatches);
    $display("adds %0d, drops %0d (%0d timed out), drop starts %0d, cancels %0d, set-all %0d, VID rise %0d, freeze clocks %0d, bound %0d",
             adds, drops, timeouts, drop_starts, cancels, set_alls, rise_clocks, freezes, bounds);
    check(compared > 0, "nothing compared");
    finish_test();
  end

endmodule
// verilator coverage_on
