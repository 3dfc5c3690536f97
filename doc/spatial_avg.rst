Spatial averaging
=================

The spatial averaging unit adds the autocorrelation sums of neighbouring gates and lines of the color box.
It takes one ensemble beat per gate from the autocorrelation unit and delivers one line beat per gate and line
to the estimator, with the sums and the number of taps that went into them.

Arithmetic
----------

The result is defined by the exact integer sums below. Nothing is rounded or saturated.

Box and inputs
~~~~~~~~~~~~~~

The box of a frame is gates 0 to G-1 of the frame's lines 0 to F·B-1, where line = slot·B + beam. The input
values a[l][g] = (R0, R1_re, R1_im) of line l and gate g are the autocorrelation sums in units of 2^-10 LSB^2.
R0 is unsigned, R1_re and R1_im are signed, and each is below 2^52 in magnitude.

A line is inside the box when it belongs to a well-formed group of the frame. The lines of a dropped slot, the
lines of the slots that an abort token closes, lines below 0 and lines past the frame's last line are
outside. A dropped slot is therefore a border on both of its sides, and the line next to it is treated as if
it were at the edge of the box. Lines of different groups of one frame are neighbours, so lateral windows
cross group boundaries inside a frame but never a frame boundary.

Windows
~~~~~~~

The axial kernel Ka (1 to 15 gates) and the lateral kernel Kl (1 to 3 lines) come from the frame's
configuration. A window of K taps covers the offsets below. Odd windows are centred, and even windows reach
one tap further towards lower indices.

.. list-table::
   :header-rows: 1

   * - K
     - Lowest offset
     - Highest offset
   * - odd
     - -(K-1)/2
     - (K-1)/2
   * - even
     - -K/2
     - K/2-1

The lateral kernel Kl = 2 therefore covers lines l-1 and l, and Kl = 3 covers l-1, l and l+1. The axial kernel
Ka = 4 covers gates g-2 to g+1.

Sums
~~~~

For every gate g of every line l inside the box:

.. code-block:: none

   T(l, g)      = set of taps (l', g') with l' - l in the lateral window, g' - g in the axial window,
                  line l' inside the box and 0 <= g' <= G-1
   R0(l, g)     = sum over T(l, g) of a[l'][g'].R0
   R1_re(l, g)  = sum over T(l, g) of a[l'][g'].R1_re
   R1_im(l, g)  = sum over T(l, g) of a[l'][g'].R1_im
   taps(l, g)   = number of taps in T(l, g)

The sums are carried in SumW = 59 bits (R0 unsigned, R1_re and R1_im two's complement). At most 45 taps
of values below 2^52 cannot reach 2^58, so the sums never wrap. The tap count lies between 1 and 45 and is
the product of the axial and lateral counts, because G does not change inside a frame. Ka = 1 and Kl = 1
pass every input through unchanged with taps = 1.

Because every sum is exact and every input has R0 >= |R1_re| and R0 >= |R1_im|, so does every output.
