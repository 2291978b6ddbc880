Multiphase DPWM
---------------

Carrier and phases
~~~~~~~~~~~~~~~~~~

A master carrier counts 0 to 511 and wraps, starting at 0 in the first clock
after reset. The cycle-start strobe is high in every clock in which the
carrier is 0. With N active phases, phases 0 to N-1 are active and phase k
runs its own counter p_k = (carrier - o_k) mod 512 with the offset
o_k = round(k * 512 / N) from the table below. Phase k's own cycle starts
when p_k is 0.

.. list-table::
   :header-rows: 1

   * - N
     - offsets of phases 0 to N-1
   * - 1
     - 0
   * - 2
     - 0 256
   * - 3
     - 0 171 341
   * - 4
     - 0 128 256 384
   * - 5
     - 0 102 205 307 410
   * - 6
     - 0 85 171 256 341 427
   * - 7
     - 0 73 146 219 293 366 439
   * - 8
     - 0 64 128 192 256 320 384 448

Duty latch, dither and clamp
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The DPWM keeps the latest compensator output u (it takes each
``duty_valid`` strobe). At its own cycle start, phase k computes its count
for the cycle:

.. code-block:: text

   v      = sat(u + trim_k, 0, 8191)
   dither = 1 if dither_en and (v mod 16) > bitrev4(c_k) else 0
   n      = (v >>> 4) + dither
   n      = 0                    if n = 0
          = ton_min              if 0 < n < ton_min
          = L_k - toff_min       if n > L_k - toff_min
          = n                    otherwise

where c_k is the phase's 4-bit cycle count (0 after reset, one up at each of
its cycle starts, after use), bitrev4 reverses its bits, and L_k is the
length of this cycle (512 except in a transition cycle). Over 16 cycles the
dither adds exactly (v mod 16) counts, so the average duty has 13 bits.
Clamping comes after the dither, so dither can never produce a pulse
shorter than ``ton_min`` or an off time shorter than ``toff_min``.

Pulses and guards
~~~~~~~~~~~~~~~~~

In normal operation phase k wants its pin high while p_k < n and low
otherwise (trailing-edge modulation, the pulse starts at the cycle start).
The pin follows that wish under two guards: it rises only after it has been
low for at least ``toff_min`` clocks, and it falls only after it has been
high for at least ``ton_min`` clocks. A phase coming out of tri-state
counts as having been low long enough.

Offset changes
~~~~~~~~~~~~~~

When the active count changes, each phase that stays active takes its new
offset at its own next cycle start. That transition cycle has length
L = 512 + delta, where delta = o_new - o_old wrapped into -256 to 255, so it
never skips or doubles a pulse. A phase that becomes active stays
tri-stated until its p_k under the new offset is 0 and starts there. A phase
that becomes inactive ends its pulse (under the guards) and is tri-stated
at its next cycle start.

Driving, fault and fast modes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

In priority order:

1. Fault latched: no rising edge. A high pin falls once it has been high
   for ``ton_min`` clocks (at once if it already has). A low pin is held
   low while the protection asks for it (OV hold), and tri-stated otherwise.
2. Not switching (OFF, SOFT_START before switch-on, FAULT, after
   SOFT_STOP): a high pin falls under the on-time guard, then every phase
   is tri-stated. When switching starts, each active phase drives from its
   own next cycle start.
3. STEP: every populated phase is driven high in the next clock, whatever
   its carrier position. The guards do not apply.
4. RELEASE: every driven phase is driven low in the next clock, and a
   tri-stated phase stays tri-stated. The guards do not apply.
5. LINEAR: the pulses and guards above.

When a fast mode ends, each phase resumes its carrier. A phase that is high
and inside its on-window (p_k < n) stays high, any other high phase falls at
once, and its off-time count starts from that fall.

Outputs
~~~~~~~

``pwm_o`` and ``pwm_oe_o`` come from flops inside each channel. ``pwm_o`` is
0 whenever ``pwm_oe_o`` is 0. The channel's decision in clock t reaches the
pins in clock t + 1.
