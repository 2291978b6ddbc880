I2C target
----------

Configuration and telemetry are reached through a 7-bit addressed I2C
target, ``bvr_i2c_target``. It follows the bus rules of "Chapter 7:
Peripheral Interfaces", section 7.5: both lines are open drain and
wired-AND, the target only ever pulls a line low, it handles repeated
START, and it stretches the clock after an acknowledge while the register
file works. Behind the bus the target talks to the register file through
a request and response port, one request at a time. The registers
themselves are specified with the register file.

Ports
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 6 14 62

   * - Port
     - Dir
     - Type
     - Function
   * - ``scl_i``, ``sda_i``
     - in
     - 1, 1
     - Line levels, asynchronous
   * - ``scl_oe_o``
     - out
     - 1
     - 1 pulls SCL low (clock stretching), from a flop
   * - ``sda_oe_o``
     - out
     - 1
     - 1 pulls SDA low, from a flop
   * - ``addr_i``
     - in
     - ``i2c_addr_t``
     - Own 7-bit address, a static strap (``i2c_addr_i`` at the top)
   * - ``req_valid_o``
     - out
     - 1
     - Request strobe, one clock
   * - ``req_o``
     - out
     - ``reg_req_t``
     - ``write``, ``addr`` (the register pointer) and ``wdata``. It is
       loaded with the strobe and held until the next one. ``wdata`` is 0
       on a read.
   * - ``rsp_valid_i``
     - in
     - 1
     - Response strobe, one clock, one or more clocks after the request
   * - ``rsp_i``
     - in
     - ``reg_rsp_t``
     - ``error`` and ``rdata``, valid with ``rsp_valid_i``

At most one request is outstanding. The register file must answer every
request with exactly one response, after any number of clocks. A response
strobe without an outstanding request is ignored, and so is one in the
clock of the request strobe itself.

Transfers
~~~~~~~~~

Registers are 16 bits wide and sent most significant byte first. An
8-bit register pointer selects the register. The pointer keeps its value
between transfers and is 0 after reset. It advances by one after every
register that is read or written, and wraps from 0xFF to 0x00.

A write transfer sends the address with the write bit, the pointer, and
then two bytes for each register. For example, with the target at 0x40,
writing 0x1234 to register 0x05 and 0x0001 to register 0x06 is::

   S 0x80 A 0x05 A 0x12 A 0x34 A 0x00 A 0x01 A P

A write transfer of the pointer alone only sets the pointer. A read
transfer sends the address with the read bit and reads two bytes for each
register, starting at the pointer. The normal read sets the pointer in a
write transfer and turns round with a repeated START. Reading registers
0x05 and 0x06 is::

   S 0x80 A 0x05 A Sr 0x81 A [0x12] A [0x34] A [0x00] A [0x01] N P

Bytes in brackets come from the target, and the A after them comes from
the controller. A read transfer without a pointer write first carries on
from wherever the pointer stands.

Address
~~~~~~~

The target acknowledges an address byte only when its seven address bits
equal ``addr_i``, in either direction. On any other address the target
stays off the bus until the next START, and after a STOP it ignores the
bus until the next START. The general call address (0) is never
acknowledged, so a strap of 0 makes the target unreachable. 10-bit addressing is not supported, and
the strap must not be one of the 10-bit prefixes 0x78 to 0x7B.

Register write
~~~~~~~~~~~~~~

The pointer byte and the first data byte of each register are always
acknowledged. The pointer takes its new value when the pointer byte is
acknowledged. The first data byte is only held, and nothing reaches the
register file until the second byte has arrived.

After the eighth bit of the second byte, the target holds SCL low and
sends a write request with the pointer and both bytes. When the response
comes, the target drives the acknowledge bit and later releases SCL (see
`Clock stretching and request timing`_). A response without ``error`` is
acknowledged, and the pointer advances. A response with ``error`` means
the register file refused the write and changed nothing. The target then
does not acknowledge the byte, leaves the pointer where it was and ignores
the rest of the transfer: it acknowledges no further byte and sends no
request until the next START or STOP.

A transfer that ends after the first byte of a register, or anywhere
inside the second byte, writes nothing to that register. Registers
completed before it stay written.

Register read
~~~~~~~~~~~~~

After the acknowledge of the read address, and after each acknowledge by
the controller of the second byte of a register, the target holds SCL low
and sends a read request with the pointer. When the response comes, the
pointer advances, all 16 bits are kept, the target drives the most
significant bit of the first byte and then releases SCL. The second byte
is sent from the kept value without a request. The ``error`` flag of a
read response is ignored, and ``rdata`` is sent as it is.

The controller acknowledges or not every byte it reads. A not-acknowledge
ends the read: the target releases SDA for the ninth bit and leaves it
released, whatever the controller clocks, until the next START or STOP. A
read that ends after the first byte of a register has still read it, and
the pointer has advanced past it. The controller must not acknowledge the
last byte it wants. If it does, the target reads the next register (the
pointer advances again) and drives its first bit, which may hold SDA low
until the controller has clocked that byte out and not acknowledged it.

Clock stretching and request timing
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The target holds SCL low at exactly two points, each starting at an SCL
falling edge and ending once the register file has answered:

* for a write, after the eighth bit of the second byte of a register,
  while the register file takes the write (the ninth bit waits),
* for a read, after the ninth bit of the read address and after the ninth
  bit of each second byte that the controller acknowledges, while the
  register file returns the read data (the first bit of the next byte
  waits).

Each of them happens on every register, however fast the register file
answers. Outside these two points the target never holds SCL.

The timing below counts clock edges. Edge 0 is the first rising edge of
``clk_i`` at which ``scl_i`` shows the falling SCL level (two synchronizer
flops and the filter below put the filtered falling edge at edge 22).

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Edge
     - Event
   * - 23
     - ``scl_oe_o`` rises (at a stretch point), and ``req_valid_o`` is
       high in the clock that follows
   * - R
     - ``rsp_valid_i`` is high in the clock that follows edge R (R >= 24)
   * - max(70, R + 1)
     - ``sda_oe_o`` takes the acknowledge or the first data bit
   * - max(70, R + 1) + 480
     - ``scl_oe_o`` falls

At every other falling SCL edge, ``sda_oe_o`` takes the next bit at edge
70, which is 48 clocks after the filtered edge, and holds it until the
next falling edge. The target never changes ``sda_oe_o`` while the filtered
SCL is high. The 480 clocks (1.25 us) before SCL is released cover the
rise time of a released SDA line (1 us on a standard-mode bus) plus the
controller's data set-up time.

Line filter and START and STOP
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each line passes a two-flop synchronizer and then a spike filter, which
takes a new level only after the synchronized line has shown it in 21
consecutive clocks. A pulse shorter than 20 clocks (52 ns) is therefore
always ignored, and one of 23 clocks (60 ns) or longer always passes. Both
lines have the same delay, 22 clocks from edge 0 of a change to the
filtered change.

A bit is sampled from the filtered SDA in the clock in which the filtered
SCL rises. A change of the filtered SDA while the filtered SCL is high
starts a 48-clock window. If SCL is still high when the window ends, the
change is a START (SDA fell) or a STOP (SDA rose). If SCL falls within the
window, the change was data that came early against the target's view of
a slow SCL fall, and it is ignored. A second SDA change inside the window
restarts it, and only the last change counts. Counted at the pins, with
edge 0 the first clock edge that samples the SDA change, SCL must still be
sampled high at edge 48, and the target acts on the START or STOP at edge
71. An SCL fall first sampled at edge 48 or earlier makes the SDA change
data.

Controller timing
~~~~~~~~~~~~~~~~~

The target works up to 1 MHz (Fast-mode Plus). A controller meeting the
standard-mode, fast-mode or Fast-mode Plus timing meets every limit below.
The limits are at the target's pins, at its input thresholds.

.. list-table::
   :header-rows: 1
   :widths: 40 14 46

   * - Quantity
     - Limit
     - Reason
   * - SCL high time
     - >= 70 ns
     - Passes the filter
   * - SCL low time
     - >= 190 ns plus the SDA rise time plus the controller's own data
       set-up time
     - The target drives SDA 182 to 185 ns after SCL falls
   * - Data set-up time (SDA before SCL rises)
     - >= 10 ns
     - Two clocks of synchronizer skew between the lines
   * - Data hold time (SDA after SCL falls)
     - >= 0 ns
     - An early change inside the 48-clock window is still taken as data
   * - START hold time (SDA fall to SCL fall)
     - >= 140 ns
     - Covers the 48-clock window plus skew
   * - Repeated START set-up time (SCL rise to SDA fall)
     - >= 10 ns
     -
   * - SDA high before a repeated START
     - >= 60 ns
     - Passes the filter. After a bit that the target drove, SCL low time
       plus repeated START set-up time must therefore be at least 245 ns
       plus the SDA rise time
   * - STOP set-up time (SCL rise to SDA rise)
     - >= 10 ns
     -
   * - Bus free time (STOP to START)
     - >= 140 ns
     - The STOP is recognized before the next START
   * - Spike width
     - < 52 ns ignored
     - Filter

The target's own timing at the pins follows from the edge counts above:
data valid 182 to 185 ns after SCL falls (70 to 71 clocks), so its data
hold time is at least 182 ns, and a stretch starts 60 to 63 ns after SCL
falls, well inside the controller's low time. In silicon each figure can
move by one clock through the synchronizers.

Ends of transfers and reset
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A START or STOP at any bit position ends the transfer in progress, releases
both lines and, after a START, expects an address byte. A register whose
two bytes were not both received is not written. An acknowledged pointer
byte and registers already written keep their effect, and nothing else
changes.
A request is sent only while the target holds SCL low, and no START or STOP
can happen while SCL is low, so no request is ever cut off: the target
keeps SCL low until its response has arrived.

While reset is asserted both outputs are 0, ``req_valid_o`` is 0, the
pointer is 0 and no transfer is acknowledged. The target and the register
file share one reset. Reset ends with both filtered lines high (bus idle),
so a START that begins in the first clock after reset is seen and the
access works. If reset ends while another device holds SDA low with SCL
high, the target takes the filtered SDA falling for a START, because it
cannot tell the two apart. It then acknowledges only a following byte that
matches its address, and the controller's next START or STOP puts it back
in step. A controller that resets the target in the middle of a transfer
should therefore finish with a STOP before it addresses the target again.

The target has no bus time-out. A controller that stops clocking in the
middle of a byte leaves the target waiting for the next edge, START or
STOP, with SDA held only if it was sending a 0 bit or an acknowledge.
Arbitration, general call, 10-bit addressing and high-speed mode are not
supported.
