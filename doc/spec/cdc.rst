Chromatic-dispersion equalizer (tdr_cdc)
========================================

On a fiber link the received field has passed through chromatic dispersion,
an all-pass filter whose phase is quadratic in frequency. tdr_cdc removes it
in the sample domain between fe and tr. Each polarization is one complex
stream (XI + jXQ and YI + jYQ, fe's ``smp_t`` samples) of 2N samples per
clock. Every clock the unit forms one block of M = 4N samples per
polarization from the previous beat and the current one, takes a fully
parallel M-point FFT, multiplies bin k by the coefficient H[k], takes the
inverse FFT and keeps the last 2N samples as its output beat. This is
overlap-save with a block advance of 2N samples. One coefficient table
serves both polarizations, because dispersion is the same in both.

Software computes the table from the link's accumulated dispersion. Reset
loads the zero-dispersion table, which is a pure delay of N samples, so on a
free-space link the unit passes the samples through with a fixed delay and
at the scale fe set. The unit holds no adaptive state. It has a fixed
latency, ``cdc_latency(N)`` in ``tdr_pkg``, for every table.

In the receiver the unit sits between fe and tr. csr drives its table port,
mon counts its events, and tr takes its valid mark and starts its preset,
its loop and its lock timer only on valid beats. csr's registers CDC_CTRL,
CDC_STATUS, CDC_INDEX, CDC_COEF and CDC_SWAP_COUNT give software the table
port (the register map).

All sums below are exact integer sums unless a rounding or a saturation is
named. ``v >>> s`` is an arithmetic (floor) shift, ``rnd_s(v) = (v + 2^(s-1))
>>> s`` rounds half up, and ``sat_w(v)`` clamps v to the w-bit signed range.
L is log2(M) = log2(N) + 2, so L runs from 4 (N = 4) to 8 (N = 64).

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - type
     - meaning
   * - ``clk_i``, ``rst_ni``
     - in
     - logic
     - clock, asynchronous reset (active low)
   * - ``valid_i``
     - in
     - logic
     - the beat on ``x_i``, ``y_i`` carries valid samples
   * - ``x_i``, ``y_i``
     - in
     - ``smp_t [2N-1:0]``
     - fe's samples per polarization, sample 0 earliest
   * - ``req_i``
     - in
     - ``cdc_req_t``
     - table access: ``write``, ``swap``, ``read_standby``, ``index``,
       ``data``
   * - ``coef_o``
     - out
     - ``cdc_coef_t``
     - read data of the table access
   * - ``valid_o``
     - out
     - logic
     - the output beat came from a block of two valid input beats
   * - ``x_o``, ``y_o``
     - out
     - ``smp_t [2N-1:0]``
     - equalized samples, zero in a beat whose ``valid_o`` is low
   * - ``stat_o``
     - out
     - ``cdc_stat_t``
     - ``swap_pending`` (level), ``swap_done`` and ``saturated`` (pulses)

``cdc_coef_t`` holds ``re`` and ``im``, each 16-bit signed (``CDC_COEF_W``)
in Q1.14 (``CDC_COEF_FRAC``), so 16384 is 1.0 and the range is -2 to just
below 2. The index is ``CDC_INDEX_W`` = 8 bits wide at every N. The unit has
no soft-restart input, because a soft restart keeps its data, its valid marks
and both tables (see Reset and soft restart).

Beats and timing
----------------

Cycle c is the clock in which input beat c is on ``x_i``, and ``R(t)`` is the
content of a register during cycle t. Output beat c leaves in cycle
c + ``cdc_latency(N)``. Its block is input beat c - 1 followed by input beat
c, so block position p is sample p of beat c - 1 for p < 2N and sample
p - 2N of beat c otherwise. In the first cycle after reset beat c - 1 is
taken as invalid.

.. list-table:: Latency
   :header-rows: 1

   * - N
     - M
     - L
     - stages per transform, F
     - ``cdc_latency(N)``
   * - 4
     - 16
     - 4
     - 6
     - 16
   * - 8
     - 32
     - 5
     - 9
     - 22
   * - 16
     - 64
     - 6
     - 10
     - 24
   * - 32
     - 128
     - 7
     - 13
     - 30
   * - 64
     - 256
     - 8
     - 14
     - 32

F is 2L - 2 for even L and 2L - 1 for odd L, and ``cdc_latency(N)`` is
2F + 4: the input register, the FFT, the two stages of the table product,
the inverse FFT and the output register. With the zero-dispersion table,
output sample m of beat c is input sample N + m of the block, so a sample
leaves ``cdc_latency(N)`` beats and N samples after it entered.

The block of input beat c reads the active table in cycle c + F + 1. Put the
other way, the output beat in cycle t was multiplied by the table that was
active in cycle t - F - 3.

Transform
---------

The FFT is radix-2 squared, decimation in frequency, on positions p = 0 to
M-1 of an array v of complex values. It has L butterfly stages. Stage s
(1 to L) has the span h = 2^(L-s) and pairs every position p whose bit L-s
is clear with p + h:

.. code-block:: text

    odd s:   v'[p] = v[p] + v[p+h]          v'[p+h] = v[p] - v[p+h]
    even s:  u = v[p+h], or -j*u if bit L-s+1 of p is set
             v'[p] = v[p] + u               v'[p+h] = v[p] - u

Multiplying by -j maps (a, b) to (b, -a) and is exact. The stages come in
pairs (s = 2i - 1 and 2i). After each even stage s < L a twiddle layer
multiplies every position by a twiddle of the sub-transform size
K = 2^(L-s+2):

.. code-block:: text

    e(p)  = (p mod 2^(L-s)) * (bit L-s+1 of p + 2 * bit L-s of p)
    v'[p] = v[p] * W_K^e(p),   W_K^e = exp(-j*2*pi*e/K)

When L is odd the last stage (s = L) is a single radix-2 stage with no
twiddle after it. The number of twiddle layers per transform is
T = floor((L-1)/2): 1, 2, 2, 3 and 3 for L = 4 to 8. The output at position
p is bin k = bitrev_L(p) of the DFT ``X[k] = sum_n x[n] exp(-j*2*pi*k*n/M)``,
scaled by 2^-T through the twiddle layers as below. For example at L = 4 the
single twiddle layer follows stage 2 with K = 16 and e(p) = (p mod 4) *
(p[3] + 2*p[2]), so position 13 (binary 1101) gets W_16^3.

Twiddle table
~~~~~~~~~~~~~

Every twiddle is W_K^e = C[i] - j*S[i] with the step i = e * 256 / K on a
grid of 256 points:

* C[i] = round(16384 * cos(2*pi*i/256))
* S[i] = round(16384 * sin(2*pi*i/256))

for i = 0 to 255, 16-bit signed (Q1.14, F = 14). No entry lies on a half, so
the tie rule does not matter, and 1.0 is held exactly as 16384. The table is
the generated package ``tdr_cdc_twiddle_pkg``, written by
``rtl/gen/tdr_cdc_twiddle.py``. Every twiddle is a constant of its position,
so its products are constant multiplications.

Fixed-point plan
----------------

The data are signed integers in units of 2^-2 of the ``smp_t`` LSB (two
fraction bits, ``F_d`` = 2). Each stage is registered, but the register of
a transform's first butterfly stage stands before it, at the transform's
input, so the first two butterfly stages share one clock. The last butterfly
stage is registered where it is read, at the input of the table product and,
for the output samples, before the output rounding. The widths are the
signed widths of the stage values.

.. list-table::
   :header-rows: 1

   * - stage
     - operation
     - width
   * - input
     - register beat c, and the block is the previous beat and this one,
       entering the FFT as ``4 * x``
     - 10
   * - odd stage
     - butterfly, exact
     - 18
   * - even stage
     - butterfly with -j, exact
     - 19
   * - twiddle products
     - ``a*C``, ``b*S``, ``b*C``, ``a*S`` with (a, b) the value, exact
     - 34 each
   * - twiddle sums
     - ``re = sat_17(rnd_15(a*C + b*S))``, ``im = sat_17(rnd_15(b*C - a*S))``
     - 17
   * - table products
     - ``a*hr``, ``b*hi``, ``a*hi``, ``b*hr`` with (a, b) = X at bin k and
       (hr, hi) = H[k]
     - 35 each
   * - table sums
     - ``re = sat_17(rnd_15(a*hr - b*hi))``, ``im = sat_17(rnd_15(a*hi + b*hr))``
     - 17
   * - inverse transform
     - the FFT's stages on ``u[k] = (Y[k].im, Y[k].re)``
     - as the FFT
   * - output
     - ``re = sat_10(rnd_S(w.im))``, ``im = sat_10(rnd_S(w.re))``
     - 10

A complex multiply takes two stages, the four products and then their sums.
The table product reads X at FFT position bitrev_L(k) and writes Y at
inverse-transform position k. The inverse FFT uses the conjugate swap: re and
im are exchanged on the way in and on the way out, and the forward structure
in between is exactly the FFT above (twiddles, roundings and widths). The
value w for output sample m is the inverse transform's output at position
bitrev_L(2N + m). The output shift S is 3 for even L and 2 for odd L.

The rounding by 15 bits in every twiddle and table sum halves the value. A
twiddle of 1 or -j therefore still halves its value with the rounding of
``rnd_1``, and the RTL may build it without a multiplier. The halvings add up to L over the whole chain: T in the FFT, one in
the table product, T in the inverse FFT, and S - 2 at the output. Each pair
of butterflies doubles the RMS of a random signal and the halving after it
takes that back, so the values keep about the input's RMS throughout, and
the zero-dispersion table gives unit gain.

Widths and saturation
~~~~~~~~~~~~~~~~~~~~~

The FFT cannot saturate. Its input is at most 2048 per component (2896 in
magnitude), a butterfly at most doubles the magnitude and a twiddle layer
halves it, so the magnitude is at most 2896 * 2^i < 2^16 after the twiddle
layer of pair i and at most 92682 < 2^18 before the table product at N = 64.
The table product and the inverse transform can exceed their 17-bit range
only with a table whose gain is above 1 or with an input far from a random
signal, and the output saturates to the 10 bits of ``smp_t``. Every
narrowing saturates, and ``stat_o.saturated`` is high with an output beat
(``valid_o`` high) when any twiddle sum, table sum or output sample of
either polarization in that beat's path saturated. The pulses are meant for
an event counter in mon, so that software can see a table with too much
gain.

Quantization
~~~~~~~~~~~~

With the zero-dispersion table the output differs from the delayed input
only by the roundings. On Gaussian samples at the reset AGC scale (RMS 128
per component) the difference has a mean square per component of at most
0.07 LSB^2 (N = 32, the worst size), and at N = 4 none. The input already
carries 1/12 LSB^2 from fe's rounding and about 1.3 LSB^2 from the ADC's
quantization at the reset AGC gain, and the channel noise at the BER
crossing of PM-16-QAM, the highest of the five formats, is several hundred
LSB^2 per component. The shift of every format's BER crossing is therefore
estimated at below 0.01 dB, well within the 0.1 dB allowed. The twiddles and
the table carry 14 fraction bits, which adds noise about 90 dB below the
signal. Rounding half up leaves a mean offset of at most 0.07 LSB, which is
included in the mean square above.

Coefficients
------------

Let fs = 2 Rs be the sample rate, D_acc the accumulated dispersion of the
link in s/m (1 ps/nm is 10^-3 s/m), lambda the carrier wavelength and c the
speed of light. With re = I and im = Q, a positive frequency turns
counter-clockwise, and the fiber multiplies the spectrum of the field by
``exp(+j*pi*lambda^2*D_acc*f^2/c)``. Its group delay falls with frequency for
D_acc > 0, as on standard fiber. The table undoes that phase over the signal
band, adds the centring delay of N samples, and outside the band brings the
group delay back to the centre:

.. code-block:: text

    nu_k    = k/M for k < M/2, k/M - 1 otherwise
    nu_e    = (1 + rho)/4 + 0.049
    b       = pi * lambda^2 * D_acc * fs^2 / c
    q_k     = nu_k^2                                         for |nu_k| <= nu_e
              nu_e/2 - nu_e * (1/2 - |nu_k|)^2 / (1/2 - nu_e)  otherwise
    theta_k = -pi*k/2 - b * q_k
    H[k].re = round(16384 * cos(theta_k))
    H[k].im = round(16384 * sin(theta_k))

with rho the transmit roll-off, nu_e the band edge (the signal band plus the
largest carrier offset, in units of fs) and round to nearest with ties away
from zero. Every bin has unit magnitude.

In delay terms, bin k is delayed by N + b * q'(nu_k) / (2*pi) samples. Inside
the band that is N + b * nu_k / pi, the inverse of the fiber. Outside it the
delay runs back in a straight line from its band-edge value to N, which it
reaches at half the sample rate, so the delay is continuous all the way
around the circle and the bins that carry no signal put their response in the
middle of the overlap. Both pieces of q_k and their slopes meet at nu_e. For
example at N = 8 and the reach below, the delay between neighbouring bins
runs from 2.6 samples at one band edge to 13.4 at the other and is 8.6
across half the sample rate (``table_delay`` in ``test-model-cdc``). A plain quadratic phase outside the band would
ask for delays beyond the overlap, and its wrap would fall on the signal.

At D_acc = 0 the table is the zero-dispersion table ``H[k] = (-j)^k``, which
is exact: (16384, 0), (0, -16384), (-16384, 0), (0, 16384) for k mod 4 = 0
to 3. The factor (-j)^k delays by N samples, which centres the impulse
response in the overlap, so the unit's delay is the same for every table and
a new table moves the data in time only by its own residual group delay. Any
other table with unit gain, for example one that also corrects a static
receiver response, is used the same way.

Reach
~~~~~

The kept 2N samples are free of circular wrap while the group delay of
every signal component stays within N samples of the centre. The table's
group delay is ``lambda^2 * D_acc * f / c``, and the signal occupies
Rs*(1 + rho) for a roll-off rho, moved by a carrier offset of at most
0.098 Rs either way (2.5 GHz at 25.6 GBd). The dispersion whose delay spread
over Rs*(1 + rho) + 2 * 0.098 Rs is N symbols is the reach without margin:

.. code-block:: text

    D_0 = N * c / (lambda^2 * Rs^2 * (1.196 + rho))

At D_0 the band edges of the signal are delayed to the edges of the overlap,
and the part of their response that spreads past an edge wraps into the
first or last lanes of the beat. With the table above, that leaves 18 dB
(N = 4) to 25 dB (N = 64) of signal over the residue, and with a table that
holds the delay at its band-edge value outside the band, 14 to 16 dB.

The reach is therefore set by the residue. It is the largest accumulated
dispersion at which the worst output lane keeps at least 30 dB of signal over
the wrapped residue, for a signal at a carrier offset of +0.098 Rs and of
-0.098 Rs, with the table formula above. 30 dB keeps the loss at
PM-16-QAM's BER crossing, the highest of the five formats, under 0.3 dB. The
signal is the noiseless PM-16-QAM field of the testbench channel at roll-off
0.2, and every lane is compared over 1,024 beats with the undispersed field N
samples earlier.

.. list-table:: Reach at 25.6 GBd, 1550 nm and roll-off 0.2
   :header-rows: 1

   * - N
     - D_0 (ps/nm)
     - reach, fraction of D_0
     - reach (ps/nm)
     - standard fiber at 17 ps/(nm km)
     - worst lane at the reach
   * - 4
     - 546
     - 0.58
     - 316
     - 18.6 km
     - 30.3 dB
   * - 8
     - 1,091
     - 0.72
     - 786
     - 46.2 km
     - 30.3 dB
   * - 16
     - 2,182
     - 0.83
     - 1,811
     - 106.5 km
     - 30.1 dB
   * - 32
     - 4,365
     - 0.90
     - 3,928
     - 231.1 km
     - 30.5 dB
   * - 64
     - 8,729
     - 0.95
     - 8,293
     - 487.8 km
     - 30.1 dB

The fraction grows with N because the response of each band edge spreads
over a number of samples that grows more slowly than the overlap. The figures come from ``make -f dv/model/model.mk
cdc-reach``, which runs the double-precision model and bisects over steps of
1% of D_0. It prints both offsets at D_0, at the reach and a step beyond it,
where the worst lane falls below 30 dB. It also runs a quarter, a half and
three quarters of the reach, because bisection takes for granted that the
residue grows with the dispersion. The run takes about a minute.

The same run searches the table that holds the delay at its band-edge value
outside the band, which reaches 0.39, 0.60, 0.78, 0.88 and 0.93 of D_0 for
N = 4 to 64. We keep the straight return to the centre because it reaches
further at every N and leaves the band untouched. We also tried a magnitude
taper outside the band, down to zero at half the sample rate, with either
delay shape. It shortened the reach at every N and would change the
zero-dispersion table, so every bin keeps unit gain.

``tdr_cdc_reach_ps_nm`` in ``sw/tdr_cdc_table.c`` returns D_0 times the
fraction of this table for the unit's N. The fractions are whole percents,
rounded down from the search, so the function never gives more than the
computed reach. They depend only on N and the roll-off, because the residue
depends on the dispersion only through its delay spread in symbols, so they
hold at any symbol rate and wavelength but were computed at roll-off 0.2
only. The model's ``link_reach`` checks in ``test-model-cdc`` run the link
at the function's reach at N = 4, 8 and 64 and both offsets, and must find
30 dB in every lane.

Tables
------

The unit holds an active and a standby table of M coefficients each. Both
are flop arrays rather than RAMs behind the one-port wrapper, because the
table product reads every coefficient of the active table in every clock.
The table product uses only the active table. Software writes the standby
table and then commands a swap, which exchanges the two tables, so the old
active table becomes the standby table.

The active table is held three times. The table block keeps one copy for
the read port and the exchange, and the table product of each polarization
keeps its own copy beside its multipliers. All three load the same next
value at the same clock edge, so they hold the same table in every clock
and a swap acts on both polarizations at once. The product's copy keeps the
fan-out of every coefficient into the multipliers inside the product, and
the wires from the table block end on that copy's register. With the
standby table, the unit holds four tables of 32 bits per bin.

A table access in cycle t acts at the end of cycle t:

* ``write`` stores ``data`` at ``index`` in the standby table.
* ``swap`` is accepted when no swap is pending. ``swap_pending`` is then
  high in cycle t + 1, and at the end of cycle t + 1 the tables are
  exchanged. The new table is active from cycle t + 2, when ``swap_done``
  pulses. It is first used by the block of input beat t - F + 1, and the
  first output beat that uses it leaves in cycle t + F + 5.
* ``coef_o`` in cycle t + 1 is the entry at ``index`` of the standby table
  when ``read_standby`` is set and of the active table otherwise, as the
  table stood in cycle t.

An index at or above M is ignored by a write and reads as zero. Because the
exchange happens at one clock edge and every block reads the whole table in
one clock, each block uses one table, and no sample is lost, repeated or
reordered by a swap.

.. list-table:: Where accesses meet a swap
   :header-rows: 1

   * - case
     - outcome
   * - write in the cycle of the swap command
     - Lands in the standby table before the exchange, so it is part of the
       new active table.
   * - write while the swap is pending (cycle t + 1)
     - Lands in the table that is standby after the exchange (the old
       active one). The new active table is the standby table as it stood
       at the end of cycle t.
   * - read during a pending swap
     - Returns the entry as it stood before the exchange, so a read of the
       active table in cycle t + 1 still returns the old active entry.
   * - swap while a swap is pending
     - Ignored. The tables are exchanged once and ``swap_done`` pulses once.
   * - access in the first cycle after reset
     - Served normally. Both tables hold the zero-dispersion table, a read
       returns its entry, and a write or a swap acts as in any other cycle.

Reset and soft restart
----------------------

Reset loads the zero-dispersion table into both tables and into the
products' copies of the active table, and clears the swap control, the
valid marks and the output register. The datapath registers have no reset,
and a block that is not valid never reaches the output.

``valid_o`` in cycle c + ``cdc_latency(N)`` is ``valid_i`` of cycle c and of
cycle c - 1, so a beat is valid only once its whole block came from valid
input. After reset the first valid output beat is the second valid input
beat. While ``valid_o`` is low, ``x_o`` and ``y_o`` are zero and
``saturated`` is low.

A soft restart does not reach cdc. The data, the valid marks, both tables
and a pending swap stay as they are, because cdc holds no adaptive state and
clearing its pipeline would feed tr blocks of zeros. Whatever fe marks
after its own restart passes through cdc like any other beat. The beats
that cdc holds at the restart still come from input taken before it, and
tr drops them (tr's specification, Valid beats).

Status
------

.. list-table::
   :header-rows: 1

   * - field
     - meaning
   * - ``swap_pending``
     - a swap was accepted in the previous cycle and takes effect at the end
       of this one
   * - ``swap_done``
     - pulse, the swapped table is active from this cycle on
   * - ``saturated``
     - pulse with an output beat in whose path a value saturated

All three are register outputs.

Storage and multipliers
-----------------------

Both polarizations together need, per clock, 32N general multipliers of 19 by
16 bits for the table product and the nontrivial constant multiplications of
the twiddle layers in both transforms (products by twiddles other than 1,
-1, j and -j). The pipeline registers are dominated by the four products of
every complex multiply, and the figures below count every declared bit,
before synthesis removes the constant ones.

.. list-table::
   :header-rows: 1

   * - N
     - table product multipliers
     - constant multiplications
     - table flops (four tables)
     - pipeline flops (about)
   * - 4
     - 128
     - 128
     - 2,048
     - 28k
   * - 8
     - 256
     - 448
     - 4,096
     - 82k
   * - 16
     - 512
     - 1,216
     - 8,192
     - 174k
   * - 32
     - 1,024
     - 3,264
     - 16,384
     - 454k
   * - 64
     - 2,048
     - 7,872
     - 32,768
     - 930k

At N = 64 that is about 9,900 multipliers. The unit is laid out at N = 4,
because at N = 8 it passes the flow's size by far.
