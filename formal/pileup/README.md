# Formal proofs: pile-up rejector

SymbiYosys proofs of the block's control properties, written from doc/pileup.rst (Rules, Pipeline
and latency, Restart, Flush, Reset, Counters and status, Verification plan). `make formal` runs
them with the other blocks' proofs; `make formal-run-pileup/<proof>` runs one (log in
`$(BUILD)/formal/pileup/<proof>.log`). Every proof must end PASS: a failed, undecided (UNKNOWN),
timed-out or errored proof fails `make formal`.

Every proof is complete: k-induction (smtbmc, `mode prove`) at the depth given, or abc pdr
(`mode prove`, no depth), never a bounded check alone. The cover task (`mode cover`) passes only
when every cover statement of the harness is reached; it shows that the cases the proofs speak of
occur. The design is read with `read_slang` from `rtl/opah_pileup.f` plus the harness; the record
line is the flop array of `opah_ram_1r1w` at every size used here.

One harness, `pileup_harness.sv`, instantiates the whole block, `opah_pileup`, and leaves every
input pin free in every cycle, `rst_n` included (reset mid-run is allowed; the setting pins change
whenever they like, as the specification allows). Its first proof step is forced into reset; the
design's flops start unconstrained, so the base case shows that reset clears them; asynchronous
resets are modelled by `async2sync`. It asserts one expression per assertion (immediate
assertions; no `|->` or `##`).

The harness keeps its own **line of the pins clocks**, entry i being the pins clock 1 + i before
the current one (WINDOW_MAX + 4 entries), all from the pins and the specification's rules: whether
the block registered the clock (rst_n high in it and the two before, the specification's r+1 the
first), restart (that first clock, or a flush clock), flush, the kept trigger (`in_trig` and not
`flush`), veto, `time_clear`, `counters_clear`, the set in force (the clamped pins of the last
restart clock), pre (a kept trigger 1 .. PRE clocks back with no restart after it, the restart
clock's own trigger after reset included), dead (veto now, or the last veto clock v lies at most
H(v) clocks back, H(v) the hold-off in force at v; a reset ends it, a flush does not) and T (the
specification's time base: 0 in reset and the first clock out of it, 0 after a `time_clear` clock,
else one more). A reset empties the line. The properties read only the pins and this line:

- **decision**: `decision_valid` in cycle c exactly when entry i = POST + 3 (POST of that entry's
  clock) holds a kept trigger, no flush lies in its post window (entries 3 .. i - 1, pins clocks
  t + 1 .. t + POST) and the block runs in cycle c; a reset in between has emptied the line
  (`a_decision_latency`). Then `decision_vetoed` is its dead flag (`a_decision_vetoed`),
  `decision_pileup` is not dead and (pre or a kept trigger in entries 3 .. i - 1, the post
  window) (`a_decision_pileup`), `decision_stamp` is its T (`a_decision_stamp`). The flags and the
  stamp hold while `decision_valid` is low (`a_decision_hold`); every output is 0 in reset and in
  the first clock out of it (`a_outputs_reset`). Since the entry is fixed by the trigger's clock,
  this is one decision per trigger, at POST + 4, in trigger order.
- **counters**: while no counter is at all ones, accepted + piled up + vetoed = `trig_count`
  (`a_partition`, in integers two bits wider). Each of the six counters (`g_counter[k]`, k in the
  order real, live, trig, accepted, pileup, vetoed): 0 in reset (`a_count_reset`); in a cycle
  whose counts carry a `counters_clear` of pins clock c - 3, 0, or 1 when its own count lands on
  the same edge (`a_count_cleared`); at all ones it stays all ones until a clear
  (`a_count_saturated`, never wraps); otherwise one more exactly when its event lands, else
  unchanged (`a_count_step`). The events: real_time the registered pins clock c - 3, live_time
  the same clock when not dead, the trigger counters the decision on the pins in cycle c (and
  its category). So the no-wrap rule of the specification (next value = value, value + 1, 0 or
  1 after a clear; all ones stays until a clear) is shown together with exactly which clocks and
  decisions count.

The time base itself (it counts by one and clears only on `time_clear` or reset) is proven for the
shared unit by formal/cfd/timebase.sby (`cfd/timebase.w48`, `cfd/timebase.w4`) and is not proven
again here; inside this block the lemma `l_time_base` (below) shows the block's time base equals
the specification's, at TIME_W 48, and `a_decision_stamp` checks the stamps against the harness's
own time base.

## Parameter sets

| name | WINDOW_MAX | HOLDOFF_MAX | COUNT_W | TIME_W |
|---|---|---|---|---|
| reduced (the Makefile's pileup_REDUCED) | 15 | 15 | 6 | 48 |
| odd | 5 | 3 | 4 | 48 |
| small | 3 | 3 | 3 | 4 |
| cover | 15 | 15 | 3 | 48 |

odd has a line of 6 records, no power of two, so the write pointer's and the read address's wrap
modulo LINE_DEPTH are proven too (at 16 and 4 they are plain binary wrap). small keeps every rule
of the specification (windows 0 .. 3, hold-offs 0 .. 3, the line of 4
records with the bypass for POST 0, 3-bit counters that saturate within a few clocks); at it abc
pdr proves the pins properties without any lemma. cover uses COUNT_W 3 so that a counter reaches
all ones within the cover depth.

## Proofs in `make formal`

Times are wall-clock seconds of the last run, `make formal BLOCKS=pileup FORMAL_JOBS=2` (the seven
proofs two at a time, each through `make formal-run-pileup/<proof>`) on 8 cores at a load of
about 4 to 6; the seven took 55 s together. At a load of about 12, with yices for the reduced tasks,
decision.reduced took 150 s and counters.reduced 111 s; with bitwuzla, at the same load, 29 s and
31 s.

| proof | parameters | properties | depth, engine | time | result | planted faults that fail it |
|---|---|---|---|---|---|---|
| decision.reduced | reduced; lemmas read the block's registers by name | decision (above) and the lemmas | 14, smtbmc bitwuzla | 26 | PASS | M1 to M8, M13, M14 (M2 to M8, M13, M14 on a lemma) |
| decision.odd | odd; the same lemmas | as decision.reduced | 14, smtbmc bitwuzla | 12 | PASS | as decision.reduced, and M15 |
| decision.small_pdr | small, no lemmas, pins only | decision | abc pdr | 20 | PASS | M1 to M8, M13, M14 |
| decision.cover | cover, no lemmas | reached: an accepted decision; piled up by pre only, by post only, by both; a vetoed decision with a neighbour; a decision in a flush clock; a stamp above the time base (a time_clear between trigger and decision); a counter saturated counting; a clear with a count on the same edge; a clock counted in real_time and not in live_time | cover 30, smtbmc yices | 6 | PASS | |
| counters.reduced | reduced; the same lemmas | counters (above) and the lemmas | 14, smtbmc bitwuzla | 23 | PASS | M9, M11, M12 on a property; M2 to M8, M13, M14 on a lemma; M10 UNKNOWN |
| counters.odd | odd; the same lemmas | as counters.reduced | 14, smtbmc bitwuzla | 12 | PASS | as counters.reduced |
| counters.small_pdr | small, no lemmas, pins only | counters | abc pdr | 2 | PASS | M7, M9 to M12 |

Depth 14 lets the base case reach decisions with POST up to 6 after reset, so the planted faults
end in FAIL rather than UNKNOWN; at depth 4 the same proofs pass in about the same time (yices),
with every fault UNKNOWN. The reduced tasks mostly fail on a lemma (the fault breaks what a
register should hold before it reaches a pin); the small_pdr tasks, without lemmas, fail on the
pins properties. A saturation fault (M10) needs 2^COUNT_W clocks to show, beyond the base case
at the reduced set: counters.reduced ends UNKNOWN on it (a failure of `make formal` all the same)
and counters.small_pdr FAILs.

## Slow proofs (`make formal-slow`)

None. Tried and left out: decision and counters at the reduced set by abc pdr without lemmas
(no result in 600 s each, run two at a time), and decision by abc pdr at WINDOW_MAX 7,
HOLDOFF_MAX 3, COUNT_W 3, TIME_W 4 (no result in 600 s); the small set by abc pdr proves the same
pins properties, the reduced and odd sets are proven by k-induction with lemmas.

## Lemmas and the names they read

The lemmas (`LEMMAS`, on in the reduced tasks, off for abc pdr) are further assertions, proven with
the properties and never assumed, that rule out unreachable states in the induction step. On the
harness's own line: entries of unregistered clocks are 0 and older than any registered one;
restart is flush or the first registered clock; the set in force changes only at a restart and
stays in range; T steps by one, to 0 after a `time_clear` clock, 0 in the first registered clock.
On the block (each while `rst_n` has been high three clocks): `l_time_base` (the time base is the
specification's), `l_first`, `l_slot_s1`, `l_slot_s2` (the two slots hold the pins of the clocks
1 and 2 before: registered, restart, kept trigger, veto, time_clear, counters_clear), `l_stamp_s1`,
`l_stamp_s2` (T of the last restart up to those clocks), `l_pins_s1` (the setting pins of the
clock before), `l_settings` (the working set is the set in force two clocks before),
`l_age` (the age of the latest trigger of the history up to three clocks before, capped at
WINDOW_MAX), `l_holdoff` (the hold-off count left after that clock), `l_write_addr` (the write
pointer is inside the line), `g_word[w].l_word` (word w holds the record written m writes before
the write pointer, that of the pins clock m + 2 before, 0 for a clock before the last reset),
`l_record_s3` (the line's output is the record of the clock POST before the one three back),
`l_post_s3` (its post flag), `l_started`, `l_blank` (the restart mask: POST of the last restart
less the clocks since) and `l_stamp_count` (R is T of the record in s3, or T of the restart record
while masked).

Names read (a renamed signal makes a proof fail at elaboration, never pass): `time_input_stamp_s0`,
`input_all_slot_s1`, `input_all_slot_s2` (fields live, restart, trig, veto, tclear,
counters_clear, stamp), `settings_inspect_pre`, `settings_all_post`, `settings_inspect_holdoff`,
`line_decide_record_s3`, `u_input_stage.input_first_q`, `u_settings.settings_pre_pins_s1`,
`u_settings.settings_post_pins_s1`, `u_settings.settings_holdoff_pins_s1`,
`u_inspect.inspect_age_q`, `u_inspect.inspect_holdoff_q`, `u_line.line_write_addr_q`,
`u_line.u_ram.g_flops.u_flop_array.g_word[w].g_stored.ram_word_q`, `u_decide.decide_post_s3`,
`u_decide.decide_started_q`, `u_decide.decide_blank_q`, `u_decide.decide_stamp_q`.

## Limits of these proofs

- The whole block is proven at the reduced set (WINDOW_MAX 15, HOLDOFF_MAX 15, COUNT_W 6,
  TIME_W 48) and the odd set (5, 3, 4, 48) by k-induction with the lemmas above, and at the small
  set (3, 3, 3, 4) by abc pdr from the pins alone. The default set (1023, 1023, 32, 48) is not proven; its line is the same
  flop array and the same logic at other widths, and the top bench runs it.
- `config_error`, the clamp and `status_clear` are proven only to be 0 in reset (the settings
  checker and the top bench cover them); the clamped value is proven through its use (the set in
  force is the clamped capture, or decisions and flags would differ).
- Saturation is reached by the base case only at the small set (COUNT_W 3); at COUNT_W 6 the
  saturation rules are proven by induction but no planted fault of them can show within depth 14.

## Concurrent SVA twins

Each proof's property is also concurrent SVA in tests/pileup/checkers/opah_pileup_checker.sv,
bound into every opah_pileup by tests/pileup/checkers/opah_pileup_binds.sv and run by
`make test-pileup-top`. The checker reads the pins only and keeps the same reference written once
more (its line of pending decisions is filed by the clock each is due in, rather than by pins clock
as in the harness, so the two references are not one text):

| proof | SVA twin | differences |
|---|---|---|
| decision | a_decision_latency, a_decision_vetoed, a_decision_pileup, a_decision_stamp, a_decision_hold, a_outputs_quiet_in_reset | Same rules. The checks start after two clock edges with rst_n low (random initial state); a run that never gives them fails at the end. |
| counters | a_partition, g_counter[k].a_count_rule (one expression per counter: 0 in reset, 0 or 1 after a clear, all ones held, else + its count) | Same rules, the four cases of the proof folded into one expected value. |

Run against planted faults (reduced set, cases random, veto_long, saturation, flush_mid,
time_clear, clear_race and every_clock of the top bench, `+checkers_only`): the top checker's
assertions fire on every fault of the table below (M13 on the settings_range, windows_max and
random cases, which clamp POST):

| fault | top checker's assertions that fired |
|---|---|
| M1, M2, M3 | a_decision_pileup |
| M4, M5 | a_decision_latency, a_decision_pileup, a_decision_stamp |
| M6, M14 | a_decision_stamp |
| M7 | a_decision_pileup, a_decision_vetoed, g_counter |
| M8, M13 | a_decision_latency, a_decision_pileup, a_decision_stamp, a_decision_vetoed |
| M9, M10 | a_partition, g_counter |
| M11, M12 | g_counter |

## Planted faults

Each fault is one line changed in a copy of rtl/ under the build folder (never in rtl/; the
copies are not kept); the proof tasks were run with SymbiYosys from a folder holding that copy as
`rtl/` and these files as `formal/pileup/`. FAIL: a counterexample; UNKNOWN: the induction step
fails and the base case is too short to reach the fault (a failure of `make formal`, never a pass);
PASS: not caught. The assertions named are those reported failing.

| id | fault (one line) | file | reduced and odd (decision, counters) | small_pdr (decision, counters) | failing assertions |
|---|---|---|---|---|---|
| M1 | pile-up ignores the post flag (`(pre)` for `(pre \| post)`) | opah_pileup_decide.sv | FAIL, PASS | FAIL, PASS | a_decision_pileup |
| M2 | pre one clock too wide (`<=` for `<` against PRE) | opah_pileup_inspect.sv | FAIL, FAIL | FAIL, PASS | l_word, l_record_s3; pdr: a_decision_pileup |
| M3 | post flag one clock too wide (`<=` for `<` against POST) | opah_pileup_inspect.sv | FAIL, FAIL | FAIL, PASS | l_post_s3; pdr: a_decision_pileup |
| M4 | the bypass never used (`line_use_bypass_q <= 1'b0`) | opah_pileup_line.sv | FAIL, FAIL | FAIL, PASS | l_record_s3; pdr: a_decision_latency |
| M5 | a restart masks nothing (`decide_blank_q <= '0`) | opah_pileup_decide.sv | FAIL, FAIL | FAIL, PASS | l_blank; pdr: a_decision_latency, a_decision_stamp |
| M6 | the stamp count ignores time_clear | opah_pileup_decide.sv | FAIL, FAIL | FAIL, PASS | l_stamp_count; pdr: a_decision_stamp |
| M7 | dead ignores the hold-off (`veto` alone) | opah_pileup_inspect.sv | FAIL, FAIL | FAIL, FAIL | l_word; a_count_cleared of live_time; pdr: a_decision_vetoed, a_count_cleared |
| M8 | a flush keeps its clock's trigger (`& ~flush` dropped) | opah_pileup_input_stage.sv | FAIL, FAIL | FAIL, PASS | l_slot_s1; pdr: a_decision_latency |
| M9 | accepted also counts piled-up decisions (`~pileup &` dropped) | opah_pileup_counters.sv | PASS, FAIL | PASS, FAIL | a_partition, a_count_step of accepted_count |
| M10 | counters wrap (`count_value + COUNT_ONE` without the all-ones test) | opah_sat_counter.sv | PASS, UNKNOWN | PASS, FAIL | a_count_saturated |
| M11 | live_time counts every registered clock (`input_counters_live_s2`) | opah_pileup_counters.sv | PASS, FAIL | PASS, FAIL | a_count_cleared of live_time |
| M12 | a count in the clearing clock is lost (`count_next = '0`) | opah_sat_counter.sv | PASS, FAIL | PASS, FAIL | a_count_cleared |
| M13 | POST clamps to WINDOW_MAX - 1 | opah_pileup_settings.sv | FAIL, FAIL | FAIL, PASS | l_settings; pdr: a_decision_latency |
| M14 | a restart keeps R (`decide_stamp_q <= decide_stamp_q`) | opah_pileup_decide.sv | FAIL, FAIL | FAIL, PASS | l_stamp_count; pdr: a_decision_stamp |

Not caught, and why: the decision tasks pass the four counter faults (M9 to M12) and the counters
tasks the decision faults that leave the counts whole (M1 to M6, M8, M13, M14 at the small set:
every decision is still counted once, in one category); each fault fails the task whose property
it breaks. M10 needs 2^COUNT_W clocks to reach all ones (64 at the reduced set, 16 at odd), beyond
depth 14: UNKNOWN at the reduced and odd sets, FAIL at the small set. The reduced and odd tasks
gave the same result on every fault.

One more fault, M15, the read address's wrap (`+ DEPTH_LOW` dropped in opah_pileup_line.sv), is
equivalent at every power-of-two line (reduced, small): decision.odd FAILs on it (l_record_s3), and
so does the line bench's set with WINDOW_MAX 5 (`make test-pileup-line`, the line checker's
a_read_address).
