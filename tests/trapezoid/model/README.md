# Trapezoidal filter reference model

Written from doc/trapezoid.rst; expected values for the trapezoid benches come from here, never
from the RTL.

| file | what |
|---|---|
| `opah_trapezoid_model.py` | `Block`, the cycle model of `opah_trapezoid`, built from one class or function per unit; `filter_words`, the same recursion at sample level |
| `check_model.py` | the independent reading (the closed-form impulse response convolved with each capture's samples, exact in integers and in float64, mapped to cycles by the pipeline, flush, reset and capture rules), the derivations, worst cases, modular accumulation, scaling and the specification's cycle tables |
| `gen_vectors.py` | plays every case of `tests/trapezoid/cases/` through the model, checks it against `check_model.py`, writes `<case>.vec`, `<case>.ref` and `<case>.sum` |
| `bench.mk` | `test-trapezoid-model`, `trapezoid-vectors` |

`make test-trapezoid-model` runs `check_model.py`, writes the vectors of every case at both
parameter sets (each case is checked against the independent reading while it is written) and
checks the summaries: trapezoid latency 4 in every output, energy event peak_delay + 4, largest
error to the float64 reference at most 0.5 LSB (the rounding; target 1 LSB), exp_matched flat top
and tail within 1 LSB. `make trapezoid-vectors` writes the vectors only:
`$(TRAPEZOID_VECTORS_DIR)` = `$(BUILD)/trapezoid/vectors/` (default parameters) and
`$(TRAPEZOID_VECTORS_REDUCED_DIR)` = `$(BUILD)/trapezoid/vectors_reduced/` (the Makefile's
`trapezoid_REDUCED`), the case list in `TRAPEZOID_VECTOR_CASES`.

`check_model.py` checks: the derived constants against the specification's table at both sets;
sum h = k l, the closed form of sum abs(h), its slope in M and its bound HSUM_MAX, for every
(k, m, Mi) of the reduced set and a spread of them at the default set; the recursion's impulse
response against the table; the worst-case input (full scale with the sign of each tap, both
orientations) reaching abs(S) = 2^48.0028 (default) and 2^23.0193 (reduced), exact through the
cycle model and wrapping at S_W - 1 bits; p, d and a at their bounds; long random full-scale runs
exact at the true widths and exact modulo 2^W with narrowed accumulators; the scale against exact
rational rounding at every shift, the half-LSB boundaries, SHIFT_MAX and the safe shift; the Flat
top section in float64; the delay line, peak capture, valid gap, flush, reset and status tables;
random sessions with flushes, resets and out-of-range settings; the reset table also for a pulse
of rst_n between two edges.

## Model interface

- `Params(data_w, rise_max, flat_max, decay_w, decay_frac, energy_w, peak_max)` with every
  derived constant of `opah_trapezoid_pkg` (`a_w`, `d_w`, `p_w`, `md_w`, `r_w`, `hsum_max`,
  `s_w`, `shift_max`, the pin widths, the line delays and depths, `peak_count_w`, `latency`),
  `derived()` by the package's names, `generics()`; `DEFAULT` and `REDUCED`.
- Units: `capture(params, rise, flat, decay, trap_shift, energy_shift, peak_delay) ->
  (WorkingSet, clamped)`; `DelayLine(depth, delay_max, width)` with `partner(delay, tag)` and
  `write(value, delay, tag)` (fill counter, prefetch read, bypass register; the RAM is never
  cleared and every word carries a tag, so a stale word reaching the filter raises);
  `comb(x, partner_x, partner_a) -> (a, d)`; `pz_mult(params, decay, d)`;
  `Accumulators(params, p_w=None, s_w=None)` (modular, narrowable for a wrap-around bench) with
  `add_p(d)` and `s_next(md)`; `scale(params, s_word, shift, out_w) -> (out, sat)`;
  `PeakCapture.step(trig, peak_delay, tag) -> None or (pileup, trigger tag)`.
- `Block(params).step(pins) -> outputs`: `pins` a dict of input port names (missing ones 0,
  `rst_n` and `rise` 1), the result a dict of the output port names as they are in that cycle
  (flop outputs after the edge that starts it; reset values while `rst_n` is low). `rst_pulse` is
  no port: 1 in a cycle with `rst_n` 0 makes that low a pulse between the cycle's falling clock
  edge and the next rising edge, so that `rst_n` is high at every rising edge: the block is
  cleared at once and the synchronizer's release counts from the edge that ends the cycle. After
  each step
  `block.events` tells what the clock did: settings captured, sample written (capture number,
  index, pins cycle), sample discarded by a flush, samples dropped in flight, trapezoid output
  (with its S word), energy event (trigger and energy sample), orphan, both delay lines' partner,
  its source and the write and read addresses, the capture state.
- `filter_words(params, working, samples, p_w=None, s_w=None, with_p=False)`: the S words (and
  p words) of one capture's sample sequence.
- `check_model.golden(params, lines) -> (outputs, record)`: the same outputs from the
  independent reading, and the record: every capture (epoch) with its settings and samples, every
  sample with its S word, float64 reference, trapezoid value and fate (out, dropped by a flush,
  cut by a reset or the end), every energy event, the discarded, dropped, cut and unregistered
  samples, orphans, clamps and clears.

## Vector format

One file per case, `<case>.vec`. Lines starting with `#` are comments: the generator and case,
the parameters, the case's SUMMARY line, the field names. Each other line is one clock cycle: 22
hexadecimal fields separated by one space, each as wide as its port (signed fields two's
complement at their port width, `rst_pulse` one bit):

```
rst_n rst_pulse in_valid in_data in_trig flush status_clear rise flat decay trap_shift
energy_shift peak_delay
trap_valid trap_data trap_sat energy_valid energy energy_sat energy_pileup config_error
trig_orphan
```

The first 13 are driven just after the rising edge that starts the cycle (setting pins at
RISE_PIN_W, FLAT_PIN_W, DECAY_W, SHIFT_PIN_W and PEAK_PIN_W bits; a low `rst_n` falls in the
middle of its cycle, with `rst_pulse` 2 ns after the falling clock edge, rising 10 ns later, 8 ns
before the next rising edge); the last 9 are the expected
outputs in that cycle, sampled just before the next rising edge. Every output is expected in
every cycle (the held ones hold). Clocks without a sample carry a stray `in_data` value.

`<case>.ref`: one line per trapezoid sample and per energy event on the pins, in cycle order,
`T|E <cycle> <float64 reference in output LSB> <1|0>`: the float64 convolution of the capture's
samples with h, divided by 2^shift, and whether the accuracy target applies (0 when the output is
saturated or the reference is beyond the output range). The cycle is the line number among the
clock lines of the `.vec`, from 0.

## Summary

`<case>.sum` holds one line `SUMMARY <case> key=value ...`, also in the `.vec` header and in
`summary.txt` of the folder:

| key | meaning |
|---|---|
| cycles, samples, outputs | clocks, valid samples on the pins, trap_valid clocks |
| discarded, dropped, cut, in_reset | samples in a flush clock; in flight at a flush; registered but cleared by a reset (or the end); not registered (reset, release clocks) |
| captures, clamps | settings captures (reset releases and flushes), captures that clamped |
| triggers, events, pileups, orphans | triggers on a sample, energy events, events with energy_pileup, orphan triggers registered |
| trap_sat, energy_sat | saturated trapezoid samples, saturated energies |
| latency | in_valid on the pins to trap_valid, clocks, over every output |
| energy_latency | trigger's sample on the pins to energy_valid, clocks, every event |
| energy_pipeline | energy sample on the pins to energy_valid, every event |
| energy_latency_minus_peak, energy_latency_events | trigger to energy_valid minus peak_delay, over the events with in_valid high from trigger to energy sample, and their count |
| trap_error, trap_error_samples | largest abs(trap_data - float64 reference) in LSB where the target applies, and the samples compared |
| energy_error, energy_error_events | the same for the energy |
| flat_span, flat_dev, tail, flat_pulses | cases with marked pulses, M matched: largest flat-top span (max - min over the m + 1 flat-top samples), largest deviation from the amplitude (exact-match pulses), largest abs(trap_data) after the trapezoid up to the next pulse, pulses measured |
| tail_mismatched, mismatched_pulses | cases with M mismatched: largest abs(trap_data) after the trapezoid, pulses |

Last run (`make test-trapezoid-model`): 17 cases at both sets, 38,406 clocks at the default set
and 14,659 reduced; trapezoid latency 4 and energy pipeline 4 in every output and
event; largest error to the float64 reference 0.5000 LSB for the trapezoid and the energy
(target 1 LSB); exp_matched flat-top span 0, deviation from A 0 and tail 0 LSB at both sets
(target 1 LSB); the mismatched tail visible (largest 9,508 LSB default, 24 reduced).
