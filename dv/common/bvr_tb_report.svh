// Verdict, watchdog, test arguments and stimulus random numbers of a testbench
//
// Included inside the testbench module, which must declare `clk` and the
// localparam StopAtFirstFailure before the include. A testbench that counts
// its clock from reset can define BVR_TB_CLOCK to report that count instead.

`ifndef BVR_TB_CLOCK
`define BVR_TB_CLOCK clocks_run
`endif

string test_name;
int unsigned seed;
int failures = 0;
string first_failure = "";
longint clocks_run = 0;
longint watchdog_clocks = 0;
int unsigned random_state;

// Checks
function automatic void fail(string what);
  if (StopAtFirstFailure) begin
    $display("TEST FAILED: %s (clock %0d)", what, `BVR_TB_CLOCK);
    $fatal(1);
  end
  if (failures == 0) first_failure = what;
  failures++;
  if (failures <= 20) $display("CHECK FAILED at clock %0d: %s", `BVR_TB_CLOCK, what);
endfunction

function automatic void check(bit ok, string what);
  if (!ok) fail(what);
endfunction

function automatic void mismatch(string what, int seen, int expected);
  fail($sformatf("%s %0d, expected %0d", what, seen, expected));
endfunction

task automatic finish_test();
  if (failures == 0) begin
    $display("TEST PASSED");
    $finish;
  end else begin
    $display("TEST FAILED: %s (%0d checks failed)", first_failure, failures);
    $fatal(1);
  end
endtask

// Watchdog
always @(posedge clk) begin
  clocks_run++;
  if (clocks_run > watchdog_clocks) begin
    $display("TEST FAILED: watchdog at %0d clocks", watchdog_clocks);
    $fatal(1);
  end
end

// Test arguments
function automatic void read_test_args(string default_test, int unsigned default_seed);
  if (!$value$plusargs("TEST=%s", test_name)) test_name = default_test;
  if (!$value$plusargs("SEED=%d", seed)) seed = default_seed;
  random_state = seed == 0 ? 32'h1234_5678 : seed;
endfunction

// Stimulus random numbers, xorshift32 so a sequence depends on the seed only
function automatic int unsigned next_random();
  random_state ^= random_state << 13;
  random_state ^= random_state >> 17;
  random_state ^= random_state << 5;
  return random_state;
endfunction

function automatic int unsigned random_below(int unsigned bound);
  return next_random() % bound;
endfunction

`undef BVR_TB_CLOCK
