// Per-phase current sense, sampled at mid on-time
module bvr_tb_isense
  import bvr_pkg::*;
(
    input  logic                              clk_i,
    input  logic [NumPhases-1:0]              pwm_i,
    input  logic [NumPhases-1:0]              pwm_oe_i,
    input  real                               il_i          [NumPhases],
    output logic [NumPhases-1:0]              isense_valid_o,
    output logic [NumPhases-1:0][IsenseW-1:0] isense_data_o
);

  localparam real Lsb = 0.125;

  int unsigned report_delay = 4;

  // Offset added to the next samples of a phase
  int offset[NumPhases];
  int offset_count[NumPhases];

  // Pulse in progress
  // The plant steps each phase at the rising edge with the level of the clock
  // before, so the current seen in the j-th on-clock of a pulse is the current
  // after j - 1 on-clocks and the one seen in the first off clock is the
  // current after all n. The mid on-time current is the one after n / 2
  // on-clocks, which for an odd n is the mean of the two middle values. Only
  // the second half of the pulse is kept: one old entry leaves the front at
  // every even length, so the front is always the value after floor(n / 2)
  // on-clocks and a pulse of any length (a long STEP) needs no fixed record.
  int on_clocks[NumPhases];
  real on_half[NumPhases][$];

  // Sample waiting to be reported
  bit pending[NumPhases];
  int pending_code[NumPhases];
  int pending_wait[NumPhases];
  int last_code[NumPhases];
  real last_current[NumPhases];
  longint unsigned sample_count[NumPhases];

  initial begin
    for (int k = 0; k < NumPhases; k++) begin
      offset[k] = 0;
      offset_count[k] = 0;
      on_clocks[k] = 0;
      pending[k] = 1'b0;
      last_code[k] = 0;
      sample_count[k] = 0;
    end
    isense_valid_o = '0;
    isense_data_o  = '0;
  end

  task automatic add_offset(input int phase, input int amount, input int count);
    offset[phase] = amount;
    offset_count[phase] = count;
  endtask

  // Sample at mid-clock, after the plant has stepped
  always @(negedge clk_i) begin
    real mid;
    int  code;
    for (int k = 0; k < NumPhases; k++) begin
      if (pwm_i[k] === 1'b1 && pwm_oe_i[k] === 1'b1) begin
        on_half[k].push_back(il_i[k]);
        on_clocks[k]++;
        if (on_clocks[k] % 2 == 0) void'(on_half[k].pop_front());
      end else if (on_clocks[k] > 0) begin
        if (on_clocks[k] % 2 == 0) mid = on_half[k][0];
        else if (on_half[k].size() > 1) mid = 0.5 * (on_half[k][0] + on_half[k][1]);
        else mid = 0.5 * (on_half[k][0] + il_i[k]);
        code = int'($floor(mid / Lsb + 0.5));
        if (offset_count[k] > 0) begin
          code += offset[k];
          offset_count[k]--;
        end
        if (code < 0) code = 0;
        if (code > 255) code = 255;
        last_current[k] = mid;
        pending[k] = 1'b1;
        pending_code[k] = code;
        pending_wait[k] = report_delay;
        on_clocks[k] = 0;
        on_half[k].delete();
      end
    end
  end

  always @(posedge clk_i) begin
    for (int k = 0; k < NumPhases; k++) begin
      if (pending[k] && pending_wait[k] <= 1) begin
        pending[k] = 1'b0;
        isense_valid_o[k] <= 1'b1;
        isense_data_o[k]  <= IsenseW'(pending_code[k]);
        last_code[k] = pending_code[k];
        sample_count[k]++;
      end else begin
        if (pending[k]) pending_wait[k]--;
        isense_valid_o[k] <= 1'b0;
        isense_data_o[k]  <= '0;
      end
    end
  end

endmodule
