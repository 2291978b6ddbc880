Register file and telemetry
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``bvr_regfile`` holds every setting of the block in one ``bvr_cfg_t``
register and drives it to the units on ``cfg_o``. The I2C target hands it
one request at a time. We register the request first, decode it in the
next clock and answer from a flop in the clock after that, so a read or a
plain write is answered two clocks after its strobe. Nothing in the
decoder sits in front of the first flop, which keeps the 8-bit compare
chains and the 16-bit read multiplexer out of the I2C target's timing.

``bvr_telemetry`` turns the running samples of the block into slow
readable values (output voltage, total current, duty and the eight phase
currents), each a block average over 2^k samples. One shared adder and
shifter in ``bvr_telemetry_channel`` serve all eleven values.

Ports of the register file
^^^^^^^^^^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 30 8 62

   * - Port
     - Dir
     - Use
   * - ``req_valid_i``, ``req_i``
     - in
     - Request strobe, write flag, register address and write data
   * - ``rsp_valid_o``, ``rsp_o``
     - out
     - Answer strobe, error flag and read data
   * - ``cfg_o``
     - out
     - Every setting, reset to ``CfgDefault``
   * - ``swap_req_o``
     - out
     - One-clock bank swap request to ``bvr_coef_bank``
   * - ``coef_wr_valid_o``, ``coef_wr_o``
     - out
     - Coefficient write to ``bvr_coef_bank``
   * - ``coef_wr_done_i``, ``coef_wr_refused_i``
     - in
     - The bank's verdict, one clock after the write
   * - ``active_bank_i``, ``bank_coef_i``
     - in
     - Active bank and both banks, for read-back
   * - ``fault_clear_o``
     - out
     - One-clock clear command to ``bvr_protection`` (``clear_cmd_i``)
   * - ``*_status_i``
     - in
     - Status of the front end, compensator, reference generator,
       sequencer, protection, detector, fast response, balance, load line
       and phase manager
   * - ``telemetry_i``
     - in
     - Telemetry values from ``bvr_telemetry``

Request pipeline
^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Clock
     - Work
   * - t
     - Request strobe at the port
   * - t + 1
     - ``req_q`` holds the request. The address is decoded, the write is
       checked against the register's fields and ranges, and the read
       multiplexer picks the data.
   * - t + 2
     - The answer is on ``rsp_o`` for reads, settings writes, swaps and
       refusals. A legal settings write is in ``cfg_q``. A swap, clear or
       coefficient write pulses toward its unit.
   * - t + 3
     - The coefficient bank answers the write, and the protection unit's
       ``clear_refused`` status shows the verdict on the clear.
   * - t + 4
     - The answer to a coefficient write or a clear is on ``rsp_o``.

We let the owning unit judge coefficient writes and clears instead of
copying its rule into the register file. The bank alone knows which bank
is active in the clock that matters, and only the protection unit knows
whether a cause persists. Their verdicts come back as flops, which costs
two clocks of answer time and nothing else.

The protection unit sets ``clear_refused`` on a refused I2C clear and
resets it on any grant. The flag after the command's clock is therefore
the verdict on that command, even when the sequencer's own clear request
is granted in the same clock.

Decoding
^^^^^^^^

The address constants, field positions and ranges come from the register
section of ``bvr_pkg``, and the decoder uses them directly. Each settings
register has one case item that gives its writable mask, its range checks
and the fields it loads. A write is legal when no bit outside the mask is
set and every range holds. For example, a write of 0x0089 to
``DET_WINDOW`` sets only bits inside the mask 0x07FF, but its window field
is 9 and the range is 1 to 8, so it is refused and ``cfg_q`` keeps its
value.

The coefficient block, the eight trims and the eight phase currents sit on
8-aligned addresses, so the decoder compares the upper five address bits
and indexes with the lower three. Elaboration checks fail if a constant
breaks that alignment.

Telemetry channels
^^^^^^^^^^^^^^^^^^

Each source strobe first loads a sample register. For the output voltage
this is where vref - e is formed and limited to 0 to 2047, so the channel
only ever adds. The phase currents and the total share the balance unit's
strobe, and a phase outside the active count is sampled as 0.

Samples are counted per source, not per channel. ``bvr_telemetry`` keeps
one block counter for each of the three strobes (output voltage, currents
and duty), and the nine current channels share one. When a strobe reaches
the counter, the counter tags the sample with two flags (first of a block,
last of a block) and with the shift in force.

The eleven channels share one datapath, ``bvr_telemetry_channel``. It
takes one tagged sample per clock and adds it into the block sum of its
channel, kept in a small register array with each entry (width + 15) bits
wide. The output voltage goes first, then a duty sample, then the nine
current samples of a total strobe, one per clock. The voltage strobes come
at least 16 clocks apart and the duty strobes at least 64, so a duty
sample waits at most one clock and a current batch at most two extra
clocks. Nothing is lost while it waits, because the next total strobe is a
whole switching cycle away, and assertions check that no sample register
is reloaded while its sample still waits. The samples stay in the sample
registers until they are served, so the waiting costs only the tags.

The first sample of a block is added to half an output LSB instead of the
old sum, which makes the final shift round to nearest with no extra adder.
With k = 0 that half is 0. A sum that closes its block is also copied into
one finish register with its channel and shift, and in the next clock the
one shifter moves it into the channel's output register. The largest block
(k = 15) of full-scale duty codes sums to 8191 x 32768 plus the half, which
fits the 28-bit entry, and its mean is 8191. The mean of samples in range
is always in range, so no clamp is needed after the shift. Assertions
check that the sum never carries out of its entry and that the mean fits
the register.

For example, a total strobe in clock t with no voltage or duty strobe near
it gives ``TELEM_IOUT`` its new mean in clock t + 3 and ``TELEM_IPHASE7``
in clock t + 11. A voltage strobe in clock t + 4 pushes phases 3 to 7 one
clock later. With k = 0 a block is its one sample, so every register also
loads its sample straight from the sample register two clocks after the
strobe, and all of them update in clock t + 3 as before. The queued copy
writes the same value again later.

The counters work on the shift that was in force one clock earlier. When
``average_shift`` changes, every counter restarts and drops the sample of
that clock, so no block ever mixes two shifts. A sample that was tagged
before the change keeps its old shift, so a block that it closes is still
shifted correctly even when it waits. With ``TELEMETRY_AVG`` = 0 the
generate branches leave out the counters and the shared datapath, and each
output register loads every sample of its channel.

Verification
^^^^^^^^^^^^

The testbench ``dv/unit/regfile`` drives the request port of the register
file with the real coefficient bank, protection unit and telemetry around
it. Its expected values come from a copy of the register tables written
into the testbench (addresses, access kinds, masks, ranges and field
positions), not from the package constants.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - What it checks
   * - ``regfile/map_reset``
     - Every address after reset: error flag, reset value of every setting
       against ``CfgDefault``, identification, coefficients
   * - ``regfile/map_write``
     - Every settings register with the edges of every range, one value
       beyond each edge, every single bit and random legal values, then
       writes to read-only, unmapped and command registers with illegal
       values. After each write ``cfg_o`` and the read-back are checked,
       and ``cfg_o`` must not change one clock after the request.
   * - ``regfile/status``
     - Every status register against random status inputs, with the sign
       extension of d and the trims written out by hand
   * - ``regfile/read_timing``
     - A counter read in the clock in which the counter increments
   * - ``regfile/coef``
     - Writes to the inactive and active bank, the swap command and the
       new active bank after a cycle start, with the answer timing
   * - ``regfile/fault_clear``
     - Clear with nothing latched, refused while ADC lost persists, granted
       after it ends
   * - ``regfile/reset_mid``
     - Reset with a coefficient write in flight, and a read in the first
       clock after reset
   * - ``regfile/random``, ``regfile/random_seed9``
     - 3000 random requests against the testbench's map
   * - ``regfile/header``
     - Regenerates ``include/bvr_regs.h`` and compares it with the
       committed file, and checks every reset value in the header against
       the reads after reset
   * - ``regfile/telemetry_average``, ``regfile/telemetry_latest``
     - Averages for k of 0, 1, 2, 6 and 15 (full-scale samples), a shift
       change in mid-block, rounding of halves and the limits of the
       output voltage, in the default and the ``TELEMETRY_AVG`` = 0 build

In ``bvr_top`` the register file sits behind the I2C target and takes the
status of every unit, and telemetry takes the balance unit's current
samples. The top-level register tests reach it through the I2C pins.
