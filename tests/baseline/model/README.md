# Baseline restorer reference model

Written from doc/baseline.rst; expected values for the baseline benches come from here, never
from the RTL.

| file | what |
|---|---|
| `opah_baseline_model.py` | `Block`, the cycle model of `opah_baseline`, built from one class or function per unit of the specification; `Params` with `DEFAULT` and `REDUCED` |
| `check_model.py` | the independent reading at sample level (every sample's withdraw, hold, shut-limit count and admission decision in pins-cycle terms, the window as a plain list, its mean as an exact `Fraction`, the restored value by rounding that fraction half up), checks of the cycle model against it, the derived constants, the extreme windows, the specification's cycle tables, the shut limit, random sessions |
| `gen_vectors.py` | plays every case of `tests/baseline/cases/` through the model at one parameter set, checks it against `check_model.py`, writes `<case>.vec`, `<case>.sum`, the drift cases' `<case>.ref`, the shut cases' bound, and prints the SUMMARY lines (`summary.txt`) |
| `bench.mk` | `test-baseline-model`, `baseline-vectors`, `BASELINE_VECTOR_CASES` |

`make test-baseline-model` runs `check_model.py`, writes the vectors of every case at both parameter
sets (each case is checked against the sample-level reading while it is written) and fails unless
every case has its `.vec` and `.sum` in both folders, out_valid follows in_valid by exactly G + 3
clocks in every output of every case (`latency=3..3`), the drift cases (`drift_ramp`, `drift_sine`)
have their `.ref` and a measured `max_baseline_dev`, and the shut cases (`shut_step`, `shut_drift`,
`shut_triggers`) a `recover_from` cycle and `recover_band` (`none` in every other case); it prints
those deviations and bounds. `make baseline-vectors` writes the vectors only:
`$(BUILD)/baseline/vectors/` (default parameters) and `$(BUILD)/baseline/vectors_reduced/` (the
Makefile's `baseline_REDUCED`, which must equal the model's `REDUCED`: gen_vectors.py refuses
another set).

`check_model.py` checks: the derived constants against the specification's table at both sets and
that every setting pin holds max + 1; the extreme windows (2^A samples of -2^(D-1) give S at S_W's
lower end, b, x 2^A - b and the restore sum within their widths at every N, q within D + 1 bits,
also through the window unit over 3 x 2^A full-scale admissions); the restore formula against the
exact rational x - S / 2^N rounded half up (exhaustive over x and S at every N at the reduced set,
random and at the exact halves at the default) and the self-gating test against abs(x - S / 2^N) >
T; the window unit against a plain list of its admitted samples at every N with admissions every
clock, every other clock, at random with restarts, full scale of both signs, and restarts with a new
N over an old ring (the ring's words carry tags, so a stale word or a read of the word being written
raises); the ring table at N = 2 (write at odd, read at even admissions, the leaving sample and its
source, admissions back to back and with gaps); the trigger table (G = 2, H = 2), the self-gating
table (G = 1, H = 1, N = 1, T = 10), the N = 0 and 2^N-th admission tables, the flush table (G' = 0
and 2), the reset table (capture of r+1, clamp visible in r+3, first output in r+4+G, a flush at
r+1, a reset mid-stream, a reset pulse between two edges with the window full and a hold running),
the status rule (clear two cycles before the set edge, in it, after it; a clamp with a clear in its
own clock); and 40 random sessions (resets, flushes, gaps, triggers, out-of-range settings) against
the reading. The widths, rounding, window and 8 of the random sessions
also run at the smallest legal set, DATA_W 4, AVG_LOG2_MAX 1 (N = 0 and 1 only, x' from the history
registers). The N = 0 and 2^N-th admission tables are played with T = 2^D - 1, as their captions
state.

The shut limit (the counter counts the self-gating samples without a trigger outside a trigger's
hold; only an admission, a flush, a reset or the restart clears it; a trigger and its hold pause
it), at the reduced and default sets and at the lowest legal limits, PRE_GUARD_MAX + 1 (SHUT_LIMIT 4
with PRE_GUARD_MAX 3 and HOLD_MAX 15, below the hold; 8 with PRE_GUARD_MAX 7; 2 with PRE_GUARD_MAX
1): SHUT_LIMIT's legal range (PRE_GUARD_MAX + 1 to 2^20 whatever HOLD_MAX, refused one either side;
the gate alone 2 to 2^20) and SHUT_W; the counter table row by row on the gate unit at eight sets
and limits (the gate alone at 2 and 3 among them): flush and reset, an admission, self-gating
samples held and not, the SHUT_LIMIT-th restarting and clearing the hold, a trigger with and without
a sample (exceeding or not) holding the count, self-gating and held samples in a trigger's hold,
held samples within T and empty slots holding it, a restart after a trigger before every counted
sample, the trigger-hold counter; the Bound table in 14 runs (steps of T + 1 and 4 T, both signs, N
from 0 to A, G and H from 0 to their maximum; five with a trigger on the step's first sample, p the
first sample after its hold): samples p .. p + SHUT_LIMIT - 1 self-gating, the restart at the last,
the line's samples then unrestored and nothing dropped, the next 2^N admitted unrestored, from p +
SHUT_LIMIT + 2^N restored within T against the mean of the samples after the restart. The Bound with
triggers (the restart and the fill worked out from the pins alone: counted samples neither a
trigger's nor in t + 1 .. t + H, the fill the first 2^N samples after the restart outside every span
t - G .. t + H; a step dithered by one LSB, pulses confined to their triggers' holds): trigger
trains every P clocks after a step, P = H + 1 (no restart: every sample a trigger's or in its hold),
H + 2, G + H + 1 (a restart and nothing to fill), G + H + 2, one between and SHUT_LIMIT + H, with
and without a pulse on each trigger, from the step's first sample and from later, 120 runs at the
reduced set, the lowest limits, the default widths with SHUT_LIMIT 64, and the default set at P =
101, 1,000 and 4,196 (the rest would take hundreds of thousands of clocks there); and 34 runs at
irregular triggers (from one clock apart, retriggers inside a hold, to SHUT_LIMIT + H + 1), with the
counter 0, 1 and up to SHUT_LIMIT - 1 at p (the restart sooner): before the restart's line every
output restored against the old b and nothing admitted, from it unrestored with exactly the fill
admitted, after the fill every output restored, those outside the spans within T (and admitted,
without pulses), at least one of them. Through the block at the reduced set and the lowest limits,
against the reading and with the restart's pins cycle worked out by hand: SHUT_LIMIT - 1 self-gating
samples with up to H held ones within T between them not restarting and SHUT_LIMIT restarting (the
count at each), a trigger with and without a sample holding the count (the count after it, the
restart SHUT_LIMIT - k counted samples after its hold), an admission clearing it, gaps (one of 3
SHUT_LIMIT clocks) holding it, a trigger's hold of HOLD_MAX not counted, a train of retriggered
holds never restarting, a train with one sample between its holds restarting, a flush (the model's
counter cleared at it) and a reset in a count; a single exceeding sample counting one with H = 1 and
HOLD_MAX (never restarting when a sample is taken after each hold, the SHUT_LIMIT-th restarting when
they come H + 1 apart); at SHUT_LIMIT = PRE_GUARD_MAX + 1 the decision slot of the restart clock at
G 0, 1 and PRE_GUARD_MAX and H 0, 2 and HOLD_MAX (the admitted slot itself when the counted samples
are the G + 1 slots after it, withdrawn by the first; otherwise later, with held samples, a trigger
and its hold or gaps between); after every restart, in every run, the next valid slot admitted
unless it has a trigger; and 24 random sessions at the lowest limits (DATA_W 4, AVG_LOG2_MAX 1,
SHUT_LIMIT 2 among them), which must restart and show each counter case of the cp_shut_* cover
points (a restart, an admission clearing, a trigger, an empty slot and a held sample within T
holding a nonzero count, a self-gating sample in a trigger's hold not counted), each checked as it
comes. The model raises (AssertionError) where the specification says a thing never happens: the
hold counter below the trigger-hold counter, the shut counter above SHUT_LIMIT - 1, an admitted slot
in a trigger's hold, an admitted s2 slot in a restart clock.

## Model interface

- `Params(data_w, avg_log2_max, pre_guard_max, hold_max, shut_limit=4096)` with the derived
  constants of `opah_baseline_pkg` (`s_w`, `diff_w`, `n_w`, `g_w`, `h_w`, `shut_w`, `avg_pin_w`,
  `guard_pin_w`, `hold_pin_w`, `ring_samples`, `ram_depth`, `ram_width`, `latency_extra`),
  `derived()` by the package's names, `generics()` (`SHUT_LIMIT` last); `DEFAULT` and `REDUCED`
  (`shut_limit=32`); a set outside the Parameters table (SHUT_LIMIT from PRE_GUARD_MAX + 1 to
  `SHUT_LIMIT_MAX`, 2^20) raises ValueError; `pin_widths(params)` and `output_widths(params)` give
  every port's width.
- Units: `capture(params, avg_log2, gate_threshold, gate_hold, pre_guard) -> (Working, clamped)`;
  `exceeds(params, x, b, T)` (abs(x 2^A - b) > T 2^A, DIFF_W checked); `Gate(params,
  shut_limit=None)` (a limit of its own, 2 .. 2^20, runs the gate alone; `step` gives withdraw,
  admit, self-gate, held and the shut limit's restart; `hold`, `trig_hold` and `shut`, the three
  counters; `in_trig_hold` and `counted` of the last slot); `Guard` (PRE_GUARD_MAX entries, the
  tap at G, the decision slot s2); `Window` (`step(admit, x, N, restart, epoch)`: the ring in
  RAM_DEPTH words of two with tags, the combining register, the RAM read data, read and odd
  registers, the history registers, S, b, the fill count; `trace` the write, read and leaving
  sample of the last clock); `restore(params, x, full, b) -> (out_data, out_sat)`.
- `Block(params).step(pins) -> outputs`: `pins` a dict of input port names (missing ones 0,
  `rst_n` 1; `in_data` signed or as two's complement), the result a dict of the output port names
  as they are in that cycle (flop outputs after the edge that starts it; reset values while
  `rst_n` is low). A line may also carry `rst_n_pulse` 1 (`RESET_PULSE`, not a pin; only with
  `rst_n` 0): rst_n low only between the two edges of that cycle, a pulse no rising edge sees;
  the cycle shows the reset values and rst_n is high at the edge that ends it, so the pins of the
  second cycle after it are the first registered (the specification's Reset, r the edge after
  the pulse). After each step `block.events` tells what the clock did: the capture (working
  set, clamp), the output registered at the edge (pins cycle, G, x, b, full), the admission (index,
  leaving sample, its source), the withdraw (trigger or self-gate, with or without a sample, in a
  hold), the s1 slot's admit mark and hold, the line's samples cleared, the samples dropped by a
  flush and the one discarded in a flush clock, the hold, trigger-hold and shut counters after
  the edge (`hold`, `trig_hold`, `shut`), whether the s1 slot was in a trigger's hold
  (`in_trig_hold`) and `shut_restart`: the gate's restart, which restarts the window at that edge
  as a flush does (a new tag number for the ring) and drops nothing.
  `play(params, lines) -> (outputs, events)` runs a list of pin dicts.
- `check_model.golden(params, lines) -> (outputs, record)`: the same outputs from the
  sample-level reading, and the record: the epochs, every segment (capture) with its working
  values and clamp and its samples, every sample with its decision (self_gate, held,
  in_trig_hold, counted, withdrawn, admit, restart), its window (full, b), its restored value and
  saturation and its fate (out with its
  output cycle, dropped by a flush, cut by a reset or the end), every withdraw, the discarded and
  unregistered samples, the clamps, the restarts (pins cycles of the restarting samples).
  `check_model.compare(params, lines, label)` compares the two in every cycle.

## Vector format

One file per case, `<case>.vec`. Lines starting with `#` are comments: the generator and case with
its seed, `# params DATA_W=.. AVG_LOG2_MAX=.. PRE_GUARD_MAX=.. HOLD_MAX=.. SHUT_LIMIT=..`,
`# SUMMARY ...`, and
`# fields ...`. Each other line is one clock cycle: 20 hexadecimal fields separated by one space,
each ceil(width / 4) digits of its port (signed fields two's complement at the port's width):

```
rst_n in_data in_valid in_trig flush status_clear avg_log2 gate_threshold gate_hold pre_guard
out_data out_valid out_sat out_trig out_admitted restored_ok baseline_valid baseline_value
sat_sticky config_error
```

The first 10 are driven just after the rising edge that starts the cycle (setting pins at
AVG_PIN_W, DATA_W, HOLD_PIN_W and GUARD_PIN_W bits); the last 10 are the expected outputs in that
cycle, sampled just before the next rising edge. Every output is expected in every cycle (out_data
and out_sat hold while out_valid is low). Clocks without a sample carry a stray `in_data` value. A
cycle that the summary's `rst_pulses` lists has `rst_n` 0 and is a reset pulse inside the cycle:
the bench keeps `rst_n` high at the edges, drives it low 2 ns after the falling clock edge and high
again 10 ns later (`tb_vector_pkg::ResetPulseDelay`, `ResetPulseWidth`), checks every output 0
while it is low, and tells its meter.

`<case>.ref` (drift cases only): the header comments, then one line per output sample in order
(one per out_valid cycle of the `.vec`): the injected true baseline at the cycle that sample was
on the pins, a signed decimal integer in baseline_value's units (2^-A LSB), rounded half up. The
deviation is max abs(baseline_value - ref) / 2^A over the output samples with restored_ok high.

## Summary

`<case>.sum` holds one line `SUMMARY <case> key=value ...`, also in the `.vec` (and `.ref`)
header and in `summary.txt` of the folder:

| key | meaning |
|---|---|
| cycles, inputs | clocks, in_valid clocks on the pins |
| samples, outputs | out_valid clocks (the specification's `samples`; `outputs` the same count) |
| admitted, restored, first_restored | out_admitted clocks, restored_ok clocks, the first cycle with restored_ok (or none) |
| saturated, sat_high, sat_low | out_valid clocks with out_sat; at the top and at the bottom end |
| latency, guard | out_valid cycle minus the sample's pins cycle minus its G (min..max over every output: 3..3), and G of those samples |
| captures, clamps, n_values | settings captures (reset releases and flushes), captures that clamped, the N values captured |
| triggers, trig_in_gap, self_gates, retriggers | registered triggers (not in a flush clock), those without a sample, self-gating samples, withdraws while the hold was running |
| restarts | the shut limit's restarts of the window |
| held, withdrawn, out_trig | output samples held by the hold; output samples withdrawn (not held) by a later trigger or self-gate or their own; out_trig clocks |
| dropped, discarded, cut, in_reset | samples in flight at a flush; samples in a flush clock; registered but cut by a reset or the end of the pins; not registered (reset and release clocks) |
| rst_pulses | the cycles (0-based clock lines of the `.vec`) whose `rst_n` low is a pulse inside the cycle, comma-separated, or none; each lies between two cycles with `rst_n` high |
| max_baseline_dev, dev_samples | drift cases: the largest abs(baseline_value - ref) / 2^A in LSB (four decimals) over the restored output samples, and their count; `none` and 0 in the other cases |
| recover_from, recover_band | shut cases: the pins cycle from which the Shut limit's bound requires every sample outside the trigger spans t - G .. t + H restored, counted from the case's own inputs by the Shut limit's rules (the cycle after the 2^N-th sample outside the spans after the SHUT_LIMIT-th counted one), and T; `none` in the other cases |

## Cases

Every case runs at both sets. Levels are mostly fractions of full scale (2^(D-1) - 1), so a case
scales with DATA_W (the hand-made sequences at the threshold's edge and of the T = 0 probe use small
integers that fit both sets); pulse shapes (a linear leading edge of 4 samples and an exponential
decay of 8 at the defaults, 2 and 2 at the reduced set, triggered on the first sample above half the
amplitude) and holds follow the set (HOLD_MAX 15 at the reduced set). Noise is Gaussian from the
case's seeded generator.

`const_noise`, `drift_ramp`, `drift_sine`, `pulses_trig`, `pulses_selfgate` (with the threshold's
edge: abs(x - b) = T admitted, T + 1 gated), `withdraw`, `n_zero` (N = 0 and 1), `n_max`,
`full_scale`, `valid_gaps`, `flush_mid`, `reset_mid`, `reset_pulse`, `settings`, `status_race`,
`random`, `shut_step` (a step of 4 T with no trigger), `shut_drift` (a rising baseline through a
trigger's hold of HOLD_MAX), `shut_triggers` (the step under a train of triggered pulses): each
file's docstring says what it drives; most have a `check` of their own on the record.

Last run (`make test-baseline-model`): 19 cases, 88,709 cycles at the default set and 19,523 at
the reduced set, 42 to 49 s (check_model.py alone about 36 s); the shut restarts: one in each shut
case at both sets and 5 in `random` at the reduced set; the bound from cycle 4,517 (shut_step),
5,592 (shut_drift) and 4,921 (shut_triggers) within 30 LSB at the default set, 445, 472 and 512
within 8 at the reduced set; out_valid G + 3 clocks after in_valid in every output; the largest
deviation of baseline_value from the true baseline 33.3564 LSB (drift_ramp) and 182.1064 LSB
(drift_sine) at the default set, 0.6250 and 0.7500 LSB at the reduced set. The default figures
are the window's lag on the drift while pulses hold it (about 80 to 110 clocks a pulse, at slopes
of 0.32 and up to 1.5 LSB a clock); the specification sets no target for them and prints them.
