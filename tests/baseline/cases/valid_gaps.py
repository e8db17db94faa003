"""Case valid_gaps: random in_valid patterns (densities 0.3 and 0.7) and long gaps: first without
triggers or self-gating, where every sample is admitted and the outputs are those of the same
samples without gaps (x minus the mean of the 2^N samples before it); then pulses with in_trig
under random gaps, gaps inside the hold and inside the line, triggers in gaps, a long gap inside
a hold (the hold counts clocks, not samples)."""

NAME = "valid_gaps"
SEED = 3110
MAX_CYCLES = 4000


def build(rec, params):
    p = params
    default = p.data_w > 8
    n = min(3, p.avg_log2_max)
    long_gap = 300 if default else 40
    level = rec.level(0.05)
    rec.start(avg_log2=n, gate_threshold=p.threshold_max, gate_hold=0,
              pre_guard=min(2, p.pre_guard_max))
    values = [level + int(v) for v in rec.rng.integers(-30, 31, 600 if default else 200)]
    third = len(values) // 3
    rec.notes["plain"] = values
    rec.play(values[:third], valid=0.3)
    rec.idle(long_gap)
    rec.play(values[third:2 * third], valid=0.7)
    rec.idle(long_gap // 3)
    rec.play(values[2 * third:])
    rec.idle(p.pre_guard_max + 4)
    # Pulses with triggers under gaps.
    rise, tau = (4, 8.0) if default else (2, 2.0)
    amplitude = rec.level(0.3)
    pulse_length, trigger = rec.pulse_length(rise, tau, amplitude)
    hold = min(pulse_length - trigger, p.hold_max)
    rec.capture(avg_log2=n, gate_threshold=p.threshold_max, gate_hold=hold,
                pre_guard=min(trigger + 1, p.pre_guard_max))
    spacing = pulse_length + 20
    length = (1 << n) + 8 * spacing
    pulses = [((1 << n) + 8 + k * spacing, amplitude) for k in range(8)]
    signal, triggers, _ = rec.train(length, level, pulses, rise, tau, 1.0)
    samples = rec.clip(signal)
    for start in range(0, length, spacing):
        density = float(rec.rng.choice([0.3, 0.7, 1.0]))
        rec.play(samples[start:start + spacing],
                 trig=[t - start for t in triggers if start <= t < start + spacing],
                 valid=density)
        if rec.rng.random() < 0.5:
            rec.cycle(in_trig=1)
    # A long gap inside a hold: the hold runs out during the gap.
    rec.play([level, level, level], trig=[1])
    rec.idle(max(hold, 1) + 4)
    rec.play([level] * ((1 << n) + 4))
    rec.idle(p.pre_guard_max + 4)


def check(rec, params, summary, record):
    del summary
    a = params.avg_log2_max
    width = 1 << record["segments"][0]["values"]["N"]
    plain = rec.notes["plain"]
    got = [s for s in record["samples"] if s["segment"] == 0]
    if [s["x"] for s in got] != plain or not all(s["admit"] and s["fate"] == "out" for s in got):
        raise ValueError("the gapped samples should all be admitted and output")
    for index, sample in enumerate(got):
        if index >= width:
            total = sum(plain[index - width:index])
            if sample["baseline"] != total << (a - record["segments"][0]["values"]["N"]):
                raise ValueError(f"sample {index}: the gaps changed the estimate")
    gaps = sum(1 for line, _, _ in rec.rows if not line["in_valid"])
    if gaps < 300:
        raise ValueError("expected gaps")
