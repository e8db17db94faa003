# Pile-up rejector reference model

Written from doc/pileup.rst; expected values for the pile-up benches come from here, never from
the RTL.

| file | what |
|---|---|
| `opah_pileup_model.py` | `Block`, the cycle model of `opah_pileup`; `Params`; the capture |
| `check_model.py` | the trigger-list reading of the specification, checks of the cycle model against it, the specification's examples and cycle tables, random sessions |
| `gen_vectors.py` | plays every case of `tests/pileup/cases/` through the model, checks it against `check_model.py`, writes `<case>.vec`, `<case>.trig` and `<case>.sum`, and the cover points the vectors reach |
| `bench.mk` | `test-pileup-model`, `pileup-vectors` |

`make test-pileup-model` runs `check_model.py`, writes the vectors of every case at both
parameter sets (each case is checked against the trigger-list reading while it is written) and
fails unless every case has its files and its summary, every decision is exactly POST + 4 clocks
after its trigger, the decisions on the pins equal the decided triggers and every registered
trigger is decided or dropped (`triggers = decided + dropped_flush + dropped_reset`) in every
case, and every cover point of the specification's test plan is reached by the vectors of one
set or the other (as the model sees them: the bench's cover properties are what `make coverage`
counts). It prints the Poisson cases' accepted fractions beside (1 - p)^(PRE + POST).
`make pileup-vectors` writes the vectors only: `$(BUILD)/pileup/vectors/` (default parameters)
and `$(BUILD)/pileup/vectors_reduced/` (the Makefile's `pileup_REDUCED`, which must equal the
model's `REDUCED`), the case list in `PILEUP_VECTOR_CASES`.

## Model interface

- `Params(window_max, holdoff_max, count_w, time_w)` with the derived constants of the
  specification (`window_pin_w`, `holdoff_pin_w`, `window_w`, `holdoff_w`, `line_depth`,
  `line_addr_w`, `record_w`, `decision_lat`) and `count_max`, `time_mod`; `DEFAULT` and
  `REDUCED`; `pin_widths(params)` gives the vector fields and their widths.
- `Block(params).step(pins) -> outputs`: `pins` a dict of input port names (missing ones 0,
  `rst_n` 1), the result a dict of the output port names as they are in that cycle (flop outputs
  after the edge that starts it; reset values while `rst_n` is low). A line may also carry
  `rst_n_pulse` 1 (`RESET_PULSE`, not a pin; only with `rst_n` 0): rst_n low only between the two
  edges of that cycle, a pulse no rising edge sees; the cycle shows the reset values and rst_n is
  high at the edge that ends it, so the pins of the second cycle after it are the first
  registered (the specification's Reset, r the edge after the pulse). After each step
  `block.events` tells what the clock did: the record inspected in s2 (its pins clock, trig, pre,
  dead, the age and hold-off before), the record read with its post flag, a restart (its pins
  clock, POST, stamp), a decision (the trigger's pins clock, pre, post, dead, stamp), a masked
  record, a capture with its clamp.
- `capture(params, settings) -> (Work, clamped)`; `sat_counter(value, incr, clear, top)`.
- `check_model.golden(params, lines) -> (outputs, record)`: the same outputs from the
  trigger-list reading, and the record: every trigger on a registered clock with its settings,
  stamp, neighbours in its pre and post windows, its dead clock (`veto`, `holdoff` or none), its
  fate (`D` decided, `F` dropped by a flush, `R` by a reset, `P` still pending at the end of the
  pins) and decision; every segment between restarts with its captured set and history; the
  dead clocks; the registered and live clocks.

## Vector format

One file per case, `<case>.vec`. Lines starting with `#` are comments: the generator and case
with its seed, the parameters, the case's SUMMARY line, the field names. Each other line is one
clock cycle: 21 hexadecimal fields separated by one space, each ceil(width / 4) digits of its
port:

```
rst_n in_trig veto flush status_clear counters_clear time_clear pre_window post_window
veto_holdoff
decision_valid decision_pileup decision_vetoed decision_stamp real_time live_time trig_count
accepted_count pileup_count vetoed_count config_error
```

The first 10 are driven just after the rising edge that starts the cycle; the last 11 are the
expected outputs in that cycle, sampled just before the next rising edge. A cycle that the
summary's `rst_pulses` lists has `rst_n` 0 and is a reset pulse inside the cycle: the bench keeps
`rst_n` high at the edges, drives it low 2 ns after the falling clock edge and high again 10 ns
later (`tb_vector_pkg::ResetPulseDelay`, `ResetPulseWidth`), checks every output 0 while it is
low, and tells its meter. The decision flags and
stamp are expected in every cycle (they hold the last decision while `decision_valid` is low).
Every case starts in reset and ends with every trigger decided or dropped (the generator fails a
case that leaves one pending).

`<case>.trig` has one line per trigger on a registered clock (flush clocks included), in order:
`<cycle> <POST> <fate>`, decimal; `cycle` is the 0-based index of the trigger's clock line in the
`.vec` (comment lines not counted), `POST` the window of the set the trigger is inspected with,
`fate` `D`, `F` or `R` as above. A `D` trigger's decision is on the pins in cycle
`cycle + POST + 4`.

## Summary

`<case>.sum` holds one line `SUMMARY <case> key=value ...`, also in the `.vec` and `.trig`
headers and in `summary.txt` of the folder. `summary.txt` ends with
`COVER hit=<points> missing=<points>` (the test plan's cover points the folder's vectors reach)
and the generator's total.

| key | meaning |
|---|---|
| cycles | clock lines |
| triggers | in_trig high on a registered clock, flush clocks included |
| decided, decisions | triggers the reading decides; decision_valid pulses on the model's pins (equal) |
| accepted, pileup, vetoed | the decided triggers by category |
| dropped_flush, dropped_reset | triggers dropped by a flush (its own clock's, or its post window reaches it), by a reset before its decision |
| live_clocks, real_clocks | registered clocks not dead, registered clocks (over the whole case, clears ignored) |
| accepted_fraction | accepted / decided, 4 decimals, or none |
| latency, latency_clocks | decision cycle minus trigger cycle minus POST (the specification's 4), and minus nothing, min..max |
| pileup_pre_only, pileup_post_only | piled-up decisions by their pre window alone, by their post window alone |
| restarts, config_error_rises, saturated | segments (reset releases and flush clocks), rising edges of config_error, the counters that reach all ones |
| covers | cover points the case reaches |
| rst_pulses | the cycles (0-based clock lines of the `.vec`) whose `rst_n` low is a pulse inside the cycle, comma-separated, or none; each lies between two cycles with `rst_n` high |
| p, pre_window, post_window | Poisson cases: the trigger probability per clock, the windows |
| accepted_fraction_theory | Poisson cases: (1 - p)^(PRE + POST), the probability that no other trigger lies in a trigger's windows |
| accepted_fraction_live | Poisson cases: accepted / (accepted + pileup), the figure that compares with the theory (the vetoed share is out of it) |
| accepted_fraction_poisson, dead_fraction | Poisson cases: exp(-p (PRE + POST)), the continuous-time limit; the share of dead clocks |

## Parameter sets

Every case runs at both sets. Windows and hold-offs that a case gives for the default set are
taken as min(value, WINDOW_MAX) and min(value, HOLDOFF_MAX) at the reduced set (WINDOW_MAX = 15,
HOLDOFF_MAX = 15, COUNT_W = 6, TIME_W = 48); the Poisson cases use PRE 4, POST 6 and the same
pins at both. `saturation` drives every counter to all ones at the reduced COUNT_W only; at
COUNT_W = 32 the `sat_*` cover points cannot be reached, so they come from the reduced vectors.

Last run (`make test-pileup-model`): 21 cases, 67,073 cycles at the default set and 30,062 at
the reduced set, 16,438 and 5,032 decisions, each POST + 4 after its trigger; the model checks
also play 6 random sessions of 3,000 clocks per set. Accepted fractions (identical at both
sets), of the live triggers against (1 - p)^(PRE + POST): poisson_low (p 0.02) 0.7987 against
0.8171, poisson_mid (p 0.1) 0.3249 against 0.3487, poisson_high (p 0.3) 0.0297 against 0.0282.
Every cover point reached: 39 of 39 at the reduced set, 33 at the default set (the six `sat_*`
need the reduced COUNT_W).
