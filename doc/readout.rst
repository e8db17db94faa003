==============================================
opah-readout: zero-suppressing readout buffer
==============================================

This is the contract for the block. RTL, reference model and tests follow it; where they
disagree with it, they are wrong.

.. contents::
   :local:
   :depth: 1

Overview
========

A readout buffer for one detector channel. One signed sample per clock may enter, with a
trigger that belongs to the sample in the same cycle. The block keeps a window of samples around
each trigger (PRE samples before it, the trigger's sample, POST after it) and discards the rest;
the host reads whole events over a back-pressured 32-bit stream: a header, a 48-bit stamp, then
the samples two a word. The sample input is never refused and never stalls: an ADC cannot be
stopped. When the host reads too slowly, new events are **dropped whole** and counted; the
stream never carries part of an event.

Every valid sample is written into a ring of BUF_SAMPLES samples, so the ring always holds the
pre-trigger history. A closed event is a descriptor (start, length, stamp, trigger count, flags)
in a small FIFO; the sequencer turns descriptors into stream words, reading the ring. The write
pointer never enters an event that has not been read out.

::

             s1                                  ring: opah_ram_1r1w, BUF_SAMPLES/2 words
  in_data  +--------+  slot s1  +-----------+   wr  +------------------+  rd   +-------------+
  in_valid>| input  |---------->| writer    |------>| 2 samples a word |------>| sequencer   |
  in_trig  | stage  |           | W, history|       +------------------+       | header,     |
  flush   >|        |           | combining |---- bypass (combining reg) ----->| stamp,      |
  status_ >|        |           | free space|<----------- oldest unread start --| samples,    |
  clear    +--------+           +-----------+                                  | output queue|
              ^  | stamp             | written, free, history                  +-------------+
  time_  +---------+          +-------------+ push +------------+ head, pop     |  ^  out_data
  clear >|timebase |          | window      |----->| descriptor |-------------->|  |  out_valid
         +---------+          | tracker     |      | FIFO       |               |  |  out_last
  window_pre  +----------+    | accept/drop |      +------------+               v  +- out_ready
  window_post>| settings |--->| open/extend |           start of head, count
              | capture  |    | close       |
              +----------+    +-------------+
  status (sticky flags, saturating counters): overflow, config_error, trig_orphan,
  events_stored, events_dropped              rst_n ---> reset synchronizer ---> every flop

Units:

======================= ============================= =============================================
unit                    module                        job
======================= ============================= =============================================
top                     ``opah_readout``              ports, parameters, the two struct types,
                                                      wiring only
package                 ``opah_readout_pkg``          derived constants, header field positions,
                                                      marker, default descriptor and slot structs
reset sync              ``opah_reset_sync``           asynchronous assert, two-flop release
time base               ``opah_timebase``             TIME_W clock counter, synchronous clear
input stage             ``opah_readout_input_stage``  registers in_*, flush, status_clear and the
                                                      stamp into slot s1; flags an orphan trigger
settings                ``opah_readout_settings``     registers window_pre/post, captures and
                                                      clamps them, config_error
writer                  ``opah_readout_writer``       write pointer, history, write combining, RAM
                                                      write port, free space, ring-full gap
window tracker          ``opah_readout_window``       accept or drop, open, extend, close, trigger
                                                      count, truncated, short, descriptor push
descriptor FIFO         ``opah_readout_desc_fifo``    DESC_DEPTH descriptors: count, full, empty,
                                                      head, push, pop, flush clear
sequencer               ``opah_readout_sequencer``    stream words, RAM reads with alignment and
                                                      bypass, output queue, release
RAM wrapper             ``opah_ram_1r1w``             picks the flop array or the macro tiles
flop RAM                ``opah_ram_flop_array``       flops, asynchronous reset of every flop
macro RAM               ``opah_ram_sky130_tiles``     tiles of ``sram_1rw1r_32_256_8_sky130``,
                                                      address decode, read-data select
saturating counter      ``opah_sat_counter``          clear and increment, the increment wins
sticky flags            ``opah_sticky``               set/clear flag bank, the set wins
======================= ============================= =============================================

Parameters
==========

=========== ======= ======= ==================================================================
parameter   default reduced meaning and constraint
=========== ======= ======= ==================================================================
DATA_W      16      8       sample width, 2 .. 16
BUF_SAMPLES 2048    64      ring size in samples; a power of two, >= 2 x MAX_EVENT
PRE_MAX     255     7       largest PRE, >= 0
POST_MAX    767     15      largest POST, >= 0
MAX_EVENT   1024    32      largest event in samples, <= 2047 and >= PRE_MAX + 1 + POST_MAX
DESC_DEPTH  16      4       descriptor FIFO entries; a power of two, >= 2
COUNT_W     32      4       width of events_stored and events_dropped, 1 .. 32
TIME_W      48      48      time base and stamp width, 33 .. 64
=========== ======= ======= ==================================================================

Because PRE_MAX + 1 + POST_MAX <= MAX_EVENT, a lone trigger's window is never cut by the
MAX_EVENT limit; only retriggers can reach it. BUF_SAMPLES >= 2 x MAX_EVENT lets one full-size
event be read while the next fills (how close the next trigger may come is in Readout rate). The reduced set is the one lint, elab, the reduced benches
and (where they state so) the proofs use.

Derived constants (``opah_readout_pkg`` and the top):

=============== ================================ ======= ======= ===============================
constant        definition                       default reduced why
=============== ================================ ======= ======= ===============================
SETTING_W       clog2(MAX_EVENT) + 1             11      6       window_pre/post pin width, so
                                                                 out-of-range values can be
                                                                 driven
ADDR_W          clog2(BUF_SAMPLES)               11      6       ring sample address
RAM_DEPTH       BUF_SAMPLES / 2                  1024    32      ring words
RAM_WIDTH       2 x DATA_W                       32      16      two samples a word
LEN_W           11                               11      11      event length field
TRIG_COUNT_W    8                                8       8       trigger count field
HEADER_WORDS    3                                3       3       header and two stamp words
MARKER          4'hA                                             header marker
=============== ================================ ======= ======= ===============================

At the defaults the ring is 1024 x 32 = 32,768 bits: four macro tiles of 256 x 32. The reduced
ring is 32 x 16 = 512 bits: flops. ``opah_ram_1r1w`` uses flops at 4,096 bits or fewer.

Ports
=====

Cycle c is the clock period that rising edge c starts: what is registered at edge c is seen in
cycle c. All inputs but ``rst_n`` are synchronous to the rising edge of ``clk``; an integrator with an
asynchronous host synchronizes outside the block. All outputs are flop outputs.

============== === ========= =====================================================================
port           dir width     meaning
============== === ========= =====================================================================
clk            in  1         the only clock, 25 MHz
rst_n          in  1         asynchronous active-low reset, through ``opah_reset_sync``
in_data        in  DATA_W    signed sample
in_valid       in  1         in_data is a sample this cycle; never refused
in_trig        in  1         trigger belonging to the sample of this cycle
flush          in  1         flush this clock (a level flushes every clock it is high)
status_clear   in  1         clear the three sticky flags and both counters; a same-clock event
                             wins
time_clear     in  1         the time base reads 0 in the next cycle
window_pre     in  SETTING_W PRE, unsigned; captured (see Settings), clamped to PRE_MAX
window_post    in  SETTING_W POST, unsigned; captured, clamped to POST_MAX
out_data       out 32        stream word
out_valid      out 1         out_data is a word; never depends combinationally on out_ready
out_ready      in  1         the word on out_data is taken at the edge when out_valid is also high
out_last       out 1         out_data is the last word of its event
overflow       out 1         sticky: an event was dropped
config_error   out 1         sticky: a captured setting was out of range and clamped
trig_orphan    out 1         sticky: in_trig was high in a cycle with in_valid low
events_stored  out COUNT_W   saturating count of events closed into the descriptor FIFO
events_dropped out COUNT_W   saturating count of dropped triggers (events not stored)
============== === ========= =====================================================================

``out_data`` and ``out_last`` come from the head register of the output queue. While
``out_valid`` is low they keep the last word taken (0 after reset); the model and the top bench
compare them in every cycle all the same.

Stream format
=============

An event of L samples (1 <= L <= MAX_EVENT) is 3 + ceil(L/2) words; ``out_last`` is high on the
last one only.

======= ========================================================================================
word    contents
======= ========================================================================================
0       header (below)
1       ``{zero, stamp[TIME_W-1:32]}``, the stamp's high part, zero-extended
2       ``stamp[31:0]``
3 + k   samples 2k in [15:0] and 2k+1 in [31:16], each sign-extended from DATA_W to 16 bits;
        k = 0 .. ceil(L/2) - 1. When L is odd the last word's [31:16] is zero.
======= ========================================================================================

Header:

======= ============== =========================================================================
bits    field          meaning
======= ============== =========================================================================
31:28   marker         4'hA
27      truncated      the window was cut: by MAX_EVENT, or early because the ring was full
26      short          the pre-trigger history was shorter than PRE (after reset, flush or a
                       ring-full gap): the event starts at the first sample of that history
25:18   trigger count  the accepted trigger and every retrigger (a trigger on a sample written
                       while the event is open), saturating at 255
17:11   zero
10:0    L              length in samples, 1 .. MAX_EVENT
======= ============== =========================================================================

Samples are in the order they were written; sample 0 is the window's first. Example, L = 5:
header, stamp high, stamp low, {s1, s0}, {s3, s2}, {0, s4}: six words.

Events leave in the order they closed, which is trigger order. A trigger that was dropped is not
counted in any header, even when its sample lies in a later event's window.

Time base and stamp
===================

``opah_timebase`` counts clocks in TIME_W bits, modulo 2^TIME_W (130 days at 25 MHz for 48
bits)::

  T(r+1) = 0                      the first cycle out of reset (see Reset)
  T(t+1) = 0          if time_clear is high in cycle t
  T(t+1) = T(t) + 1   otherwise

``time_clear`` acts on the time base directly, not through the input stage, so many channels
cleared by one pulse agree. The input stage registers T(t) into slot s1 with the sample of cycle
t. An event's **stamp is T(t) of the cycle t in which its first trigger's sample was on the input
pins**: the block's own pipeline is taken out. Retriggers do not change the stamp.

Settings and capture
====================

The settings unit registers ``window_pre`` and ``window_post`` every clock into s1, with the
sample. It **captures** them into the working set, clamped, at two moments:

* after reset: the pins of cycle r+1, the first cycle whose inputs the block registers;
* on a flush: the pins of the cycle in which ``flush`` is high.

A captured set judges the trigger of the capture cycle's own sample (only possible after reset;
a flush discards its cycle's sample) and of every later sample, until the next capture. Between
captures the pins have no effect. In the clock the captured values are in s1 the settings unit
hands them straight to the window tracker while loading its working registers, so the first
sample after reset is already judged with them.

Clamping: PRE = min(window_pre, PRE_MAX), POST = min(window_post, POST_MAX). A capture that
clamps either value sets ``config_error`` at the edge that ends the clock in which the values are
in s1: for pins of cycle t, ``config_error`` is high from cycle t+2.

Indices, history and windows
============================

The model numbers written samples n = 0, 1, 2, ... from reset; sample n lives at ring address
n mod BUF_SAMPLES and in RAM word (n mod BUF_SAMPLES) / 2, in the low half when n is even. The
**write pointer** W is the index of the next sample to write (ADDR_W + 1 bits in the RTL, the
extra bit telling full from empty). A flush never moves W.

**History** is the number of consecutive samples written since the last reset, flush or lost
sample (saturating at PRE_MAX or above: only min(PRE, history) matters).

The write side takes every decision in the cycle the sample is in slot s1, one cycle after it
was on the pins, from the register state at the start of that cycle; the result lands at the
next edge. A sample in s1 that is valid and not flushed is **written** at W (and W advances)
unless the ring is full (free space 0, below), in which case it is **lost**: not written, W
holds, history restarts at 0, and a trigger on it is dropped.

Window rules, for a trigger on a written sample n. *Room* means: the descriptor FIFO is not full
and the free space (below) is at least POST + 1.

======================== ========================================================================
situation                what happens
======================== ========================================================================
no event open, room      **accepted**: the event opens with S = n - min(PRE, history),
                         E = n + POST, trigger count 1, short = (history < PRE), truncated 0,
                         stamp T of sample n
no event open, no room   **dropped**: events_dropped + 1, overflow set, no window opens; a later
                         trigger is judged on its own
an event is open         **retrigger**: trigger count + 1 (saturating at 255); E becomes
                         n + POST, cut to S + MAX_EVENT - 1 with truncated set when longer
sample lost (ring full)  dropped, as above
flush clock              discarded with its sample: neither stored nor dropped
in_valid low             ignored; trig_orphan set (in a flush clock too)
======================== ========================================================================

Both parts of room are taken from the state at the start of the clock: a pop
or a release in the same clock does not help.

**Close.** The open event closes in the clock its sample E is written: by a retrigger on sample
E too, the retrigger counts first and the close uses the new E. It closes earlier, in the clock
a write takes the free space from 1 to 0 (the ring full), with E = that sample and truncated set;
a sample that is E anyway closes normally, not truncated. At the close the descriptor is pushed
into the FIFO (at that clock's edge) and events_stored + 1. With POST = 0 an accepted event
opens and closes in the same clock. The event's length is L = E - S + 1.

A trigger within PRE samples after an event closed opens a new event whose pre part overlaps
the previous one: both are read out whole, the shared samples twice.

Retrigger
---------

PRE = 2, POST = 3, in_valid high, history >= 2, ring and FIFO empty, out_ready high. Samples are
named by their index n; triggers on samples 10 and 12::

  cycle       0    1    2    3    4    5    6    7    8    9   10   11   12   13   14   15   16
  in_valid    1    1    1    1    1    1    1    1    1    1    1    1    1    1    1    1    1
  in_data     10   11   12   13   14   15   16   17   18   19   20   21   22   23   24   25   26
  in_trig     1    .    1    .    .    .    .    .    .    .    .    .    .    .    .    .    .
  s1          .    10   11   12   13   14   15   16   17   18   19   20   21   22   23   24   25
  open        .    .    o    o    o    o    o    .    .    .    .    .    .    .    .    .    .
  E           .    .    13   13   15   15   15   .    .    .    .    .    .    .    .    .    .
  FIFO count  0    0    0    0    0    0    0    1    0    0    0    0    0    0    0    0    0
  issue       .    .    .    .    .    .    .    H    T1   T0   D0   D1   D2   D3   .    .    .
  out_valid   0    0    0    0    0    0    0    0    0    1    1    1    1    1    1    1    0
  out_data    .    .    .    .    .    .    .    .    .    H    T1   T0   D0   D1   D2   D3   D3
  out_last    0    0    0    0    0    0    0    0    0    0    0    0    0    0    0    1    1

The trigger on 10 is judged in cycle 1 and opens the event at edge 2 with S = 8, E = 13. The
trigger on 12 is judged in cycle 3: count 2, E = 15. Sample 15 is written in cycle 6, the event
closes and its descriptor is pushed at edge 7; the header issues in cycle 7 and is on the pins in
cycle 9. H = 4'hA, truncated 0, short 0, count 2, L = 8; T1/T0 carry T(0); D0 = {9, 8},
D1 = {11, 10}, D2 = {13, 12}, D3 = {15, 14}.

Ring, write combining and free space
====================================

The ring is one ``opah_ram_1r1w`` of RAM_DEPTH words of RAM_WIDTH bits. **Write combining**: an
even sample waits in the combining register; when the odd sample of the same word is written,
the word {odd, even} is written to the RAM (one RAM write per two samples, no write mask). A lost
sample or an empty slot changes neither the register nor the RAM. After a flush the register may
hold an even sample whose partner is the next sample written: the word is completed as usual.

**Unread event**: an event from the clock after it opens until its stream's last word is taken
(the handshake edge); the **release** takes effect from the next clock: for a last word taken in
cycle c, the write side's decisions from cycle c+1 on no longer count the event. The **oldest
unread event** is the oldest event whose header has issued and whose last word is not yet taken
(at most two such events exist, see Sequencer), else the FIFO head, else the open event. With
a its start:

::

  used  = W - a            1 .. BUF_SAMPLES while an event is unread; 0 when none is
  free  = BUF_SAMPLES - used

Because an event is unread only from the clock after it opens, and it opens on a sample that is
written, W > a whenever an event is unread, so used can be computed from ring addresses without
a wrap bit: used = ((W - 1 - a) mod BUF_SAMPLES) + 1.

**The write pointer never enters an unread event.** Starts never decrease: S = max(n - PRE,
first sample of the history), n grows, the history's first sample only moves forward, and PRE
changes only at a flush, where the history restarts.
So every unread event lies in [a, W). A sample is written only when free >= 1, that is
W - a <= BUF_SAMPLES - 1: address W mod BUF_SAMPLES is not among the at most BUF_SAMPLES - 1
addresses of [a, W). The RAM word written with the odd sample W also holds W - 1, itself written
in its turn; W - BUF_SAMPLES and W - 1 - BUF_SAMPLES are below a. The only way a drops back is an
event opening when none was unread; its pre part is at most PRE_MAX samples behind W, all written
since the history restarted, so none has been overwritten. Hence used <= BUF_SAMPLES always, and
no unread sample is ever overwritten.

**Drops are whole.** An accepted event needs POST + 1 more samples after its pre part, which is
already in [a, W); free >= POST + 1 guarantees them (with no event unread, PRE + 1 + POST <=
MAX_EVENT <= BUF_SAMPLES / 2 fits always). A retrigger may need more: if the ring fills first,
the event closes early, truncated, never overwritten.

**Ring-full gap.** With free = 0 every valid sample is lost until a release frees space. The
history restarts at the first lost sample, so an event after the gap never spans it: its pre part
begins after the gap and it is flagged short (when PRE > 0). The ring can be full only when the
oldest unread event is in the FIFO or on the stream (the open event alone is at most MAX_EVENT
<= BUF_SAMPLES / 2), so reading always frees space again: no hang.

Descriptor FIFO
===============

DESC_DEPTH descriptors; a register array inside ``opah_readout_desc_fifo`` or an
``opah_ram_1r1w`` behind a fall-through register, as long as the timing is this: an entry pushed
at edge e is the head from cycle e, and the header of that event can issue in cycle e. The head
is defined only while the FIFO is not empty.

=============== ================ ===========================================================
field           width            meaning
=============== ================ ===========================================================
start           ADDR_W           ring address of sample S
length          LEN_W            L
stamp           TIME_W           stamp of the first trigger
trig_count      TRIG_COUNT_W     saturating trigger count
truncated       1                header bit 27
short_history   1                header bit 26
=============== ================ ===========================================================

Push: at a close. Pop: at a header issue. Clear: at a flush. **Never overflows**: an event is
accepted only when the count is below DESC_DEPTH, and until it closes no other push can happen
(one event is open at a time), so at its push the count is at most what it was at the accept.
**Never underflows**: the sequencer pops only a non-empty FIFO. A push and a pop at one edge keep
the count. The FIFO's ``full`` is part of the accept rule, so with a full FIFO triggers are
dropped (a full FIFO with space in the ring is the case of many short events read slowly).

Sequencer and output queue
==========================

The stream comes from a **two-entry output queue** of registers; the head register drives
``out_data`` and ``out_last``, and ``out_valid`` is high when the queue is not empty. The
sequencer **issues** at most one word per clock; a word issued in cycle c is formed from the RAM
data (or the descriptor) in c+1 and enters the queue at edge c+2.

Per cycle c, with occ(c) the queue occupancy at the start of c, iss(c) 1 when a word issues in
c, and take(c) = out_valid(c) and out_ready(c):

::

  issue allowed in c   <=>  occ(c) + iss(c-1) - take(c) <= 1
  occ(c+1)             =    occ(c) - take(c) + iss(c-1)

so the queue never holds more than two words, and with out_ready high the stream sustains one
word per clock. ``out_valid`` depends on registers only; ``out_ready`` reaches the issue decision,
never a pin. At each edge the head is dropped when taken, the second entry moves to the head, and
the arriving word goes to the first free place. A word on the pins holds until it is taken.

**What issues.** The sequencer is *busy* from the cycle it issues an event's header through the
cycle it issues that event's last word, and *idle* otherwise (so idle again in the cycle after
the last word issued). In an allowed cycle:

* busy: the event's next word issues;
* idle: if the FIFO is not empty (at the start of c) and no flush acts in c (``flush`` is in s1),
  the head's header issues and the FIFO pops at the edge; otherwise nothing.

So back-to-back events leave without a gap: the next header may issue in the cycle after the last
word of the previous event issued, while that word is still on its way. An event's 3 + ceil(L/2)
words issue in consecutive allowed cycles. Since words in flight (queued or issued, not taken)
number at most three and an event has at least four, at most two events are on the stream at a
time; the sequencer keeps both starts, the older being the oldest unread event. A last word taken
in cycle c releases its event from cycle c+1.

Issue and queue with out_ready low at first (one event, L = 3, S even: H, T1, T0, D0, D1; the
descriptor is the FIFO head from cycle 0)::

  cycle       0    1    2    3    4    5    6    7    8    9    10
  out_ready   0    0    0    0    1    0    1    1    1    1    1
  issue       H    T1   .    .    T0   .    D0   D1   .    .    .
  occ         0    0    1    2    2    1    2    1    1    1    0
  out_valid   0    0    1    1    1    1    1    1    1    1    0
  out_data    .    .    H    H    H    T1   T1   T0   D0   D1   D1
  out_last    0    0    0    0    0    0    0    0    0    1    1

D1 is taken in cycle 9; the event is released from cycle 10.

**Reading the ring.** Sample word k holds samples S + 2k and S + 2k + 1. With S even it is one
RAM word, read in the cycle the word issues. With S odd it is the upper half of one RAM word and
the lower half of the next: the first RAM word (the one holding S) is read ahead while the header
and stamp issue, and each sample word's issue reads the next RAM word, keeping the previous one's
upper half. Halves beyond E are replaced by zero. The sequencer reads only RAM words that hold a
sample of the event: with S odd and L odd the last sample word needs only the kept upper half and
issues no read. It never reads an address the writer writes in the same clock:

**Bypass.** The event's last sample E may still be in the combining register: E even and
W = E + 1 at the start of the cycle in which the word holding E is wanted (the RAM may be writing
that very word in that clock, if sample E + 1 is being written). Then the sequencer does not
enable the RAM read and takes the word from the combining register (only its lower half, sample
E, is used). In every other case the word is in the RAM, written at an edge at or before the start
of the cycle, and the read is safe. The test is made on the word holding E only, not on every
read whose word address equals the writer's: with the ring full (W = a + BUF_SAMPLES) and an odd
start, the read-ahead word of the oldest event has the writer's word address but lies in the RAM,
and must be read from it. No other read can meet the written address: the written word holds
W - 1 and W, and any other word at that address holds samples below a.

Latency
-------

From a trigger's sample on the pins in cycle t to the header on the pins, with the queue empty,
the sequencer idle and in_valid high from t on (so sample E = n + POST is on the pins in cycle
t + POST):

====== ======================================================
cycle  what
====== ======================================================
t      trigger's sample n on the pins
t+1    n in s1: accepted, the event opens at edge t+2
t+POST sample E on the pins
+1     E in s1: written, the event closes, pushed at the edge
+2     FIFO head: the header issues
+3     header formed
+4     **header on the pins** (out_valid high)
====== ======================================================

**Latency = POST + 4 clocks** (4 with POST = 0; with gaps in in_valid, 4 clocks after sample E
was on the pins; with retriggers, 4 clocks after the last window's E). It does not depend on
out_ready: the header waits on the pins. The sample words follow one a clock with out_ready high.

Readout rate
------------

With out_ready high one word a clock: **two samples a clock on the sample words**. An event of L
samples takes 3 + ceil(L/2) clocks, back to back with the next, so the long-run rate is
L / (3 + ceil(L/2)) samples a clock: 1.99 at L = 1024, 1.0 at L = 6 or 7, 0.25 at L = 1. Events of
6 samples or more drain at least as fast as one sample a clock fills; with shorter windows and a
trigger on nearly every sample the FIFO fills and triggers are dropped, counted. A sample word
carries two samples but the last word of an odd-length event, which carries one: the two samples
a clock hold on the full sample words.

Out_ready high does not rule out drops: an event stays unread until its last word is taken, so
while a full-size event A (MAX_EVENT samples) is still being read, a trigger more than
BUF_SAMPLES - MAX_EVENT - POST - 1 samples after A closed finds too little free space (counted
from A's start) and is dropped. At the defaults with POST = 767 that is 256 samples; A takes
about 515 clocks to read.

Flush
=====

``flush`` high in cycle t acts in cycle t+1, when it is in s1 with the sample of cycle t:

====== ==========================================================================================
cycle  what
====== ==========================================================================================
t      flush, sample b and its trigger on the pins (settings pins captured from this cycle)
t+1    b discarded, its trigger too; W holds; the open event discarded; every descriptor in the
       FIFO discarded; history restarts; no header issues; the settings are captured (clamp sets
       config_error at edge t+2). The events whose headers have issued go on
t+2    FIFO empty, no event open, history 0; the sample of cycle t+1 is the first of the new
       history (a trigger on it opens an event that starts at it, short when PRE > 0)
====== ==========================================================================================

The events already on the stream finish whole and stay protected until their last word is taken;
the stream never carries part of an event, and the output queue is untouched. The discarded
open event is counted neither as stored nor as dropped; the discarded descriptors were counted by
``events_stored`` when they closed and stay counted (a counter never goes down).
Sticky flags and counters are kept. A flush held high flushes every clock.

Reset
=====

``rst_n`` is asynchronous, active low, and stays low for at least 5 ns each time it is asserted; the
reset synchronizer asserts its output at once and releases it two edges after ``rst_n`` is high;
every flop of the block takes that output as its asynchronous reset. Asserting ``rst_n`` mid-stream
clears everything at once, ``out_valid`` included: the only way an event can end part-read. The RAM
contents are not reset (the flop implementation clears its flops, the macro does not); nothing reads
a word before it has been written since reset.

====== ====================================================================================
cycle  what (rst_n rises between edges r-1 and r and stays high)
====== ====================================================================================
<= r   every output 0; T = 0
r+1    flops out of reset after edge r+1; every output still 0; T(r+1) = 0; the pins of this
       cycle are the first registered, and the settings are captured from them
r+2    the sample of cycle r+1 in s1: W = 0, history 0, judged with the captured settings
r+3    config_error visible if that capture clamped
r+5    earliest header on the pins (trigger on the sample of cycle r+1, POST = 0)
====== ====================================================================================

Status and counters
===================

``overflow``, ``config_error`` and ``trig_orphan`` are ``opah_sticky`` flags; ``events_stored`` and
``events_dropped`` are ``opah_sat_counter`` counters that stop at all ones. ``status_clear`` is
registered into s1 with the sample of its cycle and clears at the same edge as that sample's
events land: **status_clear on the pins in cycle t clears what inputs up to cycle t-1 caused;
what the inputs of cycle t cause (a drop, a close, an orphan, a clamped capture) is kept** (a
flag stays set, a counter reads 1). A flush in the same cycle does not change this:
the clear acts as usual.

===================== ==================================== =====================================
output                set / incremented at the edge ending  for pins of cycle t, visible from
===================== ==================================== =====================================
trig_orphan           the s1 cycle of the orphan trigger    t+2
overflow              the s1 cycle of the dropped trigger   t+2
events_dropped        the same                              t+2
events_stored         the s1 cycle of the closing sample    t+2 (t: the pins cycle of the sample
                                                            that closed the event)
config_error          the s1 cycle of the captured values   t+2
===================== ==================================== =====================================

Events
======

========================================= =========================================================
event                                     what the block does
========================================= =========================================================
in_valid low                              nothing written; W, history and the open window hold
in_trig with in_valid low                 ignored; trig_orphan set
trigger, FIFO full                        dropped: events_dropped + 1, overflow
trigger, free space < POST + 1            dropped, the same
trigger on a sample lost to a full ring   dropped, the same
trigger while an event is open            retrigger: count + 1, E = n + POST, cut at
                                          S + MAX_EVENT - 1 with truncated
trigger with history < PRE                event starts at the history's first sample; short
ring full while an event is open          the event closes at that write, truncated
ring full                                 samples lost, history restarts; no stall, no hang
window_pre or window_post out of range    clamped at capture; config_error
out_ready low, any length                 words hold on the pins; the ring and FIFO fill; new
                                          events dropped whole and counted; full recovery after
flush                                     see Flush: the stream never carries part of an event
reset mid-stream                          everything cleared at once, out_valid included
status_clear                              flags and counters cleared; a same-cycle event wins
time_clear                                the time base reads 0 in the next cycle
========================================= =========================================================

Choices this document makes
===========================

Places where a user might expect otherwise, decided here:

* ``out_data`` and ``out_last`` hold the last word taken while ``out_valid`` is low.
* A flush does not take back ``events_stored`` for descriptors it discards.
* ``status_clear`` is aligned with the sample of its cycle, not with the edge after the pin.
* An orphan trigger in a flush cycle is still flagged.
* The first sample after reset is judged with the settings captured from its own cycle.
* An event whose natural last sample fills the ring is not truncated.
* The bypass test is on the word holding the event's last sample, not on word addresses.
* The time base wraps modulo 2^TIME_W; the host clears it with ``time_clear``.

RAM wrapper
===========

``opah_ram_1r1w #(DEPTH, WIDTH)``: ports clk, rst_n, wr_en, wr_addr, wr_data, rd_en, rd_addr,
rd_data; ADDR_W = max(1, clog2(DEPTH)). A write with wr_en in cycle c is in the array from cycle
c+1. A read with rd_en in cycle c gives rd_data in cycle c+1, which holds until the cycle after
the next read; rd_data is zero from reset until the first read. The read address must never
equal the write address in a clock with both enables (the checker asserts it): the write still
happens, the read data is undefined (the macro gives undefined data then). wr_en and rd_en are
low while rst_n is low (the macro does not see the reset). DEPTH need not be a power of two: a
write at or above DEPTH changes nothing, a read there gives zero. DEPTH < 1 or WIDTH < 1 stops
elaboration.

At DEPTH x WIDTH <= 4,096 bits the wrapper is ``opah_ram_flop_array``, which resets every flop.
Above, ``opah_ram_sky130_tiles``: ceil(WIDTH / 32) columns x ceil(DEPTH / 256) rows of
``sram_1rw1r_32_256_8_sky130``, port 0 of every tile writing with the whole mask, port 1 reading;
the upper bits of a partial column are written as zero and never read. The tile row comes from
the upper address bits; the row of a read is registered one-hot with it and selects the tiles'
read data in the next clock, where a hold register keeps the word until the next read, as in the
flop array (the macro promises its data in the clock after the read only). Simulation uses the
project's own model of the macro (``tests/common``); the flow takes the kit's LEF, Liberty and GDS.

Verification plan
=================

Expected values come from the reference model (``tests/readout/model``, Python integers, written
from this document without the RTL); never from the design. All benches run on Verilator with
assertions on, start from random initial state (``--x-initial unique``,
``+verilator+rand+reset+2``, fixed seed), and fail on any mismatch or on their cycle watchdog.

Targets, measured and printed by ``make test`` (``make test-readout-top``), failing when missed:

===================== ========================================= ===============================
target                requirement                               measured by
===================== ========================================= ===============================
input never refused   every valid sample accounted for: written ``test-readout-top``: written +
                      (in an event or as history), lost to a    lost + flushed + in reset = valid,
                      full ring, flushed, or on the pins during per case, against the model
                      reset and its release
readout rate          >= 2 samples a clock on the sample words, ``test-readout-top``
                      out_ready high (full sample words: an
                      odd-length event's last word has one)
latency               trigger sample to header, buffer empty,   ``test-readout-top``, every
                      out_ready high: the design's POST + 4     isolated trigger
                      clocks, printed
stream exact          every output every cycle equal to the     ``test-readout-top``
                      model: events whole, in trigger order,
                      drops counted exactly, no hang under any
                      out_ready pattern
coverage              >= 90 % of the RTL's lines and branches   ``make coverage``
control properties    complete proofs                           ``make formal``
synthesis             once with the macros: cells, macros,      ``make synth``
                      worst slack at both corners recorded
===================== ========================================= ===============================

Benches (``tests/readout``; ``make test-block-readout`` runs them all):

======================== =======================================================================
target                   checks
======================== =======================================================================
test-readout-model       the model's own checks: stream format, window rules, this document's
                         cycle tables, the accounting identities
test-readout-ram         ``opah_ram_flop_array``, ``opah_ram_sky130_tiles`` and
                         ``opah_ram_1r1w`` at 1024 x 32 (four tiles), 32 x 16 and 16 x 80 (flops
                         in the wrapper; one and three macro columns): one fixed-seed random
                         read/write sequence against a reference array, every read and every
                         held read compared; back-to-back reads and writes, every tile, reads of
                         a word in the clock after its write, reset mid-run; then one run with a
                         planted same-address read, which the RAM checker must stop
test-readout-window      accept and each drop reason, retrigger, MAX_EVENT cut, ring-full close,
                         short after reset, flush and gap, count saturation, POST = 0
test-readout-fifo        push, pop, push and pop together, full, empty, flush clear,
                         fall-through timing
test-readout-sequencer   issue rule under random, toggling and long-low out_ready; odd and even
                         start and length; bypass; back-to-back events; flush while streaming;
                         release timing
test-readout-top         every output every cycle against the model's golden vectors, at the
                         default and reduced parameter sets
======================== =======================================================================

Top-level cases (``tests/readout/cases``, fixed seeds): isolated triggers; overlapping windows and
retriggers up to MAX_EVENT; triggers closer than PRE after a previous event (shared samples); a
trigger in the first samples after reset; out_ready random, toggling every clock, and held low
longer than the buffer lasts (events dropped whole, counted exactly, then full recovery); a full
descriptor FIFO; flush while an event is read and while one is open; reset mid-stream;
reset_pulse: ``rst_n`` low for 10 ns inside one cycle, high at every rising edge, with a word
waiting on the stream, an event part-read and one open (every output 0 at once, release two edges
after ``rst_n`` rose, every checker silent);
out-of-range settings; orphan triggers; status_clear racing each event; random cases; one long
random stream without reset (2^16 clocks at the default set: several hundred events of random
PRE, POST and length, two stalls that fill the FIFO and the ring, counters well past 2^5, every
FIFO entry written many times), for flop-bit toggle coverage.

Checkers (``tests/readout/checkers``, bound by ``bind``): the RAM wrapper's (never read the
address written in the same clock; read-data timing); the FIFO's (no push when full, no pop when
empty, count); the sequencer's (out_valid and out_data hold until taken, queue at most two, every
event exactly 3 + ceil(L/2) words with out_last on the last); the writer's (W never enters an
unread event: used <= BUF_SAMPLES, no write with free 0); the top's (outputs quiet in reset).

Cover points: accept; drop for FIFO full, for space, on a lost sample; retrigger; MAX_EVENT cut;
ring-full close; short after reset, after flush, after a gap; trigger count saturated (default
set only: the reduced MAX_EVENT is below 256); POST = 0; odd and even start with odd and even
length; bypass read; header in the cycle after a last-word issue; queue full; release with a
second event on the stream; flush with an event streaming, open, and queued in the FIFO;
status_clear racing each flag and counter; each counter saturated; both settings clamped.

Proofs (``formal/readout``, SymbiYosys, complete, at reduced BUF_SAMPLES and DESC_DEPTH, each
stating its parameters; each property also concurrent SVA in a checker): the write pointer never
enters an unread event; the descriptor FIFO never overflows or underflows; out_valid and out_data
hold until accepted; every event read has exactly the words its header announces.

Not run by this plan: the kit's own Verilog model of the macro (the project's model stands in);
gate-level simulation with macros; timing of the macros at the standard cells' corners (their
Liberty is at 25 C only); the layout. Mutants follow with the release.

Naming
======

Signals are named source_destination_meaning with a stage suffix: ``_s0`` on the pins, ``_s1``
after the input stage; ``_q`` for state registers.
