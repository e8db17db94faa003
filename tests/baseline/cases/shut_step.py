"""Case shut_step: a baseline step of four times gate_threshold with no trigger (a DC shift, as
after a preamplifier reset). Every sample after the step self-gates against the estimate of the
samples before it and restarts the hold, so nothing is admitted and the estimate cannot move
until the shut limit restarts the window at the SHUT_LIMIT-th of them; the window then fills from
the new level, and every sample from the Shut limit's bound on must be restored within T of
zero."""

NAME = "shut_step"
SEED = 3116
MAX_CYCLES = 30100


def build(rec, params):
    p = params
    default = p.data_w > 8
    before, after = (400, 29600) if default else (400, 3600)
    sigma = 2.0 if default else 0.5
    threshold = 30 if default else 8
    rec.start(avg_log2=min(4, p.avg_log2_max), gate_threshold=threshold,
              gate_hold=min(20, p.hold_max), pre_guard=min(4, p.pre_guard_max))
    low = rec.clip(rec.noise(before, sigma))
    high = rec.clip(4 * threshold + rec.noise(after, sigma))
    # The estimate before the step is a mean of samples before it, all admitted (their spread is
    # within T, so none self-gates and the last of them clears the shut count), and it stays so
    # while nothing after the step is admitted: every sample after the step lies more than T
    # above any such mean, so each self-gates and counts until the restart. After it, the window
    # holds samples of the new level only, whose spread is within T again: no further
    # self-gating, and every restored sample within T of zero.
    if max(low) - min(low) > threshold or max(high) - min(high) > threshold:
        raise ValueError("the noise spreads wider than T on one side of the step")
    if min(high) - max(low) <= threshold:
        raise ValueError("a sample after the step within T of the estimate before it")
    cycles = rec.play(low + high)
    rec.idle(p.pre_guard_max + 4)
    rec.recovery(cycles[before], (min(low), max(low)), threshold)


def check(rec, params, summary, record):
    rec.check_recovery(summary, record, 1000)
    if summary["self_gates"] != params.shut_limit or summary["triggers"] != 0:
        raise ValueError(f"{summary['self_gates']} self-gating samples, SHUT_LIMIT expected")
