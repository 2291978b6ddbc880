I2C target
~~~~~~~~~~

``bvr_i2c_target`` is a small bit-serial engine that runs entirely in the
384 MHz domain. We never clock anything from SCL. Each line goes through
``bvr_i2c_filter`` (synchronizer and spike filter), and the engine works on
the filtered levels and on one-clock rise and fall pulses. Everything the
target does on the bus happens at a filtered SCL edge or a fixed number of
clocks after one, which keeps the timing easy to reason about in clocks.

Line filter
^^^^^^^^^^^

``bvr_i2c_filter`` puts the line through ``bvr_sync`` (reset to 1, the
released level) and then a 5-bit counter. The counter runs while the
synchronized line differs from the filtered level and clears as soon as it
agrees again. When it has seen the new level in 21 consecutive clocks, the
filtered level flips and a rise or fall pulse comes out of a flop in the
same clock. A pulse on the pin therefore needs more than 20 clocks
(52 ns) to get through, and the delay from the first clock edge that
samples a change to the filtered edge is 22 clocks on both lines.

Note that the two lines have exactly the same delay. That matters more
than the delay itself, because the engine only ever compares SDA against
SCL.

START and STOP
^^^^^^^^^^^^^^

An SDA edge while SCL is high opens a 48-clock window and remembers which
way SDA went. If SCL falls inside the window we drop it, because that was
a data change racing a slow SCL fall. If SCL is still high when the window
closes, we raise ``start_seen`` or ``stop_seen`` for one clock. A new SDA
edge inside the window restarts it with the new direction, so a STOP
followed quickly by a START ends up as a START, which has the same effect
on us.

The window costs latency only at a START, and 48 clocks (125 ns) fit well
inside the 260 ns START hold time of Fast-mode Plus. It also covers an SCL
fall time of 120 ns with an SDA change at zero hold.

Byte engine
^^^^^^^^^^^

The engine has a state for the byte in progress and a bit count
``bits_q``, which counts SCL rises since the start of the byte. A rise
with ``bits_q`` below 8 shifts the filtered SDA into ``shift_q``. The rise
of the ninth bit clears the count and moves to the next byte's state.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - State
     - At the fall after the eighth bit
     - At the rise of the ninth bit
   * - ``I2C_IDLE``
     - nothing
     - nothing
   * - ``I2C_ADDRESS``
     - ACK on a match, otherwise back to idle
     - ``I2C_READ_MSB`` or ``I2C_POINTER`` from the direction bit
   * - ``I2C_POINTER``
     - load the pointer, ACK
     - ``I2C_WRITE_MSB``
   * - ``I2C_WRITE_MSB``
     - keep the byte in ``msb_q``, ACK
     - ``I2C_WRITE_LSB``
   * - ``I2C_WRITE_LSB``
     - hold SCL, send the write request, ACK from the answer
     - ``I2C_WRITE_MSB``
   * - ``I2C_READ_MSB``, ``I2C_READ_LSB``
     - release SDA for the controller's ACK
     - the other read state on ACK, idle on NACK

Reads ask the register file at the fall that opens the first bit of
``I2C_READ_MSB`` (``bits_q`` of 0), which is the fall after the ninth bit
of the read address or of an acknowledged second byte. Every other fall in
a read state picks the next bit of ``read_data_q``, most significant
first. A refused write sends the engine to idle when the answer comes, so
the rest of the transfer is ignored. A START or STOP resets the state and
both outputs in the clock it is seen.

Here is a register write as the engine sees it, with the edges counted from
the first clock that samples the SCL fall after the eighth bit of the
second byte:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Edge
     - What happens
   * - 22
     - the filtered SCL falls
   * - 23
     - ``scl_oe_q`` and ``req_valid_q`` set, the drive is pending on the
       answer
   * - R + 1
     - the answer is taken, the pointer advances unless it is refused
   * - max(70, R + 1)
     - ``sda_oe_q`` takes ACK or NACK, the release timer starts
   * - max(70, R + 1) + 480
     - ``scl_oe_q`` clears

SDA drive and clock stretching
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Every filtered SCL fall in an active state books one SDA change: the value
(``drive_value_q``), whether it waits for the register file
(``drive_on_rsp_q``), and a 9-bit timer loaded with 1. The change is made
when the timer reaches 47, which puts it 48 clocks after the filtered edge,
and only while the filtered SCL is still low. A rise drops a booked change
that has not been made yet. That only happens if the controller runs its
low time below the specification, and changing SDA then would look like a
START or STOP to everyone on the bus.

At a stretch point the fall also sets ``scl_oe_q`` and sends the request.
The answer can come before or after the 48 clocks. If it comes early, we
turn it into ``drive_value_q`` at once. If it comes late, the drive value
is taken straight from ``rsp_i`` in the clock of the strobe. Once SDA has
changed at a stretch point, the same timer counts 480 clocks and then
``scl_oe_q`` clears. We keep a fixed 480 clocks rather than waiting to see
SDA settle, because a line held by a misbehaving device would otherwise
hang the bus with SCL held by us.

No request is ever cut short. A request only goes out while we hold SCL
low, and a START or STOP needs SCL high, so ``outstanding_q`` always clears
before the next condition can be seen. An assertion checks exactly that.

Registers
^^^^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 26 10 64

   * - Register
     - Width
     - Meaning
   * - ``window_q``, ``window_start_q``, ``window_count_q``
     - 1, 1, 6
     - START and STOP window, its direction and its clock count
   * - ``state_q``
     - 3
     - Byte in progress (``i2c_state_e``)
   * - ``bits_q``
     - 4
     - SCL rises in the byte, 0 to 8
   * - ``shift_q``, ``msb_q``
     - 8, 8
     - Received byte and the held first byte of a write
   * - ``pointer_q``
     - 8
     - Register pointer
   * - ``read_data_q``
     - 16
     - Read answer being sent
   * - ``req_valid_q``, ``req_q``, ``outstanding_q``
     - 1, 25, 1
     - Request strobe, request and the wait for its answer
   * - ``timer_q``
     - 9
     - Clocks since the last fall or since the SDA change at a stretch
   * - ``drive_pending_q``, ``drive_value_q``, ``drive_on_rsp_q``
     - 1, 1, 1
     - Booked SDA change
   * - ``releasing_q``, ``scl_oe_q``, ``sda_oe_q``
     - 1, 1, 1
     - SCL release count running, and both line outputs

Every path is a few levels of logic, the widest being the 9-bit timer
compares, far inside a clock.

Reset
^^^^^

Reset leaves both filtered levels high, so the engine sees an idle bus and
a START right after reset gets through. The price is that a reset ending
while SDA is low and SCL high looks like a START to us. We accept that,
because the next byte must still match our address before we drive the
bus, and the controller's next START or STOP puts us back in step.

Assertions
^^^^^^^^^^

The target checks that there is at most one request outstanding, that
the request strobe is one clock, that
SCL is held while a request is outstanding, that SDA never changes while
the filtered SCL is high, that no START or STOP is seen while we hold SCL,
and that the outputs are never unknown. A response strobe without a
request is ignored, as the specification allows, so it is only a cover
point. The filter checks that its level only moves with a rise or fall
pulse.

Verification
^^^^^^^^^^^^

The target is linted and elaborated with the rest of the design
(``make lint``, ``make elab``). Its unit testbench is in
``dv/unit/i2c_target``. It drives the pins through the I2C controller
bus-functional model, with rise times on the released lines, answers the
requests from a register stand-in with random delays, and checks every
edge count of the specification at 100 kHz, 400 kHz and 1 MHz.
