==============================================
opah-trapezoid: trapezoidal energy filter
==============================================

This is the contract for the block. RTL, reference model and tests follow it; where they
disagree with it, they are wrong.

.. contents::
   :local:
   :depth: 1

Overview
========

An energy filter for one detector channel. One signed sample per clock may enter, with a trigger
that belongs to the sample in the same cycle. The block turns the preamplifier's exponentially
decaying steps into trapezoids whose flat-top height is proportional to the pulse's amplitude,
and sends the trapezoid out as a sample stream at a fixed latency of **4 clocks**. On each
trigger it takes the trapezoid sample a programmable number of samples later, on the flat top,
and sends it out as an energy event. The filter is the recursive trapezoid with pole-zero
correction of "Digital synthesis of pulse shapes in real time for high resolution radiation
spectroscopy".

The input is never refused and never stalls: an ADC cannot be stopped. When ``in_valid`` is low
every state holds; the delay lines advance per valid sample, not per clock. There is no register
bus: the settings are static pins, captured at reset release and on ``flush``.

The arithmetic inside is exact: the whole filter is FIR, every register is wide enough for the
true range of its value, and the only rounding is the output scaling.

::

              s1              s2                 s3                   s4
  in_data  +-------+ x(n) +------------+ d(n) +-------------+ p, Md +----------------+
  in_valid>| input |----->| comb       |----->| accum p     |------>| accum s        |-> trap_data
  in_trig  | stage |      | a = x - x' |      | pz multiply |       | scale, trap    |   trap_valid
  flush   >|       |      | d = a - a' |      | M x d       |       | scale, energy  |   trap_sat
  status_ >|       |      +------------+      +-------------+       | peak capture   |-> energy_val.
  clear    +-------+        ^  |    ^  |                            +----------------+   energy
                         x' |  | x  a' |  a                                              energy_sat
                        +---+--v-+ +--+--v--+                                          energy_pileup
                        | line 1 | | line 2 |   x' = x(n-k), a' = a(n-l): circular buffers on
                        | k      | | l      |   opah_ram_1r1w, fill counter, bypass register
                        +--------+ +--------+
  rise, flat, decay,  +----------+
  trap_shift,       ->| settings |--> k, l, M, shifts, peak delay (the working set)
  energy_shift,       | capture  |--> config_error
  peak_delay          +----------+
  status (sticky): config_error, trig_orphan        rst_n ---> reset synchronizer ---> every flop

Units:

====================== =============================== =========================================
unit                   module                          job
====================== =============================== =========================================
top                    ``opah_trapezoid``              ports, parameters, wiring; the sticky bank
package                ``opah_trapezoid_pkg``          defaults, derived widths, LATENCY, setting
                                                       pin widths, default slot structs
reset sync             ``opah_reset_sync``             asynchronous assert, two-flop release
input stage            ``opah_trapezoid_input_stage``  registers in_data, in_valid, in_trig, flush
                                                       and status_clear into s1; flags an orphan
                                                       trigger
settings               ``opah_trapezoid_settings``     registers the setting pins, captures and
                                                       clamps them, config_error
delay line (two)       ``opah_trapezoid_delay_line``   one circular buffer on ``opah_ram_1r1w``:
                                                       pointers, fill counter, bypass register
comb                   ``opah_trapezoid_comb``         a(n) and d(n), slot s2
pole-zero multiply     ``opah_trapezoid_pz_mult``      M x d(n): Booth rows, carry-save tree, one
                                                       adder, slot s3
accumulators           ``opah_trapezoid_accum``        p (edge 3) and s (edge 4), one adder each
scale (two)            ``opah_trapezoid_scale``        arithmetic right shift, round half up,
                                                       saturate, flag; registers its output
peak capture           ``opah_trapezoid_peak``         pending capture, peaking-delay count,
                                                       pile-up, energy_valid
Booth partial products ``opah_booth_pp``               radix-4 rows of one signed multiply
carry-save tree        ``opah_csa_tree``,              reduction of the rows to two
                       ``opah_csa_3to2``
shared constants       ``opah_pkg``                    ``booth_sign_const`` for the Booth rows
RAM wrapper            ``opah_ram_1r1w``               picks the flop array or the macro tiles
flop RAM               ``opah_ram_flop_array``         flops, asynchronous reset of every flop
macro RAM              ``opah_ram_sky130_tiles``       tiles of ``sram_1rw1r_32_256_8_sky130``
sticky flags           ``opah_sticky``                 set/clear flag bank, the set wins
====================== =============================== =========================================

The file list ``rtl/opah_trapezoid.f`` names ``opah_pkg.sv`` (for the Booth sign constant) and
``opah_trapezoid_pkg.sv`` first.

Filter
======

x(n) is the n-th valid sample since the last capture of the settings (reset release or flush),
n = 0, 1, 2, ...; **x(n) = 0 for n < 0**: samples before a capture never reach the filter. With
the captured rise time k, flat top m, l = k + m and the decay constant M (unsigned, DECAY_FRAC
fraction bits)::

  a(n) = x(n) - x(n-k)                         line 1 delays x by k
  d(n) = a(n) - a(n-l)                         line 2 delays a by l
       = x(n) - x(n-k) - x(n-l) + x(n-k-l)
  p(n) = p(n-1) + d(n)                         p(-1) = 0
  r(n) = p(n) + M d(n)                         pole-zero correction
  s(n) = s(n-1) + r(n)                         s(-1) = 0

The trapezoid stream is s(n) scaled by ``trap_shift`` to DATA_W, the energy s(n_e) scaled by
``energy_shift`` to ENERGY_W (see Output scaling).

Impulse response
----------------

In z-transforms, with the two boxes B_k(z) = 1 + z^-1 + ... + z^-(k-1) = (1 - z^-k) / (1 - z^-1)
and B_l(z) = (1 - z^-l) / (1 - z^-1)::

  S(z) = (1 - z^-k) (1 - z^-l) ((M+1) - M z^-1) / (1 - z^-1)^2  X(z)
       = B_k(z) B_l(z) ((M+1) - M z^-1)  X(z)  =  H(z) X(z)

The two poles at z = 1 of the accumulators cancel exactly against zeros of the comb, so H is a
polynomial in z^-1: **the whole filter is FIR**. g = B_k * B_l is the trapezoid of length
k + l - 1, g(j) = min(j + 1, k, k + l - 1 - j) for 0 <= j <= k + l - 2 (as k <= l), and
h(j) = (M + 1) g(j) - M g(j - 1):

==================== ================================= =============================================
taps j               h(j)                              note
==================== ================================= =============================================
0 .. k-1             M + j + 1                         rise (k taps)
k .. l-1             k                                 flat (m taps; none when m = 0)
l .. k+l-2           k + l - 1 - j - M                 fall (k - 1 taps; none when k = 1)
k+l-1                -M                                last tap
==================== ================================= =============================================

* **Length** k + l = 2k + m taps, j = 0 .. k + l - 1 (k + l - 1 when M = 0: the last tap is 0).
  The comb d itself spans k + l + 1 samples; the accumulators shorten it by one. At the largest
  settings: 768 taps (defaults), 24 (reduced).
* **Sum** of h: sum h(j) = sum g(j) = k l, for every M.
* **Sum of magnitudes**, with q = min(floor(M), k - 1) (the fall taps are negative for
  k + l - 1 - j < M)::

    sum |h(j)| = k l + (q + 1)(2M - q)
               = k (2M + m + 1)                   when M >= k - 1

  sum abs(h) grows with M (its slope is at least 2), so for every legal setting
  sum abs(h) <= RISE_MAX (2 max(M_MAX, RISE_MAX - 1) + FLAT_MAX + 1), with M_MAX = (2^DECAY_W - 1) /
  2^DECAY_FRAC. This bound sizes s (Number formats).

Because the comb comes before the accumulators and the state starts at zero at each capture,
p(n) and s(n) are themselves FIR outputs of the last k + l inputs: their true values are bounded
whatever came before, for an input of any length.

Flat top
--------

**Exponential pulse, M matched.** For x(n) = A a^(n - n0) from sample n0 on (0 before), with
a = exp(-T/tau) for the sample period T and decay time tau, the factor ((M+1) - M z^-1) turns the
exponential into an impulse of weight A (M + 1) exactly when M = a / (1 - a) = 1 / (exp(T/tau) - 1)
(about tau/T - 1/2). Then s(n) = A (M + 1) g(n - n0): a trapezoid that rises over k samples,
stays at **A (M + 1) k for m + 1 samples** (n - n0 = k - 1 .. l - 1), falls over k samples and is
exactly 0 from n0 + k + l - 1 on: no tail, so the height does not depend on the decay::

   s(n)
   A(M+1)k |              +----------------------+
           |            / :                      : \
           |          /   :                      :   \
           |        /     :<--- m + 1 samples -->:     \
           |      /       :                      :       \
         0 +----+---------+----------------------+---------+------------> n - n0
                0        k-1                    l-1      k+l-1
                |<-- k -->|                      |<-- k -->|

A mismatched M leaves a residue c (1 - z^-1) / (1 - a z^-1) with c = M - a / (1 - a): the flat top
slopes, and after the trapezoid a tail of the opposite sign to c decays with tau: for a
positive pulse a tail above zero when M is too small, an undershoot when M is too large. M has
DECAY_FRAC fraction bits, so a matched M is within 2^-(DECAY_FRAC+1) of a / (1 - a); M = 2^j - 1
matches a = 1 - 2^-j exactly.

**M = 0.** H = g: the impulse response is the trapezoid itself (rise k, flat top k for m + 1
samples, fall k). With k = 1, m = 0, M = 0 the filter is the identity, s(n) = x(n). A **step**
of height A with M = 0 gives the running sum of that trapezoid: s(n) = A (g(0) + ... + g(n - n0)),
a smooth S-shaped rise that reaches A k l at n0 + k + l - 2 and stays there; it is not a
trapezoid. A step with no decay needs M towards infinity: with M > 0 the step response is
A (M g(n - n0) + g(0) + ... + g(n - n0)), a trapezoid of height A M k whose flat top climbs by A k
per sample, 1/M of its height (0.4 % over a 256-sample flat top at M_MAX).

Parameters
==========

=========== ======= ======= =======================================================================
parameter   default reduced meaning and constraint
=========== ======= ======= =======================================================================
DATA_W      16      8       input sample and trapezoid output width, 4 .. 24
RISE_MAX    256     8       largest rise time k (k from 1), >= 1
FLAT_MAX    256     8       largest flat top m (m from 0), >= 0
DECAY_W     24      12      width of M, unsigned, 1 .. 32
DECAY_FRAC  8       4       fraction bits of M, 0 .. DECAY_W
ENERGY_W    24      12      energy output width, 2 .. S_W - DECAY_FRAC
PEAK_MAX    1023    31      largest peaking delay, in valid samples after the trigger's sample,
                            >= 0
=========== ======= ======= =======================================================================

The parameters must also give S_W <= 53 (so that the float64 reference is exact, see Accuracy);
the package computes the bounds below in 64-bit arithmetic. The reduced set is the one lint,
elab, the reduced benches and (where they state so) the proofs use.

Derived constants (``opah_trapezoid_pkg``; clog2 is the ceiling of log2, value_w(v) =
clog2(v + 1)):

================ ============================================ ============= ======= ===============
constant         definition                                   default       reduced why
================ ============================================ ============= ======= ===============
A_W              DATA_W + 1                                   17            9       a(n)
D_W              DATA_W + 2                                   18            10      d(n)
P_W              clog2(RISE_MAX (2^DATA_W - 1) + 1) + 1       25            12      p(n)
MD_W             DECAY_W + DATA_W + 2                         42            22      M d(n)
R_W              true range of r (not a register)             43            23      r(n)
HSUM_MAX         RISE_MAX (2 max(2^DECAY_W - 1,               8,606,776,832 66,672  2^DECAY_FRAC x
                 2^DECAY_FRAC (RISE_MAX - 1))                                       the bound of
                 + 2^DECAY_FRAC (FLAT_MAX + 1))                                     sum abs(h)
S_W              DATA_W + clog2(HSUM_MAX + 1)                 50            25      s(n)
SHIFT_MAX        S_W - DECAY_FRAC - 1                         41            20      largest shift
RISE_PIN_W       clog2(RISE_MAX + 2)                          9             4       rise pin
FLAT_PIN_W       clog2(FLAT_MAX + 2)                          9             4       flat pin
SHIFT_PIN_W      clog2(SHIFT_MAX + 2)                         6             5       shift pins
PEAK_PIN_W       clog2(PEAK_MAX + 2)                          11            6       peak_delay pin
LINE1_DELAY_MAX  RISE_MAX                                     256           8       line 1 delay
LINE1_DEPTH      2^clog2(max(LINE1_DELAY_MAX, 2))             256           8       line 1 words
LINE2_DELAY_MAX  RISE_MAX + FLAT_MAX                          512           16      line 2 delay
LINE2_DEPTH      2^clog2(max(LINE2_DELAY_MAX, 2))             512           16      line 2 words
PEAK_COUNT_W     value_w(PEAK_MAX)                            10            5       capture count
LATENCY          4                                            4             4       pipeline
================ ============================================ ============= ======= ===============

A setting pin is clog2(max + 2) bits, the narrowest width that can carry max + 1, so every
out-of-range value class can be driven and is seen to be clamped.

Memories at the defaults: line 1 is 256 x 16 = 4,096 bits, a flop array; line 2 is 512 x 17 =
8,704 bits, two macro tiles of 256 x 32 (17 bits of each word used), so the default flow needs
the macros. At the reduced set both lines are flops (64 and 144 bits).

Ports
=====

Cycle c is the clock period that rising edge c starts: what is registered at edge c is seen in
cycle c. All inputs but ``rst_n`` are synchronous to the rising edge of ``clk``; an integrator
with an asynchronous host synchronizes outside the block. All outputs are flop outputs.

============== === =========== ==================================================================
port           dir width       meaning
============== === =========== ==================================================================
clk            in  1           the only clock, 25 MHz
rst_n          in  1           asynchronous active-low reset, through ``opah_reset_sync``
in_data        in  DATA_W      signed sample
in_valid       in  1           in_data is a sample this cycle; never refused
in_trig        in  1           trigger belonging to the sample of this cycle
flush          in  1           restart the filter this clock (a level flushes every clock it is
                               high); captures the settings
status_clear   in  1           clear the two sticky flags; a same-clock event wins
rise           in  RISE_PIN_W  k, unsigned; captured, 0 clamps to 1, above RISE_MAX to RISE_MAX
flat           in  FLAT_PIN_W  m, unsigned; captured, clamped to FLAT_MAX
decay          in  DECAY_W     M x 2^DECAY_FRAC, unsigned; captured; every value is legal
trap_shift     in  SHIFT_PIN_W right shift of the trapezoid stream; captured, clamped to
                               SHIFT_MAX
energy_shift   in  SHIFT_PIN_W right shift of the energy; captured, clamped to SHIFT_MAX
peak_delay     in  PEAK_PIN_W  valid samples from the trigger's sample to the energy sample;
                               captured, clamped to PEAK_MAX
trap_data      out DATA_W      trapezoid sample, signed; holds while trap_valid is low
trap_valid     out 1           trap_data is a sample: in_valid LATENCY clocks earlier
trap_sat       out 1           trap_data was saturated; holds while trap_valid is low
energy_valid   out 1           one clock per energy event, with its sample's trap_valid
energy         out ENERGY_W    event energy, signed; holds between events
energy_sat     out 1           the energy was saturated; holds between events
energy_pileup  out 1           another trigger came while this capture was pending; holds
                               between events
config_error   out 1           sticky: a captured setting was out of range and clamped
trig_orphan    out 1           sticky: in_trig was high in a cycle with in_valid low
============== === =========== ==================================================================

Every output is 0 in reset. The held outputs keep their last value through gaps and flushes;
the model and the top bench compare them in every cycle all the same.

Number formats
==============

================ ======================================= ======= ======= =========================
quantity         format                                  default reduced range (defaults)
================ ======================================= ======= ======= =========================
x, in_data       signed integer                          16      8       -32768 .. 32767
a                signed integer, A_W                     17      9       +-(2^DATA_W - 1)
d                signed integer, D_W                     18      10      +-(2^(DATA_W+1) - 2)
p                signed integer, P_W                     25      12      +-RISE_MAX (2^DATA_W - 1)
M                unsigned, DECAY_FRAC fraction bits      24      12      0 .. 65535.996 (Q16.8)
M d              signed, DECAY_FRAC fraction bits, MD_W  42      22      below 2^33 in magnitude
r                signed, DECAY_FRAC fraction bits, R_W   43      23      below 2^34
s                signed, DECAY_FRAC fraction bits, S_W   50      25      below 2^41
trap_data        signed integer                          16      8       -32768 .. 32767
energy           signed integer                          24      12      -2^23 .. 2^23 - 1
================ ======================================= ======= ======= =========================

The RTL holds M, M d, r and s as integer words scaled by 2^DECAY_FRAC: the ``decay`` pin word
Mi stands for M = Mi / 2^DECAY_FRAC, and the s word S stands for s = S / 2^DECAY_FRAC. In words::

  R(n) = p(n) x 2^DECAY_FRAC + Mi d(n)           (p shifted left, a wire selection)
  S(n) = S(n-1) + R(n)

so r and s keep their DECAY_FRAC fraction bits exactly: nothing is rounded inside the filter.

Widths
------

Each width is the true range of its quantity for inputs in [-2^(DATA_W-1), 2^(DATA_W-1) - 1] at
the largest k, m and M:

* **a**, a difference of two samples: abs(a) <= 2^DATA_W - 1, A_W = DATA_W + 1 bits.
* **d**, two such differences: abs(d) <= 2^(DATA_W+1) - 2, D_W = DATA_W + 2 bits (a never wraps, d
  never wraps).
* **p** = (B_k (1 - z^-l)) x: k taps +1 and k taps -1, so abs(p) <= k (2^DATA_W - 1), P_W bits.
* **M d**: Mi < 2^DECAY_W, abs(d) < 2^(DATA_W+1), so abs(Mi d) < 2^(DECAY_W+DATA_W+1), MD_W bits.
* **r** = p + M d: abs(R) <= 2^DECAY_FRAC RISE_MAX (2^DATA_W - 1) +
  (2^DECAY_W - 1)(2^(DATA_W+1) - 2), a bound (p and d are not independent), and R_W =
  clog2(bound + 1) + 1 bits. R is never registered: it is formed inside the s adder, modulo 2^S_W.
* **s** = sum h(j) x(n - j), exactly. abs(x) <= 2^(DATA_W-1), so
  abs(S) <= 2^(DATA_W-1) x 2^DECAY_FRAC sum abs(h) <= 2^(DATA_W-1) HSUM_MAX. S_W = DATA_W +
  clog2(HSUM_MAX + 1) gives HSUM_MAX < 2^(S_W - DATA_W), hence **abs(S) < 2^(S_W-1)** always.

The bound is tight at both sets: the input x(n - j) = full scale with the sign of h(j), at the
largest k, m and M, drives abs(S) to 2^48.003 at the defaults (S_W = 49 would wrap) and to
2^23.02 at the reduced set (S_W = 24 would wrap).

**Why modular accumulation is exact.** The accumulator registers are P_W and S_W bits wide and
add modulo 2^P_W and 2^S_W (two's complement wrap, carries out of the top bit dropped), as in a
cascaded integrator-comb filter. By induction over n, the p word is congruent to p(n) modulo
2^P_W and the S word to S(n) modulo 2^S_W: both start at 0 at the capture, and each step adds a
value congruent to the true increment (d exactly; R modulo 2^S_W, from p sign-extended and the
multiply's rows summed modulo their width). A W-bit two's complement word holds each residue
modulo 2^W exactly once in [-2^(W-1), 2^(W-1) - 1], and the true p(n) and S(n) lie in that
range (above). Hence **the words equal p(n) and S(n) exactly, for every input sequence of any
length.** With the comb ahead of the accumulators the registers in fact never wrap; the modular
argument is what lets R, the Booth rows and the carry-save tree drop their carries freely. It
needs the state consistent with one set of k, m, M, which the capture provides: the settings
change only at a capture, and a capture restarts the delay lines empty and p = s = 0.

Pole-zero multiply
------------------

M d(n) is written out with the shared leaves: ``opah_booth_pp`` with booth_mplier = d (D_W bits,
signed: its radix-4 recoding gives (D_W + 1) / 2 digits, 9 at the defaults), booth_mcand = Mi
zero-extended to DECAY_W + 1 bits (signed, positive), booth_negate = 0, PROD_W = DECAY_W + 1 +
D_W (43 at the defaults, the leaf's minimum) or wider; the DIGITS + 1 rows and
``opah_pkg::booth_sign_const(DECAY_W + 1, D_W, PROD_W)`` enter ``opah_csa_tree`` (11 rows at the
defaults), and one carry-propagate adder gives the product modulo 2^PROD_W, which equals Mi d as
the product fits MD_W < PROD_W bits. Recoding d rather than M needs 10 rows instead of 14. The
multiply is feed-forward and takes the whole s2 cycle; its result is registered in slot s3
(resolved, or as the tree's two rows added in the s adder: the designer's choice, the value is
the same).

Output scaling
==============

Both outputs come from the same S(n) word through one ``opah_trapezoid_scale`` each, with the
captured shift sh (``trap_shift`` or ``energy_shift``) and the output width W_OUT (DATA_W or
ENERGY_W). **The shift counts whole bits of s**; the DECAY_FRAC fraction bits are always rounded
away on top of it. With T = DECAY_FRAC + sh::

  c     = 2^(T-1)  if T >= 1,  else 0               rounding constant: round half up
  v     = floor( (S + c) / 2^T )                    arithmetic shift right, S_W + 1 bits
  out   = min( max(v, -2^(W_OUT-1)), 2^(W_OUT-1) - 1 )
  sat   = (v < -2^(W_OUT-1)) or (v > 2^(W_OUT-1) - 1)

So out = round(s / 2^sh) with halves rounded towards plus infinity (2.5 -> 3, -2.5 -> -2), and
with M = 0 and sh = 0 out is s itself (S has zero fraction bits then). The sum S + c is formed one
bit wider than S so it cannot wrap. A saturated output is the range end on the side of v's sign,
never a wrapped value, and its flag (``trap_sat``, ``energy_sat``) is high with it.

SHIFT_MAX = S_W - DECAY_FRAC - 1 is the largest shift worth having: at T = S_W - 1 every output is
-1, 0 or 1, and a larger shift would only give 0. From the shift
clog2(HSUM_MAX / 2^DECAY_FRAC) + 1 on (27 at the defaults, 14 reduced) no input can saturate the
trapezoid: abs(s) / 2^sh stays below 2^(DATA_W-2).

A user sets the shift from the expected flat top: for an exponential of amplitude A with M
matched the flat top is A (M + 1) k, so sh near log2((M + 1) k) gives trap_data near A.

Settings and capture
====================

The settings unit registers ``rise``, ``flat``, ``decay``, ``trap_shift``, ``energy_shift`` and
``peak_delay`` every clock into s1, with the sample. It **captures** them into the working set,
clamped, at two moments:

* after reset: the pins of cycle r+1, the first cycle whose inputs the block registers;
* on a flush: the pins of the cycle in which ``flush`` is high.

Between captures the pins have no effect. In the clock the captured values are in s1 the
settings unit hands them straight to the units while loading its working registers, so the first
sample after reset is already filtered with them (a flush discards its cycle's own sample).

============== ================================ ================================================
setting        working value                    clamp (sets config_error)
============== ================================ ================================================
rise           k = min(max(rise, 1), RISE_MAX)  rise = 0, or rise > RISE_MAX
flat           m = min(flat, FLAT_MAX)          flat > FLAT_MAX
decay          M = decay / 2^DECAY_FRAC         never: every value is legal
trap_shift     min(trap_shift, SHIFT_MAX)       trap_shift > SHIFT_MAX
energy_shift   min(energy_shift, SHIFT_MAX)     energy_shift > SHIFT_MAX
peak_delay     min(peak_delay, PEAK_MAX)        peak_delay > PEAK_MAX
============== ================================ ================================================

l = k + m is formed at the capture (at most LINE2_DELAY_MAX). A capture that clamps any value sets
``config_error`` at the edge that ends the clock in which the values are in s1: for pins of
cycle t, ``config_error`` is high from cycle t+2.

Delay lines
===========

Each ``opah_trapezoid_delay_line`` delays the samples written into it by its captured delay
(line 1: x by k, DATA_W bits wide, LINE1_DEPTH words; line 2: a by l, A_W bits wide, LINE2_DEPTH
words). It is a circular buffer on one ``opah_ram_1r1w`` and gives, for the sample n being written,
its **partner** y(n - delay), the value written delay samples earlier, or 0 when n < delay.

**Write.** In the clock a valid, unflushed sample n is in s1, the line writes its value at
address n mod DEPTH (the write pointer) and the pointer advances at the edge. n counts from the
last capture: a capture sets the write pointer to 0.

**Prefetch read.** The RAM gives its data the clock after the read, and the comb needs the
partner in the clock the sample is in s1. So in the clock that writes sample n the line reads
the partner of the *next* sample, index n + 1 - delay, at::

  read address = (n + 1 - delay) mod DEPTH  =  write address + 1 - delay   (mod DEPTH)

The RAM's read data holds until the cycle after the next read (the wrapper's rule), so the
partner waits there through any gap in in_valid until sample n + 1 arrives. The proof and the
checker state it as above: every read is exactly delay - 1 behind the write of its clock, that is
exactly the captured delay behind the write pointer after the edge.

**Depth.** The partner n + 1 - delay was written at an earlier clock (delay >= 2) and is
overwritten only by sample n + 1 - delay + DEPTH > n, so DEPTH >= the largest delay suffices:
DEPTH is the smallest power of two at or above it (256 and 512 at the defaults).

**Same address and delay 1.** A read and a write in one clock meet only when
delay - 1 = 0 mod DEPTH, that is delay = 1 (1 <= delay <= DEPTH). Then the next sample's
partner is the very sample being written: the line serves it from its **bypass register**, which
takes every written value, and does not enable the RAM read. For delay >= 2 the read address is
1 .. DEPTH - 1 behind the write address and never equal to it; the RAM checker asserts it.

**Zero before the capture.** A **fill counter** counts the samples written since the capture,
saturating at the line's largest delay. Sample n's partner is 0 while n < delay (fill counter
below delay); the RAM data and the bypass register are then ignored, and the line does not enable
the read whose data would be ignored. So samples before a capture (or words never written since
reset) never reach the filter, and no RAM word needs clearing: the macro tiles cannot be cleared.
A capture resets the write pointer and the fill counter; the RAM contents stay.

Line 1 with k = 3 after a capture (DEPTH 8), sample n in s1 with in_valid high::

  sample in s1     0     1     2     3     4     5     ...    9
  partner used     0     0     0     x0    x1    x2           x6
  from             zero  zero  zero  RAM   RAM   RAM          RAM
  write address    0     1     2     3     4     5            1
  read address     .     .     0     1     2     3            7
  (for sample)     .     .     3     4     5     6            10

``opah_trapezoid_comb`` forms a(n) = x(n) - x(n-k) in the s1 cycle and writes it into line 2 at
the same edge as line 1 writes x(n); d(n) = a(n) - a(n-l) from line 2's partner in the same
cycle, into slot s2.

Pipeline
========

``in_valid`` in cycle t gives ``trap_valid`` in cycle t + LATENCY, LATENCY = 4 (unless a flush or a
reset drops the sample, below). A sample is on the pins in cycle t, before edge t+1.

====== ================================= ========================================================
edge   unit                              registered
====== ================================= ========================================================
t+1    input stage, settings             slot s1: valid, trig, x(n); flush, status_clear; the
                                         setting pins
t+2    delay lines, comb                 x(n) into line 1, a(n) into line 2, prefetch reads, bypass
                                         registers, fill counters; slot s2: valid, trig, d(n)
t+3    accumulator p, pole-zero multiply p = p(n) (state); slot s3: valid, trig, M d(n)
t+4    accumulator s, both scales, peak  s = S(n) (state); trap_data, trap_valid, trap_sat;
       capture                           energy_valid, energy, energy_sat, energy_pileup
====== ================================= ========================================================

Throughput is one sample every clock with any pattern of ``in_valid``. The two loops are the
accumulators, one carry-propagate adder each: p_q + d and S_q + (p_q x 2^DECAY_FRAC) + M d (a 3:2
row before the adder). The scales hang off the s adder's output in the same cycle (shift, rounding
add, clamp); nothing else is in a loop.

Slots carry one sample between units as a packed struct: ``valid`` and ``trig`` registered every
clock (trig gated by valid), the data field (x, d or M d) registered only with a valid sample that
is not flushed (explicit enable) and meaningless in an empty slot. The p state doubles as slot
s3's p: it changes only with a valid s2 slot, so in the cycle sample n is in s3 it holds p(n).

Stage suffixes: ``_s0`` on the pins, ``_s1`` after the input stage, ``_s2`` after the comb,
``_s3`` after p and the multiply, ``_s4`` the output registers; ``_q`` for state registers (the
accumulators, pointers, fill counters, capture state, working settings).

Peak capture
============

The capture unit decides in the cycle a sample is in s3 (valid, not flushed), from its state at
the start of that cycle; the energy registers load at the same edge as that sample's trapezoid
output, so **energy_valid is high in the cycle of its sample's trap_valid**: n_e = n_t +
peak_delay, energy = the scaled S(n_e), and the energy event leaves LATENCY clocks after sample
n_e was on the pins (peak_delay + LATENCY clocks after the trigger's sample with in_valid held
high). The state is idle or pending (remaining count 1 .. peak_delay, and a pile-up mark).

==================================== =============================================================
sample in s3                         what the capture does
==================================== =============================================================
idle, trig, peak_delay = 0           event now: energy_valid, energy and energy_sat from S(n),
                                     energy_pileup 0
idle, trig, peak_delay > 0           pending: remaining = peak_delay, pile-up mark 0
idle, no trig                        nothing
pending, remaining > 1               remaining - 1; a trig sets the pile-up mark and starts nothing
pending, remaining = 1               event now (this is n_t + peak_delay): energy_pileup = mark or
                                     this sample's trig; back to idle. A trig on this sample starts
                                     nothing
empty slot                           nothing: the count is in valid samples
flush acting                         pending dropped, no event (see Flush)
==================================== =============================================================

So one capture is pending at a time; it is pending for the peak_delay samples after the
trigger's sample, the energy sample included, and every trigger on one of them flags the event
``energy_pileup`` instead of starting a capture of its own (the pile-up rejector inspects pile-up
fully). With peak_delay = 0 every trigger has its event on its own sample and never piles up.

For a trigger on a pulse's first sample n0 the flat top is at n_t + k - 1 .. n_t + l - 1: a
peak_delay of k - 1 + m/2 samples the middle of it. A trigger from a block with its own latency
needs that latency taken off.

peak_delay = 3; triggers on samples 2 (captured), 4 (pile-up) and 6 (captured); a gap in cycle 5.
The pending row shows the remaining count during the cycle; E5 and E9 are the energies of
samples 5 and 9::

  cycle          0   1   2   3   4   5   6   7   8   9   10  11  12  13  14
  in_valid       1   1   1   1   1   0   1   1   1   1   1   1   1   1   1
  in_data (n)    0   1   2   3   4   .   5   6   7   8   9   10  11  12  13
  in_trig        .   .   1   .   1   .   .   1   .   .   .   .   .   .   .
  s3             .   .   .   0   1   2   3   4   .   5   6   7   8   9   10
  pending        .   .   .   .   .   .   3   2   1   1   .   3   2   1   .
  pile-up mark   .   .   .   .   .   .   .   .   1   1   .   .   .   .   .
  trap_valid     0   0   0   0   1   1   1   1   1   0   1   1   1   1   1
  trap_data (n)  .   .   .   .   0   1   2   3   4   4   5   6   7   8   9
  energy_valid   0   0   0   0   0   0   0   0   0   0   1   0   0   0   1
  energy         0   0   0   0   0   0   0   0   0   0   E5  E5  E5  E5  E9
  energy_pileup  0   0   0   0   0   0   0   0   0   0   1   1   1   1   0

Valid gaps
==========

A cycle with ``in_valid`` low changes no filter state: the delay lines neither write nor read
(the prefetched partners wait in the RAM's read data and the bypass registers), the fill
counters, p, s and the capture count hold, and the empty slot gives ``trap_valid`` low LATENCY
clocks later with ``trap_data`` and ``trap_sat`` holding. y0, y1, ... are the outputs of samples
x0, x1, ...::

  cycle       0    1    2    3    4    5    6    7    8    9    10
  in_valid    1    0    0    1    1    0    1    0    0    0    0
  in_data     x0   .    .    x1   x2   .    x3   .    .    .    .
  trap_valid  .    .    .    .    1    0    0    1    1    0    1
  trap_data   .    .    .    .    y0   y0   y0   y1   y2   y2   y3

The outputs depend only on the sequence of valid samples, never on where the gaps fall.

Flush
=====

``flush`` high in cycle t acts in cycle t+1, when it is in s1 with the sample of cycle t. At edge
t+2 the filter restarts and **every sample in flight is dropped**: the samples on the pins in
cycles t-2, t-1 and t never appear (no trapezoid output, no energy event, their triggers
dropped), as in the shaper's flush.

====== ==========================================================================================
cycle  what
====== ==========================================================================================
t      flush, sample d on the pins; the settings are captured from this cycle's pins
t+1    d in s1: discarded; c in s2 and b in s3 are in flight. At edge t+2: delay lines empty
       (write pointers and fill counters 0), p = s = 0, slots s2 and s3 empty, trap_valid and
       energy_valid low, a pending capture dropped, the working set loaded (a clamp sets
       config_error)
t+2    the sample of cycle t+1 is in s1: x(0) of the new sequence, filtered with the new set;
       trap_valid low (b dropped)
t+3    trap_valid low (c dropped)
t+4    trap_valid low (d, the flush cycle's sample)
t+5    trap_valid high with x(0)'s output, if in_valid was high in cycle t+1
====== ==========================================================================================

``trap_data``, ``trap_sat``, ``energy``, ``energy_sat`` and ``energy_pileup`` keep their values;
the sticky flags are kept. An energy event whose sample is b, c or d does not happen, and a capture
pending at the flush is dropped without an event. A flush held high flushes every clock: no
sample enters until the cycle after it falls. An orphan trigger in a flush cycle is still flagged.

Reset
=====

``rst_n`` is asynchronous, active low, and stays low for at least 5 ns each time it is asserted; the
reset synchronizer asserts its output at once and releases it two edges after ``rst_n`` is high;
every flop of the block takes that output as its asynchronous reset. Asserting ``rst_n`` mid-stream
clears everything at once: the filter state, the pipeline, the capture, the sticky flags and every
output pin. The RAM contents are not reset (the flop implementation clears its flops, the macro does
not); the fill counters keep any word written before from reaching the filter.

====== ====================================================================================
cycle  what (rst_n rises between edges r-1 and r and stays high)
====== ====================================================================================
<= r   every output 0
r+1    flops out of reset after edge r+1; every output still 0; the pins of this cycle are the
       first registered, and the settings are captured from them
r+2    the sample of cycle r+1 in s1: x(0), filtered with the captured settings; delay lines
       empty, p = s = 0
r+3    config_error visible if that capture clamped
r+5    trap_valid with x(0)'s output (if in_valid in cycle r+1); the earliest energy event
       (trigger on x(0), peak_delay 0)
====== ====================================================================================

A flush on the pins in cycle r+1 makes one capture from those pins (the reset's and the flush's
are the same clock), discards that cycle's sample, and takes x(0) from cycle r+2.

Status
======

``config_error`` and ``trig_orphan`` are ``opah_sticky`` flags. ``status_clear`` is registered into
s1 with the sample of its cycle and clears at the same edge as that sample's events land:
**status_clear on the pins in cycle t clears what inputs up to cycle t-1 caused; what the inputs
of cycle t cause (an orphan trigger, a clamped capture) is kept**. A flush in the same cycle does
not change this.

============== ======================================= ==================================
flag           set at the edge ending                  for pins of cycle t, visible from
============== ======================================= ==================================
trig_orphan    the s1 cycle of the orphan trigger      t+2
config_error   the s1 cycle of the captured values     t+2
============== ======================================= ==================================

There is no sticky saturation flag: ``trap_sat`` flags each saturated trapezoid sample and
``energy_sat`` each saturated energy.

Events
======

======================================== ==========================================================
event                                    what the block does
======================================== ==========================================================
in_valid low                             no state changes; trap_valid low LATENCY clocks later,
                                         trap_data and trap_sat hold
in_trig with in_valid low                ignored; trig_orphan set (in a flush cycle too)
trigger, no capture pending              capture: an event peak_delay valid samples later
trigger while a capture is pending       no second capture; the pending event's energy_pileup
                                         (the energy sample is still pending)
trigger on a sample a flush drops        dropped with its sample
s beyond the trapezoid's range           trap_data clamped to the range end, trap_sat
s beyond the energy's range              energy clamped, energy_sat with the event
rise 0 or above RISE_MAX                 clamped to 1 or RISE_MAX at capture; config_error
flat, a shift or peak_delay out of range clamped to its maximum at capture; config_error
decay, any value                         taken as it is; a mismatched M shows as a tail
any input of any length                  exact s at any settings, no wrap inside the filter
                                         (Widths)
flush                                    see Flush: in-flight samples and a pending capture
                                         dropped, filter restarted, settings captured
reset mid-stream                         everything cleared at once
status_clear                             flags cleared; a same-cycle event wins
======================================== ==========================================================

Choices this document makes
===========================

Places where the block's decisions leave room or a user might expect otherwise, decided here:

* The shifts count whole bits of s; the DECAY_FRAC fraction bits are always rounded away on top,
  so shift 0 with M = 0 gives s itself.
* SHIFT_MAX = S_W - DECAY_FRAC - 1 for both shifts: beyond it every output is 0.
* A flush drops the samples in flight (those on the pins in the flush cycle and the two before),
  as the shaper's flush does, so all units switch to the new settings at one edge.
* The settings captured after reset already filter the first sample (handed through in the
  capture clock), as in the readout buffer.
* The energy event is in the same cycle as its sample's trap_valid: the energy pipeline is the
  trapezoid's, LATENCY.
* A capture is pending for the peak_delay samples after its trigger's sample, the energy sample
  included: a trigger on the energy sample flags pile-up and starts nothing; the next sample's
  trigger starts a new capture.
* trap_data and trap_sat, and energy, energy_sat and energy_pileup, hold their last values while
  their valid is low, through flushes too; reset clears them to 0.
* No sticky saturation flag; status_clear clears config_error and trig_orphan.
* Samples before a capture read as zero through a fill counter per line, not by clearing the RAM.
* The delay line prefetches the next sample's partner in the clock that writes the current one
  and relies on the RAM wrapper holding its read data through gaps; delay 1 comes from a bypass
  register.
* The Booth leaf recodes d, and M is the multiplicand: 10 rows instead of 14.
* A setting pin is clog2(max + 2) bits, the narrowest that can carry an out-of-range value.
* M = 0 is the setting for an impulse-like input, not for a step (see Flat top): the block keeps
  the filter as specified, and the test case "step with M = 0" checks the running-sum response.

RAM wrapper
===========

``opah_ram_1r1w #(DEPTH, WIDTH)`` as the readout buffer's specification defines it: a write with
wr_en in cycle c is in the array from cycle c+1; a read with rd_en in cycle c gives rd_data in
cycle c+1, which holds until the cycle after the next read; the read address never equals the
write address in a clock with both enables (its checker asserts it); flops up to 4,096 bits,
tiles of ``sram_1rw1r_32_256_8_sky130`` above (WIDTH <= 32). Line 1 at the defaults, 4,096 bits,
is exactly at the limit and stays in flops.

Accuracy
========

The integer filter computes s(n) = sum h(j) x(n - j) exactly, with M = Mi / 2^DECAY_FRAC as the
reference takes it; the only error is the output scaling's rounding, at most 0.5 LSB, outside
saturation.

**Reference.** The float64 reference (``tests/trapezoid/model``) builds h from the table in
Impulse response, independently of the recursion, convolves the input with it directly
(``numpy.convolve``, a direct sum, not an FFT) and divides by 2^sh. Every tap is a multiple of
2^-DECAY_FRAC, every partial sum below 2^(S_W-1-DECAY_FRAC) in magnitude, so with S_W <= 53 the
float64 sum is exact as well. The error is abs(trap_data - reference) (and the same for the energy)
over the samples where neither the output saturates nor the unrounded reference lies outside the
output range; **target at most 1 LSB**, expected
0.5 (the rounding alone). A larger error is a fault in the design or the model, not a budget to
spend.

**Flat top.** With M matched the flat top of a sampled exponential moves only with the input's own
quantization and with the mismatch of the quantized M. The cases use M = 2^j - 1 with
a = 1 - 2^-j (exact match) and 2^sh = k (M + 1), where the ideal flat top is the amplitude A
itself, and decay times with the nearest M at k = 256, where the mismatch term, about
A abs(c) (1 - a^m) / max(k, M + 1) with 2^sh near k (M + 1), stays near 0.25 LSB at full scale.
Target: every flat-top sample within 1 LSB of the others (and of A in the exact-match cases), and
the output after the trapezoid within 1 LSB of 0.

Verification plan
=================

Expected values come from the reference model (``tests/trapezoid/model``, Python integers,
written from this document without the RTL) and the float64 reference; never from the design.
All benches run on Verilator with assertions on, start from random initial state
(``--x-initial unique``, ``+verilator+rand+reset+2``, fixed seed), and fail on any mismatch or on
their cycle watchdog.

Targets, measured and printed by ``make test`` (``make test-trapezoid-top``), failing when missed:

======================= ========================================= ==============================
target                  requirement                               measured by
======================= ========================================= ==============================
throughput              one sample per clock: with in_valid held  ``test-trapezoid-top``
                        high, trap_valid every clock
trapezoid latency       fixed, at most 4 clocks: the design's     ``test-trapezoid-top``, every
                        LATENCY = 4, printed                      sample
energy latency          peak_delay valid samples after the        ``test-trapezoid-top``, every
                        trigger's sample plus LATENCY, printed    event
bit-exact               every output every cycle equal to the     ``test-trapezoid-top``
                        model, at the default and reduced sets
accuracy                at most 1 LSB from the float64            ``test-trapezoid-top``: largest
                        convolution after the same scaling,       error printed, trapezoid and
                        outside saturation                        energy, default set
flat top                exponential, M matched: flat top flat to  ``test-trapezoid-top``, case
                        1 LSB, no tail                            exp_matched: span and tail
                                                                  printed
coverage                >= 90 % of the RTL's lines and branches   ``make coverage``
control properties      complete proofs                           ``make formal``
synthesis               once, with the line 2 macros: cells,      ``make synth-trapezoid``
                        macros, worst slack at both corners
                        recorded
======================= ========================================= ==============================

Benches (``tests/trapezoid``; ``make test-block-trapezoid`` runs them all):

========================== =====================================================================
target                     checks
========================== =====================================================================
test-trapezoid-model       the model's own checks: the recursion against the closed-form h, sum
                           h = k l and the sum-of-magnitudes formula for many k, m, M, the width
                           table at both sets (and the worst-case input reaching it), this
                           document's cycle tables (delay line, peak capture, gaps, flush,
                           reset), float64 exactness
test-trapezoid-delay       ``opah_trapezoid_delay_line`` at 256 x 16 (flops), 512 x 17 (macro
                           tiles) and the reduced 8 x 8 and 16 x 9: every partner against a
                           reference queue; delays 1 (bypass), 2, random, DEPTH; captures mid-
                           stream with a new delay (zeros, no stale word); long gaps; reset
                           mid-run; the RAM checker's same-address assertion on
test-trapezoid-mult        ``opah_trapezoid_pz_mult`` against a plain product (the bench uses
                           ``*``): at the default widths (18 x 24) random and the extremes
                           (d = +-(2^17 - 2), 0, +-1; Mi = 0, 1, all ones); exhaustive at the
                           reduced widths (10 x 12)
test-trapezoid-accum       p and s against exact sums in the bench, hold on empty slots,
                           restart on flush; wrap-around: an instance narrower than the
                           derivation allows, random increments, the words equal to the exact
                           sums modulo 2^W, and at the true widths long runs of full-scale
                           increments of one sign
test-trapezoid-scale       every shift 0 .. SHIFT_MAX at both output widths: S at each half-LSB
                           boundary and one either side, both signs, S at its range ends,
                           saturation at both ends and its flag; exhaustive at the reduced widths
test-trapezoid-peak        peak_delay 0, 1, PEAK_MAX; triggers while pending, on the energy
                           sample and on the sample after it; gaps while pending; flush while
                           pending and with the energy sample in flight; reset
test-trapezoid-top         every output every cycle against the model's golden vectors, at the
                           default and reduced parameter sets; the targets above
========================== =====================================================================

Top-level cases (``tests/trapezoid/cases``, fixed seeds):

* exp_matched: exponential pulses, several decay times with M matched (M = 2^j - 1 for j = 4, 8,
  12, 16, and decay times of 10 to 5,000 samples with the nearest M at k = 256), amplitudes up
  to full scale of both signs: flat top and tail targets;
* exp_mismatched: the same pulses with M too small and too large: the tail visible, exact
  against the model;
* step_m0 and impulse_m0: a step with M = 0 (the running-sum response, reaching A k l at
  n0 + k + l - 2) and single-sample pulses (the trapezoid h = g itself); identity: k = 1, m = 0,
  M = 0 gives trap_data = in_data at shift 0;
* k_m_extremes: k = 1 and RISE_MAX, m = 0 (triangle), 1 and FLAT_MAX, l at LINE2_DELAY_MAX;
* full_scale: pulses at full scale of both signs at the largest M; the worst-case input (full
  scale with the sign of each tap) at the largest k, m, M, shown at a shift that cannot saturate
  and at one that does: no wrap;
* long_dc: DC at both range ends for many times k + l samples: s = C k l, exact;
* pileup: two pulses inside one peaking time; triggers on the energy sample and after it;
* valid_gaps: random valid patterns and long gaps, during pulses and pending captures;
* flush_mid and reset_mid: flush and reset mid-pulse, during a pending capture, with the energy
  sample in flight, flush held for several clocks, flush with an orphan trigger;
* reset_pulse: ``rst_n`` low for 10 ns inside one cycle, high at every rising edge, with a
  capture pending and the energy sample in flight: every output 0 at once, release two edges
  after ``rst_n`` rose, every checker silent;
* settings: each setting out of range (rise 0, RISE_MAX + 1, all ones; the others above their
  maximum), decay at 0, 1 and all ones, config_error, status_clear racing it;
* saturation: small shifts, trap_sat and energy_sat at both ends;
* orphan: in_trig without in_valid, racing status_clear;
* random: random pulse trains (exponentials of random amplitude, time and decay) and noise, with
  random settings, valid patterns, triggers, flushes and resets, on fixed seeds.

Checkers (``tests/trapezoid/checkers``, bound by ``bind``): the RAM wrapper's (never read the
address written in the same clock); the delay line's (every read exactly delay - 1 behind the
write of its clock, no read while the partner would be ignored or served by the bypass); the
top's (trap_valid is in_valid LATENCY clocks earlier unless a flush or reset dropped it; one
energy event per captured trigger at peak_delay valid samples, none otherwise; energy_valid only
with trap_valid; outputs quiet in reset); the scale's (saturated exactly when v is out of range,
the output then the range end of v's sign).

Cover points: each setting clamped (rise 0 and above, flat, both shifts, peak_delay); delay 1
in each line (bypass); delay = DEPTH in each line; a partner zeroed after a capture in each line;
trap_sat at both ends; energy_sat at both ends; a rounding at an exact half, both signs; shift 0
and SHIFT_MAX; peak_delay 0; pile-up; a trigger on the energy sample; an event after a gap while
pending; flush with a capture pending and with the energy sample in flight; flush held two clocks;
status_clear racing each flag; abs(S) above 2^(S_W-2) (the top bits in use).

Proofs (``formal/trapezoid``, SymbiYosys, complete, each stating its parameters, depth and
engine; each property also concurrent SVA in a checker):

* **trap latency**: in pin terms, the sample on the pins in cycle t gives trap_valid in cycle
  t + LATENCY exactly when in_valid is high in t, rst_n is high in cycles t - 2 through t + 4 and
  flush is low in t, t + 1 and t + 2; trap_valid is low in every other cycle (top, reduced
  widths).
* **energy event**: a trigger on a valid sample that finds no capture pending is followed by
  exactly one energy_valid, with the trap_valid of the sample peak_delay valid samples later, and
  none else, unless a flush or reset drops it; energy_valid never comes without such a trigger
  (top or capture unit, reduced PEAK_MAX).
* **scale saturates**: for every S word and every shift, the scale's output is the clamped
  rounded value and never a wrapped one (``opah_trapezoid_scale``, reduced widths).
* **delay pointer**: every read of a delay line is at write address + 1 - delay modulo DEPTH,
  with the write address the count of samples written since the capture (the harness keeps its own
  count), and never at the address written in the same clock (``opah_trapezoid_delay_line``,
  reduced depth).

Not run by this plan: the kit's own Verilog model of the macro (the project's model stands in);
gate-level simulation with macros; timing of the macros at the standard cells' corners (their
Liberty is at 25 C only); the layout. A formal proof of the multiply is not planned (the unit
bench is exhaustive at the reduced widths). Mutants follow with the release. The figures above
are this document's derivations; what the targets measured is in the README, each with the
make target that measured it.

Naming
======

Signals are named source_destination_meaning with a stage suffix: ``_s0`` on the pins, ``_s1``
after the input stage, ``_s2`` after the comb, ``_s3`` after the accumulator p and the multiply,
``_s4`` the output registers; ``_q`` for state registers.
