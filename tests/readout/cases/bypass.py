"""Case bypass: windows whose last sample E is still in the combining register when the stream
wants the word holding it (E even, no later sample written yet), and the same with sample E + 1
written in exactly that clock (the RAM writes the word being wanted), a clock earlier and a clock
later; lengths 1 to 6 from even and odd starts, out_ready high, the buffer empty at each trigger.
"""

NAME = "bypass"
SEED = 2021
MAX_CYCLES = 6000


def build(rec, params):
    rec.reset(3)
    rec.idle(2)
    for length in range(1, 7):
        post = length - 1
        rec.settings(0, post)
        rec.flush()
        # The word holding E issues 4 + ceil(L/2) clocks after E was on the pins.
        wanted = 2 + (length + 1) // 2
        for parity in (0, 1):
            for gap in (wanted - 1, wanted, wanted + 1, 3 * wanted + 8):
                # After the drain every sample is written: the next is number W.
                lead = 1 + (rec.block.write_ptr + 1 + post + parity) % 2
                rec.samples(lead)
                rec.samples(post + 1, trig=[0])
                rec.idle(gap)
                rec.samples(1)
                rec.drain()


def check(rec, params, summary, record):
    del rec, params
    events = record["read_events"]
    if len(events) != 48 or summary["dropped"] or summary["truncated"]:
        raise ValueError(f"expected 48 whole events: {summary}")
    ends = [event.end % 2 for event in events]
    starts = {event.start % 2 for event in events}
    if ends != ([0] * 4 + [1] * 4) * 6 or starts != {0, 1}:
        raise ValueError("expected even and odd starts and ends")
