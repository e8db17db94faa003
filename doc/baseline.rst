==========================================
opah-baseline: baseline restorer
==========================================

This is the contract for the block. RTL, reference model and tests follow it; where they
disagree with it, they are wrong.

.. contents::
   :local:
   :depth: 1

Overview
========

A baseline restorer for one detector channel. One signed sample per clock may enter, with a
trigger that belongs to the sample in the same cycle; the input is never refused. The block
estimates the channel's slowly drifting baseline as the **exact mean of the last 2^N admitted
samples** and sends every sample out minus that estimate, rounded half up and saturated, at a
fixed latency of **PRE_GUARD + 3 clocks**. A sample is admitted into the estimate only when no
pulse is near it:

* not within ``gate_hold`` clocks after a trigger on ``in_trig`` or after a sample that differed
  from the baseline by more than ``gate_threshold`` (self-gating);
* not within ``pre_guard`` clocks before such a trigger: every sample first waits in a
  ``pre_guard``-deep admission line of flops, from which a trigger withdraws the samples that
  entered before it. So the leading edge of a pulse, which comes before its trigger, never
  enters the estimate.

The gate cannot shut the window for good: between two admissions it lets at most ``SHUT_LIMIT``
samples self-gate outside a trigger's hold, and the last of them restarts the window, which then
fills again from the samples that follow (Shut limit). So a baseline that moves by more than
``gate_threshold`` while the estimate is held is followed again within a stated time, with or
without triggers in the meantime, unless they come closer than H + 2 clocks apart (Shut limit).

The estimate is a running sum over a window in ``opah_ram_1r1w`` (add the admitted sample,
subtract the one that leaves), exact for any input: it never wraps and never drifts. There is no
register bus: the settings are static pins, captured at reset release and on ``flush``. After
reset or a flush the window is empty; until 2^N samples have been admitted the output is the
input and ``restored_ok`` is low.

::

              s1                  line: G clocks             s2                s3
  in_data  +-------+ slot  +----------------------+ slot  +----------+     +--------------+
  in_valid>| input |------>| admission line:      |------>| decision |---->| restore:     |
  in_trig  | stage |   |   | G entries of flops,  |       | slot     |     | x - b, round |
  flush   >|       |   |   | each with admit mark |       +----------+     | half up,     |
  status_ >|       |   |   +----------------------+        |  admit, x     | saturate;    |
  clear    +-------+   |          ^ withdraw:              v               | the output   |
                       v          | clear every  +----------------+  b,   | registers    |
               +--------------+   | admit mark   | window:        | full  |              |
               | gate:        |---+              | S += x - x'    |------>|              |
               | trigger,     |                  | ring of 2^A in |       +--------------+
               | hold counter,|<-----------------| opah_ram_1r1w, |        out_data, out_valid,
               | |x - b| > T, |     b, full      | two a word     |        out_sat, out_trig,
               | shut counter |----------------->|                |        out_admitted,
               +--------------+     restart      +----------------+
                                                                           restored_ok,
  avg_log2, gate_threshold,  +----------+                                  baseline_valid,
  gate_hold, pre_guard ----->| settings |--> N, T, H, G; config_error      baseline_value
                             +----------+
  status (sticky): sat_sticky, config_error          rst_n ---> reset synchronizer ---> every flop

A = AVG_LOG2_MAX throughout; N, T, H and G are the captured settings (Settings and capture).

Units:

====================== ============================= ===========================================
unit                   module                        job
====================== ============================= ===========================================
top                    ``opah_baseline``             ports, parameters, the slot types, wiring;
                                                     the sticky bank
package                ``opah_baseline_pkg``         defaults, width functions, LATENCY_EXTRA,
                                                     default slot structs
reset sync             ``opah_reset_sync``           asynchronous assert, two-flop release
input stage            ``opah_baseline_input_stage`` registers in_data, in_valid, in_trig, flush
                                                     and status_clear into slot s1
settings               ``opah_baseline_settings``    registers the setting pins into s1, captures
                                                     and clamps them, config_error
gate                   ``opah_baseline_gate``        trigger and self-gating test of the s1 slot,
                                                     the hold counters: withdraw and admit; the
                                                     shut counter: the window's restart
admission line         ``opah_baseline_guard``       PRE_GUARD_MAX entries of flops, the tap at G,
                                                     the decision slot s2
window                 ``opah_baseline_window``      ring of 2^A samples in ``opah_ram_1r1w``,
                                                     write combining, read-ahead of the leaving
                                                     sample, the running sum S, the baseline b,
                                                     the fill count
restore                ``opah_baseline_restore``     x - b rounded half up, saturated; the output
                                                     registers s3
RAM wrapper            ``opah_ram_1r1w``             picks the flop array or the macro tiles
flop RAM               ``opah_ram_flop_array``       flops, asynchronous reset of every flop
macro RAM              ``opah_ram_sky130_tiles``     tiles of ``sram_1rw1r_32_256_8_sky130``
sticky flags           ``opah_sticky``               set/clear flag bank, the set wins
====================== ============================= ===========================================

The file list ``rtl/opah_baseline.f`` names ``opah_baseline_pkg.sv`` first.

Parameters
==========

============== ======= ======= ================================================================
parameter      default reduced meaning and constraint
============== ======= ======= ================================================================
DATA_W         16      8       sample width, 4 .. 16 (two samples fill at most one 32-bit word)
AVG_LOG2_MAX   10      3       largest N, 1 .. 12: the window is 2^N admitted samples, N from 0
PRE_GUARD_MAX  31      3       largest pre-trigger guard G in clocks, 1 .. 63 (G from 0)
HOLD_MAX       1023    15      largest hold-off H in clocks, 1 .. 65535 (H from 0)
SHUT_LIMIT     4096    32      most self-gating samples outside a trigger's hold between two
                               admissions; PRE_GUARD_MAX + 1 .. 2^20 (Shut limit)
============== ======= ======= ================================================================

The reduced set is the one lint, elab, the reduced benches and (where they state so) the proofs
use. Derived constants (``opah_baseline_pkg`` and the top; value_w(v) = clog2(v + 1), the bits
that hold 0 .. v):

=============== ================================ ======= ======= ================================
constant        definition                       default reduced why
=============== ================================ ======= ======= ================================
S_W             DATA_W + AVG_LOG2_MAX            26      11      running sum S and baseline b
                                                                 (Window, widths)
DIFF_W          S_W + 1                          27      12      x 2^A - b and the restore sum
N_W             value_w(AVG_LOG2_MAX)            4       2       working N
G_W             value_w(PRE_GUARD_MAX)           5       2       working G
H_W             value_w(HOLD_MAX)                10      4       working H, hold counter and
                                                                 trigger-hold counter
SHUT_W          value_w(SHUT_LIMIT - 1)          12      5       shut counter
AVG_PIN_W       N_W + 1                          5       3       avg_log2 pin
GUARD_PIN_W     G_W + 1                          6       3       pre_guard pin
HOLD_PIN_W      H_W + 1                          11      5       gate_hold pin
RING_SAMPLES    2^AVG_LOG2_MAX                   1024    8       samples in the ring
RAM_DEPTH       2^(AVG_LOG2_MAX - 1)             512     4       RAM words, two samples each
RAM_WIDTH       2 DATA_W                         32      16      RAM word
LATENCY_EXTRA   3                                3       3       out_valid is in_valid
                                                                 G + LATENCY_EXTRA clocks later
=============== ================================ ======= ======= ================================

A setting pin is one bit wider than its range needs, so every out-of-range value class can be
driven and is seen to be clamped. Memory at the defaults: 512 x 32 = 16,384 bits, two tiles of
the macro; at the reduced set 4 x 16 = 64 bits of flops.

Ports
=====

Cycle c is the clock period that rising edge c starts: what is registered at edge c is seen in
cycle c. All inputs but ``rst_n`` are synchronous to the rising edge of ``clk``; an integrator
with an asynchronous host synchronizes outside the block. All outputs are flop outputs and are
0 in reset (the reset column).

============== === =========== ===== =============================================================
port           dir width       reset meaning
============== === =========== ===== =============================================================
clk            in  1                 the only clock, 25 MHz
rst_n          in  1                 asynchronous active-low reset, through ``opah_reset_sync``
in_data        in  DATA_W            signed sample
in_valid       in  1                 in_data is a sample this cycle; never refused
in_trig        in  1                 trigger of this cycle (with or without a sample): withdraws
                                     and starts the hold (Gate)
flush          in  1                 restart this clock (a level flushes every clock it is high);
                                     captures the settings
status_clear   in  1                 clear sat_sticky and config_error; an event landing at the
                                     clearing edge wins
avg_log2       in  AVG_PIN_W         N, unsigned; captured, clamped to AVG_LOG2_MAX
gate_threshold in  DATA_W            T, unsigned; captured; every value legal
gate_hold      in  HOLD_PIN_W        H in clocks, unsigned; captured, clamped to HOLD_MAX
pre_guard      in  GUARD_PIN_W       G in clocks, unsigned; captured, clamped to PRE_GUARD_MAX
out_data       out DATA_W      0     restored sample, signed (the input while the baseline is not
                                     valid); holds while out_valid is low
out_valid      out 1           0     out_data is a sample: in_valid G + 3 clocks earlier
out_sat        out 1           0     out_data was saturated; holds while out_valid is low
out_trig       out 1           0     in_trig of this sample's cycle; low while out_valid is low
out_admitted   out 1           0     this sample went into the window; low while out_valid is low
restored_ok    out 1           0     out_valid and baseline_valid: out_data is restored
baseline_valid out 1           0     the window was full when this cycle's slot was decided
baseline_value out S_W         0     the baseline b that slot was restored with, signed, A
                                     fraction bits at every N
sat_sticky     out 1           0     sticky: a restored sample saturated
config_error   out 1           0     sticky: a captured setting was out of range and clamped
============== === =========== ===== =============================================================

``out_trig`` is a reason of its own: the latency depends on the captured G, so a block that
takes the restored stream and the trigger (the readout buffer, for instance) could not delay
``in_trig`` to match from outside; it gets the trigger with its sample here. A trigger in a cycle
without a sample withdraws and holds but has no sample to ride on: it is not on ``out_trig``.

Number formats
==============

================= ========================================== ======= ======= =====================
quantity          format                                     default reduced range
================= ========================================== ======= ======= =====================
x, in_data        signed integer                             16      8       -2^(D-1) .. 2^(D-1)-1
T, gate_threshold unsigned integer, in LSB                   16      8       0 .. 2^D - 1
S                 signed integer, sum of up to 2^N samples   26      11      below, exact
b, baseline_value signed, A fraction bits: b = S 2^(A-N),    26      11      -2^(D-1) .. 2^(D-1)-1
                  the mean S / 2^N is b / 2^A                                in LSB
out_data          signed integer                             16      8       -2^(D-1) .. 2^(D-1)-1
================= ========================================== ======= ======= =====================

(D = DATA_W.) baseline_value keeps A fraction bits at every N, so its format does not change when
N does: for N < A its low A - N bits are 0.

Settings and capture
====================

The settings unit registers ``avg_log2``, ``gate_threshold``, ``gate_hold`` and ``pre_guard``
every clock into s1, with the sample. It **captures** them into the working set, clamped, at two
moments:

* after reset: the pins of cycle r+1, the first cycle whose inputs the block registers (Reset);
* on a flush: the pins of the cycle in which ``flush`` is high.

Between captures the pins have no effect. The working set is loaded at the edge that ends the
clock in which the captured values are in s1; in that clock the settings unit hands the clamped
H and G straight to the gate and the admission line, so the first sample after reset (in s1 in
that clock) already has them. N and T are first used later (N by the window in s2, T only once
the window is full).

============== ================================== ==============================================
setting        working value                      clamp (sets config_error)
============== ================================== ==============================================
avg_log2       N = min(avg_log2, AVG_LOG2_MAX)    avg_log2 > AVG_LOG2_MAX
gate_threshold T = gate_threshold                 never: every value is legal
gate_hold      H = min(gate_hold, HOLD_MAX)       gate_hold > HOLD_MAX
pre_guard      G = min(pre_guard, PRE_GUARD_MAX)  pre_guard > PRE_GUARD_MAX
============== ================================== ==============================================

A capture that clamps sets ``config_error`` at the edge that ends the clock in which the values are
in s1: for pins of cycle t, ``config_error`` is high from cycle t+2.

**Every capture restarts the window** (empty, S = 0, baseline not valid), whether N changed or
not: the mean of 2^N samples cannot be continued from a window of another length, and after reset
or flush there is nothing to continue. T = 0 gates every sample that is not exactly at the
baseline; T = 2^D - 1 never self-gates (abs(x - b) <= 2^D - 1 always). G = 0 gives no guard: a
trigger withdraws only its own sample. H = 0 gives no hold.

Pipeline
========

``in_valid`` in cycle t gives ``out_valid`` in cycle **t + G + 3** (unless a flush or a reset drops
the sample, below), G the pre_guard in force when the sample is in s1. A sample is on the pins in
cycle t, before edge t+1.

============= =================== =============================================================
edge          unit                registered
============= =================== =============================================================
t+1           input stage,        slot s1: valid, trig, x; flush, status_clear; the setting
              settings            pins
t+2           gate, admission     the gate's verdict on the s1 slot; the slot enters the line
              line                (entry 1), or, with G = 0, the decision slot s2
t+2 .. t+1+G  admission line      one entry per clock: entry j in cycle t+1+j
t+2+G         admission line      decision slot s2: valid, trig, admit, x (final)
t+3+G         window, restore     S, b, the fill count, the RAM (the admission of s2); slot s3:
                                  every output register
============= =================== =============================================================

Throughput is one sample every clock with any pattern of ``in_valid``. The stage suffixes: ``_s0``
on the pins, ``_s1`` after the input stage, ``_s2`` the decision slot (after the line), ``_s3``
the output registers; ``_q`` for state registers (the line, the hold counter, S, b, the
pointers, the working settings).

Admission line and gate
=======================

Everything the gate does happens in the **s1 clock** of a slot (cycle t+1 for pins of cycle t),
from register state at the start of that clock; the results land at the next edge.

**Withdraw.** In the s1 clock of a slot the gate raises *withdraw* when

* the slot's trigger is high (``in_trig`` on the pins, with or without ``in_valid``, not in a
  flush cycle), or
* **self-gating**: the slot holds a valid sample, the window is full in this clock
  (baseline valid), and abs(x - b) > T, b the baseline in this clock (below).

A withdraw clears the admit mark of the s1 slot and of every entry in the line. The line holds the
slots of the G clocks before, so the samples withdrawn are exactly those on the pins in cycles
t - G .. t for a withdraw in the s1 clock of cycle t's slot. The sample of cycle t - G - 1 is in
the decision slot in that clock and is already decided.

**Hold.** A withdraw loads the hold counter with H (unless its slot restarts the window: Shut
limit); otherwise a nonzero counter counts down by one every clock (gaps included). The slot in s1
is held while the counter is nonzero at the start of its clock. So samples on the pins in cycles t+1
.. t+H are held; every withdraw restarts the full hold (retriggerable), including a self-gating
sample inside a hold.

**Admit.** The s1 slot enters the line with admit = valid and not withdraw and not held. Entries
shift one place every clock; the only change on the way is a withdraw clearing admit. The slot
leaving the line (entry G, or the s1 slot itself when G = 0, with the withdraw of that clock
applied) becomes the decision slot s2: its admit mark is final.

**Trigger hold.** Beside the hold counter the gate keeps a trigger-hold counter that only a trigger
loads: a slot with its trigger loads it with H; otherwise a nonzero value counts down by one every
clock. A slot is *in a trigger's hold* when that counter is nonzero at the start of its s1 clock:
the slots of pins cycles t+1 .. t+H after a trigger on cycle t's pins. Both counters are loaded
with H by a trigger and count down alike, and only the hold counter is loaded by self-gating, so
the hold counter is never below the trigger-hold counter: a slot in a trigger's hold is held.

**Self-gating, exactly.** The comparison is of the sample entering the line against the baseline
of the same clock: b is the register that the window loads at every admission edge (Window), so
it includes the admissions of decision slots up to the previous clock and none of the samples
still in the line. With x an integer, b = S 2^(A-N) and T an integer::

  exceed  =  abs(x - S / 2^N) > T  =  abs(x 2^A - b) > T 2^A

computed as ``x 2^A - b`` in DIFF_W = S_W + 1 bits (its range is +-(2^D - 1) 2^A, below
2^(S_W)) against +-T 2^A, each comparison one bit wider again: nothing wraps. The rounding of
the output plays no part in the gate. Before the window is full there is no baseline and no
self-gating; the trigger gate and the hold work from the first sample.

**Valid gaps.** The line advances every clock, not every sample: a gap passes through it as an
empty entry and counts towards the guard (the guard and the hold are physical time, as a pulse
is). An empty slot is never admitted and never self-gates; a trigger in a gap still withdraws and
holds. The window advances only with admitted samples, so gaps never change the estimate; the
empty slot gives out_valid low G + 3 clocks later.

Trigger on sample e (pins cycle 4), G = 2, H = 2, window full, T = 2^D - 1 (no self-gating).
Entry 1 and 2 of the line; ``*`` marks a cleared admit; hold is the counter during the cycle::

  cycle        0   1   2   3   4   5   6   7   8   9   10  11  12
  in_data      a   b   c   d   e   f   g   h   i   j   .   .   .
  in_trig      .   .   .   .   1   .   .   .   .   .   .   .   .
  s1           .   a   b   c   d   e   f   g   h   i   j   .   .
  gate         .   .   .   .   .   W   hld hld .   .   .   .   .
  hold         0   0   0   0   0   0   2   1   0   0   0   0   0
  entry 1      .   .   a   b   c   d   e*  f*  g*  h   i   j   .
  entry 2      .   .   .   a   b   c   d*  e*  f*  g*  h   i   j
  s2           .   .   .   .   a   b   c*  d*  e*  f*  g*  h   i
  out_valid    0   0   0   0   0   1   1   1   1   1   1   1   1
  out_admitted 0   0   0   0   0   1   1   0   0   0   0   0   1
  out_trig     0   0   0   0   0   0   0   0   0   1   0   0   0

W is the withdraw in e's s1 clock (cycle 5): it clears e, d (entry 1) and c (entry 2) at the
edge ending cycle 5, as they move one place on; hld: f and g (pins 5 and 6) are held; h is
admitted.
b, in s2 in cycle 5, was decided before: admitted. Samples c, d, e are the G + 1 = 3 withdrawn.

Self-gating, G = 1, H = 1, N = 1, T = 10; the window holds 100, 100 (S = 200, baseline 100).
S and ``mean`` = b / 2^A are the window's registers during the cycle; the outputs are in the
cycle after s2::

  cycle         0    1    2    3    4    5    6    7    8    9    10
  in_data       104  98   130  110  101  100  .    .    .    .    .
  s1            .    104  98   130  110  101  100  .    .    .    .
  S             200  200  200  200  204  204  204  204  205  201  201
  mean          100  100  100  100  102  102  102  102  102.5 100.5 100.5
  abs(x - mean) .    4    2    30   8    1    2    .    .    .    .
  gate          .    .    .    W    hld  .    .    .    .    .    .
  hold          0    0    0    0    1    0    0    0    0    0    0
  entry 1       .    .    104  98   130* 110* 101  100  .    .    .
  s2            .    .    .    104  98*  130* 110* 101  100  .    .
  out_data      .    .    .    .    4    -4   28   8    -1   -2   .
  out_admitted  .    .    .    .    1    0    0    0    1    1    .
  baseline_val. .    .    .    .    100  102  102  102  102  102.5 100.5

130 in s1 (cycle 3) is 30 above the baseline: it withdraws itself and 98 in entry 1 and holds 110
(cycle 4). 104, decided in cycle 3, is admitted (S = 200 + 104 - 100) and is the baseline of the
later s1 clocks (102). The last output is 100 - 102.5 = -2.5, rounded half up to -2.

Shut limit
----------

Self-gating compares with b, and b moves only at an admission. If the baseline moves by more than
T while the estimate is held (a DC step, or a drift through a long hold), every later sample would
self-gate against the old b, withdraw itself and restart the hold, and the window would stay shut
for good, with triggers or without. The gate therefore counts, in a shut counter (SHUT_W bits,
0 .. SHUT_LIMIT - 1), the **self-gating samples outside a trigger's hold** since the last
admission, in the s1 clock of each slot. Here and below an admission is the gate's: a sample that
enters the line with its admit mark (a trigger may still withdraw it there):

======================================================= ===========================================
s1 slot                                                 shut counter at the edge ending the clock
======================================================= ===========================================
flush acting (and at reset)                             0
valid and admitted (admit mark set entering the line)   0
self-gating, no trigger, not in a trigger's hold,       counter + 1
counter below SHUT_LIMIT - 1
the same, counter at SHUT_LIMIT - 1                     0, and **restart**
any other (empty; a trigger's; in a trigger's hold;     holds
held but within T of b)
======================================================= ===========================================

Only an admission clears the count (so a stream in which every sample that enters the line admitted
is withdrawn by a trigger within G clocks could keep it low: the estimate is then held by the
triggers' own rule). A trigger pauses it for its hold and does not clear it, so a train of triggers
that leaves samples between its holds (triggers H + 2 or more clocks apart) cannot keep a moved
baseline from being followed: the self-gating samples between the holds add up until the limit.
Triggers closer than that hold the window shut, and the count, for as long as they come. Samples
inside a trigger's hold do not count, so a triggered pulse that falls within T of b before its hold
ends adds nothing; a pulse without a trigger adds its samples beyond T (not the held ones after
them). An empty slot holds the count, so a long ``in_valid`` gap changes nothing. Noise on a steady
baseline adds its rare samples beyond T, and the next admission clears them.

**Restart.** The SHUT_LIMIT-th counted sample restarts the window at the edge that ends its s1
clock, as a capture does (Window: K = 0, S = b = 0, not full), and clears the hold counter (the
trigger-hold counter is 0 already). The working settings, the line and the samples in flight
stay: nothing is dropped, the stream goes on without a gap, and the slots in the admission line
keep their admit marks. The slot in s2 in the restart clock is never an admitted one. It was in
s1 G + 1 clocks before the restart. No valid slot since the last admission was admitted, and the
SHUT_LIMIT >= PRE_GUARD_MAX + 1 counted samples lie in as many clocks, so the slot came after that
admission, or, when the counted samples fill exactly the last G + 1 clocks, it is the admitted
slot itself, which the first counted sample withdrew from the line (it self-gated). The sample of
the restart clock itself keeps its verdict (it self-gated: it withdraws the line). From the next
clock the window is empty: no self-gating, and samples are admitted unless a trigger withdraws or
holds them; the outputs are unrestored with ``restored_ok`` and ``baseline_valid`` low until 2^N
samples are admitted, exactly as after a capture.

**Bound.** Between two admissions at most SHUT_LIMIT samples self-gate outside a trigger's hold.
On a channel with no trigger, a sample every clock and every sample more than T from b from
cycle p on, p the first of them after an admission (shut counter 0):

============================================ =====================================================
pins cycles                                  what
============================================ =====================================================
p .. p + SHUT_LIMIT - 1                      self-gating; the last of them restarts the window
p + SHUT_LIMIT .. p + SHUT_LIMIT + 2^N - 1   admitted: they fill the window, out unrestored
p + SHUT_LIMIT + 2^N and later               restored (output G + 3 clocks later), against the
                                             mean of samples that came after the restart
============================================ =====================================================

With triggers, the counted samples are those outside the trigger holds (pins cycles t+1 .. t+H
after a trigger on cycle t, and the trigger's own sample), and the fill takes the samples outside
the withdrawn and held spans (t - G .. t + H); the restart comes at the SHUT_LIMIT-th counted
sample after the last admission, sooner if the counter was not 0 at p. Until the restart the
outputs are restored against the old b, with ``restored_ok`` high: the block cannot tell a moved
baseline from a pulse before the count runs out.

So SHUT_LIMIT should exceed the number of samples that the channel's pulses keep more than T from
b outside their triggers' holds between two admissions (a pulse without a trigger, or a pile-up
burst whose tails outlast the holds). A restart inside such a burst fills the window with the
burst's samples, after which the quiet baseline self-gates against that estimate and a second
restart comes SHUT_LIMIT counted samples later. SHUT_LIMIT is a parameter and not a setting pin:
it is a safety net whose point is that the shut ends, and one value above the longest pulse serves
every setting; the default 4,096 samples is 164 us at 25 MHz.

Window
======

**Contents.** The window holds the last min(K, 2^N) admitted samples, K the number admitted since
the last capture or restart (Shut limit). It is **full** once K >= 2^N; the 2^N-th admission makes
it full.

**Running sum.** At each admission edge (a valid s2 slot with its admit mark, no flush acting)::

  S  <-  S + x - x'        x' = the sample admitted 2^N admissions earlier, or 0 while not full
  b  <-  S_new 2^(A-N)     (a left shift by A - N: a multiplexer, no multiply)

In every other clock S and b hold. A capture or a restart sets S = b = 0 and K = 0, and wins over
an admission in the same clock (none comes with a restart, Shut limit).

**Widths: exact, never wraps.** After any admission S is the sum of at most 2^N <= 2^A samples,
each in [-2^(D-1), 2^(D-1) - 1], so S lies in [-2^(D-1+A), (2^(D-1) - 1) 2^A], inside the signed
range of S_W = D + A bits (the lower end is the range's own end, reached by a window of 2^A
samples of -2^(D-1)). The update is computed modulo 2^S_W; as the true new S is in that range,
the residue is S itself: the word equals the sum exactly for every input sequence of any length,
with no drift (nothing is rounded or lost on the way). b = S 2^(A-N) lies in
[-2^(D-1+A), (2^(D-1) - 1) 2^A] for the same reason and fits S_W bits too.

**Baseline.** b has A fraction bits: the mean is b / 2^A, exact (N <= A).

N = 0, G = 0, H = 0, T = 2^D - 1 (no self-gating; a window of one sample, the baseline is the
last admitted sample)::

  cycle           0    1    2    3    4    5    6    7
  in_data         10   20   25   .    30   .    .    .
  s2              .    .    10   20   25   .    30   .
  full            0    0    0    1    1    1    1    1
  out_valid       0    0    0    1    1    1    0    1
  out_data        0    0    0    10   10   5    5    5
  restored_ok     0    0    0    0    1    1    0    1
  baseline_valid  0    0    0    0    1    1    1    1
  baseline_value  0    0    0    0    10   20   25   25

The first sample leaves unrestored (the window was empty when it was decided) and fills the
window; 20 leaves as 20 - 10. The gap (cycle 3) gives out_valid low in cycle 6, out_data holding.

The 2^N-th admission, N = 2, G = 0, H = 0, T = 2^D - 1 (no self-gating), samples 4, 8, 12, 16,
20, 24 (baseline_value as b / 2^A)::

  cycle           0    1    2    3    4    5    6    7    8
  in_data         4    8    12   16   20   24   .    .    .
  s2              .    .    4    8    12   16   20   24   .
  K (in s2 clock) .    .    0    1    2    3    4    5    .
  S               0    0    0    4    12   24   40   56   72
  out_data        0    0    0    4    8    12   16   10   10
  restored_ok     0    0    0    0    0    0    0    1    1
  baseline_valid  0    0    0    0    0    0    0    1    1
  baseline_value  0    0    0    0    1    3    6    10   14

16 is the 2^N-th admission (K = 3 in its s2 clock): it still leaves unrestored, since the window
without it had 3 samples; from 20 on the output is restored. While filling, baseline_value is
S 2^(A-N) over the samples so far (the mean with the missing ones counted as 0): defined, not a
mean.

Ring and RAM
============

The ring holds RING_SAMPLES = 2^A samples in RAM_DEPTH words of two: **ring index** i = k mod 2^A
for the admission with index k (0, 1, 2, ... since the capture or restart). Word w holds ring
indices 2w (bits D-1 .. 0) and 2w + 1 (bits 2D-1 .. D). The leaving sample of admission k is k -
2^N, ring index (k - 2^N) mod 2^A, written 2^N >= 1 admissions earlier and overwritten only by
admission k - 2^N + 2^A >= k; the read-ahead below reads it before its word is overwritten.

* **Write combining.** An even k is kept in the combining register; an odd k writes its word
  {x_k, x_(k-1)} at word k >> 1. One RAM write every second admission, no write mask.
* **Read-ahead.** The macro gives its read data late in the clock after the read (after the
  falling edge), so the window registers it once more before the adder: a word read in the clock
  of admission k is in the read register from two clocks later. For N >= 2 the window reads, in
  the clock of each **even** admission k with k >= 2^N - 2, the word holding the leaving samples
  of admissions k + 2 and k + 3: word ((k + 2 - 2^N) mod 2^A) >> 1. Admission k + 2 is at least
  two clocks later, so the word is there; at admission k + 2 its odd half is copied into the odd
  register, since the next read (issued in that clock) may replace the word before admission
  k + 3 comes.
* **Never the written address.** Reads are issued only at even admissions and writes only at odd
  ones, so the RAM never reads and writes in the same clock, let alone the same address. The word
  read was written at admission k + 3 - 2^N <= k - 1 (N >= 2), an earlier clock.
* **N = 0 and N = 1.** The leaving sample is 1 or 2 admissions old, too recent for the RAM; it
  comes from two history registers (the last and the second-last admitted sample). No read is
  issued; the RAM is still written.

Leaving sample x' at admission k:

============ ============= ===================================================================
condition    x'            source
============ ============= ===================================================================
K < 2^N      0             the window is not full
N = 0        x_(k-1)       history register 1 (the last admitted)
N = 1        x_(k-2)       history register 2
N >= 2, k    x_(k-2^N)     the read register's low half (read at admission k - 2)
even
N >= 2, k    x_(k-2^N)     the odd register (copied at admission k - 1)
odd
============ ============= ===================================================================

N = 2 after a capture, one admission per row (any clocks apart, at least one)::

  k          0    1    2    3    4    5    6    7    8
  write      .    w0   .    w1   .    w2   .    w3   .      word {x_k, x_(k-1)}
  read       .    .    w0   .    w1   .    w2   .    w3     word (k - 2) / 2
  x'         0    0    0    0    x0   x1   x2   x3   x4
  from       .    .    .    .    rd   odd  rd   odd  rd

The read register keeps its word until the next read's data arrives; the odd register changes
only at an even admission of a full window. Nothing is cleared at a capture or restart but the
pointer, the fill count and the sums: a word is read only after it was written since then, so stale
words (and the macro's unknown power-up contents) never reach S.

Restore
=======

The restore unit works in the s2 clock of a slot, from the window's registers at the start of
that clock: b and full then describe the window **without** the s2 sample (its own admission lands
at the end of the same clock). With the window full::

  q        =  floor( (x 2^A + 2^(A-1) - b) / 2^A )          DIFF_W bits, then an arithmetic
                                                            shift by the constant A
  out_data =  min( max(q, -2^(D-1)), 2^(D-1) - 1 )
  out_sat  =  q outside [-2^(D-1), 2^(D-1) - 1]

This is the rounding half up of x - S / 2^N: for N >= 1, x 2^A + 2^(A-1) - b =
2^(A-N) (x 2^N + 2^(N-1) - S), so q = floor((x 2^N - S + 2^(N-1)) / 2^N); for N = 0 it is x - S
exactly. Halves go towards plus infinity (-2.5 -> -2, 2.5 -> 3). q lies in [-(2^D - 1), 2^D - 1]
(D + 1 bits), and x 2^A + 2^(A-1) - b in DIFF_W bits cannot wrap. A saturated output is the range
end on q's side, never a wrapped value.

With the window not full: out_data = x, out_sat = 0, restored_ok = 0. The output registers take,
at the edge ending the s2 clock:

============== ============================================================================
output         value loaded
============== ============================================================================
out_valid      s2 valid and no flush acting
out_data       the value above, only with out_valid; holds otherwise
out_sat        the flag above, only with out_valid; holds otherwise
out_trig       s2 valid and s2 trig (and no flush acting)
out_admitted   s2 valid and s2 admit (and no flush acting)
restored_ok    out_valid and full
baseline_valid full, every clock
baseline_value b, every clock
============== ============================================================================

So baseline_valid and baseline_value change every clock with the window, aligned with the
output: in the cycle of an output sample they show the baseline it was restored with.
``sat_sticky`` is set at the same edge as an out_sat that is loaded high with out_valid.

Flush
=====

``flush`` high in cycle t acts in cycle t+1, when it is in s1 with the sample of cycle t. At edge
t+2 everything restarts and **every sample in flight is dropped**: the samples on the pins in
cycles t - 1 - G .. t (G the old pre_guard) never appear (no output, no admission), as in the
other blocks' flush. Their outputs would have come in cycles t+2 .. t+3+G; out_valid is low from
cycle t+2 until the output of the sample of cycle t+1, in cycle t+4+G' (G' the new pre_guard).

====== ==========================================================================================
cycle  what (G = 1 before the flush)
====== ==========================================================================================
t      flush, sample d on the pins; the settings are captured from this cycle's pins
t+1    d in s1: discarded (with its trigger); c in entry 1 and b in s2 are in flight. At edge
       t+2: the line and s2 empty, the window restarted (K = 0, S = b = 0, not full), the hold
       counter 0, out_valid low (b dropped), the working set loaded (a clamp sets config_error)
t+2    the sample of cycle t+1 in s1: the first of the new sequence, with the new G and H;
       out_valid low; baseline_valid and baseline_value still show the window of cycle t+1
t+3    out_valid low (c dropped); baseline_valid 0, baseline_value 0
t+4    d's slot: dropped. The sample of cycle t+1 leaves in cycle t+4+G' (G' the new pre_guard):
       here if G' = 0
====== ==========================================================================================

``out_data`` and ``out_sat`` keep their values; the sticky flags are kept. A flush held high
flushes and captures every clock: no sample enters until the cycle after it falls. Why drop and
not send the samples out unrestored: they were gated under the old settings and the block would
otherwise need to switch units at different edges; the other blocks drop theirs too, so a chain
loses the same samples everywhere.

Reset
=====

``rst_n`` is asynchronous, active low, and stays low for at least 5 ns each time it is asserted; the
reset synchronizer asserts its output at once and releases it two edges after ``rst_n`` is high;
every flop of the block takes that output as its asynchronous reset. Asserting ``rst_n`` mid-stream
clears everything at once: the line, the hold, trigger-hold and shut counters, the window (K, S, b,
the pointers and registers), the sticky flags and every output pin. The RAM's contents are not reset
(the flop array clears its flops, the macro does not); the read rule above keeps old words from
reaching S.

====== ====================================================================================
cycle  what (rst_n rises between edges r-1 and r and stays high)
====== ====================================================================================
<= r   every output 0
r+1    flops out of reset after edge r+1; every output still 0; the pins of this cycle are the
       first registered, and the settings are captured from them
r+2    the sample of cycle r+1 in s1, gated with the captured G and H; window empty
r+3    config_error visible if the capture clamped
r+4+G  out_valid with the sample of cycle r+1 (if in_valid then), unrestored
====== ====================================================================================

A flush on the pins in cycle r+1 makes one capture from those pins (the reset's and the flush's
are the same clock), discards that cycle's sample, and takes the first sample from cycle r+2.

Status
======

``sat_sticky`` and ``config_error`` are ``opah_sticky`` flags. ``status_clear`` is registered into
s1 and clears both at the edge ending its s1 clock: **status_clear on the pins in cycle t clears
the flags at edge t+2, and an event landing at edge t+2 wins** (the flag stays or becomes high):

============== ================================================ ================================
flag           set at the edge ending                           for pins of cycle t, visible
============== ================================================ ================================
config_error   the s1 clock of a clamped capture's values        t+2
sat_sticky     the s2 clock of a saturated restored sample       t+G+3, with its out_sat
============== ================================================ ================================

In cycle terms, for either flag: flag(c) = set(c) or (flag(c-1) and not status_clear(c-2)), with
set(c) the event landing at edge c and status_clear(c-2) the pin two cycles before. So a clear on
the pins in cycle t loses no saturation of an output in cycle t+2 or later, and the clamp of a
flush or reset capture of cycle t is kept. A flush in the same cycle does not change this.

Events
======

======================================== ==========================================================
event                                    what the block does
======================================== ==========================================================
in_valid low                             empty slot through the line, no admission; out_valid low
                                         G + 3 clocks later, out_data and out_sat hold
in_trig with a sample                    withdraws the sample and the line (G clocks), hold H;
                                         out_trig with the sample
in_trig without a sample                 withdraws the line, hold H; no out_trig
abs(x - b) > T, window full              self-gating: as a trigger, without out_trig
SHUT_LIMIT-th self-gating sample         window restarted (empty, not full), hold cleared; nothing
outside trigger holds since admission    dropped; restored_ok low until 2^N admissions (Shut limit)
trigger or self-gate inside a hold       restarts the hold at H
window not full                          out_data = x, restored_ok low, no self-gating
x - b beyond DATA_W                      out_data clamped, out_sat, sat_sticky
setting out of range                     clamped at capture; config_error
flush                                    in-flight samples dropped, window restarted, settings
                                         captured (Flush)
reset mid-stream                         everything cleared at once
status_clear                             flags cleared at the edge after s1; a same-edge event wins
======================================== ==========================================================

Units and their ports
=====================

Every unit has ``clk`` and ``rst_n`` (the synchronized reset). Slots are packed structs:
``slot1_t`` {valid, trig, data[DATA_W]} for s1 and ``slot2_t`` {valid, trig, admit,
data[DATA_W]} for the line entries and s2, taken as type parameters with the package's
default-width structs as defaults.

``opah_baseline_input_stage`` #(DATA_W, slot1_t)
  in: in_data, in_valid, in_trig, flush, status_clear. out: ``input_all_slot_s1`` (valid =
  in_valid and not flush; trig = in_trig and not flush; data loaded only with a valid sample),
  ``input_all_flush_s1``, ``input_status_clear_s1``.

``opah_baseline_settings`` #(DATA_W, AVG_LOG2_MAX, PRE_GUARD_MAX, HOLD_MAX)
  in: input_all_flush_s1, avg_log2, gate_threshold, gate_hold, pre_guard. out:
  ``settings_window_avg_log2`` [N_W] (N), ``settings_gate_threshold`` [DATA_W] (T),
  ``settings_gate_hold`` [H_W] (H; the clamped pins in a capture clock),
  ``settings_guard_pre_guard`` [G_W] (G; the clamped pins in a capture clock),
  ``settings_status_error_s1`` (a clamp in a capture clock).

``opah_baseline_gate`` #(DATA_W, AVG_LOG2_MAX, HOLD_MAX, SHUT_LIMIT, slot1_t)
  in: input_gate_slot_s1, input_all_flush_s1, settings_gate_threshold, settings_gate_hold,
  window_gate_full, window_gate_baseline [S_W]. out: ``gate_guard_withdraw_s1``,
  ``gate_guard_admit_s1``, ``gate_window_restart_s1`` (the shut limit's restart, in the s1 clock
  of the counted sample that reaches it). State: the hold counter and the trigger-hold counter
  (H_W bits each), the shut counter (SHUT_W bits), all 0 at reset and flush. The unit alone
  takes SHUT_LIMIT from 2 to 2^20 (``opah_baseline_pkg::SHUT_LIMIT_MAX``); the top's lower end
  PRE_GUARD_MAX + 1 is the decision slot's (Shut limit).

``opah_baseline_guard`` #(DATA_W, PRE_GUARD_MAX, slot1_t, slot2_t)
  in: input_guard_slot_s1, input_all_flush_s1, gate_guard_withdraw_s1, gate_guard_admit_s1,
  settings_guard_pre_guard. out: ``guard_all_slot_s2`` (the decision slot). State: the line,
  PRE_GUARD_MAX entries of slot2_t, emptied at reset and flush; s2 emptied the same.

``opah_baseline_window`` #(DATA_W, AVG_LOG2_MAX)
  in: input_all_flush_s1 and gate_window_restart_s1 (either restarts), settings_window_avg_log2,
  guard_window_admit_s2 (s2 valid and admit), guard_window_data_s2. out: ``window_all_full``,
  ``window_all_sum`` [S_W] (S), ``window_all_baseline`` [S_W] (b). State: write pointer (A bits),
  fill flag, combining register, two history registers, read register, odd register, S, b; one
  ``opah_ram_1r1w`` of RAM_DEPTH x RAM_WIDTH.

``opah_baseline_restore`` #(DATA_W, AVG_LOG2_MAX, slot2_t)
  in: input_all_flush_s1, guard_restore_slot_s2, window_restore_full, window_restore_baseline.
  out: out_data, out_valid, out_sat, out_trig, out_admitted, restored_ok, baseline_valid,
  baseline_value (the s3 registers), ``restore_status_sat_s2`` (the sticky's set).

``opah_ram_1r1w`` #(DEPTH, WIDTH) as the readout buffer's specification defines it: a write with
wr_en in cycle c is in the array from cycle c+1; a read with rd_en in cycle c gives rd_data in cycle
c+1, which holds until the cycle after the next read; never the address written in the same clock
(its checker asserts it); flops up to 4,096 bits, tiles of ``sram_1rw1r_32_256_8_sky130`` above.

Choices this document makes
===========================

* The gate compares the sample entering the line (s1) with the baseline of that clock, exactly
  (abs(x 2^A - b) > T 2^A): the line then guards the leading edge of a self-gated pulse as it
  guards a triggered one.
* A trigger without a sample withdraws and holds (a pulse is physical time); it has no out_trig.
* The hold is retriggerable: every withdraw restarts it at H.
* Withdrawn and held samples are still output, restored; only their admission is refused.
* Every capture restarts the window, and a flush drops the samples in flight (Flush gives why).
* The gate's lock is ended by restarting the window after SHUT_LIMIT self-gating samples outside
  trigger holds with no admission between, not by comparing with something that follows the
  input: a pulse's tail moves slowly too, and a comparison that followed it would let the tail
  into the estimate. Triggers pause the count and do not clear it, so a trigger train that leaves
  samples between its holds (H + 2 or more clocks apart) cannot keep the lock.
  The restart drops nothing and sends the stream on unrestored, with restored_ok low, until the
  window is full again.
* baseline_value is b = S 2^(A-N) in every clock, also while filling; baseline_valid and
  baseline_value are aligned with the outputs, not with the window's newest state.
* One clear point for both sticky flags, the edge after s1.
* out_data and out_sat hold through gaps; out_trig, out_admitted and restored_ok are low.
* Setting pins one bit wider than their ranges; gate_threshold DATA_W bits, all legal.

Verification plan
=================

Expected values come from the reference model (``tests/baseline/model``, Python integers,
written from this document without the RTL); never from the design. All benches run on Verilator
with assertions on, start from random initial state (``--x-initial unique``,
``+verilator+rand+reset+2``, fixed seed), and fail on any mismatch or on their cycle watchdog.

Targets, measured and printed by ``make test`` (``make test-baseline-top``), failing when missed:

==================== ========================================== ================================
target               requirement                                measured by
==================== ========================================== ================================
throughput           one sample per clock: with in_valid held   ``test-baseline-top``
                     high, out_valid every clock
latency              fixed, G + at most 3 clocks: the design's  ``test-baseline-top``, every
                     G + 3, printed                             sample
bit-exact            every output every cycle equal to the      ``test-baseline-top``
                     model, at the default and reduced sets
baseline deviation   the largest abs(baseline_value - true      ``test-baseline-top``, drift
                     baseline) in the drift cases, printed      cases, beside the model's figure
                     beside the model's (equal)
recovery             after a baseline step and after a drift    ``test-baseline-top``, shut_step
                     through a long hold, admissions resume     and shut_drift, from the design's
                     and every sample from the Shut limit's     outputs
                     bound on (its SHUT_LIMIT-th counted        shut_triggers, from the design's
                     sample plus 2^N admissible ones) outside
                     the trigger spans is restored, with
                     abs(out_data) <= T
coverage             >= 90 % of the RTL's lines and branches    ``make coverage``
control properties   complete proofs                            ``make formal``
synthesis            once, with the macros: cells, macros,      ``make synth-baseline``
                     worst slack at both corners recorded
==================== ========================================== ================================

Benches (``tests/baseline``; ``make test-block-baseline`` runs them all):

======================== =======================================================================
target                   checks
======================== =======================================================================
test-baseline-model      the model's own checks: the running sum against a plain sum over its
                         window, the rounding formula against exact rationals, the widths at
                         both sets (the extreme windows), this document's cycle tables
test-baseline-window     ``opah_baseline_window`` at the reduced set and at DATA_W 16, A 10
                         (macro tiles): S against a plain sum over the bench's own queue of the
                         last 2^N admitted samples, b = S 2^(A-N), full at the 2^N-th admission;
                         every N; admissions every clock, every other clock and random; long
                         runs of full scale of both signs; restart mid-stream with a new N;
                         restart by the gate (gate_window_restart_s1) with the window full and
                         filling, and in the clock of an admission (the restart wins); reset;
                         the RAM checker on
test-baseline-gate       ``opah_baseline_gate``: withdraw by trigger with and without a sample,
                         self-gating at abs(x 2^A - b) = T 2^A (not gated) and one LSB of b
                         beyond, both signs, T = 0 and all ones, full low; hold 0, 1, HOLD_MAX,
                         retrigger inside a hold, gaps during a hold; flush; the shut counter:
                         SHUT_LIMIT - 1 counted samples (no restart) and SHUT_LIMIT (restart,
                         hold cleared), with gaps, triggers and trigger holds inside (not
                         counted, not cleared), held samples within T mixed in (not counted),
                         cleared by an admission, a trigger hold of H at its maximum; trigger
                         trains after a step spaced H + 1 (the count holds) and H + 2 up to
                         SHUT_LIMIT + H (each restarts); flush and reset mid-count; the
                         trigger-hold counter
test-baseline-guard      ``opah_baseline_guard``: every G, withdraw of a full line, of a line
                         with gaps, in consecutive clocks; the decision slot G clocks after s1;
                         flush; reset
test-baseline-top        every output every cycle against the model's golden vectors, at the
                         default and reduced parameter sets; the targets above
======================== =======================================================================

Top-level cases (``tests/baseline/cases``, fixed seeds; BASELINE_VECTOR_CASES):

* const_noise: constant baseline with Gaussian noise, several N: the estimate converges to the
  mean exactly as the model says;
* drift_ramp and drift_sine: a slow ramp and a sine (periods far above the pulse spacing) under
  exponential pulses with in_trig; the .ref file and the deviation figure;
* pulses_trig and pulses_selfgate: pulses with in_trig, and the same without it (self-gating
  alone), several G and H;
* withdraw: triggers with samples of the line admissible, in gaps, in consecutive clocks, on the
  first sample after a flush;
* n_zero and n_max: N = 0 and N = AVG_LOG2_MAX, with the ring wrapping several times;
* full_scale: windows of -2^(D-1) and of 2^(D-1) - 1 at N = A (S at its range ends), inputs of
  the opposite sign: saturation at both ends flagged, no wrap;
* valid_gaps: random in_valid patterns, long gaps, gaps inside holds and in the line;
* flush_mid and reset_mid: flush and reset mid-stream, with the window full and filling, with
  samples in the line, flush held several clocks, flush in the cycle after reset;
* reset_pulse: ``rst_n`` low for 10 ns inside one cycle, high at every rising edge, with the
  window full and a hold running: every output 0 at once, release two edges after ``rst_n`` rose,
  every checker silent;
* settings: every setting out of range (each pin at max + 1 and all ones), N changed by a flush,
  G and H at 0 and their maximum, T at 0 and all ones; config_error;
* status_race: status_clear in the cycle that lands a saturation and a clamp, and one before;
* random: random settings, baselines, pulses, triggers, gaps, flushes, resets and status_clear on
  fixed seeds;
* shut_step: N = 4, T = 30, H = 20, G = 4 (scaled down at the reduced set), a baseline at 0 with
  Gaussian noise of sigma 2 for 400 samples, then a step to 120 (4 T) held for 29,600 samples:
  every sample after the step self-gates against the old estimate until the shut limit restarts
  the window; passes only if admissions resume and every output from the bound on is restored
  within T of zero;
* shut_drift: N = 4, T = 30, H = HOLD_MAX, G = 4; the baseline rises by 0.05 LSB a clock from
  sample 400, a pulse of 10,000 LSB (decay 20 clocks) starts at sample 450 with in_trig on sample
  453, and during the hold the baseline moves by more than T; the same pass rule, the bound counted
  by the Shut limit's rules (the pulse's leading edge before its trigger counts);
* shut_triggers: shut_step's settings with H = 100, the same step, and after it a pulse of 3,000
  LSB (decay 10 clocks) with in_trig every 1,000 samples, so that no trigger hold reaches the next
  trigger and the self-gating samples between the holds must add up to the limit; the same pass
  rule, outside the trigger spans.

Checkers (``tests/baseline/checkers``, bound by ``bind``): the RAM wrapper's (never read the
address written in the same clock); the window's (S equals the sum of its reference window at the
reduced set, reads only at even and writes only at odd admissions); the gate's (the hold counter
never above H, a withdraw loads H unless it restarts the window, the hold counter never below the
trigger-hold counter, the shut counter never above SHUT_LIMIT - 1, a restart only at the
SHUT_LIMIT-th self-gating sample outside a trigger's hold since the last admission, counted by
the checker); the guard's (s2 is the s1 slot of G clocks earlier with its admit mark cleared by
any withdraw in between); the top's (out_valid is in_valid G + 3 clocks
earlier unless a flush or reset dropped it; restored_ok only with out_valid and baseline_valid;
out_trig and out_admitted only with out_valid; outputs quiet in reset).

Cover points (names for the coverage lists of ``make coverage``):

====================== =========================================================================
cover point            what
====================== =========================================================================
cp_clamp_avg_log2      a capture clamps avg_log2
cp_clamp_gate_hold     a capture clamps gate_hold
cp_clamp_pre_guard     a capture clamps pre_guard
cp_n_zero              an admission with N = 0 and the window full (leaving from history 1)
cp_n_one               the same with N = 1 (history 2)
cp_n_max               an admission with N = AVG_LOG2_MAX and the window full
cp_ring_wrap           the write pointer wraps (N = AVG_LOG2_MAX)
cp_fill_complete       the 2^N-th admission (the window becomes full)
cp_leave_odd_after_gap an odd leaving sample taken from the odd register after the read register
                       changed (a gap between admissions k - 1 and k)
cp_admit_back_to_back  admissions in consecutive clocks with the window full, N >= 2
cp_guard_zero          G = 0 with a withdraw
cp_guard_max           G = PRE_GUARD_MAX with a withdraw of a full line
cp_withdraw_line       a withdraw clears an admissible sample in the line
cp_withdraw_in_gap     a trigger without a sample withdraws
cp_self_gate           a self-gating sample
cp_self_gate_equal     abs(x 2^A - b) = T 2^A exactly, full window: not gated
cp_retrigger           a withdraw while the hold counter is nonzero
cp_hold_max            a hold of HOLD_MAX that runs out
cp_shut_restart        the shut limit restarts a full window
cp_shut_clear_admit    an admission clears a nonzero shut counter
cp_shut_trigger_holds  a trigger while the shut counter is nonzero (it holds)
cp_shut_gap            an empty slot while the shut counter is nonzero (it holds)
cp_shut_in_trig_hold   a self-gating sample inside a trigger's hold (not counted)
cp_shut_held_in_t      a held sample within T of b while the shut counter is nonzero (holds)
cp_sat_high            out_sat at the top end
cp_sat_low             out_sat at the bottom end
cp_round_half_pos      q rounds an exact half, x - b > 0
cp_round_half_neg      the same with x - b < 0
cp_sum_extreme         abs(S) >= 2^(S_W-2) (the top bits in use)
cp_flush_full          flush with the window full
cp_flush_in_line       flush with a valid sample in the line
cp_flush_held          flush high two clocks running
cp_clear_race_sat      status_clear clearing at the edge that sets sat_sticky
cp_clear_race_config   status_clear clearing at the edge that sets config_error
====================== =========================================================================

Proofs (``formal/baseline``, SymbiYosys, complete, each stating its parameters, depth and engine;
each property also concurrent SVA in the top checker):

* **restored_ok**: restored_ok is never high unless at least 2^N samples were admitted (s2 slots
  with admit, out_admitted counted by the harness) since the last reset, flush, capture or
  shut-limit restart, N the captured value (``opah_baseline``, reduced set).
* **running sum**: S equals the sum of the last min(K, 2^N) admitted samples kept by the harness,
  b = S 2^(A-N), and full = (K >= 2^N), in every clock (``opah_baseline_window``, reduced set:
  DATA_W 8, AVG_LOG2_MAX 3; DATA_W may be reduced further, stated).
* **saturation**: for every x, b and full, out_data is the clamped rounded value and never a
  wrapped one, with out_sat exactly when clamped (``opah_baseline_restore``, reduced set).
* **latency**: in pin terms, out_valid in cycle t + G + 3 exactly when in_valid is high in t,
  rst_n is high in cycles t - 2 through t + G + 3 and flush is low in cycles t through t + G + 1
  (G the pre_guard in force at the sample's s1 clock); out_valid is low in every other cycle
  (``opah_baseline``, reduced set).
* **shut bound**: the harness counts, from the gate's inputs and outputs alone, the self-gating s1
  slots (its own exact comparison) outside a trigger's hold (its own trigger-hold count from the
  slots' triggers and H) since the last admission; the count never exceeds SHUT_LIMIT,
  ``gate_window_restart_s1`` is high exactly at the SHUT_LIMIT-th, and the slot after a restart
  is admitted unless it has a trigger or a flush acts (``opah_baseline_gate``, reduced set and
  smaller limits, stated).

Vector files
------------

``tests/baseline/model/gen_vectors.py`` plays each case of ``tests/baseline/cases`` through the
model and writes ``$(BUILD)/baseline/vectors/`` (defaults) and
``$(BUILD)/baseline/vectors_reduced/`` (the reduced set), ``make baseline-vectors``, cases listed in
``BASELINE_VECTOR_CASES``:

* ``<case>.vec``: one line per clock; hexadecimal fields separated by one space, each exactly as
  many digits as its port needs (ceil(width / 4)), signed values in two's complement at the port's
  width. First every input of the port table in its order, clk excluded: rst_n in_data in_valid
  in_trig flush status_clear avg_log2 gate_threshold gate_hold pre_guard; then every output in its
  order: out_data out_valid out_sat out_trig out_admitted restored_ok baseline_valid
  baseline_value sat_sticky config_error. Inputs are driven just after the rising edge that starts
  the cycle; outputs are expected just before the next rising edge. Lines starting with ``#`` are
  comments: the generator, the case, the parameters (``# params DATA_W=.. AVG_LOG2_MAX=..
  PRE_GUARD_MAX=.. HOLD_MAX=.. SHUT_LIMIT=..``), the ``# SUMMARY`` line and the field names
  (``# fields rst_n in_data ...``).
* ``<case>.sum``: the SUMMARY line, ``SUMMARY <case> key=value ...``, with at least: cycles,
  samples (out_valid cycles), admitted, restored (restored_ok cycles), saturated,
  ``latency=<min>..<max>`` (out_valid cycle minus in_valid cycle minus G over every sample that
  is output; 3..3), ``guard=<min>..<max>`` (G of those samples), ``max_baseline_dev=<LSB>`` (four
  decimals) in the drift cases and ``max_baseline_dev=none`` in the others, and
  ``recover_from=<cycle> recover_band=<LSB>`` in the shut cases (``none`` in the others): the pins
  cycle from which, by the Shut limit's bound, every sample must be restored, counted from the
  case's own inputs by the Shut limit's rules (the SHUT_LIMIT-th counted sample, then the 2^N
  admissible ones that fill the window), and T. The bench requires, from the design's outputs,
  that every output sample whose input was on the pins in that cycle or later, outside the
  withdrawn and held span t - G .. t + H of every trigger t (from the pins and the captured G and
  H), has restored_ok high and abs(out_data) <= recover_band, that there is at least one, and
  that out_admitted is high for at least one of them.
* ``<case>.ref`` (drift cases only; the bench requires it exactly when max_baseline_dev is not
  none): one line per output sample, in order (one per cycle with out_valid high in the .vec;
  ``#`` lines are comments): the injected true baseline at the cycle that sample was on the pins,
  a signed decimal integer in baseline_value's units (2^-A LSB), rounded half up. The deviation
  is max abs(baseline_value - ref) / 2^A over the output samples with restored_ok high; the bench
  computes it from the design's baseline_value and prints it beside the model's.

Not run by this plan: the kit's own Verilog model of the macro (the project's model stands in);
gate-level simulation with macros; timing of the macros at the standard cells' corners (their
Liberty is at 25 C only); the layout. Mutants and ``make pnr-baseline`` follow with the release.
The figures above are this document's derivations; what the targets measured is in the README,
each with the make target that measured it.
