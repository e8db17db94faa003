# Tests

Everything here checks the RTL against doc/spec.rst. Expected values come from the reference model
in `model/` (Python integers, written from the specification) or from SciPy's float64 `sosfilt`;
never from the design.

| folder | what |
|---|---|
| `model/` | reference model `opah_model.py`, accuracy reference `reference.py`, the model's own checks |
| `cases/` | the project's own case definitions: coefficient sets, stimulus recipes, fixed seeds |
| `fixtures/` | files from elsewhere (none so far) |
| `checkers/` | checker modules with concurrent SVA, bound to the units by `bind` |
| `unit/<name>/` | a unit bench: `bench.mk`, the SystemVerilog bench, its vector generator if any |
| `top/` | the top-level bench of `opah_shaper` |

## Conventions

- Every bench folder has a `bench.mk` that defines `test-<name>`; the top Makefile includes it.
  A bench builds into `$(BUILD)/<name>/` only, with `$(BENCH_VFLAGS)` (assertions on, random
  initial state) and runs with `$(BENCH_RUNFLAGS)` and a fixed `+verilator+seed+N`.
- A bench is self-checking: it ends with `$fatal` on any mismatch, on its cycle watchdog or when an
  input file is missing or malformed, and prints one `PASS <bench>: ...` line otherwise.
- Generated vectors go to `$(BUILD)`, never into the repository, unless committed with their
  generator and saying so in their header.

## Model interface

`model/opah_model.py`:

- `Params(data_w=16, coef_w=27, coef_frac=24, sections=3, guard_w=12)` with the derived constants
  `sample_w`, `latency`, `frame_bits`, `acc_w`, `y_min`, `y_max`.
- A coefficient set is a tuple of five ints `(b0, b1, b2, a1, a2)`, two's complement values in
  COEF_W bits, a1 and a2 in SciPy's sos convention.
- `Slot(valid, swap, ovr, sat, data)`: the sample slot; `data` a signed int in the internal format.
- `Section(params, input_frac_w)`: cycle model of one `opah_biquad`. `reset()`;
  `step(slot_in, shadow, flush) -> (slot_out, sat_set)` gives the outgoing slot registered at the
  edge and the saturation set pulse of that cycle.
- `section_filter(params, coefs, samples, input_frac_w=0) -> (outputs, clamped)`: sample level.
- `Block(params)`: cycle model of `opah_shaper`. `step(pins) -> outputs`: `pins` a dict with the
  input port names, the result a dict with the output port names as they are in that cycle (flop
  outputs after the edge that starts the cycle; reset values while rst_n is low).
- `frame_bits(params, coefsets) -> list[int]`: the serial frame in send order.

`model/reference.py`: `sosfilt_reference(params, coefsets, samples)` (float64 `sosfilt`, quantized
coefficients c / 2^COEF_FRAC, zero initial state), `quantize_sos(params, sos)`, and
`error_bound(params, coefsets)` (the specification's worst-case internal error, in output LSB).

## Top-level vector format

One text file per case, `<case>.vec`. Lines starting with `#` are comments (the first names the
generator). Each other line is one clock cycle: 21 hexadecimal fields separated by one space,
signed fields as two's complement at their port width:

```
rst_n adc_valid adc_data adc_ovr coef_load coef_data coef_commit flush status_clear
trig_threshold trig_hysteresis trig_negative
out_valid out_data out_ovr out_sat trig_pulse coef_busy coef_error coef_sdo sat_sticky
```

The first 12 are driven just after the rising edge that starts the cycle; the last 9 are the
expected outputs in that cycle, sampled just before the next rising edge.

Cases with one stable coefficient set and no reset, flush or swap after the first sample also
write `<case>.ref`: one line per output sample, in output order, with the float64 `sosfilt` value
and a 1 or 0 telling whether the accuracy target applies to it (0 when the sample was clamped).
