"""Case shut_drift: a baseline that rises steadily through the longest hold. A detector pulse with
in_trig comes soon after the rise starts; while its trigger's hold of H = HOLD_MAX runs, nothing
is admitted and the baseline moves by more than T, so every sample after the hold self-gates
against the estimate from before the pulse until the shut limit restarts the window; the window
then fills from the rising baseline, and every sample from the Shut limit's bound (counted from
the first sample after the trigger's hold) on must be restored within T of zero."""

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
    # Before the pulse no sample self-gates, so all are admitted. The pulse's second sample, the
    # first of its leading edge above the baseline, self-gates and withdraws the G before it: the
    # estimate is the mean of the samples up to pulse_at - G, and stays so, as the trigger holds
    # the H samples after it (in the trigger's hold: not counted) and every sample after that
    # hold lies more than T from that mean up to the restart. The first of those is the first
    # refused of the run that reaches the shut limit. After the restart the window fills from the
    # rising baseline, and the window's lag stays within T: no further self-gating.
    for cycle in range(pulse_at):
        mean = gate_mean(values, cycle, 0, width, guard)
        if mean is not None and abs(values[cycle] - mean) > threshold:
            raise ValueError(f"sample {cycle} before the pulse self-gates")
    if values[pulse_at + 1] - gate_mean(values, pulse_at + 1, 0, width, guard) <= threshold:
        raise ValueError("the pulse's leading edge does not self-gate")
    held = float(np.mean(values[pulse_at - guard - width + 1:pulse_at - guard + 1]))
    first_refused = triggers[0] + hold + 1
    restart = first_refused + p.shut_limit
    if min(abs(value - held) for value in values[first_refused:restart]) <= threshold:
        raise ValueError("a sample between the trigger's hold and the restart within T")
    for cycle in range(restart, length):
        mean = gate_mean(values, cycle, restart, width, guard)
        if mean is not None and abs(values[cycle] - mean) > threshold:
            raise ValueError(f"sample {cycle} after the restart self-gates")
    if base[-1] + 4 * sigma > p.data_max:
        raise ValueError("the baseline leaves the sample range")
    cycles = rec.play(values, trig=triggers)
    rec.notes["pulse"] = cycles[pulse_at]
    rec.recovery(cycles[first_refused], threshold)
    rec.idle(p.pre_guard_max + 4)


def check(rec, params, summary, record):
    rec.check_recovery(summary, record, rec.notes["pulse"], 3000 if params.data_w > 8 else 300)
    if summary["triggers"] != 1 or summary["self_gates"] < params.shut_limit:
        raise ValueError(f"one trigger and the self-gating of the shut run expected: {summary}")
