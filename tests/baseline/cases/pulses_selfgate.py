"""Case pulses_selfgate: the pulses of pulses_trig without in_trig: self-gating alone (the first
sample beyond T withdraws the guard's samples before it and holds; every sample of the tail
beyond T restarts the hold), under several guards and holds and thresholds; then the threshold's
edge exactly: abs(x - b) = T is admitted, T + 1 is gated, both signs, N = 0 and N = 2."""

NAME = "pulses_selfgate"
SEED = 3105
MAX_CYCLES = 5000


def build(rec, params):
    p = params
    default = p.data_w > 8
    rise, tau = (4, 8.0) if default else (2, 2.0)
    sigma = 2.0 if default else 0.5
    amplitude = rec.level(0.35)
    pulse_length, trigger = rec.pulse_length(rise, tau, amplitude)
    tail = pulse_length - trigger
    level = rec.level(0.03)
    threshold = int(6 * sigma) + 1
    setups = [
        (min(4, p.avg_log2_max), min(trigger + 1, p.pre_guard_max), min(4, p.hold_max),
         threshold),
        (min(3, p.avg_log2_max), 0, 0, threshold),
        (2, p.pre_guard_max, min(tail, p.hold_max), 2 * threshold),
        (min(5, p.avg_log2_max), min(2, p.pre_guard_max), 1, threshold),
    ]
    for index, (n, guard, hold, thr) in enumerate(setups):
        values = {"avg_log2": n, "gate_threshold": thr, "gate_hold": hold, "pre_guard": guard}
        if index == 0:
            rec.start(**values)
        else:
            rec.capture(**values)
        fill = (1 << n) + 8
        spacing = pulse_length + (20 if default else 8)
        count = 6
        length = fill + count * spacing + 20
        pulses = [(fill + k * spacing + int(rec.rng.integers(0, 6)),
                   amplitude * (1 if k % 3 else -1)) for k in range(count)]
        signal, _, _ = rec.train(length, level, pulses, rise, tau, sigma)
        rec.play(rec.clip(signal))
        rec.idle(p.pre_guard_max + 4)
    # The threshold's edge, one clock between samples so that each is compared with the
    # window that includes the one before (its admission lands two clocks after its s1 clock).
    # N = 0 (b the last admitted sample), T = 5, no guard, no hold: 25 after 20 is at the edge.
    rec.capture(avg_log2=0, gate_threshold=5, gate_hold=0, pre_guard=0)
    rec.play(spaced([20, 25, 30, 36, 30, 24, 25, 19, 13, 30]))
    rec.idle(4)
    # N = 2, T = 5: the mean 21.25 after 20, 21, 22, 22 (not an integer): 27 gated, 26 admitted.
    rec.capture(avg_log2=2, gate_threshold=5, gate_hold=0, pre_guard=0)
    rec.play([20, 21, 22, 22, None] + spaced([27, 26]))
    rec.idle(4)
    # N = 2, T = 4 at the integer mean 20: 16 at the edge (admitted, mean 19), 24 gated, 23 in.
    rec.capture(avg_log2=2, gate_threshold=4, gate_hold=0, pre_guard=0)
    rec.play([20, 20, 20, 20, None] + spaced([16, 24, 23]))
    rec.idle(6)


def spaced(values):
    """One clock without a sample after each sample."""
    out = []
    for value in values:
        out += [value, None]
    return out


def check(rec, params, summary, record):
    del rec, params
    if summary["triggers"] != 0 or summary["self_gates"] < 30:
        raise ValueError(f"self-gating alone expected: {summary}")
    want = {4: ([36, 24, 19, 13], [20, 25, 30, 30, 25, 30]), 5: ([27], [20, 21, 22, 22, 26]),
            6: ([24], [20, 20, 20, 20, 16, 23])}
    for segment, (gated, admitted) in want.items():
        samples = [sample for sample in record["samples"] if sample["segment"] == segment]
        got_gated = [sample["x"] for sample in samples if sample["self_gate"]]
        got_admitted = [sample["x"] for sample in samples if sample["admit"]]
        if got_gated != gated or got_admitted != admitted:
            raise ValueError(f"threshold edge, capture {segment}: gated {got_gated}, admitted "
                             f"{got_admitted}")
