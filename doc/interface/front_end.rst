Error front end
---------------

Every error strobe at the pins is checked against the previous *accepted*
strobe. A strobe that comes fewer than 16 clocks after the previous
accepted one is dropped: it is not forwarded, not decimated and not seen by
protection or sequencing, and the 8-bit spacing-error count (saturating at
255) goes up by one. The first strobe after reset is always accepted.
Spacing is counted between the clocks in which the pins show the strobes,
so after an accepted strobe in clock t a strobe in clock t + 15 is dropped
and one in clock t + 16 is accepted. A dropped strobe does not restart the
spacing. The count includes a dropped strobe of clock t from clock t + 1
on.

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
In clock terms, with N = ``front_end.adc_lost_clocks`` and the last
accepted strobe at the pins in clock t, ``adc_lost_o`` is high from clock
t + N on (N as it stands in the clock before). An accepted strobe at the pins in clock t' clears it in clock
t' + 1, the clock in which that strobe appears on ``raw_valid_o``. A
dropped strobe does not clear it. With a setting of 16 or less,
``adc_lost_o`` is therefore high for at least one clock in every normal
16-clock interval.

The status of the front end holds the spacing-error count and the
``adc_lost_o`` level.
