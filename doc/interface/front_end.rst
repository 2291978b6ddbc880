Error front end
---------------

Every error strobe at the pins is checked against the previous *accepted*
strobe. A strobe that comes fewer than 16 clocks after the previous
accepted one is dropped: it is not forwarded, not decimated and not seen by
protection or sequencing, and the 8-bit spacing-error count (saturating at
255) goes up by one. The first strobe after reset is always accepted.

An accepted strobe at the pins in clock t appears on ``raw_valid_o`` and
``raw_data_o`` in clock t + 1 with the same code.

The decimator adds the accepted samples in groups of four, counted from
reset: samples 1 to 4 after reset form the first group, 5 to 8 the second,
and so on. The sum x = e1 + e2 + e3 + e4 is an 11-bit signed value, which
reads as the mean error with 2 fraction bits. It appears on
``dec_valid_o`` and ``dec_data_o`` in the clock after the group's fourth
sample appears on ``raw_valid_o``, so x is on the decimated stream one
clock after its last raw sample, and the decimated stream has a strobe
every 64 clocks in normal operation.

ADC lost starts to be watched at the first accepted strobe after reset,
so a slow ADC start is not a fault. From then on ADC lost is asserted while
``front_end.adc_lost_clocks`` or more clocks have passed since the last
accepted strobe (with the reset value, the 64th clock after a strobe with
no newer accepted strobe). It drops again with the next accepted strobe.
