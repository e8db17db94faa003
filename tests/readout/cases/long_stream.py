"""Case long_stream: one long random stream with no reset inside it: several hundred events of
random PRE, POST and length (lone triggers, retriggers, trigger trains cut at MAX_EVENT with the
count saturated), out_ready random and twice held low long enough to fill the FIFO and the ring
(truncated closes, lost samples, thousands of drops), settings changed at a few flushes,
status_clear now and then and once each time both counters have counted far, one time_clear
late in the run. Events and drops are counted well past 2^5 and every descriptor FIFO entry is
written many times with varied content."""

NAME = "long_stream"
SEED = 2024
MAX_CYCLES = 1 << 16


def random_settings(rng, params, band):
    """PRE and POST in a band: short, medium, long or anywhere; now and then PRE out of range
    (clamped)."""
    limit = 1 << params.setting_w
    pre_top = [params.pre_max // 16, params.pre_max // 4, params.pre_max, params.pre_max][band]
    pre = int(rng.integers(0, pre_top + 1))
    if band != 0 and rng.random() < 0.15:
        pre = int(rng.integers(params.pre_max + 1, limit))
    bounds = [(1, max(1, params.post_max // 48)), (params.post_max // 48, params.post_max // 6),
              (params.post_max // 3, 2 * params.post_max // 3), (0, params.post_max)][band]
    post = int(rng.integers(bounds[0], bounds[1] + 1))
    return pre, post


def event_triggers(rng, params, post):
    """Trigger offsets of one event from its first trigger: a lone trigger, a few retriggers,
    many, or a dense train that reaches MAX_EVENT and saturates the count."""
    kind = rng.random()
    if post == 0 or kind < 0.45:
        return [0], post + 1
    train = kind > 0.96
    spacing_max = max(1, min(post, 7)) if train else post
    count = 300 if train else int(rng.integers(2, 40 if kind < 0.8 else 160))
    offsets = [0]
    for _ in range(count - 1):
        offsets.append(offsets[-1] + int(rng.integers(1, spacing_max + 1)))
        if offsets[-1] >= params.max_event:
            break
    return offsets, offsets[-1] + post + 1


def build(rec, params):
    rng = rec.rng
    # The default set takes the whole budget; the reduced set, whose FIFO and counters are
    # small, a shorter run.
    length = min(MAX_CYCLES, 32 * params.buf_samples)
    cycles = length - (params.pre_max + params.post_max + params.buf_samples
                       + 4 * params.desc_depth + 128)
    bands = [0, 0, 0, 0, 1, 1, 1, 2, 2, 3]
    rng.shuffle(bands)
    pre, post = random_settings(rng, params, 1)
    captured = (min(pre, params.pre_max), min(post, params.post_max))
    rec.settings(pre, post)
    rec.reset(3)
    valid = 1.0
    # out_ready held low twice for longer than the ring lasts.
    stalls = [cycles // 4, 5 * cycles // 8]
    # Flushes with new settings at random points before the time clear.
    time_clear_at = 7 * cycles // 8
    flushes = sorted(int(rng.integers(0, time_clear_at)) for _ in bands)
    cleared_time = False
    # status_clear once both counters have counted this far since the last clear; at random
    # only while they are low (so the far counts are still reached).
    stored_far = 1 << max(1, min(params.count_w - 1, 7))
    dropped_far = 1 << max(1, min(params.count_w - 1, 9))
    while len(rec.rows) < cycles:
        block = rec.block
        if block.events_stored >= stored_far and block.events_dropped >= dropped_far:
            rec.cycle(status_clear=1, in_valid=1)
            rec.samples(2)
            continue
        if stalls and len(rec.rows) >= stalls[0]:
            stalls.pop(0)
            rec.ready = 0
            span = params.buf_samples + params.max_event
            rec.samples(span, trig=[index for index in range(span) if rng.random() < 0.5])
            rec.ready = 1
            continue
        if not cleared_time and len(rec.rows) >= time_clear_at:
            # Short windows after the time clear, so that many events close with small stamps.
            cleared_time = True
            pre, post = random_settings(rng, params, 0)
            rec.settings(pre, post)
            captured = (pre, post)
            rec.flush(in_valid=1)
            rec.cycle(time_clear=1, in_valid=1)
            continue
        if flushes and len(rec.rows) >= flushes[0]:
            flushes.pop(0)
            pre, post = random_settings(rng, params, bands.pop())
            rec.settings(pre, post)
            captured = (min(pre, params.pre_max), min(post, params.post_max))
            rec.flush(in_valid=int(rng.random() < valid), in_trig=int(rng.random() < 0.3))
            continue
        choice = rng.random()
        if choice < 0.04:
            valid = float(rng.choice([0.7, 0.95, 1.0, 1.0]))
        elif choice < 0.10:
            rec.ready = float(rng.choice([0.5, 0.8, 1.0, 1.0, 1.0]))
        elif choice < 0.12:
            if block.events_dropped == 0 and block.events_stored < stored_far // 8:
                rec.cycle(status_clear=1, in_valid=1, in_trig=int(rng.random() < 0.5))
        elif choice < 0.13:
            rec.cycle(in_trig=1)
        else:
            # Samples up to the next event, then its triggers and its post part.
            gap = int(rng.integers(0, 24 if rng.random() < 0.8 else captured[0] + 8))
            offsets, span = event_triggers(rng, params, captured[1])
            rec.samples(gap, valid=valid)
            rec.samples(span, trig=offsets, valid=valid)
    rec.ready = 1
    rec.samples(params.pre_max + params.post_max + 2)
    rec.drain()


def check(rec, params, summary, record):
    del rec
    counts = [event.trig_count for event in record["read_events"]]
    lengths = [event.length for event in record["read_events"]]
    wanted = 300 if params.buf_samples >= 2048 else 50
    if summary["read"] < wanted or summary["dropped"] < params.buf_samples // 2:
        raise ValueError(f"expected several hundred events read and many drops: {summary}")
    if not summary["lost"] or not summary["truncated"] or params.max_event not in lengths:
        raise ValueError(f"expected lost samples, truncated and MAX_EVENT events: {summary}")
    if params.max_event >= 255 and 255 not in counts:
        raise ValueError("no event with its trigger count saturated")
