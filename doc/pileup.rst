============================================
opah-pileup: pile-up rejector
============================================

This is the contract for the block. RTL, reference model and tests follow it; where they
disagree with it, they are wrong.

.. contents::
   :local:
   :depth: 1

Overview
========

For each trigger of one detector channel the block decides whether its pulse was alone, and it
keeps the rate and live-time figures a spectroscopy system reports. A trigger is **piled up**
when another trigger came at most PRE_WINDOW clocks before it or comes at most POST_WINDOW
clocks after it. An external ``veto`` (preamplifier reset, inhibit) makes the clocks it is high
**dead**, and the hold-off clocks after it; a trigger on a dead clock is **vetoed**. Each trigger
gets at most one decision, exactly one unless a flush or reset drops it (Restart), in trigger
order, POST_WINDOW + 4 clocks after it was on the pins:
``decision_valid`` with ``decision_pileup``, ``decision_vetoed`` and the trigger's 48-bit stamp.
Six saturating counters on pins give real time, live time, decided triggers, accepted, piled up
and vetoed.

Block diagram::

                 s1               s2                              s3
 in_trig  +-----------+ slot +-------------+ record  +--------------+ record +-------------+
 veto    >| input     |----->| inspect:    |-------->| record line: |------->| decide:     |--> decision_valid
 flush   >| stage     |s1,s2 | age of the  | (write  | opah_ram_1r1w|(POST   | mask, flags,|--> decision_pileup
 status_ >|           |      | last trig,  |  every  | LINE_DEPTH x |behind) | stamp count |--> decision_vetoed
 clear    |           |      | pre flag,   |  clock) | 4, bypass    |        | R, decision |--> decision_stamp
 counters>|           |      | veto hold-  |         | for POST = 0 |        | registers   |
 _clear   +-----------+      | off, dead   |         +--------------+        +-------------+
    ^ T(t) (restart only)    +-------------+    post flag of the record read ---->^   ^ restart,
 time_ +----------+             |   |  restart, T(w0) ---------------------------------+ T(w0)
 clear>| timebase |             |   +--> clock counted, not dead        decided, pileup, vetoed
       +----------+             v                   +------------------------------+    |
 pre_window,      +----------+  PRE, POST, HOLDOFF  | counters: six opah_sat_      |<---+
 post_window, --->| settings |--------------------->| counter, cleared by          |--> real_time, live_time,
 veto_holdoff     | capture  |--> config_error      | counters_clear               |    trig_count, accepted_count,
                  +----------+    (opah_sticky)     +------------------------------+    pileup_count, vetoed_count
 rst_n ---> reset synchronizer ---> every flop

Units:

======================== ============================= ============================================
unit                     module                        job
======================== ============================= ============================================
top                      ``opah_pileup``               ports, parameters, wiring; the config_error
                                                       flag
package                  ``opah_pileup_pkg``           defaults, derived widths, the latency, the
                                                       record and slot structs
reset sync               ``opah_reset_sync``           asynchronous assert, two-flop release
time base                ``opah_timebase``             TIME_W clock counter, synchronous clear
input stage              ``opah_pileup_input_stage``   registers in_trig, veto, flush, the clears,
                                                       time_clear and (at a restart) the stamp
                                                       into slot s1, and s1 into slot s2
settings                 ``opah_pileup_settings``      registers the setting pins into s1, captures
                                                       and clamps them, config_error's set
inspect                  ``opah_pileup_inspect``       age of the last trigger, pre flag, post flag
                                                       of the record read, veto hold-off, dead, the
                                                       record of each clock
record line              ``opah_pileup_line``          the record line on ``opah_ram_1r1w``, write
                                                       and read pointers, the POST = 0 bypass
decide                   ``opah_pileup_decide``        restart mask, the stamp count R, the
                                                       decision and its registers
counters                 ``opah_pileup_counters``      six ``opah_sat_counter``
RAM wrapper              ``opah_ram_1r1w``             flops at these sizes
                         (``opah_ram_flop_array``,     (``opah_ram_sky130_tiles`` is in the file
                         ``opah_ram_sky130_tiles``)    list for the wrapper, never used here)
saturating counter       ``opah_sat_counter``          the six counters: the increment wins
sticky flag              ``opah_sticky``               config_error: the set wins
======================== ============================= ============================================

Parameters
==========

=========== ======= ======= ==================================================================
parameter   default reduced meaning and constraint
=========== ======= ======= ==================================================================
WINDOW_MAX  1023    15      largest PRE_WINDOW and POST_WINDOW in clocks, 1 .. 1023
HOLDOFF_MAX 1023    15      largest veto hold-off in clocks, 1 .. 1023
COUNT_W     32      6       width of the six counters, 1 .. 32
TIME_W      48      48      time base and stamp width, 2 .. 64
=========== ======= ======= ==================================================================

The reduced set is the one lint, elab, the reduced benches and (where they state so) the proofs
use. Out-of-range parameters stop elaboration.

Derived constants (``opah_pileup_pkg`` and the top):

================ ================================= ======= ======= =============================
constant         definition                        default reduced why
================ ================================= ======= ======= =============================
WINDOW_PIN_W     clog2(WINDOW_MAX + 1) + 1         11      5       pre_window, post_window pins:
                                                                   values above WINDOW_MAX can
                                                                   be driven
HOLDOFF_PIN_W    clog2(HOLDOFF_MAX + 1) + 1        11      5       veto_holdoff pin, the same
WINDOW_W         clog2(WINDOW_MAX + 1)             10      4       PRE, POST, the age register,
                                                                   the blank count
HOLDOFF_W        clog2(HOLDOFF_MAX + 1)            10      4       HOLDOFF, hold-off count
LINE_DEPTH       WINDOW_MAX + 1                    1024    16      records in the line
LINE_ADDR_W      clog2(LINE_DEPTH)                 10      4       line pointers
RECORD_W         4                                 4       4       trig, pre, dead, tclear
DECISION_LAT     4                                 4       4       the constant L: decision on
                                                                   the pins POST + L clocks
                                                                   after the trigger
================ ================================= ======= ======= =============================

The line is LINE_DEPTH x RECORD_W = 4,096 bits at the defaults and 64 at the reduced set: a flop
array in ``opah_ram_1r1w`` (at most 4,096 bits) for every legal WINDOW_MAX.

Ports
=====

Cycle c is the clock period that rising edge c starts: what is registered at edge c is seen in
cycle c. All inputs but ``rst_n`` are synchronous to the rising edge of ``clk``; an integrator
with an asynchronous veto or host synchronizes outside the block. All outputs are flop outputs.
Every output's reset value is 0.

=============== === ============= ===== ============================================================
port            dir width         reset meaning
=============== === ============= ===== ============================================================
clk             in  1                   the only clock, 25 MHz
rst_n           in  1                   asynchronous active-low reset, through ``opah_reset_sync``
in_trig         in  1                   a trigger in this clock (a level is a trigger every clock)
veto            in  1                   this clock is dead (and starts a hold-off)
flush           in  1                   restart the trigger history and capture the settings; this
                                        clock's trigger is dropped (a level flushes every clock)
status_clear    in  1                   clear config_error; a same-clock set wins
counters_clear  in  1                   clear the six counters; a same-clock count wins (reads 1)
time_clear      in  1                   the time base reads 0 in the next cycle
pre_window      in  WINDOW_PIN_W        PRE, unsigned; captured, clamped to WINDOW_MAX
post_window     in  WINDOW_PIN_W        POST, unsigned; captured, clamped to WINDOW_MAX
veto_holdoff    in  HOLDOFF_PIN_W       HOLDOFF, unsigned; captured, clamped to HOLDOFF_MAX
decision_valid  out 1             0     one clock: the decision of one trigger, POST + 4 clocks
                                        after it was on the pins
decision_pileup out 1             0     with decision_valid: piled up (0 on a vetoed decision)
decision_vetoed out 1             0     with decision_valid: vetoed
decision_stamp  out TIME_W        0     with decision_valid: T of the trigger's pins clock
real_time       out COUNT_W       0     saturating count of the clocks out of reset
live_time       out COUNT_W       0     saturating count of those clocks that are not dead
trig_count      out COUNT_W       0     saturating count of decisions (decided input triggers)
accepted_count  out COUNT_W       0     saturating count of accepted decisions
pileup_count    out COUNT_W       0     saturating count of piled-up decisions
vetoed_count    out COUNT_W       0     saturating count of vetoed decisions
config_error    out 1             0     sticky: a captured setting was out of range and clamped
=============== === ============= ===== ============================================================

``decision_pileup``, ``decision_vetoed`` and ``decision_stamp`` change only with
``decision_valid``: while it is low they hold the last decision's values (0 after reset); the
model and the top bench compare them in every cycle all the same. A decision is **accepted** when
``decision_valid`` is high and both flags are low: the three categories are exclusive.

Rules
=====

Clocks are numbered as on the pins. Let the **history** be the triggers of the clocks since the
last restart (reset release or flush, Restart), the flush clock's own trigger excluded. For a
trigger at clock t of the history, with PRE, POST and HOLDOFF the captured settings:

::

  pre(t)    = some trigger of the history at t'   with 1 <= t - t' <= PRE
  post(t)   = some trigger of the history at t'   with 1 <= t' - t <= POST
  dead(t)   = veto(t), or veto(s) at the last clock s < t with veto high and t - s <= H(s)
  vetoed    = dead(t)
  pileup    = not dead(t) and (pre(t) or post(t))
  accepted  = not dead(t) and not pre(t) and not post(t)

* A window of 0 is empty: PRE = 0 never sees an earlier trigger, POST = 0 never a later one.
* Every trigger of the history is a neighbour, vetoed or not: a vetoed pulse is still a pulse
  on the preamplifier and spoils its neighbours.
* H(s) is the HOLDOFF in force at clock s (Settings and capture). With one HOLDOFF throughout,
  dead(t) is "veto high at t or at some clock in [t - HOLDOFF, t - 1]". A hold-off starts anew at
  every veto clock: the dead time ends HOLDOFF clocks after the last veto clock.
* The veto and the hold-off span flushes (Flush); reset ends them.
* ``decision_pileup`` is 0 on a vetoed decision, so the pins, like the counters, partition the
  decisions; a vetoed trigger lies in dead time and its spectrum entry is discarded whatever its
  neighbours.

Windows and veto (PRE = 2, POST = 3, HOLDOFF = 2; ``#`` high, ``.`` low)::

  cycle            10  11  12  13  14  15  16  17  18  19  20  21  22  23  24  25  26  27
  in_trig           #   .   .   #   .   .   .   .   .   #   #   .   .   .   .   .   .   .
  pre of 13           [======]                                          11 .. 12: empty
  post of 10          [==========]                                      11 .. 13: holds 13
  pre of 20                                       [======]              18 .. 19: holds 19
  veto              .   .   .   .   .   .   #   #   .   .   .   .   .   .   .   .   .   .
  dead              .   .   .   .   .   .   #   #   #   #   .   .   .   .   .   .   .   .
  decision_valid    .   .   .   .   .   .   .   #   .   .   #   .   .   .   .   .   #   #
  decision for                                 10          13                      19  20
  decision_pileup                               1           0                       0   1
  decision_vetoed                               0           0                       1   0

10 is piled up (13 lies in its post window), 13 is accepted (10 is 3 clocks back, outside PRE;
nothing within 3 after it), 19 is vetoed (19 - 17 = 2 = HOLDOFF), 20 is piled up (19 lies in its
pre window, vetoed or not). Each decision is on the pins at t + POST + 4 = t + 7.

Why one pending trigger suffices, and why the line
==================================================

**The inspection needs one register.** Take the triggers in order. When a trigger at t' comes,
every earlier trigger q other than the latest p is settled: its successor came either within POST
(q is piled up) or later (q's post window closed empty). Only the latest trigger p can have an
open post window, and the pre window of the new trigger needs only p too: if p is more than PRE
back, every earlier trigger is further. So the block keeps the **age** of the latest trigger,
a(c) = c - p for the latest trigger p <= c of the history, capped at WINDOW_MAX (a capped age
is outside every window)::

  pre(t)  = age before t,  a(t - 1) < PRE                      (a(t-1) + 1 <= PRE)
  post(t) = a(t + POST) < POST   at clock t + POST             (a trigger in t+1 .. t+POST;
                                                                t itself has age POST there)

Both are one compare of one register. The post flag of t is final at clock t + POST, when t's
window closes; the inspection works it out in that clock, for the record then being read.

**The decisions' timing needs the line.** A decision leaves at the fixed latency POST + 4, and
its inspection result is known between t + 1 and t + POST. With a trigger every clock, POST
decisions are outstanding at once, each with its own flags and clock; with isolated triggers,
one. No register of fixed size replays every such pattern at a fixed latency, so the block keeps
a **record per clock**: whether the clock had a trigger, its pre flag, whether it was dead, and
whether ``time_clear`` was high. The records go into a line of LINE_DEPTH = WINDOW_MAX + 1
entries, written every clock and read POST entries behind the write pointer. The record of clock
t comes out exactly when t's post window has closed, meets the post flag worked out in that
clock, and becomes a decision if it holds a trigger. The timing is the line's, the inspection is
the age register's.

A trigger every clock (PRE = 2, POST = 3): records written, read, decided::

  cycle            10  11  12  13  14  15  16  17  18  19  20
  in_trig           #   #   #   #   .   .   .   .   .   .   .
  inspect s2               10  11  12  13  14  15  16  17  18   record written: pins clock
  read s2                              10  11  12  13  14  15   record read: pins clock - 3
  post flag                             1   1   1   0   0   0   a(read + 3) < 3
  decide s3                                10  11  12  13  14
  decision_valid    .   .   .   .   .   .   .   #   #   #   #   t + 7
  decision for                                 10  11  12  13   all piled up

At the end of cycle 13 four decisions are outstanding (10 .. 13); the inspection of 10, 11 and 12
is already settled (each has a successor within POST), yet each must wait for its own clock.

POST = 0 reads the record written in the same clock, which the RAM wrapper forbids: a bypass
register holds the record just written and stands in for the read (Record line).

Time base and stamp
===================

``opah_timebase`` counts clocks in TIME_W bits, modulo 2^TIME_W (130 days at 25 MHz for 48
bits)::

  T(r+1) = 0                      the first cycle out of reset (see Reset)
  T(t+1) = 0          if time_clear is high in cycle t
  T(t+1) = T(t) + 1   otherwise

``time_clear`` acts on the time base directly, not through the input stage, so many channels
cleared by one pulse agree. **The stamp of a decision is T(t) of the clock t in which its trigger
was on the pins**, exact also when ``time_clear`` falls between the trigger and its decision.

How: the stamp is not stored per record (48 bits a clock). Each record carries tclear(t), the
``time_clear`` pin of its clock. The decide unit keeps a count R that equals T(s) while the record
of clock s is decided, and follows the records::

  at a restart with restart record w0 (Restart):   R = T(w0)         (from slot s2)
  after deciding a real record s:                  R = 0 if tclear(s), else R + 1
  while the line is blank after a restart:         R holds

so R(s + 1) = T(s + 1) by the time base's own rule. The input stage registers T into the slot
only on a restart clock (explicit enable); ``decision_stamp`` takes R with the decision.

Settings and capture
====================

The settings unit registers the three setting pins every clock into s1 (reset value 0). It
**captures** them, clamped, into the working set at two moments:

* after reset: the pins of cycle r+1, the first cycle whose inputs the block registers;
* on a flush: the pins of the cycle in which ``flush`` is high.

The working set is loaded at the edge that ends the clock in which the captured pins are in s1;
every use of a setting is in s2 or later. So the restart record (the capture clock's own record)
and every later clock are inspected with the new set; earlier records are read and decided with
the old one. Between captures the pins have no effect.

============ ============== ================= ===================================
setting      pin            legal range       captured value
============ ============== ================= ===================================
PRE          pre_window     0 .. WINDOW_MAX   min(pre_window, WINDOW_MAX)
POST         post_window    0 .. WINDOW_MAX   min(post_window, WINDOW_MAX)
HOLDOFF      veto_holdoff   0 .. HOLDOFF_MAX  min(veto_holdoff, HOLDOFF_MAX)
============ ============== ================= ===================================

A capture that clamps any value sets ``config_error`` at the edge that ends the clock in which
the values are in s1: for pins of cycle t, ``config_error`` is high from cycle t+2.

A hold-off running at a capture runs out with the length it started with; the new HOLDOFF
applies from the first veto clock at or after the capture clock. (The veto is physical: a new
setting cannot shorten a preamplifier reset already under way.)

Pipeline and latency
====================

Trigger on the pins in cycle t:

=============== ==================== ===============================================================
cycle           unit                 what
=============== ==================== ===============================================================
t               pins                 in_trig, veto, time_clear; T(t)
t+1             input stage,         slot s1; setting pins in s1, capture; config_error set at the
                settings             edge ending it
t+2             inspect, line        slot s2: pre flag from the age register, dead from veto and
                                     hold-off; the record of clock t written (bypass register too);
                                     the record of t - POST read with its post flag; real_time and
                                     live_time count clock t at the edge ending it
t+2+POST        line, inspect        the record of t read (POST >= 1: from the RAM; POST = 0: the
                                     bypass register loaded at the edge ending t+2); post(t)
                                     worked out
t+3+POST        decide (s3)          the record of t and post(t): mask, flags, R
t+4+POST        pins                 **decision_valid**, decision_pileup, decision_vetoed,
                                     decision_stamp; trig_count and one category counter include it
=============== ==================== ===============================================================

**Decision latency = POST + 4 clocks**, fixed, for every trigger: decision_valid in cycle c exactly
when a trigger of the history was on the pins in cycle c - POST - 4 and its decision was not
dropped by a flush or reset in between (Flush, Reset). One decision per trigger; decisions leave
in trigger order (the line is read in clock order). With a trigger every clock ``decision_valid``
is high every clock.

Each stage is a few gates: a WINDOW_W-bit compare and increment (inspect), a pointer subtract and
a 16- or 1024-way read mux (line), a TIME_W-bit increment (decide), one COUNT_W-bit increment per
counter; all far inside 40 ns.

Inspect
=======

``opah_pileup_inspect`` works in the s2 clock of pins clock s (every clock after reset, the slot
is never empty) from its state at the start of the clock:

================ ========== ==============================================================
register         width      next value (edge ending the s2 clock of s)
================ ========== ==============================================================
age              WINDOW_W   0 if trig(s); else min(a' + 1, WINDOW_MAX), with a' = age, or
                            WINDOW_MAX in a restart slot (the history is empty before w0)
holdoff          HOLDOFF_W  HOLDOFF if veto(s); else holdoff - 1 if holdoff > 0; else 0
================ ========== ==============================================================

::

  pre(s)       = trig(s) and a' < PRE
  dead(s)      = veto(s) or holdoff > 0
  post flag    = age_next < POST         (for the record read in this clock, of clock s - POST)
  record(s)    = {trig(s), pre(s), dead(s), tclear(s)}

trig(s) is ``in_trig`` of clock s, 0 in a flush clock. Reset values: age = WINDOW_MAX (no
trigger), holdoff = 0. A restart does not touch holdoff.

Record line
===========

``opah_pileup_line``: ``opah_ram_1r1w`` of LINE_DEPTH x RECORD_W. The write pointer wp advances
by one every s2 clock (modulo LINE_DEPTH, 0 after reset); the record of the clock is written at
wp. With POST >= 1 the read address is (wp - POST) mod LINE_DEPTH: the record written POST
clocks earlier, never the address written in the same clock because POST <= WINDOW_MAX <
LINE_DEPTH. With POST = 0 the RAM is not read (rd_en low); the bypass register, loaded with the
written record at every write, is the read data. Which of the two is the read data is registered
with the read, so a capture that changes POST between a read and its data does not switch the
source under it. The line output (s3) is the record of clock s - POST in the clock after its read.
A record read before its address has been written since reset is masked (Decide, Restart), so
the design does not rely on the RAM's reset.

Decide
======

``opah_pileup_decide`` takes in s3 the line's record and the post flag registered with its read,
and keeps three registers: ``started`` (a restart has happened since reset), ``blank`` (records
still to mask after the last restart, WINDOW_W bits) and R (TIME_W bits). A record is **real**
when started = 1 and blank = 0; else it is masked (it belongs to the clocks before the restart or
to no clock at all).

::

  valid   = real and trig
  vetoed  = valid and dead
  pileup  = valid and not dead and (pre or post)

At the edge ending the s3 clock: ``decision_valid`` = valid; with valid, ``decision_pileup``,
``decision_vetoed`` and ``decision_stamp`` = R are loaded, else they hold. Then, restart first:

* a restart slot in s2 in this clock: started = 1, blank = POST (the new set), R = T(w0);
* else a masked record with started = 1: blank = blank - 1;
* else a real record: R = 0 if tclear, else R + 1.

The counters take valid, pileup and vetoed of the same clock.

Restart
=======

A **restart** is the s2 clock of the first registered pins after reset (clock r+1) or of a
flush's pins; its record is the **restart record**, of pins clock w0. The restart empties the
history: the age is taken as empty for w0's own inspection, and the decide unit masks the next
POST records it reads (the records of w0 - POST .. w0 - 1, the last of the old history), so the
first record after the mask is w0's own. After reset w0's own trigger (pins of r+1) is in the
history; after a flush it is dropped (so is it when flush is high in r+1).

Hence **a trigger of clock t gets its decision exactly when its whole post window t+1 .. t+POST
lies before the next flush clock f (t + POST <= f - 1) and no reset comes before its decision**;
the others are dropped: no decision, in no counter. A trigger before f is never a neighbour of a
trigger at or after f.

Flush
=====

``flush`` high in cycle f (POST_o, PRE_o the old set; POST_n the new one):

========== ======================================================================================
cycle      what
========== ======================================================================================
f          flush and the setting pins; the trigger of f is dropped; veto and time_clear act as
           usual
f+1        s1: the pins captured; working set loaded at the edge ending f+1 (config_error at f+2 if
           clamped). Inspection of f-1 with the old set; its read (record f-1-POST_o) the last of
           the old history
f+2        restart: the restart record f (trigger 0) inspected with the new set and an empty
           history; decide loads blank = POST_n, R = T(f); hold-off keeps running
f+3 ..     decide masks the POST_n records read in f+2 .. f+1+POST_n; the record of f is decided in
f+3+POST_n f+3+POST_n (no trigger) and the record of f+1 next
========== ======================================================================================

Decisions of triggers t <= f-1-POST_o leave as usual (the last at f+3); triggers f - POST_o .. f
are dropped. A flush held high restarts every clock and drops every trigger under it. The
counters, config_error and the time base are kept.

Flush with triggers pending (PRE 2, POST 4 before; the pins set to PRE 1, POST 0 at the flush;
HOLDOFF 0; T(t) = t; decisions of the old set at t + 8, of the new at t + 4):

===== ======= ===== ========================================================== =================
cycle in_trig flush inside the block                                           on the pins
===== ======= ===== ========================================================== =================
10    1             trigger 10
12                  record 10 inspected: pre 0
13    1             trigger 13
15    1             trigger 15; record 13 inspected: 10 lies 3 back, pre 0
16    1       1     trigger 16 dropped (flush clock); read of record 10 with
                    post = a(14) < 4: 1 (13 lies in 11 .. 14)
17    1             trigger 17; record 15 inspected: pre 1; read of record 11,
                    the last of the old history; decide: record 10, pileup
18    1             trigger 18; restart: record 16 (no trigger) inspected with decision 10:
                    the new set and an empty history; blank = 0, R = 16        pileup, stamp 10
19                  record 17 inspected: a' = WINDOW_MAX, pre 0; post 0
                    (POST 0); decide: record 16, no trigger, R = 17
20                  record 18 inspected: a' = 0 < 1, pre 1; decide: record 17
21                                                                             decision 17:
                                                                               accepted, stamp 17
22                                                                             decision 18:
                                                                               pileup, stamp 18
===== ======= ===== ========================================================== =================

Triggers 13 and 15 (13 + 4 > 15) and 16 (the flush's) are dropped: trig_count goes to 3, not 6.
Trigger 17 is accepted although the dropped 16 lay one clock before it.

Reset
=====

``rst_n`` is asynchronous, active low, and stays low for at least 5 ns each time it is asserted; the
reset synchronizer asserts its output at once and releases it two edges after ``rst_n`` is high;
every flop of the block takes that output as its asynchronous reset. Asserting ``rst_n`` mid-stream
clears everything at once: the history, the line's read side, the hold-off, the pending decisions
(dropped, counted nowhere), the counters and config_error; every output is 0 within the clock.

====== ====================================================================================
cycle  what (rst_n rises between edges r-1 and r and stays high)
====== ====================================================================================
<= r   every output 0; T = 0
r+1    flops out of reset after edge r+1; every output still 0; T(r+1) = 0; the pins of this
       cycle are the first registered, and the settings are captured from them
r+2    s1: the captured set loaded at the edge ending r+2
r+3    restart: record r+1 inspected with an empty history and no hold-off; config_error
       visible if that capture clamped; blank = POST, R = 0 at the edge ending r+3
r+4    real_time = 1 (clock r+1 counted); live_time = 1 unless veto was high in r+1
r+5+P  earliest decision (P = POST): the trigger of r+1, stamp 0
====== ====================================================================================

Counters and status
===================

Six ``opah_sat_counter`` of COUNT_W bits, stopping at all ones (never wrapping), and
``config_error``, an ``opah_sticky`` flag.

============== ================================================ =================================
counter        increments at the edge ending                    for pins clock t, visible from
============== ================================================ =================================
real_time      the s2 clock of every clock out of reset         t+3
live_time      the s2 clock of every such clock with dead = 0   t+3
trig_count     the s3 clock of a decision                       with decision_valid (t+POST+4)
accepted_count the same, accepted                               the same
pileup_count   the same, piled up                               the same
vetoed_count   the same, vetoed                                 the same
============== ================================================ =================================

**Which clocks count.** real_time counts pins clocks r+1, r+2, ...: every clock the block
registers, flush clocks included. live_time counts those of them that are not dead: a ``veto``
high on the pins in clock t stops live_time from counting clock t, visible in cycle t+3, and the
HOLDOFF clocks after the last veto clock are not counted either. live_time <= real_time always.

**counters_clear** travels with the slot of its cycle and clears all six counters at the edge
ending its s2 clock. For ``counters_clear`` on the pins in cycle c: the time counters then hold
the count of clock c alone (real_time reads 1 in cycle c+3; live_time 1 or 0); the trigger
counters hold only the decision on the pins in cycle c+3, if any (the count that lands on the
clearing edge wins and reads 1, as ``opah_sat_counter`` does). So no clock and no decision is
lost to a clear, and since the four trigger counters count and clear at the same edges::

  accepted_count + pileup_count + vetoed_count = trig_count

in every cycle while no counter is saturated (decisions pending in the line are in none of them).
A flush does not clear the counters.

**status_clear** travels with the slot s1 and clears ``config_error`` at the edge where that
slot's capture would set it: ``status_clear`` in cycle t clears what was set for pins up to t-1;
a clamp of the pins of cycle t wins.

Cycle tables
============

Pins clock t of each trigger, T(t) = t; decision cycle d = t + POST + 4; ``-`` no decision.

**POST = 0** (PRE 2, HOLDOFF 0), triggers at 10 and 11: the bypass serves the read.

===== ======= ===================================== ===== ======== =================
cycle in_trig s2 (inspect)                          s3    pins     decision
===== ======= ===================================== ===== ======== =================
10    1
11    1
12            record 10: a' = 15 (none), pre 0;
              bypass := record 10; post 0
13            record 11: a' = 0 < 2, pre 1          10
14                                                  11    valid    10: accepted
15                                                        valid    11: pileup
===== ======= ===================================== ===== ======== =================

(a' = WINDOW_MAX: 1023, or 15 at the reduced set.)

**A trigger every clock** (PRE 2, POST 3): every decision piled up, one every clock, d = t + 7;
a train of n triggers gives n decisions on n consecutive clocks (see the line's diagram). The
first is piled up by its post window only, the last by its pre window only.

**A pair one clock inside, on and outside a window** (triggers at 10 and 10 + g):

====== ==== ==== ===================== ===================== ===================================
case   PRE  POST g                     decision of 10        decision of 10 + g
====== ==== ==== ===================== ===================== ===================================
inside 3    3    2                     pileup (post)         pileup (pre)
on     3    3    3                     pileup (post)         pileup (pre)
out    3    3    4                     accepted              accepted
asym   1    3    2                     pileup (post)         accepted (10 is outside PRE 1)
asym   3    1    2                     accepted              pileup (pre)
on 1   1    1    1                     pileup                pileup
====== ==== ==== ===================== ===================== ===================================

Decisions at 17 and 17 + g (POST 3), at 15 and 15 + g (POST 1). The asymmetric rows show that
piled-up is a property of each trigger: one of a pair can be accepted.

**Veto ending with a hold-off** (PRE 1, POST 1, HOLDOFF 3; veto high in cycles 20, 21; dead
20 .. 24; d = t + 5):

======= ======= ==== ======= ========================================= ======== ===========
cycle t in_trig veto dead(t) rule                                      decision live_time
                                                                       at       counts t
======= ======= ==== ======= ========================================= ======== ===========
19      0       0    0                                                          yes, at 22
20      0       1    1       veto; holdoff := 3                                 no
21      1       1    1       veto: vetoed; holdoff := 3                26       no
22      0       0    1       holdoff 3                                          no
23      0       0    1       holdoff 2                                          no
24      1       0    1       holdoff 1, the last dead clock: vetoed    29       no
25      1       0    0       24 lies 1 back (vetoed, still a pulse):   30       yes, at 28
                             pileup
26      0       0    0                                                          yes
27      1       0    0       26 and 28 empty: accepted                 32       yes
======= ======= ==== ======= ========================================= ======== ===========

live_time stands still in cycles 23 .. 27 (pins clocks 20 .. 24) and counts again from 28.
A veto of one clock at s with HOLDOFF 0 makes s alone dead.

**Flush with triggers pending**: see Flush. **Reset**: see Reset.

Events
======

========================================= =========================================================
event                                     what the block does
========================================= =========================================================
trigger, alone in its windows, not dead   accepted: decision POST + 4 later, accepted_count + 1
trigger with a neighbour in a window      piled up, and so is the neighbour if this trigger lies
                                          in the neighbour's window
trigger on a dead clock                   vetoed (decision_pileup 0), vetoed_count + 1
trigger every clock                       a decision every clock, each POST + 4 later
veto high                                 dead from that clock to HOLDOFF after its last clock;
                                          live_time stops
setting out of range                      clamped at capture; config_error
flush                                     history restarts; triggers whose post window reaches
                                          the flush clock dropped; veto, hold-off, counters and
                                          time base kept
reset mid-stream                          everything cleared at once; pending decisions lost
counters_clear                            six counters cleared; a same-edge count wins (1)
status_clear                              config_error cleared; a same-edge set wins
time_clear                                the time base reads 0 in the next cycle; stamps of
                                          pending decisions stay exact
counter at all ones                       stays; never wraps
========================================= =========================================================

Choices this document makes
===========================

* L = 4: settings are used from s2, like the other blocks, so no bypass of the working set is
  needed; the decision registers are on the pins.
* A flush drops its own clock's trigger, as the other blocks drop their flush cycle's sample; a
  trigger whose post window reaches the flush is dropped, not decided on part of a window.
* The veto and its hold-off run through a flush and a capture (a physical signal); reset ends
  them. A running hold-off keeps its length across a capture.
* Trigger counters count at the decision, so they partition at every clock and across a clear;
  triggers dropped by a flush or reset are in no counter. live_time and real_time count the
  block's pins clocks, flush clocks included.
* A clear racing a count: the count wins (the counter reads 1), as ``opah_sat_counter`` and the
  shaper's status flags do.
* decision_pileup is 0 on a vetoed decision.
* The time base wraps modulo 2^TIME_W; the host clears it with ``time_clear``.

Verification plan
=================

Expected values come from the reference model (``tests/pileup/model``, Python integers, written
from this document without the RTL); never from the design. All benches run on Verilator with
assertions on, start from random initial state (``--x-initial unique``,
``+verilator+rand+reset+2``, fixed seed), and fail on any mismatch or on their cycle watchdog.

Targets, measured and printed by ``make test`` (``make test-pileup-top``), failing when missed:

===================== ========================================= ===============================
target                requirement                               measured by
===================== ========================================= ===============================
decision latency      exactly POST + 4 clocks for every trigger ``test-pileup-top``: every
                                                                decided trigger of every case,
                                                                from the pins cycle of in_trig
                                                                to decision_valid
one decision per      every trigger of the history decided      ``test-pileup-top``: decisions
trigger               once, in order, except those a flush or   = triggers - dropped, per case,
                      reset drops                               against the model's list
accepted fraction     printed, Poisson trains, beside the       ``test-pileup-top``, poisson
                      model's and (1 - p)^(PRE + POST)          cases
outputs exact         every output every cycle equal to the     ``test-pileup-top``
                      model
coverage              >= 90 % of the RTL's lines and branches,  ``make coverage``
                      the cover points below
control properties    complete proofs                           ``make formal``
synthesis             once: cells, worst slack at both corners  ``make synth-pileup``
                      recorded
===================== ========================================= ===============================

Benches (``tests/pileup``; ``make test-block-pileup`` runs them all):

======================== =======================================================================
target                   checks
======================== =======================================================================
test-pileup-model        the model's own checks: the rules read once clock by clock and once
                         from the whole trigger list (the second reading), this document's
                         examples and cycle tables, the accounting identity
test-pileup-inspect      ``opah_pileup_inspect``: age cap, pre at PRE - 1, PRE, PRE + 1 clocks,
                         post flag at POST - 1, POST, POST + 1, PRE or POST 0 and WINDOW_MAX,
                         hold-off restart and run-out, restart slot, reset
test-pileup-line         ``opah_pileup_line``: every POST, bypass, POST changed at a capture,
                         pointer wrap, never the written address read
test-pileup-top          every output every cycle against the model's golden vectors, at the
                         default and reduced parameter sets; the target measurements
======================== =======================================================================

Top-level cases (``tests/pileup/cases``, one file each, fixed seeds, both parameter sets; windows
taken as min(value, WINDOW_MAX) at the reduced set):

=================== ==============================================================================
case                what
=================== ==============================================================================
isolated            triggers far apart, several PRE/POST, none piled
pairs_pre           pairs at spacing PRE - 1, PRE, PRE + 1 (POST 0 and POST > spacing)
pairs_post          pairs at spacing POST - 1, POST, POST + 1 (PRE 0 and PRE > spacing)
trains              trains closer than both windows, and trains spaced between PRE and POST
every_clock         in_trig high for long runs (longer than POST), several POST incl. 0
windows_zero        PRE = POST = 0: nothing piled; PRE 0 with POST > 0 and the reverse
windows_max         PRE = POST = WINDOW_MAX, pairs at WINDOW_MAX and WINDOW_MAX + 1
veto_short          veto pulses of one clock, HOLDOFF 0 and 1, triggers on, before, after
veto_long           long veto, triggers during, at its end, during and at the end of the hold-off,
                    HOLDOFF_MAX; a veto retriggered inside its hold-off
saturation          reduced set only (COUNT_W 6; the default set runs it too but cannot reach
                    2^32): every counter to all ones and held there, then counters_clear
clear_race          counters_clear on clocks with a decision landing, with dead and live clocks,
                    held high; status_clear racing a clamped capture
flush_mid           flush with triggers pending at every distance around POST, during a hold-off,
                    held high, new settings at the flush (POST up and down, to and from 0)
reset_mid           reset with decisions pending, during a hold-off, repeated
reset_pulse         ``rst_n`` low for 10 ns inside one cycle, high at every rising edge, with
                    triggers pending at distances 1 to POST + 4, during a hold-off and with a
                    counters_clear in flight: every output 0 at once, release two edges later
time_clear          time_clear between triggers and their decisions, held high, on a trigger clock
settings_range      pins above the maxima (clamp, config_error), changed between captures
poisson_low         random Poisson trains (a trigger with probability p each clock, fixed seed),
poisson_mid         p about 0.2 / (PRE + POST), 1 / (PRE + POST), 3 / (PRE + POST), with a random
poisson_high        veto; accepted fraction printed
random              random settings, triggers, veto, flush, reset, clears and time_clear
dense_random        a long dense random stream for the line's toggle coverage: four captures
                    swinging POST between 5 and 101, then PRE 3, POST 5, HOLDOFF 0 and
                    24 x LINE_DEPTH clocks (at least 2,000) with in_trig, veto and time_clear
                    each high with probability 0.5 a clock, the setting pins random every clock
                    (never captured)
=================== ==============================================================================

The list of cases is ``PILEUP_VECTOR_CASES`` in ``tests/pileup/model/bench.mk``.

**Vector files.** ``make pileup-vectors`` runs ``tests/pileup/model/gen_vectors.py`` and writes,
per case, into ``$(BUILD)/pileup/vectors/`` (default set) and ``$(BUILD)/pileup/vectors_reduced/``:

* ``<case>.vec``: one line per clock, hexadecimal fields separated by one space, each as many
  digits as its port needs (ceil(width / 4)): the inputs ``rst_n in_trig veto flush status_clear
  counters_clear time_clear pre_window post_window veto_holdoff``, then the outputs
  ``decision_valid decision_pileup decision_vetoed decision_stamp real_time live_time trig_count
  accepted_count pileup_count vetoed_count config_error`` (the port table's order, clk left
  out). Inputs are driven just after the rising edge that starts the cycle; outputs are expected
  just before the next rising edge. ``#`` lines are comments: the generator and case with its
  seed, the parameters, the ``SUMMARY`` line and the field names.
* ``<case>.sum``: the ``SUMMARY <case> key=value ...`` line alone. Keys: ``cycles``,
  ``triggers`` (in_trig high in a registered clock, flush clocks included), ``decided``,
  ``accepted``, ``pileup``, ``vetoed``, ``dropped_flush``, ``dropped_reset``, ``live_clocks``,
  ``real_clocks``, ``accepted_fraction`` (accepted / decided, 4 decimals, or ``none``) and, for
  the poisson cases, ``p`` and ``accepted_fraction_theory``.
* ``<case>.trig``: one line per trigger in a registered clock, decimal: ``<pins cycle> <POST>
  <fate>``, fate ``D`` decided, ``F`` dropped by a flush, ``R`` dropped by a reset; the bench pairs
  the decisions on the pins with the ``D`` lines in order, measures each latency and checks it is
  POST + 4, and checks every in_trig on the pins in a registered clock has its line.

Checkers (``tests/pileup/checkers``, bound by ``bind``): the line's (never read the address
written in the same clock; rd_en low with POST 0); the inspect unit's (age <= WINDOW_MAX,
holdoff <= HOLDOFF_MAX, dead exactly as the hold-off rule); the
decide unit's (blank <= WINDOW_MAX; no decision while masked); the top's (the proof properties
below as concurrent SVA; outputs quiet in reset; the flags and stamp change only with
decision_valid; counters never wrap).

Cover points (each a cover property in a bound checker; ``make coverage`` requires every one):

========================= ==========================================================================
name                      hit when
========================= ==========================================================================
accepted                  an accepted decision
pileup_pre_only           a piled-up decision with pre and not post
pileup_post_only          a piled-up decision with post and not pre
pileup_both               a piled-up decision with pre and post
vetoed_veto               a vetoed trigger with veto high in its clock
vetoed_holdoff            a vetoed trigger on a hold-off clock only
vetoed_last_holdoff       a vetoed trigger on the last dead clock of a hold-off (holdoff = 1)
vetoed_with_pileup        a vetoed trigger whose pre or post flag is set
neighbour_vetoed          a piled-up decision whose only neighbour is vetoed
decision_every_clock      decision_valid high POST + 2 clocks running with POST >= 1
pre_on_edge               pre set with age + 1 = PRE (spacing exactly PRE)
pre_just_outside          a trigger at spacing PRE + 1 from its predecessor, pre 0
post_on_edge              post set with the next trigger exactly POST later
post_just_outside         a trigger whose next trigger is POST + 1 later, post 0
post_zero_decision        a decision with POST = 0 (bypass)
post_max_decision         a decision with POST = WINDOW_MAX
pre_zero                  a trigger 1 clock after another with PRE = 0, pre 0
pre_max                   pre set at spacing WINDOW_MAX
holdoff_zero_veto         a one-clock veto with HOLDOFF = 0
holdoff_max               a hold-off loaded with HOLDOFF_MAX
veto_in_holdoff           veto high again while holdoff > 0
flush_pending             a restart while the line holds an undecided trigger
flush_holdoff             a flush while holdoff > 0
flush_held                flush high two clocks running
flush_post_change         a restart that changes POST
reset_pending             rst_n low while the line holds an undecided trigger
time_clear_pending        time_clear high between a trigger and its decision
counters_clear_decision   counters_clear in s2 in a clock with a decision counted
counters_clear_dead       counters_clear in s2 in a dead clock
status_clear_race         status_clear in s1 with a clamping capture
clamp_pre                 a capture that clamps PRE
clamp_post                a capture that clamps POST
clamp_holdoff             a capture that clamps HOLDOFF
sat_real_time             real_time at all ones with a count (likewise the five below)
sat_live_time
sat_trig_count
sat_accepted
sat_pileup
sat_vetoed
========================= ==========================================================================

Proofs (``formal/pileup``, SymbiYosys, complete (mode prove), at the reduced set or smaller
windows where stated, each property also concurrent SVA in the top checker;
``make formal-run-pileup/<proof>`` runs one):

* **one decision per trigger, in order, at the fixed latency**: decision_valid in cycle c exactly
  when, with P the POST in force at pins clock t = c - P - 4, in_trig was high in t, flush was low
  in every pins clock t .. t + P, and the block was out of reset (registering its pins) from t
  to c;
* **piled up exactly when a neighbour lies in its windows**: with the harness's own history of
  in_trig and restarts, decision_pileup (with decision_valid, not vetoed) equals "a trigger of the
  history within PRE before or POST after", and decision_vetoed equals dead by the hold-off rule;
* **partition**: accepted_count + pileup_count + vetoed_count = trig_count in every cycle while no
  counter is at all ones;
* **counters never wrap**: each counter's next value is its value, its value + 1, 0 or 1 after a
  clear, and all ones stays all ones until a clear;
* **stamp**: decision_stamp equals T of the trigger's pins clock (TIME_W reduced in the harness
  where it says so).

Not run by this plan: gate-level simulation; the layout. Mutants and ``make pnr-pileup`` follow
with the release.

Naming
======

Signals are named source_destination_meaning with a stage suffix: ``_s0`` on the pins, ``_s1``
after the input stage, ``_s2`` in the second slot, where the inspection works and the line is
written and read, ``_s3`` for the line's output and the decide unit's inputs (the record of clock
t is in s3 in cycle t + 3 + POST); ``_q`` for state registers.
