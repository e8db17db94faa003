"""Case settings: out-of-range PRE at reset release (clamped, config_error from the third clock
out of reset), cleared by status_clear; pins changed without a capture have no effect; captures
at a flush with only PRE, only POST and both at all ones (each clamped, config_error), at their
largest legal values and at zero (no error)."""

NAME = "settings"
SEED = 2012
MAX_CYCLES = 6000


def captures(params):
    top = (1 << params.setting_w) - 1
    return [(params.pre_max + 1, 0), (1, top), (top, 1), (params.pre_max, params.post_max),
            (0, 0), (top, top)]


def window(rec, pre, post):
    """One lone window with enough history; the next capture's flush comes after its header."""
    rec.samples(pre + 2)
    rec.samples(post + 4, trig=[0])


def build(rec, params):
    def clamp(pre, post):
        return min(pre, params.pre_max), min(post, params.post_max)

    first, *others = captures(params)
    rec.settings(*first)
    rec.reset(3)
    rec.idle(2, window_pre=first[0], window_post=first[1])
    window(rec, *clamp(*first))
    rec.cycle(status_clear=1)
    # Pins change, no capture: the window keeps the captured values.
    rec.settings(1, 1)
    window(rec, *clamp(*first))
    for pre, post in others:
        rec.settings(pre, post)
        rec.drain()
        rec.flush()
        rec.settings(0, 0)
        window(rec, *clamp(pre, post))
        rec.cycle(status_clear=1)
    rec.drain()


def check(rec, params, summary, record):
    del summary
    lengths = [event.length for event in record["read_events"]]
    want = []
    for pre, post in [captures(params)[0]] + captures(params):
        want.append(min(pre, params.pre_max) + 1 + min(post, params.post_max))
    if lengths != want:
        raise ValueError(f"window lengths {lengths}, expected {want}")
    errors = [out["config_error"] for _, out, _ in rec.rows]
    rises = sum(1 for left, right in zip(errors, errors[1:]) if right and not left)
    if rises != 4:
        raise ValueError(f"config_error should rise four times, rose {rises}")
