Protection
~~~~~~~~~~

``bvr_protection`` runs five detectors side by side and feeds one fault
latch. Every detector is a saturating 4-bit count of consecutive samples
beyond its level. A cause is set in the latch in the clock after the
sample that brings its count to the debounce setting, except the total
overcurrent, whose sum needs a short pipeline. The latch only empties on a
granted clear, and a clear is only granted when none of the latched causes
persists.

Ports
^^^^^

.. list-table::
   :header-rows: 1
   :widths: 26 8 66

   * - Port
     - Dir
     - Use
   * - ``cfg_i``
     - in
     - Levels and debounce settings (``prot_cfg_t``)
   * - ``raw_valid_i``, ``raw_data_i``
     - in
     - Accepted raw error samples for OV, UV and the OV clear level
   * - ``isense_valid_i``, ``isense_data_i``
     - in
     - Per-phase current strobes and codes
   * - ``phase_driven_i``
     - in
     - Phases the DPWM drives, for the total and for clear persistence
   * - ``ov_arm_i``, ``uv_arm_i``
     - in
     - Arming from the sequencer
   * - ``adc_lost_i``
     - in
     - ADC lost from the front end
   * - ``clear_req_i``
     - in
     - Level request from the sequencer
   * - ``clear_cmd_i``
     - in
     - One-clock I2C clear command
   * - ``fault_o``
     - out
     - Fault latched
   * - ``hold_low_o``
     - out
     - OV hold, the DPWM drives latched phases low
   * - ``status_o``
     - out
     - Latched and first causes, ``oc_phases``, ``clear_refused``

Registers
^^^^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Register
     - Meaning
   * - ``oc_phase_count_q``
     - Eight counts, one per phase
   * - ``oc_total_count_q``, ``ov_count_q``, ``uv_count_q``
     - Detector counts, OV and UV held at 0 while disarmed
   * - ``latest_q``
     - Latest code of every driven phase, 0 for a phase not driven
   * - ``pair_q``, ``quad_q``
     - Adder tree stages of the total
   * - ``total_eval_q``
     - Marks the clocks whose total is to be compared
   * - ``last_err_q``
     - Latest raw sample, for OV persistence
   * - ``latched_q``, ``first_q``, ``oc_phases_q``
     - Fault latch and its records
   * - ``fault_q``, ``hold_low_q``, ``clear_refused_q``
     - Outputs

Total overcurrent
^^^^^^^^^^^^^^^^^

The total sums eight 8-bit codes into 11 bits. We register every level of
the tree, so the last stage holds only one add, the compare and the count.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Clock
     - Work
   * - t
     - Current strobes arrive, ``latest_q`` is written
   * - t + 1
     - Four pair sums from ``latest_q``
   * - t + 2
     - Two quad sums
   * - t + 3
     - Final add, compare with ``oc_total_level``, count
   * - t + 4
     - ``oc_total`` latched when the count reached the debounce setting

A total overcurrent therefore latches three clocks later than a per-phase
one. A phase that stops being driven has its code cleared in the next
clock, so a tri-stated phase never props the total up.

Overcurrent defaults
^^^^^^^^^^^^^^^^^^^^

The levels have to clear the current that a rated step leaves behind, not
just the rated current. After a step the inductors must carry the load and
recharge the output capacitors as well, so the total overshoots the new
load for a few microseconds. A 0 to 120 A step at eight phases peaks at a
total of 142.0 A with fast mode on and 159.5 A without
(top/step_grid_8ph_1v2_large). The total level is 1440
(180 A), 1.5 times the rated current of eight phases, which leaves 20.5 A
over the higher of the two. The measured peaks and their headroom are
tabled in the specification (Protection, Recovery currents).

STEP does not split the surplus evenly. The phases sit at different points
of their carriers when STEP starts and ends, so one phase can carry well
above its share. In the step grids the inductor current of one phase peaks
at 23.4 A with fast mode on and 28.1 A without, against 15 A a phase at
the rated 120 A.

The per-phase level cannot move far, because the 8-bit sample saturates at
255 (31.875 A) and a level of 255 would turn the check off. We take 250
(31.25 A), so a saturated sample still counts, with a debounce of 6. A
phase must be past 31.25 A at mid on-time for six switching cycles in a
row (8 us) before ``oc_phase`` latches. A real overload keeps a phase high
for far longer than that and still trips, and anything faster is the
power stage's own cycle-by-cycle limit. In the recovery of the step grids
no sample passes 151, and the ramps from one and two active phases reach
246 (top/ramp_from_shed_1ph_120a_40aus).

A rated release at 0.6 V is the other case. After a 120 A release the
phases must ramp down at Vout / L, only 4 A/us each with the low side on,
32 A/us for eight phases. The full 120 A falling at 32 A/us leaves about
225 uC on 1.5 mF, 150 mV, and the case work of the design review (row AC)
put the worst rated release above 130 mV. The OV level is therefore 250
(156.25 mV), above that physical bound. The window of the error ADC ends
at 160 mV, so OV acts mostly on a rail that is driven high from outside or
an ADC pinned at -256, which is still beyond the level. The worst measured
release, 140.1 mV at eight phases and 0.6 V (top/release_rated_8ph_0v6),
stays 16.1 mV under it.

The phase sample is taken at mid on-time and gives the average inductor
current, not the ripple peak, so both levels compare against averages. The
inductor peak is higher by half the ripple, 4.8 A per phase at 1.2 V and
2.5 A at 0.6 V, which the power stage must carry in any case.

Latch, hold and clear
^^^^^^^^^^^^^^^^^^^^^

The latch ORs in every cause as it trips. ``first_q`` takes the causes of
the clock in which the latch goes from empty to set, so two causes that
trip together are both recorded. ``hold_low_q`` is set in the clock in
which OV latches and released in the clock after the first raw sample with
-e below the OV clear level. With the defaults (OV level 250, clear level
80), an output 158 mV high (e = -253) latches OV after two samples and the
phases are held low. A later sample of e = -80 keeps the hold, and e = -79
releases it and the phases go tri-state.

The clear logic looks at the causes that are latched. OV persists while the
latest raw sample has -e at or above the clear level, ADC lost while it is
asserted, and the overcurrent and UV causes while any phase is driven. The
sequencer's request and the I2C command both grant in the clock they are
seen if nothing persists. A grant empties the latch, the records, the hold
and every count, and a sample that arrives in the same clock is counted on
top of the emptied state, so a real fault is never dropped by a clear. A
refused I2C command sets ``clear_refused``, and any grant resets it.

Verification
^^^^^^^^^^^^

The testbench (``dv/unit/protection``) carries a cycle model written from
the specification and compares the fault, the hold and the whole status
with it on every clock. Each directed test also checks its own expected
clock.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - What it shows
   * - ``oc_phase``
     - The defaults (250 with a debounce of 6, OV 250). Five samples over
       the level, then one at the level, no fault, 30 A held for 20
       samples, no fault, and six over latches the clock after the sixth,
       only that phase marked
   * - ``oc_total``
     - Total at the default level (1440) on six driven phases with the
       tri-stated ones reporting, and on seven phases none of which is past
       its own level, three evaluations over, code dropped when a phase
       stops being driven, latch exactly four clocks after the strobe
   * - ``ov``, ``uv``
     - Disarmed, at the level, one below the debounce, then at the
       debounce, and for OV 150 mV (-240) held without a fault. OV hold
       kept at the clear level and released below it
   * - ``adc_lost``
     - Latches at once, clear refused while asserted, granted when it drops
   * - ``debounce_zero``
     - Settings of 0 act as 1
   * - ``ov_clear``
     - Level request refused while -e >= 80, granted the clock after the
       first sample at 79
   * - ``oc_uv_clear``
     - OC and UV clears refused while any phase is driven, granted once
       none is, I2C refusal on the way
   * - ``i2c_clear``
     - Command refused while OV persists, granted after, and granted with
       nothing latched
   * - ``multi_cause``
     - Causes collected after the first, first kept, two causes in one
       clock both first
   * - ``reset_mid``
     - Reset in mid-count with the total pipeline busy, and a sample in the
       first clock after reset
   * - ``clear_counts``
     - A UV sample in the clock of a granted I2C clear counts from the
       emptied count, so UV latches on the eighth sample after the grant
   * - ``random``, ``random_seed2``
     - 40,000 clocks of random strobes, arming, driven phases, ADC lost,
       clears, settings and resets, every cause reached
