// Scoreboard of the raw, decimated, duty, detector and fast-mode streams against the reference model
module bvr_tb_scoreboard
  import bvr_pkg::*;
  import bvr_ref_model_pkg::*;
  import bvr_reg_model_pkg::*;
#(
    parameter int SampleSumW = 15,
    parameter int SampleSlopeW = 16
) (
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    err_valid_i,
    input logic signed [ ErrW-1:0] err_data_i,
    input logic                    raw_valid_i,
    input logic signed [ ErrW-1:0] raw_data_i,
    input logic                    dec_valid_i,
    input logic signed [ DecW-1:0] dec_data_i,
    input logic                    x_valid_i,
    input logic signed [ DecW-1:0] x_data_i,
    input logic                    run_i,
    input logic                    hold_i,
    input logic                    bank_i,
    input logic        [VrefW-1:0] vref_i,
    input logic                    duty_valid_i,
    input logic        [DutyW-1:0] duty_i,
    input logic                    cycle_start_i,
    input phase_count_t            active_count_i,

    // Register traffic at the pins
    input logic      scl_i,
    input logic      sda_i,
    input logic      scl_oe_i,
    input i2c_addr_t i2c_addr_i,

    // Load-step detector and fast-response sequencer
    input detect_cfg_t                    detect_cfg_i,
    input fast_cfg_t                      fast_cfg_i,
    input phase_count_t                   populated_i,
    input logic                           armed_i,
    input logic                           d_valid_i,
    input logic signed [     DetectW-1:0] d_i,
    input logic                           sample_valid_i,
    input logic                           sample_step_i,
    input logic                           sample_release_i,
    input logic                           sample_relock_i,
    input logic                           sample_step_return_i,
    input logic                           sample_release_return_i,
    input logic signed [  SampleSumW-1:0] sample_sum_i,
    input logic signed [  SampleSumW-1:0] sample_past_i,
    input logic signed [SampleSlopeW-1:0] sample_slope_i,
    input logic signed [     DetectW-1:0] status_d_i,
    input logic                           status_filled_i,
    input fast_mode_e                     mode_i,
    input logic                           fast_hold_i,
    input logic                           lockout_i,
    input logic        [ EventCountW-1:0] step_count_i,
    input logic        [ EventCountW-1:0] release_count_i
);

  localparam longint PrintLimit = 10;

  typedef struct {
    longint due;
    longint pin_clock;
    int     value;
  } expect_t;

  typedef struct {
    longint      due;
    longint      entry_clock;
    int          gain_shift;
    update_in_t  stimulus;
    update_out_t result;
  } expect_duty_t;

  front_end_model   front_end;
  compensator_model comp;
  detector_model    detector;
  fast_seq_model    fast_seq;

  typedef struct {
    longint      request_clock;
    reg_addr_t   addr;
    reg_data_t   data;
    write_kind_e kind;
    bit          judged;
    bit          accept;
  } pending_write_t;

  reg_file_model    regs;
  i2c_monitor       bus;
  pending_write_t   writes             [$];
  longint           writes_accepted;
  longint           writes_refused;
  bit               scl_oe_last;
  bit               settings_differ;
  bit               settings_changed;
  detect_cfg_t      detect_settings;
  fast_cfg_t        fast_settings;
  phase_count_t     populated_setting;

  expect_t          raw_queue          [$];
  expect_t          dec_queue          [$];
  expect_duty_t     duty_queue         [$];

  // Counts
  longint           clock_count;
  longint           raw_compared;
  longint           dec_compared;
  longint           duty_compared;
  longint           d_compared;
  longint           flags_compared;
  longint           mode_compared;
  longint           step_events;
  longint           release_events;
  longint           step_entries;
  longint           release_entries;
  longint           accepted_total;
  longint           dropped_total;
  longint           mismatches;
  string            first_mismatch;
  bit               expect_comparisons;

  // Own copy of the reset synchronizer
  logic             rst_meta_q;
  logic             rst_sync_q;
  bit               seen_reset;
  bit               hold_since_entry;

  // Sample dump
  bit               dump_dec;
  bit               segment_open;
  int               raw_file;
  int               dec_file;
  longint           raw_dump_index;
  longint           dec_dump_index;
  bit               dump_det;
  int               det_file;
  longint           det_dump_index;
  string            det_settings;
  bit               det_segment_open;
  int               det_codes          [$];
  int               det_vrefs          [$];

  initial begin
    string outdir;
    int dump_arg;

    front_end = new();
    comp = new();
    detector = new();
    fast_seq = new();
    regs = new();
    bus = new(7'h00);
    writes_accepted = 0;
    writes_refused = 0;
    scl_oe_last = 1'b0;
    settings_differ = 1'b0;
    settings_changed = 1'b1;
    d_compared = 0;
    flags_compared = 0;
    mode_compared = 0;
    step_events = 0;
    release_events = 0;
    step_entries = 0;
    release_entries = 0;
    det_file = 0;
    det_dump_index = 0;
    det_settings = "";
    det_segment_open = 1'b0;
    clock_count = 0;
    raw_compared = 0;
    dec_compared = 0;
    duty_compared = 0;
    accepted_total = 0;
    dropped_total = 0;
    mismatches = 0;
    first_mismatch = "";
    expect_comparisons = 1'b1;
    seen_reset = 1'b0;
    hold_since_entry = 1'b0;
    raw_dump_index = 0;
    dec_dump_index = 0;
    raw_file = 0;
    dec_file = 0;
    segment_open = 1'b0;

    dump_dec = 1'b0;
    if ($value$plusargs("DUMP_DEC=%d", dump_arg) && dump_arg != 0) begin
      if (!$value$plusargs("OUTDIR=%s", outdir)) outdir = ".";
      raw_file = $fopen({outdir, "/raw.txt"}, "w");
      dec_file = $fopen({outdir, "/dec.txt"}, "w");
      if (raw_file == 0 || dec_file == 0) begin
        $error("scoreboard: cannot open dump files in %s", outdir);
        mismatches++;
        first_mismatch = {"cannot open dump files in ", outdir};
      end else begin
        dump_dec = 1'b1;
      end
    end

    dump_det = 1'b0;
    if ($value$plusargs("DUMP_DET=%d", dump_arg) && dump_arg != 0) begin
      if (!$value$plusargs("OUTDIR=%s", outdir)) outdir = ".";
      det_file = $fopen({outdir, "/det.txt"}, "w");
      if (det_file == 0) begin
        $error("scoreboard: cannot open det.txt in %s", outdir);
        mismatches++;
        first_mismatch = {"cannot open det.txt in ", outdir};
      end else begin
        dump_det = 1'b1;
      end
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rst_meta_q <= 1'b0;
      rst_sync_q <= 1'b0;
    end else begin
      rst_meta_q <= 1'b1;
      rst_sync_q <= rst_meta_q;
    end
  end

  function automatic void mismatch(string what);
    string line;

    line = $sformatf("%0t clock %0d: %s", $time, clock_count, what);
    if (mismatches == 0) first_mismatch = line;
    mismatches++;
    if (mismatches <= PrintLimit) $display("SCOREBOARD MISMATCH %s", line);
    if (mismatches == PrintLimit) $display("SCOREBOARD further mismatches are counted only");
  endfunction

  function automatic string describe_update(expect_duty_t entry);
    return $sformatf(
        "update at clock %0d (x %0d run %0d hold %0d hold_seen %0d bank %0d vref %0d g %0d, %s)",
        entry.entry_clock,
        entry.stimulus.x,
        entry.stimulus.run,
        entry.stimulus.hold,
        entry.stimulus.hold_seen,
        entry.stimulus.bank,
        entry.stimulus.vref,
        entry.gain_shift,
        kind_name(
            entry.result.kind
        )
    );
  endfunction

  // Sample streams in the clock they are due
  function automatic void check_raw();
    bit due;

    due = raw_queue.size() > 0 && raw_queue[0].due == clock_count;
    if (due && raw_valid_i) begin
      raw_compared++;
      if (int'(raw_data_i) != raw_queue[0].value) begin
        mismatch($sformatf(
                 "raw sample of pin clock %0d: expected %0d, seen %0d",
                 raw_queue[0].pin_clock,
                 raw_queue[0].value,
                 raw_data_i
                 ));
      end
    end else if (due) begin
      mismatch($sformatf(
               "raw sample of pin clock %0d (code %0d) missing",
               raw_queue[0].pin_clock,
               raw_queue[0].value
               ));
    end else if (raw_valid_i) begin
      mismatch($sformatf("unexpected raw strobe, code %0d", raw_data_i));
    end
    if (due) void'(raw_queue.pop_front());

    if (raw_valid_i && dump_dec) begin
      raw_dump_index++;
      $fdisplay(raw_file, "%0d %0d %0d", raw_dump_index, raw_data_i, clock_count);
    end
  endfunction

  function automatic void check_dec();
    bit due;

    due = dec_queue.size() > 0 && dec_queue[0].due == clock_count;
    if (due && dec_valid_i) begin
      dec_compared++;
      if (int'(dec_data_i) != dec_queue[0].value) begin
        mismatch($sformatf(
                 "decimated sample ending at pin clock %0d: expected %0d, seen %0d",
                 dec_queue[0].pin_clock,
                 dec_queue[0].value,
                 dec_data_i
                 ));
      end
    end else if (due) begin
      mismatch($sformatf(
               "decimated sample ending at pin clock %0d (x %0d) missing",
               dec_queue[0].pin_clock,
               dec_queue[0].value
               ));
    end else if (dec_valid_i) begin
      mismatch($sformatf("unexpected decimated strobe, x %0d", dec_data_i));
    end
    if (due) void'(dec_queue.pop_front());

    if (dec_valid_i && dump_dec) begin
      dec_dump_index++;
      $fdisplay(dec_file, "%0d %0d %0d", dec_dump_index, dec_data_i, clock_count);
    end
  endfunction

  function automatic void check_duty();
    bit due;

    due = duty_queue.size() > 0 && duty_queue[0].due == clock_count;
    if (due && duty_valid_i) begin
      duty_compared++;
      if (longint'(duty_i) != duty_queue[0].result.u) begin
        mismatch($sformatf(
                 "%s: expected u %0d, seen %0d",
                 describe_update(
                     duty_queue[0]
                 ),
                 duty_queue[0].result.u,
                 duty_i
                 ));
      end
    end else if (due) begin
      mismatch($sformatf(
               "%s: no duty strobe %0d clocks after entry (expected u %0d)",
               describe_update(
                   duty_queue[0]
               ),
               CompLatencyClocks,
               duty_queue[0].result.u
               ));
    end else if (duty_valid_i) begin
      mismatch(
          $sformatf(
          "duty strobe with no update entered %0d clocks before, u %0d", CompLatencyClocks, duty_i
          ));
    end
    if (due) void'(duty_queue.pop_front());
  endfunction


  // Detector outputs in the clock they show, then the sample of this clock
  function automatic void check_detector();
    detect_ports_t expected;
    detect_flags_t flags;

    expected = detector.ports();
    if (d_valid_i !== expected.d_valid) begin
      mismatch($sformatf("d_valid: expected %0d, seen %0d", expected.d_valid, d_valid_i));
    end
    if (d_valid_i && expected.d_valid) d_compared++;
    if (int'(d_i) != expected.d || int'(status_d_i) != expected.d ||
        status_filled_i !== expected.filled) begin
      mismatch($sformatf(
               "detector d: expected d %0d filled %0d, seen d %0d status %0d filled %0d",
               expected.d,
               expected.filled,
               d_i,
               status_d_i,
               status_filled_i
               ));
    end

    flags = expected.sample.flags;
    if (sample_valid_i !== expected.sample_valid) begin
      mismatch($sformatf("sample_valid: expected %0d, seen %0d", expected.sample_valid,
                         sample_valid_i));
    end
    if (sample_valid_i && expected.sample_valid) flags_compared++;
    if (sample_step_i !== flags.step_event || sample_release_i !== flags.release_event ||
        sample_relock_i !== flags.relock || sample_step_return_i !== flags.step_return ||
        sample_release_return_i !== flags.release_return || int'(sample_sum_i) != flags.sum ||
        int'(sample_past_i) != flags.past || int'(sample_slope_i) != flags.slope) begin
      mismatch($sformatf(
               "detector flags of sample %0d (d %0d): expected %b%b%b%b%b sum %0d past %0d slope %0d, seen %b%b%b%b%b sum %0d past %0d slope %0d",
               expected.sample.index, expected.sample.d, flags.step_event, flags.release_event,
               flags.relock, flags.step_return, flags.release_return, flags.sum, flags.past,
               flags.slope, sample_step_i, sample_release_i, sample_relock_i, sample_step_return_i,
               sample_release_return_i, sample_sum_i, sample_past_i, sample_slope_i));
    end
  endfunction

  // The sequencer is judged on the samples it is given
  function automatic void check_fast_seq();
    fast_ports_t   expected;
    detect_flags_t flags;

    mode_compared++;
    expected = fast_seq.ports();
    if (mode_i !== expected.mode || fast_hold_i !== expected.hold ||
        lockout_i !== expected.lockout || int'(step_count_i) != expected.step_count ||
        int'(release_count_i) != expected.release_count) begin
      mismatch($sformatf(
               "fast mode: expected %s hold %0d lockout %0d counts %0d %0d, seen %s hold %0d lockout %0d counts %0d %0d",
               expected.mode.name(), expected.hold, expected.lockout, expected.step_count,
               expected.release_count, mode_i.name(), fast_hold_i, lockout_i, step_count_i,
               release_count_i));
    end

    flags.step_event = sample_step_i;
    flags.release_event = sample_release_i;
    flags.relock = sample_relock_i;
    flags.step_return = sample_step_return_i;
    flags.release_return = sample_release_return_i;
    flags.sum = int'(sample_sum_i);
    flags.past = int'(sample_past_i);
    flags.slope = int'(sample_slope_i);
    fast_seq.tick(armed_i, sample_valid_i, flags);
    if (fast_seq.entered) begin
      if (fast_seq.mode == MODE_STEP) step_entries++;
      if (fast_seq.mode == MODE_RELEASE) release_entries++;
    end
  endfunction

  // Detector dump for check_detector.py, written when d shows
  function automatic void dump_detector();
    string line;

    if (!dump_det) return;
    if (raw_valid_i) begin
      line = $sformatf("settings %0d %0d %0d %0d %0d", clamp_window(int'(detector.cfg.window)),
                       clamp_window(int'(detector.cfg.delay)), detector.cfg.predict_en,
                       detector.cfg.predict_shift, detector.cfg.predict_latency);
      if (!det_segment_open || line != det_settings) $fdisplay(det_file, "%s", line);
      det_settings = line;
      det_segment_open = 1'b1;
      det_codes.push_back(int'(raw_data_i));
      det_vrefs.push_back(int'(vref_i));
    end
    if (d_valid_i && det_codes.size() > 0) begin
      det_dump_index++;
      $fdisplay(det_file, "%0d %0d %0d %0d %0d %0d", det_dump_index, det_codes.pop_front(),
                det_vrefs.pop_front(), d_i, status_filled_i, clock_count);
    end
  endfunction

  function automatic void close_detector_segment();
    if (dump_det && det_segment_open) $fdisplay(det_file, "end %0d", clock_count);
    det_segment_open = 1'b0;
    det_dump_index = 0;
    det_codes.delete();
    det_vrefs.delete();
  endfunction

  function automatic void enter_update();
    expect_duty_t entry;

    entry.due = clock_count + CompLatencyClocks;
    entry.entry_clock = clock_count;
    entry.stimulus.x = int'(x_data_i);
    entry.stimulus.run = run_i;
    entry.stimulus.hold = hold_i;
    entry.stimulus.hold_seen = hold_since_entry;
    entry.stimulus.bank = bank_i;
    entry.stimulus.vref = int'(vref_i);
    entry.gain_shift = comp.gain_shift;
    entry.result = comp.update(entry.stimulus);
    duty_queue.push_back(entry);
    hold_since_entry = 1'b0;
  endfunction

  // The end line gives the first clock that is not observed, so the check script
  // can tell a group cut by a reset or by the end of the run from a lost one.
  function automatic void close_segment();
    if (dump_dec && segment_open) begin
      $fdisplay(raw_file, "end %0d", clock_count);
      $fdisplay(dec_file, "end %0d", clock_count);
    end
    segment_open = 1'b0;
  endfunction

  function automatic string describe_write(pending_write_t write);
    return $sformatf("write of 0x%04h to 0x%02h requested in clock %0d", write.data, write.addr,
                     write.request_clock);
  endfunction

  // Register writes from the bus, each taking effect in the clock the units see it.
  // A setting reaches the units two clocks after its request. A coefficient write
  // is judged there against the bank of that clock, and because it can only
  // name the inactive bank, applying it in that clock changes no update.
  function automatic void follow_registers();
    pending_write_t write;

    foreach (writes[k]) begin
      if (writes[k].judged || clock_count != writes[k].request_clock + 2) continue;
      if (writes[k].kind == WRITE_COEF) begin
        writes[k].accept = reg_file_model::coef_bank(writes[k].addr) != bank_i;
      end
      if (writes[k].accept && writes[k].kind inside {WRITE_SETTING, WRITE_COEF}) begin
        regs.apply(writes[k].addr, writes[k].data);
        settings_changed = 1'b1;
      end
      writes[k].judged = 1'b1;
    end

    foreach (writes[k]) begin
      if (clock_count == writes[k].request_clock && !(scl_oe_i === 1'b1 && !scl_oe_last)) begin
        mismatch($sformatf("%s: SCL stretch does not start in the request clock",
                           describe_write(writes[k])));
      end
    end
    scl_oe_last = scl_oe_i === 1'b1;

    bus.tick(scl_i !== 1'b0, sda_i !== 1'b0);
    if (!bus.any_event()) return;

    if (bus.address_answer && bus.address_acked != bus.address_matched) begin
      mismatch($sformatf("address byte 0x%02h: expected %s, seen %s", bus.shift,
                         bus.address_matched ? "ACK" : "NACK", bus.address_acked ? "ACK" : "NACK"));
    end

    if (bus.write_request) begin
      write.request_clock = clock_count + 2;
      write.addr = bus.write_addr;
      write.data = bus.write_data;
      write.kind = reg_file_model::classify(bus.write_addr, bus.write_data);
      write.judged = 1'b0;
      write.accept = write.kind != WRITE_REFUSED;
      writes.push_back(write);
    end

    // The fault clear is the one write whose verdict is the protection unit's own
    if (bus.write_answer) begin
      if (writes.size() == 0) begin
        mismatch("register write answered on the bus with no request");
      end else begin
        write = writes.pop_front();
        if (!write.judged) begin
          mismatch($sformatf("%s: answered before it was judged", describe_write(write)));
        end else if (write.kind != WRITE_FAULT_CLEAR && bus.write_acked != write.accept) begin
          mismatch($sformatf("%s: expected %s, seen %s", describe_write(write),
                             write.accept ? "ACK" : "NACK", bus.write_acked ? "ACK" : "NACK"));
        end
        if (bus.write_acked) writes_accepted++;
        else writes_refused++;
      end
    end
  endfunction

  // Settings the models use, from the register shadow, checked against what
  // the units read. The models take the shadow only in a clock after a write
  // or a reset has changed it, because every read through a class handle
  // costs two atomic reference-count updates.
  function automatic void use_settings();
    bit differ;

    if (settings_changed) begin
      comp.cfg = regs.cfg.comp;
      comp.bank_coef = regs.bank_coef;
      front_end.cfg = regs.cfg.front_end;
      detector.cfg = regs.cfg.detect;
      fast_seq.cfg = regs.cfg.fast;
      fast_seq.populated = int'(regs.cfg.dpwm.populated);
      detect_settings = regs.cfg.detect;
      fast_settings = regs.cfg.fast;
      populated_setting = regs.cfg.dpwm.populated;
      settings_changed = 1'b0;
    end

    differ = detect_cfg_i !== detect_settings || fast_cfg_i !== fast_settings ||
        populated_i !== populated_setting;
    if (differ && !settings_differ) begin
      mismatch($sformatf(
               "settings at the detector and sequencer differ from the register writes (populated %0d, expected %0d)",
               populated_i, populated_setting));
    end
    settings_differ = differ;
  endfunction

  // Logic in reset
  function automatic void reset_clock();
    close_segment();
    close_detector_segment();
    raw_dump_index = 0;
    dec_dump_index = 0;
    front_end.reset();
    comp.reset();
    detector.reset();
    fast_seq.reset();
    regs.reset();
    settings_changed = 1'b1;
    bus.reset();
    bus.address = i2c_addr_i;
    writes.delete();
    scl_oe_last = 1'b0;
    settings_differ = 1'b0;
    raw_queue.delete();
    dec_queue.delete();
    duty_queue.delete();
    hold_since_entry = 1'b0;
    clock_count = 0;
    if (raw_valid_i === 1'b1 || dec_valid_i === 1'b1 || duty_valid_i === 1'b1) begin
      mismatch("strobe on an observed stream while the logic is in reset");
    end
    if (d_valid_i === 1'b1 || sample_valid_i === 1'b1 || mode_i !== MODE_LINEAR) begin
      mismatch("detector strobe or fast mode while the logic is in reset");
    end
  endfunction

  // Logic out of reset
  function automatic void run_clock();
    bit      accepted;
    bit      dec_done;
    int      dec_value;
    expect_t entry;

    segment_open = 1'b1;
    follow_registers();
    use_settings();
    check_raw();
    check_dec();

    if (hold_i) hold_since_entry = 1'b1;
    if (x_valid_i) enter_update();
    // The model keeps the count of the previous clock for the rising-count load
    // of g, so it is called in every clock out of reset
    comp.tick_gain(cycle_start_i === 1'b1 || hold_i === 1'b1, int'(active_count_i));
    check_duty();

    check_detector();
    dump_detector();
    if (sample_valid_i && sample_step_i) step_events++;
    if (sample_valid_i && sample_release_i) release_events++;
    detector.tick(raw_valid_i, int'(raw_data_i), int'(vref_i), armed_i);
    check_fast_seq();

    accepted = front_end.tick(err_valid_i, int'(err_data_i), int'(vref_i), dec_done, dec_value);
    if (err_valid_i && !accepted) dropped_total++;
    if (accepted) begin
      accepted_total++;
      entry.due = clock_count + 1;
      entry.pin_clock = clock_count;
      entry.value = int'(err_data_i);
      raw_queue.push_back(entry);
    end
    if (dec_done) begin
      entry.due = clock_count + 2;
      entry.pin_clock = clock_count;
      entry.value = dec_value;
      dec_queue.push_back(entry);
    end

    clock_count++;
  endfunction

  // Values read here are the ones before the edge, as the design's flops see them.
  // Nothing is judged before the first pin reset, because the synchronizer
  // flops of the design and of this copy start from different random values.
  always @(negedge rst_ni) seen_reset = 1'b1;

  always @(posedge clk_i) begin
    if (!rst_ni) seen_reset = 1'b1;
    if (!seen_reset) clock_count = 0;
    else if (!rst_sync_q) reset_clock();
    else run_clock();
  end

  final begin
    close_segment();
    close_detector_segment();
    if (dump_dec) begin
      $fclose(raw_file);
      $fclose(dec_file);
    end
    if (dump_det) $fclose(det_file);
  end

  function automatic longint compared_count();
    return raw_compared + dec_compared + duty_compared + d_compared;
  endfunction


  function automatic void set_expect_comparisons(bit expect_some);
    expect_comparisons = expect_some;
  endfunction

  task automatic report(output bit ok);
    ok = mismatches == 0 && (!expect_comparisons || compared_count() > 0);
    $display("SCOREBOARD raw %0d, decimated %0d, duty %0d compared, %0d mismatches", raw_compared,
             dec_compared, duty_compared, mismatches);
    $display("SCOREBOARD accepted %0d, dropped %0d error strobes", accepted_total, dropped_total);
    $display("SCOREBOARD detector d %0d, flags %0d, fast mode %0d clocks compared", d_compared,
             flags_compared, mode_compared);
    $display("SCOREBOARD %0d step and %0d release events, %0d STEP and %0d RELEASE entries",
             step_events, release_events, step_entries, release_entries);
    $display("SCOREBOARD %0d register writes acknowledged and %0d refused on the bus",
             writes_accepted, writes_refused);
    if (mismatches != 0) $display("SCOREBOARD first mismatch: %s", first_mismatch);
    if (expect_comparisons && compared_count() == 0) $display("SCOREBOARD nothing was compared");
    if (dump_dec) begin
      $fflush(raw_file);
      $fflush(dec_file);
    end
    if (dump_det) $fflush(det_file);
  endtask

endmodule
