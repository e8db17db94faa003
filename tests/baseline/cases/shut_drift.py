"""Case shut_drift: a baseline that rises steadily through the longest hold. A detector pulse with
in_trig comes soon after the rise starts; while its trigger's hold of H = HOLD_MAX runs, nothing
is admitted and the baseline moves by more than T, so every sample after the hold self-gates
against the estimate from before the pulse until the shut limit restarts the window; the window
then fills from the rising baseline, and every sample from the Shut limit's bound on (counted
by its rules: the pulse's leading edge before the trigger counts, the trigger's hold does not)
must be restored within T of zero."""

import numpy as np

NAME = "shut_drift"
SEED = 3117
MAX_CYCLES = 9100


def gate_mean(values, cycle, first, width, guard):
    """The estimate the gate compares the sample of index `cycle` with when every sample from
    index `first` on is admitted: the mean of the last `width` of them up to cycle - 2 - G (the
    admissions that have landed by its s1 clock), or None while fewer have."""
    last = cycle - 2 - guard
    if last - first + 1 < width:
        return None
    return float(np.mean(values[last - width + 1:last + 1]))


def build(rec, params):
    p = params
    default = p.data_w > 8
    # At the reduced set the hold is 15 clocks: a faster rise moves more than T in it, from a
    # level low enough for the rise to stay within 8 bits.
    drift_from = 400
    if default:
        length, level, rate, sigma, threshold = 9000, 0.0, 0.05, 2.0, 30
        pulse_at, amplitude, rise, tau = 450, 10000, 4, 20.0
    else:
        length, level, rate, sigma, threshold = 780, -110.0, 0.6, 0.4, 8
        pulse_at, amplitude, rise, tau = 410, rec.level(0.3), 2, 2.0
    rec.start(avg_log2=min(4, p.avg_log2_max), gate_threshold=threshold, gate_hold=p.hold_max,
              pre_guard=min(4, p.pre_guard_max))
    width = 1 << rec.working["N"]
    hold = rec.working["H"]
    guard = rec.working["G"]
    index = np.arange(length, dtype=np.float64)
    base = level + rate * np.clip(index - drift_from, 0.0, None)
    signal, triggers, _ = rec.train(length, base, [(pulse_at, amplitude)], rise, tau, sigma)
    values = rec.clip(signal)
    if triggers != [pulse_at + (3 if default else 2)]:
        raise ValueError(f"in_trig on samples {triggers}")
    # Before the pulse no sample self-gates, so all are admitted, the pulse's first sample (at
    # the baseline) too, which clears the shut count. The pulse's leading edge before its
    # trigger lies far above the estimate: its first sample self-gates against the mean of the
    # samples up to pulse_at - 1 - G and withdraws the G before it, so every later sample meets
    # the mean of those up to pulse_at - G until the restart. The leading edge counts; the
    # trigger's sample and the H after it (in its hold) do not; every sample after that hold lies
    # more than T from both means (the baseline moved) and counts, up to the SHUT_LIMIT-th, which
    # restarts the window (Recipe.recovery asserts each of them against the two means). After the
    # restart the window fills from the rising baseline, and the window's lag stays within T: no
    # further self-gating.
    for cycle in range(pulse_at + 1):
        mean = gate_mean(values, cycle, 0, width, guard)
        if mean is not None and abs(values[cycle] - mean) > threshold:
            raise ValueError(f"sample {cycle} before the leading edge self-gates")
    early = gate_mean(values, pulse_at + 1, 0, width, guard)
    held = float(np.mean(values[pulse_at - guard - width + 1:pulse_at - guard + 1]))
    if base[-1] + 4 * sigma > p.data_max:
        raise ValueError("the baseline leaves the sample range")
    cycles = rec.play(values, trig=triggers)
    rec.idle(p.pre_guard_max + 4)
    rec.recovery(cycles[pulse_at + 1], (min(early, held), max(early, held)), threshold)
    restart = rec.recover["restart"] - cycles[0]
    for cycle in range(restart + 1, length):
        mean = gate_mean(values, cycle, restart + 1, width, guard)
        if mean is not None and abs(values[cycle] - mean) > threshold:
            raise ValueError(f"sample {cycle} after the restart self-gates")


def check(rec, params, summary, record):
    rec.check_recovery(summary, record, 3000 if params.data_w > 8 else 300)
    if summary["triggers"] != 1 or summary["self_gates"] < params.shut_limit:
        raise ValueError(f"one trigger and the self-gating of the shut run expected: {summary}")
