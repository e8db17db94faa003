==================================================
opah-cfd: constant-fraction timing discriminator
==================================================

This is the contract for the block. RTL, reference model and tests follow it; where they
disagree with it, they are wrong.

.. contents::
   :local:
   :depth: 1

Overview
========

A timing discriminator for one detector channel. One signed sample per clock may enter; it is
never refused. For each pulse the block gives a time that does not depend on the pulse's
amplitude, with a resolution finer than a sample: it forms the constant-fraction signal

::

  c(n) = f x'(n) - x'(n-D)        x' = x, or -x (saturating) for negative pulses

arms when x' reaches a threshold, and takes the **crossing**: the first sample n, while armed, at
which c goes from positive to zero or negative. The time between samples n-1 and n is
interpolated linearly, fine = c(n-1) / (c(n-1) - c(n)), by a pipelined non-restoring divider that
takes a new crossing every clock. The block gives a one-clock ``cfd_trig`` 3 clocks after the
crossing sample was on the pins, for other blocks, and a time event (``time_valid``,
``time_coarse``, ``time_fine``, ``time_gap``) FINE_W clocks after ``cfd_trig``. A pulse that arms
and does not cross within a window is dropped and counted.

A CR-RC^4 pulse (peaking time 8 samples, amplitude 4000, start 0.3 sample after sample 2) with
the settings this document names, D = 3 and k = 128 (f = 0.5): ``x`` is x'(n), ``d`` is x'(n-3),
``c`` is c(n) / 2^FRACTION_W, in LSB; ``*`` where two coincide::

  4000 +                              x   x       d   d
       |                          x           *           d
       |
       |                      x           d       x
  3000 +                                              x
       |
       |                  x           d                   x
       |
  2000 +
       |
       |              x           d
       |
  1000 +                  c   c
       |          x   c       d
       |
       |      x   c       d       c
     0 +  *   *   d   d ------------------------------------
       |
       |                              c
       |
 -1000 +
       |                                  c
       |
           3   4   5   6   7   8   9  10  11  12  13  14  15
                   ^ arms       n-1 ^  ^ n: crossing

====== ====== ======== ============ ===========================================================
n      x'(n)  x'(n-3)  c(n)         what (thr 400, hyst 200, window 16)
====== ====== ======== ============ ===========================================================
3      9      0        1152
4      190    0        24320
5      735    0        94080        x' >= thr: arms
6      1571   9        198784       first sample where a crossing is looked for
7      2481   190      268928
8      3256   735      228608
9      3770   1571     80384        n-1: last positive c
10     3988   2481     -124672      crossing: fine = floor(1024 x 80384 / 205056) = 401
====== ====== ======== ============ ===========================================================

The block's time is 9 + 401/1024 = 9.3916 samples; the float64 interpolation of the same samples
gives 9.3920 (rows of the sketch are 250 LSB apart).

Block diagram::

            s1          s2                                                   FINE_W stages
 in_data  +--------+ slot +------+ x'(n) +----------+ c(n) +-----------+ a, c(n) +-----------+
 in_valid>| input  |----->| slot |------>| signal:  |----->| arming:   |-------->| divider,  |
 flush   >| stage  |s1,s2 |  s2  |       | polarity,|      | state,    |         | non-      |
 status_ >|        |      +------+       | f x'(n), |      | crossing, |         | restoring |
 clear    +--------+         | x'(n)     | c(n)     |      | window,   |         +-----------+
    ^ stamp T(t)             v           +----------+      | missed    |--> cfd_trig   | time_fine
 time_ +----------+     +----------+ x'(n-D) ^   ^         +-----------+               v
 clear>| timebase |     | delay    |---------+   |               | crossing,  +------------------+
       +----------+     | register |             |               | c(n) = 0   | event: stamp of  |
                        +----------+             |               +----------->| n-1 or n, gap,   |
 cfd_delay, cfd_fraction  +----------+           |                            | valid line       |
 cfd_negative, arm_* ---->| settings |-----------+--> D, f, neg, thr, L, W    +------------------+
 cross_window             | capture  |                                  time_valid, time_coarse,
                          +----------+                                  time_gap
 status: config_error, cfd_missed (sticky), missed_count (saturating)
 rst_n ---> reset synchronizer ---> every flop

Units:

======================= ============================= =============================================
unit                    module                        job
======================= ============================= =============================================
top                     ``opah_cfd``                  ports, parameters, the slot type, wiring;
                                                      the status bank and counter instances
package                 ``opah_cfd_pkg``              defaults, derived widths, latencies, arming
                                                      state enum, default slot struct
reset sync              ``opah_reset_sync``           asynchronous assert, two-flop release
time base               ``opah_timebase``             TIME_W clock counter, synchronous clear
input stage             ``opah_cfd_input_stage``      registers in_*, flush, status_clear and the
                                                      stamp into slot s1, and s1 into slot s2
settings                ``opah_cfd_settings``         registers the setting pins into s1, captures
                                                      and clamps them, the re-arm level,
                                                      config_error
delay register          ``opah_cfd_delay``            DELAY_MAX x DATA_W flops of x', shifted per
                                                      valid sample, cleared at capture, tap D
signal                  ``opah_cfd_signal``           polarity, f x'(n) with Booth rows and the
                                                      carry-save tree, the difference c(n)
arithmetic              ``opah_booth_pp``,            radix-4 Booth partial products, carry-save
                        ``opah_csa_tree``,            reduction to two rows
                        ``opah_csa_3to2``
arming                  ``opah_cfd_arming``           arming state, c(n-1), crossing test, window
                                                      count, missed, cfd_trig
divider                 ``opah_cfd_divider``          pipelined non-restoring divider, FINE_W
                                                      stages, one division a clock
event                   ``opah_cfd_event``            stamp of n-1, coarse select, gap, the valid
                                                      and stamp line aligned with the divider
saturating counter      ``opah_sat_counter``          missed_count: clear and increment, the
                                                      increment wins
sticky flags            ``opah_sticky``               config_error, cfd_missed: the set wins
======================= ============================= =============================================

Parameters
==========

=========== ======= ======= ==================================================================
parameter   default reduced meaning and constraint
=========== ======= ======= ==================================================================
DATA_W      16      8       sample width, 4 .. 16
DELAY_MAX   32      4       largest delay D in samples, 1 .. 64 (D from 1)
FRACTION_W  8       4       fraction bits of f, unsigned Q0.FRACTION_W, 1 .. 12
FINE_W      10      4       bits of time_fine, 1 .. 16 (39 ps at 40 ns with 10 bits)
WINDOW_MAX  255     15      largest crossing window in valid samples, 1 .. 1023
MISSED_W    16      4       width of missed_count, 1 .. 32
TIME_W      48      48      time base and stamp width, 2 .. 64
=========== ======= ======= ==================================================================

The reduced set is the one lint, elab, the reduced benches and (where they state so) the proofs
use.

Derived constants (``opah_cfd_pkg`` and the top):

============== ================================= ======= ======= =============================
constant       definition                        default reduced why
============== ================================= ======= ======= =============================
DELAY_PIN_W    clog2(DELAY_MAX + 1) + 1          7       4       cfd_delay pin, so that values
                                                                 above DELAY_MAX can be driven
WINDOW_PIN_W   clog2(WINDOW_MAX + 1) + 1         9       5       cross_window pin, the same
WINDOW_CNT_W   clog2(WINDOW_MAX + 1)             8       4       window count
LEVEL_W        DATA_W + 2                        18      10      re-arm level thr - hyst
C_W            DATA_W + FRACTION_W + 1           25      13      c(n), exact (Number formats)
DEN_W          C_W                               25      13      divisor c(n-1) - c(n)
REM_W          C_W + 1                           26      14      divider partial remainder
BOOTH_DIGITS   (FRACTION_W + 2) / 2              5       3       Booth digits of {0, f}
TREE_ROWS      BOOTH_DIGITS + 3                  8       6       rows into the carry-save tree
TRIG_LATENCY   3                                 3       3       crossing sample on the pins
                                                                 to cfd_trig
TIME_LATENCY   FINE_W                            10      4       cfd_trig to time_valid
============== ================================= ======= ======= =============================

Ports
=====

Cycle c is the clock period that rising edge c starts: what is registered at edge c is seen in
cycle c. All inputs but ``rst_n`` are synchronous to the rising edge of ``clk``. All outputs are
flop outputs.

============== === ============= ===================================================================
port           dir width         meaning
============== === ============= ===================================================================
clk            in  1             the only clock, 25 MHz
rst_n          in  1             asynchronous active-low reset, through ``opah_reset_sync``
in_data        in  DATA_W        signed sample
in_valid       in  1             in_data is a sample this cycle; never refused
flush          in  1             flush this clock (a level flushes every clock it is high)
status_clear   in  1             clear config_error, cfd_missed and missed_count; a same-clock
                                 event wins
time_clear     in  1             the time base reads 0 in the next cycle
cfd_delay      in  DELAY_PIN_W   D, unsigned; captured (see Settings), clamped to 1 .. DELAY_MAX
cfd_fraction   in  FRACTION_W    f, unsigned Q0.FRACTION_W; captured; every value legal
cfd_negative   in  1             1: negative pulses (the signal is negated, saturating); captured
arm_threshold  in  DATA_W        thr, signed, in the polarity-corrected signal x'; captured
arm_hysteresis in  DATA_W        hyst, unsigned; captured
cross_window   in  WINDOW_PIN_W  W, unsigned; captured, clamped to 1 .. WINDOW_MAX
cfd_trig       out 1             one clock: a crossing, TRIG_LATENCY clocks after its sample n
                                 was on the pins
time_valid     out 1             one clock: the time event of a crossing, TIME_LATENCY clocks
                                 after its cfd_trig
time_coarse    out TIME_W        stamp of the sample at or before the crossing (Time event)
time_fine      out FINE_W        unsigned Q0.FINE_W fraction of the sample interval after it
time_gap       out 1             in_valid was low between samples n-1 and n
cfd_missed     out 1             sticky: a pulse armed and did not cross within the window
missed_count   out MISSED_W      saturating count of such pulses
config_error   out 1             sticky: a captured setting was out of range and clamped
============== === ============= ===================================================================

``time_coarse``, ``time_fine`` and ``time_gap`` change only with ``time_valid``: while it is low
they hold the last event's values (0 after reset); the model and the top bench compare them in
every cycle all the same.

``cfd_trig`` follows its crossing sample by TRIG_LATENCY clocks: a block that takes the same
sample stream and ``cfd_trig`` as its trigger (the readout buffer, for instance) delays the
samples by 3 clocks so that the trigger belongs to the crossing sample.

Number formats
==============

=========================== ======================================= ========================
quantity                    format                                  default width
=========================== ======================================= ========================
in_data, x'                 signed integer                          16
f                           unsigned Q0.FRACTION_W: code k is       8, [0, 255/256]
                            k / 2^FRACTION_W
thr                         signed integer, in x'                   16
hyst                        unsigned integer                        16
L = thr - hyst              signed integer                          LEVEL_W = 18
c(n)                        signed integer, in units of             C_W = 25
                            2^-FRACTION_W LSB
divisor d                   unsigned integer                        DEN_W = 25
partial remainder           signed integer                          REM_W = 26
time_fine                   unsigned Q0.FINE_W of one sample        10
                            interval
time_coarse                 unsigned clock count modulo 2^TIME_W    48
=========================== ======================================= ========================

**The signal.** With neg the captured polarity and k the captured fraction code::

  x'(n) = x(n)                                  neg = 0
  x'(n) = min(-x(n), 2^(DATA_W-1) - 1)          neg = 1: -(-32768) saturates to 32767
  c(n)  = k x'(n) - 2^FRACTION_W x'(n-D)        exact, in units of 2^-FRACTION_W

x'(n-D) is the polarity-corrected sample D valid samples earlier; for n-D before the last capture
of the settings (reset release or flush) it is 0.

**Width of c.** x' lies in [-2^(DATA_W-1), 2^(DATA_W-1) - 1] and k in [0, 2^FRACTION_W - 1], the
magnitude of k x' is at most (2^FRACTION_W - 1) 2^(DATA_W-1) and that of 2^FRACTION_W x' at most
2^(DATA_W-1+FRACTION_W). Their difference is strictly inside (-2^(DATA_W+FRACTION_W),
2^(DATA_W+FRACTION_W)): C_W = DATA_W + FRACTION_W + 1 signed bits hold every c, so arithmetic
modulo 2^C_W is exact and c never wraps. At the defaults c lies in [-16,744,192, 16,744,193],
against the 25-bit range of +-16,777,216; the reduced set gives [-3,952, 3,953] in 13 bits.

**Width of the re-arm level.** L = thr - hyst lies in [-2^(DATA_W-1) - 2^DATA_W + 1,
2^(DATA_W-1) - 1]: one bit more than DATA_W is not enough (its lowest value is -2^DATA_W), two
are, so LEVEL_W = DATA_W + 2 and the level never wraps.

Time base and stamp
===================

``opah_timebase`` counts clocks in TIME_W bits, modulo 2^TIME_W (130 days at 25 MHz for 48
bits)::

  T(r+1) = 0                      the first cycle out of reset (see Reset)
  T(t+1) = 0          if time_clear is high in cycle t
  T(t+1) = T(t) + 1   otherwise

``time_clear`` acts on the time base directly, not through the input stage, so many channels
cleared by one pulse agree. The input stage registers T(t) into slot s1 with the sample of cycle
t, and the stamp travels with the sample: **the stamp of a sample is T(t) of the cycle t in which
it was on the input pins**; the block's own pipeline is taken out. A stamp already in the
pipeline is not changed by a later ``time_clear``.

Settings and capture
====================

The settings unit registers the six setting pins every clock into s1 (reset value 0). It
**captures** them into the working set, clamped, at two moments:

* after reset: the pins of cycle r+1, the first cycle whose inputs the block registers;
* on a flush: the pins of the cycle in which ``flush`` is high.

The working set is loaded at the edge that ends the clock in which the captured pins are in s1.
Every use of a setting is in s2 or later, so the first sample judged with a captured set is the
sample of the capture cycle itself after reset (it reaches s2 as the set is loaded); a flush
discards its own cycle's sample, and the next sample is the first. Between captures the pins
have no effect.

============ ================ ===================== =====================================
setting      pin              legal range           captured value
============ ================ ===================== =====================================
D            cfd_delay        1 .. DELAY_MAX        0 gives 1; above DELAY_MAX gives
                                                    DELAY_MAX
k (f)        cfd_fraction     0 .. 2^FRACTION_W - 1 the pin
neg          cfd_negative     0, 1                  the pin
thr          arm_threshold    any                   the pin
hyst         arm_hysteresis   any                   the pin; with it L = thr - hyst,
                                                    LEVEL_W bits, computed at capture
W            cross_window     1 .. WINDOW_MAX       0 gives 1; above WINDOW_MAX gives
                                                    WINDOW_MAX
============ ================ ===================== =====================================

A capture that clamps D or W sets ``config_error`` at the edge that ends the clock in which the
values are in s1: for pins of cycle t, ``config_error`` is high from cycle t+2.

f = 0 is legal: c(n) = -2^FRACTION_W x'(n-D) is then positive only while the delayed signal is
negative, so a unipolar pulse never crosses and shows as missed; a bipolar one is timed where its
delayed signal x'(n-D) rises through zero: for a pulse whose positive lobe comes first, the end of
its undershoot, not the crossing between its lobes. thr = -2^(DATA_W-1) makes L <= -2^(DATA_W-1),
which no x' is below: the block never becomes re-armable and never arms.

Delay register and signal
=========================

The **delay register** (``opah_cfd_delay``) is DELAY_MAX flops of DATA_W bits holding x' of the
last DELAY_MAX valid samples, newest first: in the s2 clock of sample n it holds x'(n-1),
x'(n-2), ..., and the tap D-1 is x'(n-D). At the edge ending that clock x'(n) is shifted in,
with an explicit enable that is the s2 slot's valid: empty slots do not shift, so the delay
counts valid samples. At the edge ending the s2 clock of a flush (Flush) every entry is cleared
to 0, and reset clears it too: after a capture x'(n-D) is 0 until D samples have entered.

The **signal unit** (``opah_cfd_signal``) works in s2 on the slot's sample: the polarity gives
x'(n); ``opah_booth_pp`` with x'(n) as the multiplicand (DATA_W bits) and {0, k} as the
multiplier (FRACTION_W + 1 bits, so that the unsigned code is a non-negative signed number) and
PROD_W = C_W gives BOOTH_DIGITS rows and the hot-one row; with the sign constant
``opah_pkg::booth_sign_const(DATA_W, FRACTION_W + 1, C_W)`` and the one's complement of
2^FRACTION_W x'(n-D) sign-extended to C_W bits (its +1 folded into the constant row) that is
TREE_ROWS rows into ``opah_csa_tree``, then one C_W-bit adder. The sum modulo 2^C_W is c(n),
exact. No ``*`` is in the datapath.

Arming, crossing and window
===========================

The arming unit (``opah_cfd_arming``) takes every decision in the s2 clock of a sample, from the
register state at the start of that clock; the result lands at the next edge. It keeps the
**state** (WAIT, READY, ARMED), the **window count** m (valid samples evaluated since the arming
sample) and **c(n-1)**, the c of the last valid sample. Per valid sample n in s2:

======== ======================================== ======== =======================================
state    condition                                next     action at the edge
======== ======================================== ======== =======================================
WAIT     x'(n) < L                                READY    (re-armable)
WAIT     otherwise                                WAIT
READY    x'(n) >= thr                             ARMED    m = 0; n is the arming sample
READY    otherwise                                READY
ARMED    c(n-1) > 0 and c(n) <= 0                 WAIT     **crossing**: cfd_trig, the division
                                                           of c(n-1), c(n) starts, stamps taken
ARMED    not a crossing and m + 1 = W             WAIT     **missed**: cfd_missed set,
                                                           missed_count + 1, no event
ARMED    otherwise                                ARMED    m = m + 1
======== ======================================== ======== =======================================

and in every state c(n-1) becomes c(n). An empty slot changes nothing. The s2 clock of a flush
sets WAIT, m = 0 and c(n-1) = 0. Reset does the same.

* A crossing is looked for from the sample after the arming sample on: n-1 is the arming sample
  or later, so both samples of the interpolation lie in the armed interval, n-1 and n are
  consecutive valid samples, and c(n-1) always exists.
* The window W counts valid samples after the arming sample: a crossing may be samples 1 .. W
  after it; the W-th sample is still tested for a crossing, and only when it is not one is the
  pulse missed.
* After a crossing or a miss the block is not re-armable until a later valid sample has
  x' < L; the crossing or missed sample itself does not count. A sample below L while ARMED does
  not disarm: only a crossing or the end of the window does.
* After a capture (reset, flush) the state is WAIT, so a signal already above L at the capture
  gives no event until it has been below L; c(n-1) = 0, so the first sample cannot be a crossing.
* The smallest spacing of two crossings is three samples (crossing, a sample below L, the arming
  sample, then the next crossing), so ``cfd_trig`` is never high two clocks running and is high
  only in the clock after an ARMED evaluation.

State diagram (transitions on a valid sample in s2; a flush slot or reset goes to WAIT from any
state)::

        reset, flush
             |
             v
      +--------------+   x' < L    +--------------+
      |    WAIT      |------------>|    READY     |
      | not armed,   |             | not armed,   |
      | not re-      |             | re-armable   |
      | armable      |             +--------------+
      +--------------+                    | x' >= thr: m = 0
          ^     ^                         v
          |     | crossing         +--------------+
          |     +------------------|    ARMED     |<--+ no crossing,
          |       cfd_trig         |  m = 0..W-1  |---+ m + 1 < W: m + 1
          |                        +--------------+
          +--------------------------------+
                missed: no crossing, m + 1 = W

Timing of the example of the Overview (sample n on the pins in cycle n, in_valid high; READY at
the start; W = 16; the stamps T(n) = n):

======== ======== ===== ===== ======== ============ ==============================================
cycle    in_data  s1    s2    state    c(n) in s2   at the edge ending the cycle, or on the pins
======== ======== ===== ===== ======== ============ ==============================================
5        735      4     3     READY    1152
6        1571     5     4     READY    24320
7        2481     6     5     READY    94080        x'(5) = 735 >= 400: ARMED, m = 0
8        3256     7     6     ARMED 0  198784       c(5) > 0, c(6) > 0: m = 1
9        3770     8     7     ARMED 1  268928       m = 2
10       3988     9     8     ARMED 2  228608       m = 3
11       3943     10    9     ARMED 3  80384        m = 4
12       3695     11    10    ARMED 4  -124672      c(9) > 0 >= c(10): crossing, WAIT; the divider
                                                    takes a = 80384, c(n) = -124672; coarse T(9)
13       3318     12    11    WAIT     -328832      **cfd_trig** on the pins (10 + 3); stage 1
14 .. 21                                            divider stages 2 .. 9
22                                                  divider stage 10
23                                                  **time_valid**, time_coarse = 9,
                                                    time_fine = 401, time_gap = 0 (10 + 3 + 10)
======== ======== ===== ===== ======== ============ ==============================================

Interpolation and divider
=========================

Quotient
--------

For a crossing, with a = c(n-1) > 0 and c(n) <= 0, the divisor is d = a - c(n) >= a > 0 and the
block computes the **integer quotient, truncated**::

  Q = floor( 2^FINE_W a / d )          0 <= Q <= 2^FINE_W

Q = 2^FINE_W exactly when c(n) = 0, and only then. That full fraction belongs to sample n: the
crossing is exactly on it. The block **carries it into the coarse part**::

  c(n) < 0:   time_coarse = stamp of n-1,   time_fine = Q            (Q < 2^FINE_W)
  c(n) = 0:   time_coarse = stamp of n,     time_fine = 0            (Q - 2^FINE_W)

So time_coarse is always the stamp of the latest sample at or before the interpolated crossing
and time_fine, in [0, 2^FINE_W - 1], the fraction of the sample interval after it: the pair is a
floor decomposition of the crossing time, never a fraction of 1.0. The coarse choice is made in
s2 from c(n) = 0 (the quotient's top bit); the divider's FINE_W bits are Q mod 2^FINE_W.

Non-restoring divider
---------------------

``opah_cfd_divider`` computes Q's bits from the top with the non-restoring recurrence. Stage 0 is
its input register, loaded at the crossing edge with a and c(n); the partial remainder starts as
r_0 = c(n) = a - d, the trial of the top bit q_0 = [r_0 >= 0] = [c(n) = 0] (the bit that the
coarse choice has already used). Stages 1 .. FINE_W follow, one clock and one quotient
bit each, with registers between them::

  stage 1:        d = a - c(n)                                  (DEN_W bits, unsigned)
  stage j >= 1:   r_j = 2 r_(j-1) - d    if r_(j-1) >= 0
                  r_j = 2 r_(j-1) + d    if r_(j-1) <  0
                  q_j = [r_j >= 0]                             quotient bit of weight 2^(FINE_W-j)

  time_fine = q_1 q_2 ... q_FINE_W

Stage 1 forms d and r_1 in one clock; with r_0 = c(n) its r_1 is simply a + c(n) (c(n) < 0) or
-a (c(n) = 0): its two adders work side by side, not one after the other. Each later stage is
one REM_W-bit adder whose add or subtract is chosen by the sign bit of its input register, a
register bit, so no comparison sits in front of the adder and no multiplexer behind it
(restoring division needs both). The last stage needs only the sign of r_FINE_W: it is a carry
chain into q_FINE_W.

**Why it is exact.** Restoring division keeps 0 <= r'_j < d and sets q_j when the trial
2 r'_(j-1) - d is >= 0. Non-restoring never puts back d after a negative trial; it adds d at the
next step instead, and 2 (t + d) - d = 2t + d, so its r_j equals restoring's trial value at
every step, and its bit q_j = [r_j >= 0] is restoring's bit. Hence the bits are Q's bits.
**No restoring step is needed at the end**: that step only repairs a negative final remainder,
and the block never uses the remainder; nor is a digit conversion needed, because the bits are
read from the remainders' signs, not from the operations chosen (the {-1, +1} digit form with its
final correction is the same quotient written another way). The remainder stays in [-d, d): a
signed REM_W = C_W + 1 bit register holds it, and 2 r_(j-1) +- d computed modulo 2^REM_W is exact
because the result is in range. With c(n) = 0, r_0 = 0, every r_j = -d and every q_j = 0: the
low bits of 2^FINE_W are 0, as the carry rule wants. ``test-cfd-divider`` checks the recurrence
against integer division for every legal (a, c(n)) pair at the reduced widths, and the divider
proof proves it there (Verification plan).

Stage values of the example (a = 80384, c(n) = -124672, d = 205056):

===== ===== ========= === ============
stage op    r_j       q_j bits so far
===== ===== ========= === ============
0           -124672   0
1     + d   -44288    0   0
2     + d   116480    1   01
3     - d   27904     1   011
4     - d   -149248   0   0110
5     + d   -93440    0   01100
6     + d   18176     1   011001
7     - d   -168704   0   0110010
8     + d   -132352   0   01100100
9     + d   -59648    0   011001000
10    + d   85760     1   0110010001
===== ===== ========= === ============

Q = 0110010001b = 401 = floor(1024 x 80384 / 205056).

**Latency and throughput.** The input register is loaded at the edge that also registers
``cfd_trig``; stage j works in the j-th clock after it; the quotient register, loaded at the end
of stage FINE_W, drives ``time_fine``. So ``time_fine`` is valid **FINE_W clocks after
cfd_trig**. Every stage register takes a new division every clock: there is no dead time, and
with crossings at least three samples apart at most ceil((FINE_W + 1) / 3) divisions are in
flight (4 at the defaults). A stage register is loaded only when its input carries a division
(explicit enable); the quotient register holds between events.

Time event
==========

The event unit (``opah_cfd_event``) keeps the stamp of the last valid sample in s2 and, per
clock, whether the s2 slot of the previous clock carried a sample. At a crossing it takes, into a
line of FINE_W + 1 registers aligned with the divider's input register and stages:

* the coarse stamp: the stamp of n-1, or of n when c(n) = 0 (Quotient);
* the gap: 1 when the s2 slot of the clock before n's was empty, that is when samples n-1 and n
  were not on the pins in consecutive clocks;
* valid.

The line's last register drives ``time_valid``, ``time_coarse`` and ``time_gap`` at the same edge
as the divider's quotient register drives ``time_fine``. One time event leaves per ``cfd_trig``,
exactly TIME_LATENCY = FINE_W clocks after it, in crossing order.

**Which sample time_coarse names.** The stamp of sample n-1, the last sample with c > 0, as it
was on the pins; or of n when c(n) = 0. With no gap the crossing time in clocks is
time_coarse + time_fine / 2^FINE_W.

**What a valid gap means.** Filter state holds through empty slots: the delay register, c(n-1),
the state and the window count wait for the next valid sample, so n-1 and n are consecutive
valid samples whatever lies between them. The interpolation is between those two samples:
time_fine is a fraction of the interval from n-1 to n, not of a clock. When a gap lies between
them ``time_gap`` is 1 and the interval is g > 1 clocks; the crossing in clocks is then
time_coarse + g x time_fine / 2^FINE_W. The block does not report g: a host that needs clock
time across gaps knows its stream's valid pattern (a stream with a fixed decimation has every
``time_gap`` high and the same g throughout); ``time_gap`` tells it which events to correct.

Pipeline
========

Crossing sample n on the pins in cycle t:

=========== ================================ =====================================================
cycle       unit                             what
=========== ================================ =====================================================
t           pins                             sample n, its stamp T(t)
t+1         input stage, settings            slot s1; setting pins in s1, capture
t+2         input stage (slot s2), signal,   x'(n), x'(n-D), c(n); arming, crossing, window;
            delay register, arming, event    coarse stamp and gap chosen
t+3         pins                             **cfd_trig**; cfd_missed and missed_count for a
                                             missed sample; divider stage 1
t+2+j       divider                          stage j, j = 1 .. FINE_W
t+3+FINE_W  pins                             **time_valid**, time_coarse, time_fine, time_gap
=========== ================================ =====================================================

**cfd_trig latency = 3 clocks** after the crossing sample was on the pins, the most the block
may take; **time event latency = FINE_W clocks** after ``cfd_trig`` (13 clocks after the
crossing sample at the defaults, 7 at the reduced set). Both are fixed: with gaps in in_valid they
count from the crossing sample's own cycle. Throughput is one sample every clock with any
pattern of in_valid.

The s2 clock holds the block's longest path: the polarity negation, the delay tap multiplexer,
the Booth select, about four carry-save levels, a C_W-bit adder and the crossing test on c(n),
into the state and ``cfd_trig`` flops; each divider stage is one REM_W-bit adder. Both fit the
40 ns clock with a wide margin (the shaper closes a 62-bit sum with two multiplies in one clock).

Slot between units (packed struct; ``opah_cfd_pkg`` holds its default-width form):

======== ========== ===================================================================
field    width      meaning
======== ========== ===================================================================
valid    1          the slot carries a sample (in_valid and not flush)
flush    1          a flush acts with this slot
clear    1          status_clear of this slot's cycle
data     DATA_W     the sample x, as on the pins
stamp    TIME_W     T of the sample's pins cycle
======== ========== ===================================================================

``valid``, ``flush`` and ``clear`` are registered every clock; ``data`` and ``stamp`` only with a
valid sample (explicit enable) and are meaningless in an empty slot.

Flush
=====

``flush`` high in cycle t discards the sample of cycle t and restarts the signal:

====== ==========================================================================================
cycle  what
====== ==========================================================================================
t      flush and sample b on the pins; b is discarded; the setting pins of this cycle are captured
t+1    flush in s1: the clamped set is loaded at edge t+2 (config_error at edge t+2 when it
       clamps). The sample of cycle t-1, in s2, is judged with the old set and state: its
       crossing or miss counts as usual (cfd_trig at t+2)
t+2    the flush slot in s2, no sample: at edge t+3 the state becomes WAIT, m = 0, c(n-1) = 0 and
       the delay register all zero
t+3    the sample of cycle t+1 in s2: the first after the capture, judged with the new set;
       x'(n-D) = 0 until D samples have entered
====== ==========================================================================================

The divider and the event line are not flushed: every crossing found before the flush (up to the
s2 clock t+1) gives its time event at its fixed latency, so every ``cfd_trig`` has its time event.
A flush while ARMED drops the pulse silently: it is not a miss. Sticky flags, the counter and the
time base are kept. A flush held high flushes and captures every clock.

Reset
=====

``rst_n`` is asynchronous, active low, and stays low for at least 5 ns each time it is asserted; the
reset synchronizer asserts its output at once and releases it two edges after ``rst_n`` is high;
every flop of the block takes that output as its asynchronous reset. Asserting ``rst_n`` mid-stream
clears everything at once: the divisions in flight and their time events are lost (the only way a
``cfd_trig`` can lack its time event), and every output is 0 within the clock.

====== ====================================================================================
cycle  what (rst_n rises between edges r-1 and r and stays high)
====== ====================================================================================
<= r   every output 0; T = 0
r+1    flops out of reset after edge r+1; every output still 0; T(r+1) = 0; the pins of this
       cycle are the first registered, and the settings are captured from them
r+2    the sample of cycle r+1 in s1; the captured set loaded at edge r+3
r+3    that sample in s2, judged with the captured set: state WAIT, delay register zero,
       c(n-1) = 0; config_error visible if the capture clamped
r+6    earliest cfd_trig: the sample of r+1 below L, r+2 arms, r+3 is the crossing
r+6+F  earliest time event (F = FINE_W): time_coarse = T(r+2) = 1, or T(r+3) = 2 when c(n) = 0
====== ====================================================================================

Status and counters
===================

``config_error`` and ``cfd_missed`` are ``opah_sticky`` flags; ``missed_count`` is an
``opah_sat_counter`` that stops at all ones. ``status_clear`` travels with the slot of its cycle
and clears each flag at the edge where that slot's own events land: ``config_error`` at the edge
ending the slot's s1 clock, ``cfd_missed`` and ``missed_count`` at the edge ending its s2 clock.
So **status_clear on the pins in cycle t clears what inputs up to cycle t-1 caused; what the
inputs of cycle t cause is kept** (a flag stays set, the counter reads 1). A flush in the same
cycle does not change this.

===================== ============================================ ==========================
output                set / incremented at the edge ending         for pins of cycle t,
                                                                   visible from
===================== ============================================ ==========================
config_error          the s1 clock of the captured pins            t+2
cfd_missed            the s2 clock of the sample that ends the     t+3
                      window without a crossing
missed_count          the same                                     t+3
===================== ============================================ ==========================

Events
======

========================================= =========================================================
event                                     what the block does
========================================= =========================================================
in_valid low                              nothing moves: delay register, c(n-1), state and window
                                          count hold; the next sample's gap flag is set
pulse that arms and crosses in the window cfd_trig 3 clocks after the crossing sample, time event
                                          FINE_W clocks later
c(n) exactly 0 at the crossing            time_coarse = stamp of n, time_fine = 0
gap between n-1 and n                     time_gap = 1; time_fine a fraction of that interval
pulse that arms and does not cross        disarmed after W samples; no event; cfd_missed,
                                          missed_count + 1 (saturating)
noise below thr                           never arms; nothing
crossings close together                  at least three samples apart; the divider takes each
                                          at once
x = -2^(DATA_W-1), cfd_negative           x' = 2^(DATA_W-1) - 1
full-scale input                          c exact in C_W bits, never wraps
cfd_delay or cross_window out of range    clamped at capture; config_error
flush                                     see Flush: state and delay restart, events in flight
                                          finish
reset mid-stream                          everything cleared at once, divisions in flight lost
status_clear                              flags and counter cleared; a same-cycle event wins
time_clear                                the time base reads 0 in the next cycle; stamps in
                                          flight keep their values
========================================= =========================================================

Choices this document makes
===========================

Places where the block's description leaves room, decided here as a user of a timing chain
would expect:

* The crossing is looked for from the sample after the arming sample: both interpolated samples
  are armed, and c(n-1) always exists. The price is one sample of threshold margin (the
  threshold must be reached at or before n-1, which Accuracy provides for).
* c(n) = 0 carries the full fraction into the coarse part: time_coarse names n and time_fine is
  0, so the time is exact and (time_coarse, time_fine) is always a floor decomposition.
* A ``time_gap`` output tells when n-1 and n were not in consecutive clocks, so a stamp across a
  gap is not misread as clock time.
* f = 0 is legal and not clamped (it has a meaning for bipolar pulses); only D and W clamp, 0 to
  1 and large values to their maxima.
* The window counts valid samples after the arming sample, 1 .. W, and the W-th is still tested.
* After every capture the block waits for a sample below L before it can arm, as the shaper's
  discriminator does.
* Only a crossing or the end of the window disarms; a sample below L while armed does not. The
  crossing or missed sample does not re-arm.
* A flush does not cancel a crossing already found: its time event comes out. A flush while
  armed is not counted as missed.
* Crossings cannot come on consecutive clocks: after a crossing the block needs a sample below L
  and an arming sample, so the closest crossings are three samples apart, and the top-level case
  of close crossings uses that spacing. The divider's acceptance of a division every clock is
  shown by its unit bench.
* Settings take effect from s2, so no bypass of the working set is needed: ``cfd_trig`` comes 3
  clocks after its sample, the most allowed, rather than 2.
* The delay register holds x' (after the polarity) and restarts at zero at each capture.
* ``time_coarse``, ``time_fine``, ``time_gap`` hold the last event's values while ``time_valid``
  is low.
* ``status_clear`` is aligned with the samples of its cycle, not with the edge after the pin.
* The time base wraps modulo 2^TIME_W; the host clears it with ``time_clear``.

Accuracy and walk
=================

**Interpolation accuracy.** The float64 reference interpolates the same samples: with c computed
in float64 from the same x' and k / 2^FRACTION_W (exact, as every value is an integer below
2^53), t_ref = (n-1) + c(n-1) / (c(n-1) - c(n)). The block's time in samples is the index of the
sample time_coarse names plus time_fine / 2^FINE_W. Because Q is the truncated quotient,
0 <= t_ref - t < 2^-FINE_W for c(n) < 0 and t = t_ref for c(n) = 0: **the target, within 1 LSB
(2^-FINE_W sample) of the float64 interpolation**, holds for every crossing (the float64
division's own rounding, below 10^-15 sample, aside); the design is bit-exact with the model.

**Walk.** For a pulse of fixed shape the continuous crossing of f x'(t) - x'(t-D) does not depend
on the amplitude; what is left comes from the 16-bit quantization of the samples, the linear
interpolation (which depends on the sub-sample phase, not on the amplitude) and the truncation
(a constant -0.5 LSB on average). The **walk** is the spread over amplitudes of the mean, over
sub-sample phases, of (t - t0), t0 the pulse's true start; the **target is at most 0.05 sample
(2 ns) over a 1:20 range** of a noiseless CR-RC^4 pulse, peaking time 8 samples.

The figures below come from a float64 study of the noiseless pulse made for this document with the
integer definition above (x = round(A h(n - t0)) with h(t) = (t/8)^4 e^(4 - t/2), peak 1 at
t = 8; DATA_W 16, f in Q0.8, FINE_W 10 truncated; 9 amplitudes from 1600 to 32000, log-spaced;
256 random phases; arming threshold half the smallest pulse's value one sample before the
crossing, hysteresis thr / 2, window 32). Walk (one set) uses the same 256 phases at every
amplitude; walk (32 each) draws 32 phases per amplitude anew, the worst of 20 draws; jitter is
the spread of (t - t0) over phases; slope is the magnitude of dc/dt at the crossing per unit
amplitude divided by sqrt(1 + f^2), a figure of merit for noise (higher is better); tc is the
continuous crossing after the start and h(tc) the undelayed pulse's level there. No pulse was
missed.

== === ===== ===== ==== ========== ========== ========== ========= =====
D  k   tc    h(tc) thr  walk (one  walk (32   jitter rms jitter    slope
                        set)       each)                 p-p
== === ===== ===== ==== ========== ========== ========== ========= =====
1  64  2.66  0.176 35   0.0005     0.0733     0.0866     0.2914    0.039
1  128 3.88  0.434 173  0.0002     0.0276     0.0334     0.1115    0.070
2  64  4.45  0.565 269  0.0002     0.0283     0.0365     0.1234    0.101
2  128 5.80  0.829 512  0.0001     0.0111     0.0129     0.0471    0.135
3  64  5.84  0.836 519  0.0002     0.0237     0.0235     0.0779    0.147
3  128 7.11  0.973 400  0.0001     0.0061     0.0068     0.0241    0.179
4  128 8.16  0.999 781  0.0001     0.0044     0.0045     0.0158    0.210
6  128 9.95  0.902 779  0.0001     0.0029     0.0037     0.0125    0.246
== === ===== ===== ==== ========== ========== ========== ========= =====

(walk, jitter and tc in samples; k is f x 256; the row D = 3, k = 128 is with the threshold of
this document, 400; the negative polarity gave the same figures.)

With one phase set the amplitude dependence is about 10^-4 sample at every setting: the walk
target holds by a wide margin whatever D and f. What separates the settings is the phase jitter
(small D and f interpolate in the curved foot of the pulse) and the slope; with few phases per
amplitude the phase jitter also shows up in a measured walk, as the "32 each" column does.

**This document names, for the CR-RC^4 pulse of peaking time 8 samples: D = 3, f = 128/256 =
0.5, arm_threshold = 400, arm_hysteresis = 200, cross_window = 16.** The crossing falls on the
leading edge, 7.11 samples after the start, just before the undelayed peak at 8; the phase
jitter is 0.007 sample rms (0.024 peak to peak) and the slope within 15 % of D = 4's, with a
delay one sample shorter; the walk is 0.0001 sample with one phase set and below 0.007 with 32
phases each, against 0.05. The threshold: the sample before the crossing is at least 0.875 of the
peak (1400 at amplitude 1600), so 400 arms every pulse of the range with a factor 3.5 to spare,
and noise of a few LSB never reaches it. Over the range the crossing sample comes 4 to 6
samples after the arming sample, inside a window of 16.

The top bench measures the walk on the design's own output with these settings, one phase set
for all amplitudes, as max - min over the amplitudes of the mean of (t - t0), and must stay at or
below 0.05 sample; the study's figures are not the measurement. The jitter it prints is the
largest, over the amplitudes, of the rms and the peak-to-peak spread over phases. Linear
interpolation of the sampled pulse puts the block's time on average 7.094 samples after the
start, not at the continuous 7.11: a constant bias that does not depend on the amplitude and so
is no walk; no test compares against 7.11.

At the reduced parameter set (DATA_W 8, WINDOW_MAX 15) these settings do not fit: the cases scale
pulse amplitudes, threshold and hysteresis by 2^(DATA_W - 16) (threshold 2, hysteresis 1), cap
hand-made levels at full scale and take the window as min(16, WINDOW_MAX). The walk target is
checked at the default set only; at the reduced set the walk is printed.

Verification plan
=================

Expected values come from the reference model (``tests/cfd/model``, Python integers, written
from this document without the RTL) and the float64 reference of the linear interpolation;
never from the design. All benches run on Verilator with assertions on, start from random
initial state (``--x-initial unique``, ``+verilator+rand+reset+2``, fixed seed), and fail on any
mismatch or on their cycle watchdog.

Targets, measured and printed by ``make test`` (``make test-cfd-top``), failing when missed:

===================== ========================================= ===============================
target                requirement                               measured by
===================== ========================================= ===============================
throughput            one sample per clock: every sample of a   ``test-cfd-top``: in_valid high
                      long run evaluated, crossings at the      throughout, every crossing of
                      closest spacing (three samples) each with the model present on the pins
                      its time event
cfd_trig latency      <= 3 clocks after the crossing sample;    ``test-cfd-top``, every
                      the design: 3, fixed                      crossing
time event latency    fixed; the design: FINE_W after cfd_trig  ``test-cfd-top``, every event
fine time             within 1 LSB of the float64               ``test-cfd-top``, every event
                      interpolation of the same samples         of every case; the largest
                                                                error printed
walk                  <= 0.05 sample over 1:20, CR-RC^4,        ``test-cfd-top``, both
                      peaking time 8, random phases, D = 3,     polarities; walk and jitter
                      f = 0.5, thr 400, hyst 200, W 16          printed
outputs exact         every output every cycle equal to the     ``test-cfd-top``
                      model
coverage              >= 90 % of the RTL's lines and branches   ``make coverage``
control properties    complete proofs                           ``make formal``
synthesis             once: cells, worst slack at both corners  ``make synth-cfd``
                      recorded
===================== ========================================= ===============================

Benches (``tests/cfd``; ``make test-block-cfd`` runs them all):

======================== =======================================================================
target                   checks
======================== =======================================================================
test-cfd-model           the model's own checks: c's range and exactness, the quotient and carry
                         rule, this document's examples and cycle tables, the walk of the
                         named settings on the model's output (<= 0.05 sample)
test-cfd-divider         ``opah_cfd_divider`` alone against integer division in the bench:
                         every legal (a, c(n)) pair at the reduced widths (C_W 13, FINE_W 4),
                         one a clock; random pairs at the defaults with a, c(n) at the range
                         ends (1, the largest c, 0, -1, the smallest c) and c(n) = 0; a new
                         division every clock, random gaps, reset mid-run
test-cfd-delay           ``opah_cfd_delay``: every D, shift only on valid, clear at a capture,
                         reset, x' at both range ends
test-cfd-arming          ``opah_cfd_arming``: each transition of the state table, the hysteresis,
                         crossing with c(n) < 0 and c(n) = 0, on the first and on the W-th
                         sample after arming, missed, window 1 and WINDOW_MAX, gaps while
                         armed, thr and L at the range ends, flush in each state, the closest
                         crossings
test-cfd-top             every output every cycle against the model's golden vectors, at the
                         default and reduced parameter sets; the target measurements
======================== =======================================================================

Top-level cases (``tests/cfd/cases``, fixed seeds):

* CR-RC^4 pulses, peaking time 8 samples, 9 amplitudes from 1600 to 32000 (1:20), 64 random
  sub-sample phases, one phase set for every amplitude, 48 samples apart, both polarities, with
  the named settings; the case writes each pulse's true start for the walk measurement;
* crossings as close as the arming rules allow, every third sample, from a hand-made input
  (for instance D = 1, f = 0.5, thr 400, hyst 200: 0, 1000, 100 repeated);
* c(n) exactly zero at the crossing (the same settings: 0, 1000, 2000), alone and after a gap;
* a pulse that arms and never crosses within the window (a slow ramp, small W), and enough of
  them to saturate missed_count at the reduced MISSED_W;
* pulses at full scale and beyond (clipped at both ends); cfd_negative on a -2^(DATA_W-1)
  sample; with cfd_negative low, x' = -2^(DATA_W-1) in the delayed term against the largest
  x'(n), and the reverse, f at all ones: c at its extremes;
* noise only, below the threshold: no event;
* valid gaps: random in_valid patterns, gaps between n-1 and n (time_gap), long gaps while armed;
* flush and reset mid-stream: while ARMED, with divisions in flight, flush held high;
* reset_pulse: ``rst_n`` low for 10 ns inside one cycle, high at every rising edge, with
  divisions in flight and with the window armed: every output 0 at once, release two edges after
  ``rst_n`` rose, every checker silent;
* time_clear while running, between n-1 and n and with events in flight;
* settings out of range: D = 0 and above DELAY_MAX, W = 0 and above WINDOW_MAX, f = 0, thr at
  both range ends, hyst at all ones; pins changed between captures;
* status_clear racing each flag and the counter;
* random cases on fixed seeds: random settings, pulses of random amplitude, phase and polarity,
  random gaps, flush, reset, time_clear and status_clear.

Checkers (``tests/cfd/checkers``, bound by ``bind``): the arming unit's (cfd_trig never two clocks
running and only after an ARMED evaluation; window count below W; legal state); the divider's
(inputs legal: a > 0 >= c(n); a quotient FINE_W clocks after each input, in order); the top's
(time_valid exactly FINE_W clocks after each cfd_trig; time_coarse, time_fine, time_gap change
only with time_valid; outputs quiet in reset); the settings unit's (the working set changes only
at a capture); the delay register's (shifts only on a valid slot).

Cover points: arm; re-arm after the hysteresis; crossing with c(n) < 0 and with c(n) = 0;
crossing on the first and on the W-th sample after arming; missed; missed_count saturated;
crossings three samples apart; crossing with a gap between n-1 and n; gap while armed; flush in
WAIT, READY and ARMED; flush with a division in flight; reset with a division in flight;
time_clear between the pins cycles of n-1 and n; status_clear racing config_error, cfd_missed
and missed_count; D = 1 and D = DELAY_MAX; W = 1 and W = WINDOW_MAX; each clamp (D low, D high,
W low, W high); both polarities; the saturating negation; c at its largest and its smallest
value. The cover properties in ``tests/cfd/checkers`` are the list that ``make coverage``
requires hit.

Proofs (``formal/cfd``, SymbiYosys, complete, each stating its parameters, depth and engine; each
property also concurrent SVA in a checker; ``make formal-run-cfd/<proof>`` runs one):

* ``cfd_trig`` is never high two clocks running, is high only in the clock after an ARMED
  evaluation of a valid sample, and is silent in reset (``opah_cfd``, reduced set);
* one time event per ``cfd_trig``: with no reset between, time_valid in cycle c + FINE_W exactly
  when cfd_trig in cycle c, and time_coarse then equal to the coarse stamp chosen at that
  crossing, so events leave in order (``opah_cfd``, reduced set);
* the divider's quotient equals floor(2^FINE_W a / (a - c(n))) mod 2^FINE_W for every legal
  pair entering in any clock (``opah_cfd_divider``, C_W 13, FINE_W 4);
* the time base counts by one and clears only on time_clear or reset (``opah_timebase``,
  TIME_W 48).

Not run by this plan: timing resolution with noise (the walk target is for the noiseless
pulse; no noise target is stated); gate-level simulation; the layout. Mutants and ``make
pnr-cfd`` follow with the release.

Naming
======

Signals are named source_destination_meaning with a stage suffix: ``_s0`` on the pins, ``_s1``
after the input stage, ``_s2`` in the second slot, where the signal and the arming decisions are
made; ``_d<j>`` for the divider and event registers after stage j; ``_q`` for state registers.
