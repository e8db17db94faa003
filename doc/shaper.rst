=====================================
opah-shaper: sixth-order IIR shaper
=====================================

This is the contract for the block. RTL, reference model and tests follow it; where they
disagree with it, they are wrong.

.. contents::
   :local:
   :depth: 1

Overview
========

A pulse shaper for a detector front-end. One signed 16-bit ADC sample per clock enters, three
cascaded direct-form-I (DF-I) biquad sections filter it, and the filtered sample leaves with its
flags and a one-clock threshold trigger **5 clocks** after it entered. There is one clock
(25 MHz on sky130hd), no stall and no back-pressure: an ADC cannot be stopped. There is no
register bus: coefficients arrive on a three-pin serial loader, the discriminator settings on
static pins.

::

                 s1            s2            s3            s4              s5
  adc_data   +--------+    +---------+   +---------+   +---------+   +-----------+
  adc_valid->| input  |--->| biquad  |-->| biquad  |-->| biquad  |-->| output    |--> out_data, out_valid,
  adc_ovr    | stage  |    |   0     |   |   1     |   |   2     |   | stage     |    out_ovr, out_sat
             +--------+    +---------+   +---------+   +---------+   |     +     |
                 ^ swap        ^ shadow      ^ shadow      ^ shadow  | trigger   |--> trig_pulse
                 | marker      | slice       | slice       | slice   | discrim.  |<-- trig_threshold,
             +--------------------------------------------------+    +-----------+    trig_hysteresis,
  coef_* --->| coefficient loader: shadow chain, bit counter,   |--> coef_sdo,        trig_negative
             | commit check, busy, swap marker                  |    coef_busy, coef_error
             +--------------------------------------------------+
  rst_n ---> reset synchronizer --> every flop      flush, status_clear --> sections, status flags

Units:

================= ====================== ===================================================
unit              module                 job
================= ====================== ===================================================
cascade top       ``opah_shaper``        ports and parameters, wiring, sticky status flags
reset sync        ``opah_reset_sync``    asynchronous assert, two-flop synchronous release
input stage       ``opah_input_stage``   registers the ADC pins and the swap marker into s1
biquad section    ``opah_biquad``        one retimed DF-I section, one sample per clock
arithmetic        ``opah_booth_pp``,     radix-4 Booth partial products, carry-save
                  ``opah_csa_tree``      reduction to two rows
coefficient load  ``opah_coef_loader``   shadow chain, bit counter, commit, busy, readback
output stage      ``opah_output_stage``  rounds to DATA_W, registers the output pins
discriminator     ``opah_trigger_disc``  armed threshold crossing, one-clock pulse
sticky flags      ``opah_sticky``        set/clear flag bank (sat_sticky, coef_error)
shared constants  ``opah_pkg``           defaults, frame layout, latency, default types
================= ====================== ===================================================

Parameters
==========

=========== ======= ==========================================================
parameter   default meaning
=========== ======= ==========================================================
DATA_W      16      ADC, output and threshold width (signed integer)
COEF_W      27      coefficient width, signed
COEF_FRAC   24      coefficient fraction bits (Q2.24 at the defaults)
SECTIONS    3       cascaded biquad sections
GUARD_W     17      fraction bits of the internal sample (see Error budget)
=========== ======= ==========================================================

Derived constants:

============ ================================ =========== ================================
constant     definition                       default     why
============ ================================ =========== ================================
SAMPLE_W     DATA_W + GUARD_W                 33          internal sample width
LATENCY      SECTIONS + 2                     5           input stage, sections, output
FRAME_BITS   SECTIONS x 5 x COEF_W            405         one complete coefficient frame
ACC_W        COEF_W + SAMPLE_W + 2            62          exact sum, see below
COUNT_W      clog2(FRAME_BITS + 2)            9           bit counter, saturating
============ ================================ =========== ================================

**Accumulator width.** Every operand is in range: a coefficient is at least -2^(COEF_W-1) in
magnitude, a sample at most 2^(SAMPLE_W-1), so each product is at most 2^(COEF_W+SAMPLE_W-2)
in magnitude. Five products plus the rounding constant 2^(COEF_FRAC-1) stay below
8 x 2^(COEF_W+SAMPLE_W-2) = 2^(COEF_W+SAMPLE_W+1), which fits ACC_W = COEF_W + SAMPLE_W + 2
signed bits. Arithmetic modulo 2^ACC_W is therefore exact: no in-range operand set can wrap the
sum, and the section never needs an overflow test before the clamp.

Any parameter set with DATA_W >= 4, GUARD_W >= 1, COEF_FRAC >= 2, COEF_W >= COEF_FRAC + 2 and
SECTIONS >= 1 is legal; the tests also run DATA_W 8, COEF_W 12, COEF_FRAC 10, GUARD_W 4.

Ports
=====

All inputs but ``rst_n`` are synchronous to the rising edge of ``clk``; an integrator with an
asynchronous host synchronizes outside the block. All outputs are flop outputs.

================= === ============ ===============================================================
port              dir width        meaning
================= === ============ ===============================================================
clk               in  1            the only clock, 25 MHz
rst_n             in  1            asynchronous active-low reset; see Reset
adc_data          in  DATA_W       ADC sample, two's complement
adc_valid         in  1            adc_data is a sample this cycle
adc_ovr           in  1            the ADC flags this sample as overrange
coef_load         in  1            shift coef_data into the shadow chain this cycle
coef_data         in  1            serial coefficient bit, frame order, MSB first
coef_commit       in  1            end of frame: check the count, swap the set in
coef_sdo          out 1            bit at the far end of the shadow chain (readback, daisy chain)
coef_busy         out 1            a swap is in flight; loads and commits are refused
coef_error        out 1            sticky: a commit was rejected or a load/commit refused
trig_threshold    in  DATA_W       signed trigger threshold, static
trig_hysteresis   in  DATA_W       unsigned re-arm distance below threshold, static
trig_negative     in  1            1: trigger on negative pulses, static
flush             in  1            clear filter state and in-flight samples this clock
status_clear      in  1            one-clock pulse: clear sat_sticky and coef_error
sat_sticky        out SECTIONS     sticky: bit k set when section k clamped a sample
out_data          out DATA_W       filtered sample, rounded to DATA_W; holds when not valid
out_valid         out 1            out_data is a sample; adc_valid delayed by LATENCY
out_ovr           out 1            this output's input sample had adc_ovr; holds when not valid
out_sat           out 1            some section clamped this sample; holds when not valid
trig_pulse        out 1            one clock, with out_valid, for the sample on out_data
================= === ============ ===============================================================

The discriminator settings are meant to be static. They are registered each clock inside the
discriminator (reset value 0), so an output in cycle o is judged with the settings that were on the
pins in cycle o - 2.

Number formats
==============

=========================== ==================================== =========================
quantity                    format                               default width
=========================== ==================================== =========================
ADC, output, threshold      signed integer                       16
coefficient                 signed, COEF_FRAC fraction bits      27, Q2.24, [-4, 4)
internal sample             signed, DATA_W integer bits and      33
                            GUARD_W fraction bits
accumulator, pre-term       signed, COEF_FRAC + GUARD_W fraction ACC_W = 62
                            bits, exact
=========================== ==================================== =========================

A coefficient word c stands for c / 2^COEF_FRAC. An internal sample word v stands for
v / 2^GUARD_W output LSBs. An accumulator word stands for s / 2^(COEF_FRAC+GUARD_W).

Section 0's input has no fraction bits: its input stage slot carries ``adc_data`` with GUARD_W
zero fraction bits, section 0 stores and multiplies only the DATA_W integer bits, and its
products are aligned by GUARD_W zeros. Sections 1 and later take the full internal sample.

Rounding and clamp in a section
-------------------------------

The exact sum s of a section is rounded once, half up, and then clamped::

  r = floor( (s + 2^(COEF_FRAC-1)) / 2^COEF_FRAC )          arithmetic shift right
  y = min( max(r, Y_MIN), Y_MAX )
  Y_MIN = -2^(DATA_W-1) x 2^GUARD_W                         -32768.0 in the internal format
  Y_MAX = (2^(DATA_W-1) - 1) x 2^GUARD_W                    +32767.0 in the internal format

The rounding constant enters the carry-save tree with the products; the truncation is a wire
selection. The sample is *clamped* when r is outside [Y_MIN, Y_MAX]; a clamped value is the range
end on the side of r's sign, never a wrapped value. (The clamp in "High Speed IIR Filter Design
With DSP Slices", section Implementation, compares against -32768 the wrong way round, so in-range
samples fall through to the clamp branches; here the range test is the two comparisons above.)

Because Y_MAX is an exact integer, the output rounding below can never overflow.

Output rounding
---------------

The output stage rounds the last section's internal sample v half up to DATA_W::

  out_data = floor( (v + 2^(GUARD_W-1)) / 2^GUARD_W )

For v in [Y_MIN, Y_MAX] the result is in [-2^(DATA_W-1), 2^(DATA_W-1) - 1]; no clamp is needed.

Error budget
------------

Against SciPy's float64 ``sosfilt`` with the same quantized coefficients (c / 2^COEF_FRAC, zero
initial state), outside saturation, the output error has two parts:

* the output rounding, at most 0.5 LSB;
* each section's internal rounding error, at most 2^-(GUARD_W+1) LSB per sample, fed through the
  section's recursive part 1/A_k(z) and every later section H_(k+1) ... H_(SECTIONS-1). Its worst
  case is 2^-(GUARD_W+1) x ||g_k||_1, with g_k the impulse response from section k's rounding
  point to the output.

A filter's worst-case internal bound is the sum over its sections, E = 2^-(GUARD_W+1) x
(||g_0||_1 + ... + ||g_(SECTIONS-1)||_1), at the defaults 2^-18 times the sum. Its output is
guaranteed within 0.5 + E LSB of ``sosfilt``, so within 2 LSB when E <= 1.5 LSB, that is when the
sum of the ||g_k||_1 is at most 1.5 x 2^(GUARD_W+1) = 393,216.

**Why GUARD_W = 17.** 1/A(z) amplifies the internal rounding most near DC. A double real pole p,
as in an RC^n shaper, gives ||1/A||_1 = 1/(1-p)^2: at tau = 5 us and 40 ns, p = exp(-40 ns / 5 us)
= 0.99203 and ||1/A||_1 is about 15,750, so three such sections of unity DC gain have E = 0.18 LSB
with 17 guard bits, where 12 would give 5.76 LSB. Each guard bit halves E. 16 guard bits are not
enough for the requirement's own tone case, C below: its E would be 1.85 LSB and 0.5 + E =
2.35 LSB, above the 2 LSB target; with 17 its E is 0.93 LSB and 0.5 + E = 1.43 LSB.

Worst-case internal error of one section, 1/A(z) alone (unit gain elsewhere), GUARD_W = 17:

=========== ============= =========== ==========================
pole radius pole angle    ||1/A||_1   2^-18 x ||1/A||_1 (LSB)
=========== ============= =========== ==========================
0.99        pi/16         327         0.0012
0.995       pi/16         652         0.0025
0.999       pi/16         3254        0.012
0.999       pi/4          854         0.0033
0.99203     0 (double     15750       0.060
            real pole)
=========== ============= =========== ==========================

Closer to DC or to the unit circle ||1/A||_1 grows as 1/((1-r) sin(angle)) for a conjugate pair
and as 1/(1-p)^2 for a double real pole. Rounded to the output LSB instead (GUARD_W = 0), the
0.999, pi/16 section alone could err by 1600 LSB and show limit cycles.

Whole filters, from their quantized coefficients, GUARD_W = 17: the filters of the top-level
accuracy cases (Verification plan). A, B and C are given as {b0, b1, b2, a1, a2} words:

* A, ``rc6_tau5us``: an RC^6 shaper of unity DC gain, tau = 5 us, all three sections
  {1065, 0, 0, -33287067, 16510917} (a double real pole at exp(-40 ns / 5 us));
* B, ``butterworth_50k_dc``: a sixth-order Butterworth low-pass at 50 kHz, unity DC gain in every
  section, {654, 1309, 654, -33149390, 16374792}, {656, 1313, 656, -33256280, 16481690},
  {660, 1320, 660, -33443018, 16668442};
* C, ``tone_butterworth_20k``: the same Butterworth at 20 kHz, {105, 211, 105, -33391870,
  16615076}, {106, 211, 106, -33435169, 16658375}, {106, 212, 106, -33510413, 16733621}.

======================== ============== ============ ========= ======== ======== =========
case                     filter         largest pole sum of    E (LSB)  0.5 + E  rms (LSB)
                                        radius       ||g_k||_1          (LSB)
======================== ============== ============ ========= ======== ======== =========
``tone``                 Butterworth    0.98708      2,492     0.0095   0.510    0.00028
                         200 kHz
``impulse_near_circle``  pole pairs     0.99900      1,753     0.0067   0.507    0.00007
                         0.995, 0.999,
                         0.9
``throughput``           Bessel 1 MHz   0.87434      68        0.0003   0.5003   0.00002
``rc6_tau5us``           A              0.99203      47,171    0.180    0.680    0.0023
``butterworth_50k_dc``   B              0.99675      38,995    0.149    0.649    0.0022
``tone_butterworth_20k`` C              0.99870      242,698   0.926    1.426    0.0085
======================== ============== ============ ========= ======== ======== =========

E is the guaranteed worst case of the internal error, and 0.5 + E of the output error; the
top-level test fails a case above 0.5 + E or above 2 LSB. Every case above has a sum of
||g_k||_1 under 393,216, so all six, C included, are within the 2 LSB guarantee. The rms column
is the statistical figure: the expected size of the internal error when the rounding errors are
independent from sample to sample and uniform over one internal LSB (rms 2^-GUARD_W / sqrt(12)
each), that is 2^-GUARD_W / sqrt(12) x sqrt(||g_0||_2^2 + ... + ||g_(SECTIONS-1)||_2^2); for C
the ||g_k||_2 are 1603, 2205 and 2759. It is what a busy input typically shows, not a limit: an
input whose rounding errors line up over the length of g_k (a slow or periodic one) comes closer
to E.

Filters covered by the worst-case bound at the defaults include the RC^6 shaper of unity DC gain,
three equal sections as A, up to tau = 14 us (sum 367,384, E = 1.40 LSB; the sum passes 393,216
between 14.4 and 14.5 us), and the sixth-order Butterworth low-pass (bilinear, unity DC gain in
every section) down to a cutoff of 16 kHz (sum 379,809, E = 1.45 LSB; the sum passes 393,216
between 15.6 and 15.7 kHz), both with every coefficient rounded to nearest. A stable filter whose
sum is larger has no 2 LSB guarantee; its bound is 0.5 + E. The top-level accuracy test (``make
test``) computes E for each of its filters from the quantized coefficients and prints 0.5 + E
beside the measured error.

Pipeline
========

``adc_valid`` in cycle t gives ``out_valid`` in cycle t + LATENCY. A cycle is the time between
two rising edges; an input is on the pins in cycle 0, before edge 1.

====== ============================== =====================================================
edge   unit                           registered
====== ============================== =====================================================
1      input stage                    slot s1: sample, valid, overrange, swap marker
2      biquad 0                       slot s2: y0
3      biquad 1                       slot s3: y1
4      biquad 2                       slot s4: y2
5      output stage, discriminator    out_data, out_valid, out_ovr, out_sat, trig_pulse
====== ============================== =====================================================

Throughput is one sample every clock with any pattern of ``adc_valid``. The trigger belongs to
the sample shown on ``out_data`` in the same cycle.

Sample slot
-----------

Between units a sample travels as one packed struct, the *sample slot*:

======== ========== =============================================================
field    width      meaning
======== ========== =============================================================
valid    1          the slot carries a sample
swap     1          swap marker: the coefficient swap passes with this slot
ovr      1          the sample's adc_ovr
sat      1          some section so far clamped this sample (OR down the cascade)
data     SAMPLE_W   the sample, internal format
======== ========== =============================================================

``valid`` and ``swap`` are registered every clock. ``data``, ``ovr`` and ``sat`` are registered
only with a valid sample that is not being flushed (explicit enable) and are meaningless in an
empty slot. Section 0 reads only the DATA_W integer bits of its slot's data. Units take the
slot type as a type parameter; ``opah_pkg`` holds its default-width form.

Biquad section
==============

Recursion
---------

Each section computes, with a0 = 1 and a1, a2 in SciPy's sos convention::

  y[n] = b0 x[n] + b1 x[n-1] + b2 x[n-2] - a1 y[n-1] - a2 y[n-2]

retimed so that one carry-propagate addition closes the loop::

  closing sum (the loop, one cycle):    y[n]   = clamp(round( b0 x[n] + P[n] - a1 y[n-1] ))
  pre-term (ahead of time, one cycle):  P[n+1] = b1 x[n] + b2 x[n-1] - a2 y[n-1]

P[n+1] is formed in the cycle of sample n from the incoming sample and the state registers, so
b1 x[n-1], b2 x[n-2] and a2 y[n-2] are summed and registered before sample n+1 arrives. P is kept
at ACC_W bits: the section rounds exactly once. n counts valid samples only.

::

             x[n] -----+-----------------------------+
                       |                             |
               +-------v-------+                     |
   b0,a1 ----->| Booth pp      |   P[n]  +------+    |   +----------------------+
  (active)     | b0.x, -a1.y1  |<--------| P    |<---+---| pre-term: Booth pp of|<-- b1,b2,a2
               | + P + round   |         | reg  |        | b1.x, b2.x1, -a2.y1  |    (shadow in a
               | carry-save    |         +------+        | CSA, adder           |     swap cycle)
               +-------+-------+                         +----------------------+
                       | two rows                                 ^
               +-------v-------+                                  |
               | CPA, >>FRAC,  |--> y[n] --> y1 reg --+--> y2 reg--+
               | clamp, sat    |                      |
               +---------------+      y1 <------------+ (loop: y1 -> Booth select -> CSA -> CPA -> y1)

Closing path
------------

The radix-4 Booth partial products of b0 x[n] and of a1 y[n-1], the P register, the rounding
constant 2^(COEF_FRAC-1) and one merged sign-extension constant enter one carry-save tree that
ends in two rows; one carry-propagate adder, the truncation and the clamp follow, into the y
register. The coefficient is the Booth-recoded operand (it is static, so its recoding is off the
loop); the sample selects the multiples. -a1 y is formed by inverting the Booth digit signs of
a1, so there is no negation of y and no overflow at a1 = -4. This is the block's critical path:
Booth select, about eight compressor levels, a 62-bit adder and a clamp within 40 ns.

The arithmetic is written out: no ``*`` operator in the RTL. ``opah_booth_pp`` makes the partial
product rows of one multiply, ``opah_csa_tree`` reduces N rows to two with 3:2 compressors, and
the adder is one ``+`` of the two rows.

Pre-term path
-------------

Off the loop, with a full cycle: three Booth multiplies into their own tree and adder, into P.
Operands are (x[n], x1, y1) on a valid slot and (x1, x2, y2) when a swap passes in an empty slot
(see Swap). The sign of the a2 term is again made by inverting the digit signs.

State and hold
--------------

Section state: x1, x2 (input width: DATA_W in section 0, SAMPLE_W after), y1, y2 (SAMPLE_W), P
(ACC_W) and the active coefficient set (5 x COEF_W). The outgoing slot's data is y1 itself.

On a valid incoming slot at an edge: y1 <= y, y2 <= y1, x1 <= x, x2 <= x1, P <= P[n+1]. On an
empty slot the state holds, the outgoing valid drops, and the outgoing data (y1) holds.

Saturation
----------

A clamped valid sample sets the outgoing slot's ``sat`` (``sat`` in OR ``clamped``) and pulses
the section's ``section_status_sat_set`` for the top's sticky ``sat_sticky[k]``, which is set
at the edge that registers the clamped sample: in cycle t+2+k for a sample on the pins in cycle t. The clamped
value, not the unclamped one, is the state y1 that feeds back.

Flush
-----

``flush`` high at an edge clears every section's x1, x2, y1, y2 and P and every slot's valid (s1
through the output pins), so the samples on the pins in the LATENCY cycles ending with the flush
cycle never appear. Those samples set no flag at the flush edge or later; a ``sat_sticky`` bit
that one of them set at an earlier edge stays. Coefficients, swap markers in flight, sticky flags
and the loader are untouched; a swap reaching a section in a flush cycle still loads the active
set (P is cleared, not recomputed). The discriminator disarms.

Coefficient loader
==================

Frame
-----

A frame is SECTIONS x 5 words of COEF_W bits (405 bits at the defaults), sent section 0 first,
within a section b0, b1, b2, a1, a2, each word MSB first:

======= ================ ==========================
bits    word             default bit numbers sent
======= ================ ==========================
1st     section 0, b0    0 .. 26
2nd     section 0, b1    27 .. 53
3rd     section 0, b2    54 .. 80
4th     section 0, a1    81 .. 107
5th     section 0, a2    108 .. 134
6th     section 1, b0    135 .. 161
...     ...              ...
15th    section 2, a2    378 .. 404
======= ================ ==========================

a1 and a2 follow SciPy's sos convention: the denominator is 1 + a1 z^-1 + a2 z^-2; a0 is 1 and is
not sent. Inside the block the shadow chain is a FRAME_BITS vector shifted towards its MSB; after
a complete frame the first bit sent is its MSB, and section k's slice
{b0, b1, b2, a1, a2} is bits [FRAME_BITS-1-k x 5 x COEF_W -: 5 x COEF_W], b0 at the top, the
layout of the coefficient-set struct.

Shifting and readback
---------------------

In a clock with ``coef_load`` high and ``coef_busy`` low, ``coef_data`` is shifted into the chain
at the edge and counted in a saturating bit counter (it stops at FRAME_BITS + 1). ``coef_sdo`` is
the chain's far end (its MSB) at all times, so in the cycle of a host's k-th load (k from 0)
``coef_sdo`` shows bit k, in send order, of the frame that was in the chain before: a host reads
back the previous shadow contents while it shifts a new frame in, and several blocks daisy-chain
``coef_sdo`` to ``coef_data``. Chained blocks share ``coef_load`` and ``coef_commit``: the host
commits after every FRAME_BITS loads, so until the last commit each block runs with the frame
passing through it. After reset the chain holds the reset set, so its readback is the
passthrough frame.

Commit
------

A clock with ``coef_commit`` high and ``coef_busy`` low ends the frame. Load and commit in the
same clock: the bit is shifted and counted first, and the commit checks the count including it.

============================================ ==========================================
count at the commit (this clock's bit in)    what the block does
============================================ ==========================================
exactly FRAME_BITS, frame not marked bad     accepted: swap marker into s1 with this
                                             cycle's sample, coef_busy high for SECTIONS
                                             cycles from the next
anything else, or frame marked bad           ignored: no swap, active sets unchanged,
                                             coef_error set
============================================ ==========================================

A rejected frame's bits stay in the shadow chain (they are what ``coef_sdo`` reads back next);
only the active sets are untouched. The bit counter and the bad mark restart after every commit
seen while not busy. The loader does
not see ``flush``: a commit accepted in a flush cycle still sends its marker.

Busy and refusal
----------------

After a commit accepted in cycle c, ``coef_busy`` is high in cycles c+1 .. c+SECTIONS: the
cycles in which the marker sits in a section's incoming slot and that section still reads its
shadow slice. A load or commit in a busy cycle is refused: the bit is not shifted or counted, no
marker is issued, the frame in progress is marked bad (its commit will fail), and coef_error is
set. So nothing disturbs a swap in progress. A commit refused while busy does not restart the
counter.

Reset set
---------

After reset the active sets and the shadow chain both hold the unity passthrough: b0 = 1.0
(2^COEF_FRAC), b1 = b2 = a1 = a2 = 0. An unprogrammed block passes samples straight through.

Swap
----

The marker travels down the cascade in the slot, one section per clock, exactly like a sample.
A commit accepted in cycle c puts the marker in s1 with the sample of cycle c. Meaning: **every
sample on the pins in cycle c or before is filtered by the old set in every section; every sample
after cycle c by the new set.** The golden model swaps the whole cascade between two samples and
needs no knowledge of the pipeline.

Section k swaps when the marker is in its incoming slot (cycle c+1+k): in that cycle its closing
path still uses the active (old) b0 and a1, its pre-term path already uses the shadow (new) b1,
b2 and a2, and at the edge the active set loads the section's shadow slice. On a valid slot the
pre-term operands are (x[n], x1, y1) as always; on an empty slot they are (x1, x2, y2), so P is
recomputed with the new set for the state the next sample will see.

Swap on a valid slot (SECTIONS = 3, commit accepted in cycle c, samples A, B, C ... on the
pins; ``*`` marks the slot carrying the marker; the active-set rows show what each section's
closing path uses in that cycle)::

  cycle          c      c+1    c+2    c+3    c+4    c+5
  coef_commit    1      0      0      0      0      0
  adc_valid      1      1      1      1      1      1
  adc_data       A      B      C      D      E      F
  s1             .      A*     B      C      D      E
  s2             .      .      A*     B      C      D
  s3             .      .      .      A*     B      C
  coef_busy      0      1      1      1      0      0
  active set 0   old    old    new    new    new    new
  active set 1   old    old    old    new    new    new
  active set 2   old    old    old    old    new    new

A is filtered by the old set in every section, B and everything after by the new set. Section k
loads its active set at edge c+2+k, the edge that moves the marker out of its incoming slot.

Swap on an empty slot: the same, with the marker in an empty slot (``-``). In the cycle the marker
passes, each section recomputes P from (x1, x2, y2) with the new b1, b2, a2, so the next sample
sees the pre-term of the new set::

  cycle          c      c+1    c+2    c+3    c+4
  coef_commit    1      0      0      0      0
  adc_valid      0      1      1      1      1
  adc_data       -      B      C      D      E
  s1             .      -*     B      C      D
  s2             .      .      -*     B      C
  s3             .      .      .      -*     B
  coef_busy      0      1      1      1      0

Output stage and discriminator
==============================

The output stage rounds the last section's sample (Output rounding) and registers
``out_data``, ``out_ovr`` and ``out_sat`` when the incoming slot is valid and not flushed, and
``out_valid`` every clock. The swap marker leaving the last section ends there: the output stage
has no use for it. The discriminator compares the same rounded value in the same cycle, so
``trig_pulse`` is registered at the same edge as its sample.

Discriminator rules, with the registered settings thr (signed), hyst (unsigned) and neg:

* v = rounded sample, or with neg high -(rounded sample), saturated so that -(-2^(DATA_W-1)) is
  2^(DATA_W-1) - 1.
* Fire: on a valid sample, armed and v >= thr: ``trig_pulse`` high for one clock with that
  sample; armed clears.
* Re-arm: on a valid sample, not armed and v < thr - hyst: armed sets. thr - hyst is computed
  DATA_W + 2 bits wide, so it cannot wrap.
* Empty slots change nothing and never fire.
* After reset and after flush the discriminator is disarmed: a signal already above threshold
  gives no trigger until it has been below the re-arm level. With thr = -2^(DATA_W-1) it can never
  re-arm and so never fires.

Since a pulse disarms and re-arming needs a sample below the threshold, ``trig_pulse`` is never
high two clocks running.

Reset, flush, status
====================

``rst_n`` is asynchronous, active low, and stays low for at least 5 ns each time it is asserted; the
reset synchronizer asserts its output at once and releases it two edges after ``rst_n`` is high;
every flop of the block takes that output as its asynchronous reset. Asserting ``rst_n`` mid-stream
clears all state, flags and output pins at once, within the clock. No flop relies on an initial
value.

Release timing: if ``rst_n`` rises between edges r-1 and r and stays high (a pulse of at least
5 ns that lies between those two edges included), the block's flops leave reset after edge r+1;
the first inputs captured are those on the pins in cycle r+1, captured at edge r+2. Every output
is at its reset value (0) up to and including cycle r+1.

``status_clear`` high in cycle c clears ``sat_sticky`` and ``coef_error`` at edge c+1; a new set
event at the same edge wins over the clear. A rejected or refused commit or a refused load in cycle
c sets ``coef_error`` at edge c+1.

====================================== ==========================================================
event                                  what the block does
====================================== ==========================================================
adc_valid low                          filter state holds, slot empty, out_valid low LATENCY
                                       later, out_data, out_ovr, out_sat hold
adc_ovr high with a sample             filtered as any other; out_ovr high with its output
a section's sum out of range           clamped to the range end, never wrapped; out_sat with the
                                       sample; that section's sat_sticky bit set
commit with the wrong bit count        ignored, no swap; coef_error set
load or commit while coef_busy         refused, frame marked bad; coef_error set
reset asserted mid-stream              all state, flags and pins clear at once; coefficients
                                       return to passthrough
flush                                  filter state and in-flight samples cleared; coefficients,
                                       sticky flags, loader and swaps kept; discriminator disarmed
status_clear                           sat_sticky and coef_error cleared; a same-edge event wins
====================================== ==========================================================

Verification plan
=================

Expected values come from the reference model (``tests/shaper/model``, Python integers, written from
this document without the RTL) or from SciPy's float64 ``sosfilt``; never from the design. All
benches run on Verilator with assertions on, start from random initial state
(``--x-initial unique``, ``+verilator+rand+reset+2``, fixed seed), and fail on any mismatch or
on their cycle watchdog.

Unit benches (``tests/shaper/unit``):

============= =================================================================================
bench         checks
============= =================================================================================
arith         Booth partial products + carry-save tree + adder against a plain multiply-add,
              exhaustive at small widths, random at the default widths
biquad        every output bit-exact against the model's section entry point: random stable
              sets, Q2.24 extremes (-4, just under +4, a1 = -4), unstable sets saturating both
              ways, random valid patterns with long gaps, swaps on valid and empty slots, flush,
              reset mid-stream; at the default and at a reduced parameter set
loader        counts 0, FRAME_BITS-1, FRAME_BITS, FRAME_BITS+1 and far too many; load or commit
              while busy; load and commit in one clock; readback; reset mid-frame; clear racing
              an error
disc          arming, hysteresis, both polarities, thresholds at the range ends, -32768 negation,
              flush disarm
stages        input stage registration and marker; output rounding at the half-LSB boundaries
              and at +32767.0 and -32768.0; overrange alignment; hold on empty slots
============= =================================================================================

Top-level bench (``tests/shaper/top``): a driver plays per-cycle pin vectors and loads frames through
the three loader pins as a host would; a scoreboard compares ``out_data``, ``out_valid``,
``out_ovr``, ``out_sat``, ``trig_pulse``, ``coef_busy``, ``coef_error``, ``coef_sdo`` and
``sat_sticky`` against the model every cycle. Cases (``tests/shaper/cases``), each on a fixed seed:

* a 10 kHz tone with added noise through a sixth-order low-pass at 25 MHz, as in the reference
  document's filter output figure;
* an impulse through a section with a conjugate pole pair of radius 0.995 or more;
* a full-scale step, both polarities, driving saturation through all three sections;
* a coefficient swap while adc_valid toggles, on valid and empty slots, and two swaps close
  together;
* random stable filters with random valid patterns and overrange samples; bad frames; flush and
  reset in operation;
* ``reset_pulse``: ``rst_n`` pulses low for 5 to 15 ns inside one cycle, high at every rising
  edge, amid swaps in flight and a half-shifted frame: every output 0 at once, the flops leave
  reset after the second edge after ``rst_n`` rose (Release timing), every checker silent;
* the filters A, B and C of the Error budget, each after a frame load, a commit and one flush,
  with adc_valid high every cycle: ``rc6_tau5us``, adc_data 30000 for 12,000 samples and then 0
  for 12,000; ``butterworth_50k_dc``, 19356 for 12,000 samples; ``tone_butterworth_20k``, a 10 kHz
  tone of amplitude 20,000 with gaussian noise of sigma 2,000, 30,000 samples.
* ``rc6_tau20us``: the RC^6 shaper of A at tau = 20 us, all three sections {67, 0, 0, -33487390,
  16710241}, adc_data 30000 for 30,000 samples and then 0 for 30,000: outside the guaranteed
  range (sum of the ||g_k||_1 751,219, 0.5 + E = 3.37 LSB). In DC steady state every section's
  rounding error keeps one sign, so the error approaches E; the test measures it against 2 LSB and
  reports the miss as a known missed target.

Targets, measured by ``make test`` and failing above the requirement:

=================================== ================= ====================================
target                              requirement       measurement
=================================== ================= ====================================
latency adc_valid to out_valid,     <= 6 clocks;      cycle count of every sample in the
to trig_pulse                       design: 5         top bench
throughput                          1 sample / clock  a long run with adc_valid held high:
                                                      one output every clock
accuracy against float64 sosfilt    <= 2 LSB          largest error outside saturation
                                                      over the cases ``tone``,
                                                      ``impulse_near_circle``,
                                                      ``throughput``, ``rc6_tau5us``,
                                                      ``butterworth_50k_dc`` and
                                                      ``tone_butterworth_20k``; 2 LSB is
                                                      guaranteed on the stable filters
                                                      with E <= 1.5 LSB, all six cases
                                                      included (Error budget)
=================================== ================= ====================================

The accuracy target is the requirement's at the default parameters. It is guaranteed for the
stable filters whose worst-case bound from the Error budget is at most 2 LSB, that is whose sum
over the sections of 2^-(GUARD_W+1) x ||g_k||_1 is at most 1.5 LSB (a sum of the ||g_k||_1 of at
most 393,216): among them the RC^6 shaper of unity DC gain up to tau = 14 us and the sixth-order
Butterworth low-pass down to 16 kHz. Every accuracy case but ``rc6_tau20us`` is inside that
range, ``tone_butterworth_20k`` with the largest bound (1.43 LSB). A stable filter beyond it has
no 2 LSB guarantee, and a slow input can come close to its bound 0.5 + E: ``rc6_tau20us``
measures how far. The reduced test set (GUARD_W = 4) has a larger error budget; there the benches
check bit-exactness against the model, not the 2 LSB figure.

Cover points: swap on a valid and on an empty slot in every section; clamp high and low in every
section; a refused load, a refused commit, each wrong-count class; trigger fired, re-armed, and
suppressed while disarmed; flush with a swap in flight; status_clear racing a set.
Wrong-count classes are 0, FRAME_BITS - 1, FRAME_BITS + 1, more (the counter saturated) and an
exact count on a frame marked bad. The cover properties in ``tests/shaper/checkers`` are the list that
``make coverage`` requires hit, with 90 % of the RTL's lines and branches.

Mutants (``make mutants``, table in ``tests/shaper/mutants``): 30 one-line faults on lines drawn once
with a fixed seed, half in control logic, each applied to a copy of the RTL and run against the
bench that must catch it; a survivor gets a new test or an equivalence proof. ``make
mutants-top`` (outside CI) runs every row against the top-level bench alone as well and checks
the table's column that says whether a pin shows it.

Formal (``formal/shaper/``, SymbiYosys, complete proofs): out_valid follows adc_valid by exactly
LATENCY; a coefficient set never changes mid-sample (epoch tracking); saturation never wraps; the
trigger is one clock long and silent during reset; the loader accepts a commit exactly when the
frame is whole and nothing was refused, raises coef_error on every other commit and refusal, and
is busy exactly SECTIONS clocks; the discriminator fires and re-arms exactly by its rules; the
Booth and carry-save datapath equals a plain multiply-add at reduced widths. Each property is also concurrent SVA in a bound checker run by
the Verilator benches. Every proof states its parameters, depth and engine.

Implementation
==============

sky130hd, one 25 MHz clock (40 ns), slow corner ss_100C_1v60, fast corner ff_n40C_1v95, input and
output delays on every port. The closing sum is the only single-cycle feedback path; everything
else has a register at each unit boundary.

Naming
======

Signals are named source_destination_meaning with a stage suffix: ``_s0`` on the pins, ``_s1``
after the input stage, and so on, at the default SECTIONS. Inside a section ``_s0`` is the
incoming slot's cycle and ``_s1`` what the section registers. Flops end in ``_q`` where they are
state rather than a pipeline slot.
