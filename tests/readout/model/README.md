# Readout reference model

Written from doc/readout.rst; expected values for the readout benches come from here, never from
the RTL.

| file | what |
|---|---|
| `opah_readout_model.py` | `Block`, the cycle model of `opah_readout`; stream word helpers |
| `check_model.py` | the sample-level reading of the specification, checks of the cycle model against it, the specification's cycle tables, random sessions |
| `gen_vectors.py` | plays every case of `tests/readout/cases/` through the model, checks it against `check_model.py`, writes `<case>.vec` and `<case>.sum` |
| `bench.mk` | `test-readout-model`, `readout-vectors` |

`make test-readout-model` runs `check_model.py` and writes the vectors of every case at both
parameter sets (each case is checked against the sample-level reading while it is written).
`make readout-vectors` writes them only: `$(BUILD)/readout/vectors/` (default parameters) and
`$(BUILD)/readout/vectors_reduced/` (the Makefile's `readout_REDUCED`), the case list in
`READOUT_VECTOR_CASES`.

## Model interface

- `Params(data_w, buf_samples, pre_max, post_max, max_event, desc_depth, count_w, time_w)` with
  `setting_w`, `addr_w`, `count_max`, `words_per_event(L)`; `DEFAULT` and `REDUCED`.
- `Block(params).step(pins) -> outputs`: `pins` a dict of input port names (missing ones 0,
  `rst_n` 1), the result a dict of the output port names as they are in that cycle (flop outputs
  after the edge that starts it; reset values while `rst_n` is low). `rst_pulse` is no port: 1 in
  a cycle with `rst_n` 0 makes that low a pulse between the cycle's falling clock edge and the
  next rising edge, so that `rst_n` is high at every rising edge: the block is cleared at once
  and the synchronizer's release counts from the edge that ends the cycle. After each step
  `block.events` tells what the clock did (sample written or lost, trigger dropped, event opened,
  closed, header issued, word taken, event released, settings captured).
- `header_word`, `stamp_words`, `sample_words`, `event_words`, `decode_stream`: the stream format.
- `check_model.golden(params, lines) -> (outputs, record)`: the same outputs from the
  sample-level reading, and the record: every event with its window, samples from the pins,
  header fields and word schedule; drops with their reason; lost, flushed, unregistered samples.

## Vector format

One file per case, `<case>.vec`. Lines starting with `#` are comments: the generator and case,
the parameters, the case's SUMMARY line, the field names. Each other line is one clock cycle: 19
hexadecimal fields separated by one space, each as wide as its port (`in_data` two's complement
in DATA_W bits, `rst_pulse` one bit):

```
rst_n rst_pulse in_valid in_data in_trig flush status_clear time_clear window_pre window_post
out_ready
out_valid out_data out_last overflow config_error trig_orphan events_stored events_dropped
```

The first 11 are driven just after the rising edge that starts the cycle (a low `rst_n` falls in
the middle of its cycle; with `rst_pulse` it falls 2 ns after the falling clock edge and rises
10 ns later, 8 ns before the next rising edge); the last 8 are the
expected outputs in that cycle, sampled just before the next rising edge. `out_data` and
`out_last` are expected in every cycle (they hold the last word taken while `out_valid` is low).
Clocks without a sample carry a stray `in_data` value.

## Summary

`<case>.sum` holds one line `SUMMARY <case> key=value ...`, also in the `.vec` header and in
`summary.txt` of the folder:

| key | meaning |
|---|---|
| cycles, samples | clocks, valid samples on the pins |
| written, lost, flushed | valid samples written, lost to a full ring, discarded by a flush |
| in_reset, cut_by_reset | valid samples not registered (reset, release clocks), registered but reset before judged; samples = written + lost + flushed + in_reset + cut_by_reset |
| triggers, stored, read, words | triggers with a sample, events closed into the FIFO, events read whole, words taken |
| dropped, dropped_fifo, dropped_space, dropped_lost | dropped triggers, by reason |
| discarded, truncated, short, orphans | events discarded by a flush; events read truncated, short; orphan triggers |
| latency, latency_minus_post, latency_events | trigger sample on the pins to header on the pins, for lone triggers with the buffer empty, out_ready high and in_valid high through the window (none when no event qualifies) |
| rate, rate_even | samples per clock on the sample words of events read with out_ready high (all, even lengths only; an odd length's last word carries one sample) |
