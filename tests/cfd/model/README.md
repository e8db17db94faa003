# CFD reference model

Written from doc/cfd.rst; expected values for the CFD benches come from here, never from the RTL.

| file | what |
|---|---|
| `opah_cfd_model.py` | `Block`, the cycle model of `opah_cfd`; `Params`; the capture and the divider stage |
| `check_model.py` | the sample-level reading of the specification with the float64 interpolation, checks of the cycle model against it, the specification's examples and cycle tables, the walk study, random sessions |
| `gen_vectors.py` | plays every case of `tests/cfd/cases/` through the model, checks it against `check_model.py`, writes `<case>.vec`, `<case>.ref` and `<case>.sum` |
| `bench.mk` | `test-cfd-model`, `cfd-vectors` |

`make test-cfd-model` runs `check_model.py`, writes the vectors of every case at both parameter
sets (each case is checked against the sample-level reading while it is written) and fails unless
every case has its summary, `cfd_trig` comes 3 clocks after its crossing sample and the time event
FINE_W clocks after `cfd_trig` in every case, every event is within 1 LSB of the float64
interpolation, and the walk of `walk_positive` and `walk_negative` at the default parameters is at
most the specification's 0.05 sample. `make cfd-vectors` writes the vectors only:
`$(BUILD)/cfd/vectors/` (default parameters) and `$(BUILD)/cfd/vectors_reduced/` (the Makefile's
`cfd_REDUCED`, which must equal the model's `REDUCED`), the case list in `CFD_VECTOR_CASES`.

## Model interface

- `Params(data_w, delay_max, fraction_w, fine_w, window_max, missed_w, time_w)` with the derived
  constants of the specification (`delay_pin_w`, `window_pin_w`, `window_cnt_w`, `level_w`,
  `c_w`, `den_w`, `rem_w`, `booth_digits`, `tree_rows`, `trig_latency`, `time_latency`) and
  `c_min`, `c_max`, `fine_one`, `missed_max`; `DEFAULT` and `REDUCED`; `pin_widths(params)` gives
  the vector fields and their widths.
- `Block(params).step(pins) -> outputs`: `pins` a dict of input port names (missing ones 0,
  `rst_n` 1; `in_data` and `arm_threshold` signed or as two's complement), the result a dict of
  the output port names as they are in that cycle (flop outputs after the edge that starts it;
  reset values while `rst_n` is low). A line may also carry `rst_n_pulse` 1 (`RESET_PULSE`, not
  a pin; only with `rst_n` 0): rst_n low only between the two edges of that cycle, a pulse no
  rising edge sees; the cycle shows the reset values and rst_n is high at the edge that ends it,
  so the pins of the second cycle after it are the first registered (the specification's Reset,
  r the edge after the pulse). After each step `block.events` tells what the clock did:
  the sample judged in s2 (its pins cycle, x', x'(n-D), c(n), state and window count before), an
  arming, a crossing (a = c(n-1), c(n), the coarse stamp chosen, the gap flag), a miss, the state
  a flush slot found, a flushed sample, a capture with its clamp.
- `capture(params, settings) -> (Work, clamped)`; `divider_stage(params, j, entry)` and
  `divide(params, a, c) -> (time_fine, [(r_j, q_j)])`: the non-restoring recurrence, REM_W bits.
- `check_model.golden(params, lines) -> (outputs, record)`: the same outputs from the
  sample-level reading, and the record: every sample judged, flushed, not registered or cut by
  reset; every arming, crossing (with its quotient by integer division and its float64
  interpolation), miss, armed pulse dropped by a flush or a reset.

## Vector format

One file per case, `<case>.vec`. Lines starting with `#` are comments: the generator and case,
the parameters, the case's SUMMARY line, the field names. Each other line is one clock cycle: 20
hexadecimal fields separated by one space, each as wide as its port (`in_data` and
`arm_threshold` two's complement in DATA_W bits):

```
rst_n in_valid in_data flush status_clear time_clear cfd_delay cfd_fraction cfd_negative
arm_threshold arm_hysteresis cross_window
cfd_trig time_valid time_coarse time_fine time_gap cfd_missed missed_count config_error
```

The first 12 are driven just after the rising edge that starts the cycle; the last 8 are the
expected outputs in that cycle, sampled just before the next rising edge. A cycle that the
summary's `rst_pulses` lists has `rst_n` 0 and is a reset pulse inside the cycle: the bench keeps
`rst_n` high at the edges, drives it low 2 ns after the falling clock edge and high again 10 ns
later (`tb_vector_pkg::ResetPulseDelay`, `ResetPulseWidth`), checks every output 0 while it is
low, and tells its meter. `time_coarse`,
`time_fine` and `time_gap` are expected in every cycle (they hold the last event while
`time_valid` is low). Clocks without a sample carry a stray `in_data` value.

`<case>.ref` has one line per time event on the pins, in order (comment lines as above):

```
time_coarse time_fine ref_fine group t0
```

`time_coarse` and `time_fine` in hexadecimal as in the `.vec`; `ref_fine` the float64
interpolation in LSB of `time_fine` from the sample `time_coarse` names, 2^FINE_W (t_ref - index),
in [0, 2^FINE_W] (so |time_fine - ref_fine| is the fine-time error); for the walk cases `group`
the amplitude index 0 .. 8 and `t0` the pulse's true start in stamp units (the event's time minus
`t0` is the walk's t - t0: `time_coarse + time_fine / 2^FINE_W - t0`), else `group` -1 and `t0` 0.

## Summary

`<case>.sum` holds one line `SUMMARY <case> key=value ...`, also in the `.vec` and `.ref` headers
and in `summary.txt` of the folder:

| key | meaning |
|---|---|
| cycles, samples | clocks, valid samples on the pins |
| judged, flushed, in_reset, cut_by_reset | samples evaluated in s2, discarded by a flush, on the pins while the block was in reset or releasing, registered but reset (or at the end of the pins) before s2; samples = judged + flushed + in_reset + cut_by_reset |
| arms, crossings, misses, armed_flushed, armed_cut | arming samples and how each pulse ended: arms = crossings + misses + armed_flushed + armed_cut |
| crossings_zero, crossings_gap | crossings with c(n) = 0 (time_coarse names n), with a gap between n-1 and n |
| trigs, events, events_lost | cfd_trig pulses and time events on the pins, cfd_trig without its event (a reset cut it) |
| closest | the smallest distance in clocks between two crossing samples |
| rst_pulses | the cycles (0-based clock lines of the `.vec`) whose `rst_n` low is a pulse inside the cycle, comma-separated, or none; each lies between two cycles with `rst_n` high |
| missed_count_max, config_error_rises | the largest missed_count seen, rising edges of config_error |
| trig_latency, time_latency | crossing sample on the pins to cfd_trig, cfd_trig to time_valid, from the model's pins (min..max; none without an event) |
| fine_err_max | the largest \|time_fine - float64 interpolation\| in LSB over the case's events |
| walk, jitter_rms, jitter_pp, walk_mean, walk_pulses | walk cases only: the spread (max - min) over amplitudes of the mean over phases of (t - t0); the largest rms and peak-to-peak spread of (t - t0) over phases at one amplitude; the range of the means; pulses measured |

## Parameter sets

Every case runs at both sets. Levels that the cases give for 16 bits are scaled: pulse
amplitudes of the walk and example cases by 2^(DATA_W-16) (the named thr 400 and hyst 200 then
give 2 and 1 at 8 bits), hand-made levels so that 1000 is min(1000, 2^(DATA_W-1) - 1); the named
window 16 becomes min(16, WINDOW_MAX). The walk target is the specification's for DATA_W 16 and
is checked at the default parameters only; the reduced set's walk is printed.

Last run (`make test-cfd-model`): 18 cases, 75,534 cycles at the default set and 74,168 at the
reduced set; cfd_trig latency 3, time latency 10 and 4; the largest fine-time error 0.9987 and
0.9957 LSB; the walk 0.00029 sample in both polarities at the default set (0.029 at the reduced
set, printed only); the sample-level walk study of `check_model.py` (256 phases, one set) 0.00007
sample, 0.0062 with 32 phases drawn anew per amplitude (worst of 20). The walk cases are 27,681
clocks each: the specification's 9 amplitudes x 64 phases x 48 samples.
