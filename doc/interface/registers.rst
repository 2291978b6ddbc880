Register map
------------

Software reaches the block through 16-bit registers behind the I2C target,
at 8-bit addresses. Every setting of ``bvr_cfg_t`` has a register that can
be written and read back. Status registers show the units' status as it
stands when the read is taken, and command registers start an action when
written. The map is grouped by unit in blocks of 16 addresses, with the
free addresses of each block left for later registers.

Access kinds
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Access
     - Meaning
   * - RW
     - Setting. A legal write replaces the whole register. A read returns
       the value in force.
   * - RO
     - Status. A write is refused.
   * - CMD
     - Command. The only legal value is 1, which starts the action. A read
       returns 0 and is not an error.

A write is *refused* (the target NACKs it) and changes nothing when the
address is unmapped or read-only, when a bit outside the register's fields
is set, when a field is outside its legal range, when it names a
coefficient of the active bank, or when it is a fault clear that the
protection unit refuses. A field without a stated range takes every value
of its width. Reserved bits read as 0.

A read of an unmapped address answers with error set and data 0. A read
cannot be NACKed by the target, so software sees 0x0000 there. Reads of
mapped registers never set error.

Request timing
~~~~~~~~~~~~~~

The register file takes one request at a time on its request port. For a
request strobe in clock t:

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Request
     - Timing
   * - Read
     - The data are taken from the settings and status inputs of clock
       t + 1 and answered in clock t + 2.
   * - Setting write
     - The new value is on ``cfg_o`` from clock t + 2, answered in t + 2.
   * - ``BANK_SWAP``
     - ``swap_req_o`` pulses in clock t + 2, answered in t + 2.
   * - Coefficient write
     - Presented to the coefficient bank in clock t + 2 and judged there,
       answered in t + 4 with error set if the bank refused it.
   * - ``FAULT_CLEAR``
     - ``fault_clear_o`` pulses in clock t + 2 and the protection unit
       grants or refuses it in that clock. Answered in t + 4 with error set
       if it was refused.
   * - Refused for address, range or reserved bits
     - Answered in t + 2, nothing is presented to any unit.

Every request is therefore answered within 4 clocks. The answer strobe
never comes in the request clock, and no second request may be made before
the answer.

Identification and sequencer
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 18 8 10 56

   * - Addr
     - Name
     - Access
     - Reset
     - Fields
   * - 0x00
     - ``ID``
     - RO
     - 0xB801
     - [15:8] device ID 0xB8, [7:0] revision 0x01
   * - 0x01
     - ``OPERATION``
     - RW
     - 0x0001
     - [0] ``seq.operation`` (1 is on)
   * - 0x02
     - ``SEQ_CONFIG``
     - RW
     - 0x0003
     - [2:0] ``seq.fresh_skip``
   * - 0x03
     - ``SEQ_STATUS``
     - RO
     - 0x0000
     - [2:0] state (0 OFF, 1 SOFT_START, 2 ON, 3 SOFT_STOP, 4 FAULT),
       [3] switching, [4] OV armed, [5] UV armed

Protection
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 18 8 10 56

   * - Addr
     - Name
     - Access
     - Reset
     - Fields
   * - 0x10
     - ``OC_PHASE``
     - RW
     - 0x06FA
     - [7:0] ``prot.oc_phase_level``, [11:8] ``prot.oc_phase_debounce``
   * - 0x11
     - ``OC_TOTAL``
     - RW
     - 0x45A0
     - [10:0] ``prot.oc_total_level``, [15:12] ``prot.oc_total_debounce``
   * - 0x12
     - ``OV``
     - RW
     - 0x02FA
     - [7:0] ``prot.ov_level``, [11:8] ``prot.ov_debounce``
   * - 0x13
     - ``OV_CLEAR``
     - RW
     - 0x0050
     - [7:0] ``prot.ov_clear_level``
   * - 0x14
     - ``UV``
     - RW
     - 0x08C8
     - [7:0] ``prot.uv_level``, [11:8] ``prot.uv_debounce``
   * - 0x18
     - ``FAULT_STATUS``
     - RO
     - 0x0000
     - [4:0] latched causes, [12:8] first causes, [15] clear refused
   * - 0x19
     - ``FAULT_OC_PHASES``
     - RO
     - 0x0000
     - [7:0] phases whose own overcurrent count tripped
   * - 0x1A
     - ``FAULT_CLEAR``
     - CMD
     - 0x0000
     - [0] write 1 to clear the fault latch

The cause fields of ``FAULT_STATUS`` use one bit per cause: [0]
``oc_phase``, [1] ``oc_total``, [2] ``ov``, [3] ``uv``, [4] ``adc_lost``
(bits 8 to 12 for the first causes).

Reference generator
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 18 8 10 56

   * - Addr
     - Name
     - Access
     - Reset
     - Fields
   * - 0x20
     - ``VID``
     - RW
     - 0x0500
     - [10:0] ``ref_gen.vid``, 960 to 1920
   * - 0x21
     - ``SOFT_START_RATE``
     - RW
     - 0x02AB
     - [15:0] ``ref_gen.soft_start_rate``, 1 to 65535
   * - 0x22
     - ``SLEW_RATE``
     - RW
     - 0x1555
     - [15:0] ``ref_gen.slew_rate``, 1 to 65535
   * - 0x23
     - ``SOFT_STOP_RATE``
     - RW
     - 0x02AB
     - [15:0] ``ref_gen.soft_stop_rate``, 1 to 65535
   * - 0x24
     - ``AVP_HYSTERESIS``
     - RW
     - 0x0000
     - [3:0] ``ref_gen.avp_hysteresis``
   * - 0x28
     - ``REF_VREF``
     - RO
     - 0x0000
     - [10:0] reference code (status ``vref``)
   * - 0x29
     - ``REF_TARGET``
     - RO
     - 0x0500
     - [10:0] target code (status ``target``)
   * - 0x2A
     - ``REF_STATUS``
     - RO
     - 0x0000
     - [0] at target, [1] moving, [2] VID range error

For example, to move the rail from the boot VID to 1.0 V, software writes
1600 (0x0640) to ``VID``, and ``REF_VREF`` then climbs at the slew rate
until ``REF_STATUS`` shows at target. The VID range error flag cannot be
set through this map, because a VID outside 960 to 1920 is refused. A
rate of 0 would stop a ramp for good, so it is refused too.

Compensator and coefficient banks
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 18 8 10 56

   * - Addr
     - Name
     - Access
     - Reset
     - Fields
   * - 0x30
     - ``COMP_U_MIN``
     - RW
     - 0x0000
     - [12:0] ``comp.u_min``
   * - 0x31
     - ``COMP_U_MAX``
     - RW
     - 0x07FF
     - [12:0] ``comp.u_max``
   * - 0x32
     - ``COMP_KFF``
     - RW
     - 0x6D3A
     - [15:0] ``comp.kff``
   * - 0x33
     - ``BANK_SWAP``
     - CMD
     - 0x0000
     - [0] write 1 to request a coefficient bank swap
   * - 0x34
     - ``BANK_STATUS``
     - RO
     - 0x0000
     - [0] active bank
   * - 0x35
     - ``COMP_STATUS``
     - RO
     - 0x0000
     - [0] bank of the last update, [1] saturated low, [2] saturated high
   * - 0x36
     - ``COMP_DUTY``
     - RO
     - 0x0000
     - [12:0] u of the last update
   * - 0x38 to 0x3B
     - ``COEF0_KP``, ``COEF0_KI``, ``COEF0_KD``, ``COEF0_KF``
     - RW
     - 0x1400, 0x05C3, 0x0D00, 0x999A
     - [15:0] coefficient of bank 0, refused while bank 0 is active
   * - 0x3C to 0x3F
     - ``COEF1_KP``, ``COEF1_KI``, ``COEF1_KD``, ``COEF1_KF``
     - RW
     - 0x1400, 0x05C3, 0x0D00, 0x999A
     - [15:0] coefficient of bank 1, refused while bank 1 is active

``COMP_U_MIN`` above ``COMP_U_MAX`` is accepted, with the effect that the
compensator section states. The usual sequence for new coefficients is to
write the four registers of the inactive bank, write 1 to ``BANK_SWAP``
and poll ``BANK_STATUS`` until it shows the new bank, which takes at most
one switching cycle (512 clocks) after the swap request.

Front end and load-step detector
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 18 8 10 56

   * - Addr
     - Name
     - Access
     - Reset
     - Fields
   * - 0x40
     - ``ADC_LOST_CLOCKS``
     - RW
     - 0x0040
     - [7:0] ``front_end.adc_lost_clocks``, 17 to 255
   * - 0x41
     - ``FRONT_END_STATUS``
     - RO
     - 0x0000
     - [7:0] spacing-error count, [8] ADC lost
   * - 0x44
     - ``DET_D``
     - RO
     - 0x0000
     - [15:0] last d, two's complement, sign-extended from 13 bits
   * - 0x45
     - ``DET_STATUS``
     - RO
     - 0x0000
     - [0] filled
   * - 0x48
     - ``DET_WINDOW``
     - RW
     - 0x0124
     - [3:0] ``detect.window`` M, 1 to 8, [7:4] ``detect.delay`` D, 1 to
       8, [10:8] ``detect.confirm`` C
   * - 0x49
     - ``DET_STEP_LEVEL``
     - RW
     - 0x0010
     - [11:0] ``detect.step_level``, 1 to 4095
   * - 0x4A
     - ``DET_STEP_EXIT``
     - RW
     - 0x0006
     - [11:0] ``detect.step_exit_level``
   * - 0x4B
     - ``DET_RELEASE_LEVEL``
     - RW
     - 0x0014
     - [11:0] ``detect.release_level``, 1 to 4095
   * - 0x4C
     - ``DET_RELEASE_EXIT``
     - RW
     - 0x0000
     - [11:0] ``detect.release_exit_level``
   * - 0x4D
     - ``DET_RELOCK_LEVEL``
     - RW
     - 0x0018
     - [11:0] ``detect.relock_step_level``, 1 to 4095
   * - 0x4E
     - ``DET_PREDICT``
     - RW
     - 0x0125
     - [3:0] ``detect.predict_shift``, [6:4] ``detect.predict_latency``,
       [8] ``detect.predict_en``

A step, release or relock level of 0 would confirm an event on every
sample, so it is refused.

Fast response
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 18 8 10 56

   * - Addr
     - Name
     - Access
     - Reset
     - Fields
   * - 0x50
     - ``FAST_ENABLE``
     - RW
     - 0x0001
     - [0] ``fast.enable``
   * - 0x51
     - ``FAST_STEP_CLOCKS``
     - RW
     - 0x6008
     - [7:0] ``fast.step_min_clocks``, 1 to 255, [15:8]
       ``fast.step_max_clocks``, at least the minimum
   * - 0x52
     - ``FAST_RELEASE_MAX``
     - RW
     - 0x03FF
     - [9:0] ``fast.release_max_clocks``, 1 to 1023
   * - 0x53
     - ``FAST_LOCKOUT``
     - RW
     - 0x00C0
     - [9:0] ``fast.lockout_clocks``
   * - 0x54
     - ``FAST_GAIN``
     - RW
     - 0x0E15
     - [7:0] ``fast.step_gain``, [15:8] ``fast.slope_gain``
   * - 0x55
     - ``FAST_FOLLOW``
     - RW
     - 0x000C
     - [7:0] ``fast.follow_margin``
   * - 0x58
     - ``FAST_STATUS``
     - RO
     - 0x0000
     - [1:0] mode (0 LINEAR, 1 STEP, 2 RELEASE), [2] lockout
   * - 0x59
     - ``FAST_STEP_COUNT``
     - RO
     - 0x0000
     - [15:0] confirmed steps, saturating
   * - 0x5A
     - ``FAST_RELEASE_COUNT``
     - RO
     - 0x0000
     - [15:0] confirmed releases, saturating

DPWM
~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 18 8 10 56

   * - Addr
     - Name
     - Access
     - Reset
     - Fields
   * - 0x60
     - ``DPWM_TON_MIN``
     - RW
     - 0x0008
     - [8:0] ``dpwm.ton_min``, 0 to 127
   * - 0x61
     - ``DPWM_TOFF_MIN``
     - RW
     - 0x0010
     - [8:0] ``dpwm.toff_min``, 0 to 127
   * - 0x62
     - ``DPWM_DITHER``
     - RW
     - 0x0001
     - [0] ``dpwm.dither_en``
   * - 0x63
     - ``DPWM_POPULATED``
     - RW
     - 0x0008
     - [3:0] ``dpwm.populated``, 1 to 8

The minimum times are limited to 127 clocks each so that their sum always
fits the shortest transition cycle (256 clocks).

Current balance and load line
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 18 8 10 56

   * - Addr
     - Name
     - Access
     - Reset
     - Fields
   * - 0x70
     - ``BAL_CONFIG``
     - RW
     - 0x00A1
     - [0] ``balance.enable``, [7:4] ``balance.gain_shift``
   * - 0x71
     - ``BAL_TRIM_LIMIT``
     - RW
     - 0x0040
     - [9:0] ``balance.trim_limit``, 0 to 511
   * - 0x72
     - ``BAL_TOTAL``
     - RO
     - 0x0000
     - [10:0] total current of the active phases, 0.125 A per LSB
   * - 0x78 to 0x7F
     - ``BAL_TRIM0`` to ``BAL_TRIM7``
     - RO
     - 0x0000
     - [15:0] trim of phase 0 to 7, duty LSB, two's complement,
       sign-extended from 10 bits
   * - 0x80
     - ``LL_CONFIG``
     - RW
     - 0x0490
     - [0] ``load_line.enable``, [7:4] ``load_line.filter_shift``,
       [11:8] ``load_line.hysteresis``
   * - 0x81
     - ``LL_RESISTANCE``
     - RW
     - 0x0040
     - [7:0] ``load_line.resistance``
   * - 0x82
     - ``LL_AVP``
     - RO
     - 0x0000
     - [8:0] AVP offset, reference LSB

Phase management
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 18 8 10 56

   * - Addr
     - Name
     - Access
     - Reset
     - Fields
   * - 0x90
     - ``PH_ENABLE``
     - RW
     - 0x0001
     - [0] ``phase.enable``
   * - 0x91
     - ``PH_ADD_LEVEL``
     - RW
     - 0x0060
     - [10:0] ``phase.add_level``
   * - 0x92
     - ``PH_DROP_LEVEL``
     - RW
     - 0x0040
     - [10:0] ``phase.drop_level``
   * - 0x93
     - ``PH_DWELL``
     - RW
     - 0x02EE
     - [15:0] ``phase.dwell_cycles``, 1 to 65535
   * - 0x94
     - ``PH_DROP_TIMEOUT``
     - RW
     - 0x00FF
     - [7:0] ``phase.drop_timeout_cycles``, 1 to 255
   * - 0x95
     - ``PH_ZERO_LEVEL``
     - RW
     - 0x0008
     - [7:0] ``phase.zero_level``
   * - 0x96
     - ``PH_MIN_ACTIVE``
     - RW
     - 0x0001
     - [3:0] ``phase.min_active``, 1 to 8
   * - 0x98
     - ``PH_STATUS``
     - RO
     - 0x0008
     - [3:0] active phase count, [4] dropping

These registers exist in every build. With ``PHASE_MGMT`` = 0 they are
written and read back as usual but have no effect. The two levels are
checked one register at a time, so a drop level at or above the add level
is accepted. The phase manager needs the drop level below the add level,
and software must keep that order when it moves both. ``PH_MIN_ACTIVE``
is checked against its own range only, so a floor above ``DPWM_POPULATED``
is accepted and acts as the populated count. A write of 0 is refused and
the floor in force stays, because a floor of 0 would let a drop take the
last active phase.

Telemetry
~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 18 8 10 56

   * - Addr
     - Name
     - Access
     - Reset
     - Fields
   * - 0xA0
     - ``TELEM_CONFIG``
     - RW
     - 0x0006
     - [3:0] ``telemetry.average_shift`` k, 2^k samples per average
   * - 0xA1
     - ``TELEM_VOUT``
     - RO
     - 0x0000
     - [10:0] output voltage, 0.625 mV per LSB
   * - 0xA2
     - ``TELEM_IOUT``
     - RO
     - 0x0000
     - [10:0] total current, 0.125 A per LSB
   * - 0xA3
     - ``TELEM_DUTY``
     - RO
     - 0x0000
     - [12:0] compensator output u, duty LSB
   * - 0xA8 to 0xAF
     - ``TELEM_IPHASE0`` to ``TELEM_IPHASE7``
     - RO
     - 0x0000
     - [7:0] current of phase 0 to 7, 0.125 A per LSB

Each telemetry channel takes one sample per strobe of its source:

.. list-table::
   :header-rows: 1
   :widths: 22 30 48

   * - Channel
     - Sample strobe
     - Sample value
   * - ``TELEM_VOUT``
     - accepted raw error sample (24 MS/s)
     - vref - e, limited to 0 to 2047. vref is the reference code of the
       strobe clock inside the block, which ``vref_o`` shows one clock
       later, in the clock after the strobe of ``raw_valid_o``
   * - ``TELEM_IOUT``
     - balance total strobe
     - total current of the active phases
   * - ``TELEM_IPHASE0`` to 7
     - balance total strobe
     - latest current sample of the phase, or 0 when the phase is outside
       the active phase count, both as they stand in the clock of the total
       strobe
   * - ``TELEM_DUTY``
     - compensator output strobe (6 MS/s)
     - u

In the default build each channel adds its samples in blocks of 2^k,
counted from reset. When a block is complete, the register takes the
block's mean rounded to the nearest code (halves round up), and the next
block starts with the next sample. With the strobe of the block's last
sample in clock t, the register shows the mean from clock t + 3 + d, where
d is the number of clocks that the sample waited for the shared adder.
The adder takes one sample per clock from clock t + 1 on, and the waiting
samples go in this order: output voltage, duty, then the total current and
phases 0 to 7 of one total strobe. So d is 0 for ``TELEM_VOUT``, 1 for
``TELEM_DUTY`` when an output voltage strobe came in the same clock and 0
otherwise, and for the current registers it is their place in the batch
(0 for ``TELEM_IOUT``, k + 1 for ``TELEM_IPHASEk``) plus the output
voltage and duty samples served ahead of them. For example, with no other
strobe nearby ``TELEM_IPHASE7`` shows its mean from clock t + 11. With
k = 0 every block is one sample and d is 0 for every register. The
register
keeps its value between blocks and is 0 until the first block of a channel
completes. The mean of samples that all lie in the register's range is in
that range, so an average never wraps, and it saturates at the range
limits if it ever had to.

A write that changes ``average_shift`` discards the blocks in progress on
every channel. With the write's request strobe in clock t, a sample whose
strobe comes in clock t or earlier is handled under the old k, and a block
that it completes still reaches the register. A sample strobed in clock
t + 1 is lost with its block, and the new blocks start with the first
sample strobed in clock t + 2 or later. A write that leaves k unchanged
restarts nothing.

The phase currents are read from the balance's latest codes in the clock
of the total strobe, while the total is the sum of the cycle-start
snapshot (see the current balance section). A phase strobe between the
cycle start and the total strobe therefore reaches ``TELEM_IPHASE`` one
cycle before ``TELEM_IOUT``, and the registers need not add up.

With ``TELEMETRY_AVG`` = 0 the averaging logic is left out. Each register
then takes its channel's latest sample in the second clock after its strobe,
``average_shift`` is written and read back as usual, and it has no effect.

A register holds the exact rounded mean of its block, so it is within
half a code of that mean. What a reader can expect against the real rail
is set by the samples themselves. ``TELEM_VOUT`` carries the ADC's
quantization (one code) and noise, reduced by averaging, and it pairs each
error sample with the reference of its strobe clock. The ADC converted
that sample about one sample period earlier, so during a reference ramp
``TELEM_VOUT`` leads the output by about one sample period of the ramp
(1.3 codes at 20 mV/us). ``TELEM_IOUT`` and the phase currents carry the
current-sense accuracy of the phase-current samples (0.125 A per code per
phase, taken at mid on-time, so they give the inductor's average current).

Concurrent updates
~~~~~~~~~~~~~~~~~~

A request and a hardware update can meet on the same state. The outcome is
fixed in every case below, with times counted from the request strobe in
clock t.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Case
     - Outcome
   * - ``FAULT_CLEAR`` while a latched cause persists
     - Refused (NACK). The latch is unchanged and the clear-refused flag
       is set.
   * - ``FAULT_CLEAR`` in the clock a new cause latches
     - The protection rules decide. A grant in clock t + 2 empties the
       latch, and a cause that a sample latches in that same clock is
       kept, so the write is acknowledged and ``FAULT_STATUS`` shows the
       new cause afterwards. A cause that latched before clock t + 2 and
       persists makes the clear refused.
   * - ``FAULT_CLEAR`` with nothing latched
     - Granted (ACK). Only the clear-refused flag is reset.
   * - ``FAULT_CLEAR`` in the clock of the sequencer's own clear request
     - Both are judged against the same persistence. Both are granted or
       both refused.
   * - ``VID`` written during a slew or a ramp
     - The new target replaces the old one in clock t + 4 and the
       reference moves from where it stands toward it at the rate of the
       present state, with no jump. The reference never restarts.
   * - A rate written during a ramp
     - The reference takes its next step at the new rate from where it
       stands.
   * - ``BANK_SWAP`` during STEP or RELEASE, or at any time
     - Taken at the first cycle start strictly after clock t + 2,
       whatever the mode. A swap in a fast mode changes the bank that the
       exit preload uses.
   * - ``BANK_SWAP`` while an earlier swap is pending
     - Merged with it, so the bank changes once, except when the request
       reaches the bank in the clock of the cycle start that takes the
       pending swap. Then the bank toggles again at the next cycle start.
   * - Coefficient write in the clock of a swap
     - Judged against the bank that is active in clock t + 2. In the
       clock of the cycle start that takes a swap, that is the bank before
       the swap, so a write to the bank that is about to become active is
       still accepted there.
   * - Coefficient write during STEP or RELEASE
     - Judged only by the bank rule. An accepted write to the inactive
       bank changes nothing the loop uses until a swap.
   * - Counter read in the clock the counter increments
     - The read returns the count as its unit shows it in clock t + 1. An
       increment in clock t + 1 shows from clock t + 2, so the next read
       sees it. Counts saturate and are never cleared by a read.
   * - Telemetry read in the clock a block completes
     - The read returns either the old or the new average, never a mix,
       because all 16 bits are taken in clock t + 1.
   * - ``DET_WINDOW`` written while the detector runs
     - A change of M or D restarts the detector's fill. A write that
       leaves M and D unchanged (for example one that only changes C)
       does not.
   * - Any other setting written while its unit uses it
     - The unit sees the new value from clock t + 2 and applies it by its
       own rules. The order is otherwise free.

Reset
~~~~~

Reset returns every setting to its reset value and both coefficient banks
to the default design with bank 0 active. It drops a request in progress
without an answer, because the I2C target is reset with it, and the first
request strobe after reset is taken normally.
