"""Case shut_triggers: shut_step's baseline step under a train of triggered pulses. After the step
every sample self-gates against the old estimate; the pulses come with in_trig at a fixed
spacing, each trigger's hold ends well before the next pulse and each pulse falls within T before
its hold ends. A trigger pauses the shut count and does not clear it, so the self-gating samples
between the holds add up until the shut limit restarts the window; the window then fills from the
samples outside the trigger spans, and every sample from the Shut limit's bound on outside the
spans t - G .. t + H must be restored within T of zero. At the defaults: N = 4, T = 30, H = 100,
G = 4, the step from 0 to 120 at sample 400, a pulse of 3,000 LSB (decay 10 clocks) every 1,000
samples from sample 1,400."""

NAME = "shut_triggers"
SEED = 3118
MAX_CYCLES = 10100


def build(rec, params):
    p = params
    default = p.data_w > 8
    if default:
        before, after, sigma, threshold, hold = 400, 9600, 2.0, 30, 100
        first_gap, spacing, amplitude, rise, tau = 1000, 1000, 3000, 4, 10.0
    else:
        # The same at 8 bits and a hold of at most 15: a pulse that fits above the step, falls
        # within T in 5 clocks, and a spacing that leaves samples admitted between the pulses
        # once the window is full again.
        before, after, sigma, threshold, hold = 400, 3600, 0.5, 8, 15
        first_gap, spacing, amplitude, rise, tau = 6, 26, rec.level(0.5), 2, 2.0
    rec.start(avg_log2=min(4, p.avg_log2_max), gate_threshold=threshold,
              gate_hold=min(hold, p.hold_max), pre_guard=min(4, p.pre_guard_max))
    hold = rec.working["H"]
    low = rec.clip(rec.noise(before, sigma))
    level = 4 * threshold
    pulses = [(first, amplitude) for first in range(first_gap, after, spacing)]
    signal, triggers, _ = rec.train(after, level, pulses, rise, tau, sigma)
    high = rec.clip(signal)
    shape, trigger = rec.pulse_shape(amplitude, rise, tau)
    # The estimate before the step is a mean of samples before it, all admitted (their spread is
    # within T), the last of which clears the shut count; every sample after the step, pulses
    # included (they only rise above the step), lies more than T above any such mean, so nothing
    # is admitted until the restart (Recipe.recovery asserts each counted sample against that
    # bound). The samples between the pulses spread within T about the new level, so once the
    # window has filled from them they are admitted again and clear the count.
    quiet = [value for index, value in enumerate(high)
             if not any(first <= index < first + len(shape) for first, _ in pulses)]
    if max(low) - min(low) > threshold or max(quiet) - min(quiet) > threshold:
        raise ValueError("the noise spreads wider than T on one side of the step")
    if min(high) - max(low) <= threshold:
        raise ValueError("a sample after the step within T of the estimate before it")
    # Each trigger's hold ends before the next pulse starts, and the pulse falls within T of the
    # new level (below T less the noise's spread) before its hold ends.
    fall = next(index for index in range(trigger, len(shape))
                if shape[index] < threshold - (max(quiet) - min(quiet)))
    if fall - trigger > hold or trigger + hold >= spacing:
        raise ValueError(f"a pulse outlasts its trigger's hold ({fall - trigger} clocks, H = "
                         f"{hold}) or a hold reaches the next pulse")
    # Every stretch of counted samples (from the step to the first trigger, between two trigger
    # holds) is shorter than SHUT_LIMIT: only their sum across the holds reaches the limit.
    stretches = [first_gap + trigger] + [spacing - 1 - hold] * (len(triggers) - 1)
    if max(stretches) >= p.shut_limit:
        raise ValueError(f"a stretch of {max(stretches)} counted samples reaches SHUT_LIMIT alone")
    cycles = rec.play(low + high, trig=[before + index for index in triggers])
    rec.idle(p.pre_guard_max + 4)
    rec.recovery(cycles[before], (min(low), max(low)), threshold)
    paused = [cycles[before + index] for index in triggers
              if cycles[before + index] < rec.recover["restart"]]
    if len(paused) < 2:
        raise ValueError(f"{len(paused)} trigger holds before the restart, two at least wanted")


def check(rec, params, summary, record):
    rec.check_recovery(summary, record, 4000 if params.data_w > 8 else 800)
    if summary["restarts"] != 1 or summary["triggers"] < 8:
        raise ValueError(f"one restart and a train of triggers expected: {summary}")
