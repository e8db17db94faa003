"""Case reset_pulse: rst_n pulses low between two clock edges, high at every rising edge (it falls
after the falling clock edge and rises before the next rising edge). A pulse with a word waiting
on the stream (out_valid high, out_ready low), an event part-read, one in the FIFO and one open;
a pulse in the first release clock of another; a pulse in a clock whose word would have been
taken. Each clears every output at once; the flops leave reset after the second edge with rst_n
high, and events are read whole after each."""

NAME = "reset_pulse"
SEED = 2031
MAX_CYCLES = 6000


def build(rec, params):
    pre = params.pre_max // 3
    post = params.post_max // 3
    length = pre + 1 + post
    rec.settings(pre, post)
    rec.reset(3)
    rec.idle(2)
    rec.pulses = []

    def pulse(**pins):
        rec.pulses.append((len(rec.rows), rec.block.peek()))
        rec.reset_pulse(**pins)

    # Events on the stream with out_ready low, then high in some clocks, then low: a word waits.
    rec.ready = 0
    rec.samples(pre + 2)
    rec.samples(2 * length + 4, trig=[0, length + 1])
    rec.ready = 0.5
    rec.samples(6)
    rec.ready = 0
    rec.samples(3, trig=[0])
    block = rec.block
    if not block.queue or not block.streamed or not block.fifo or block.open is None:
        raise ValueError("expected a word waiting, an event part-read, one queued and one open")
    pulse(in_valid=1, in_trig=1)
    rec.ready = 0.7
    rec.samples(pre + length + 4, trig=[pre + 1])
    rec.drain()
    # A pulse in the first release clock of another, samples and triggers on both.
    rec.ready = 0
    rec.samples(pre + 2)
    rec.samples(length + 2, trig=[0])
    pulse(in_valid=1, in_trig=1)
    pulse(in_valid=1, in_trig=1)
    rec.ready = 1
    rec.samples(pre + length + 4, trig=[pre + 1])
    rec.drain()
    # A pulse in a clock with out_ready high: the word on the pins is not taken.
    rec.ready = 1
    rec.samples(pre + 2)
    rec.samples(post + 1, trig=[0])
    rec.samples_until(lambda events: events["header"] is not None, 4 * length)
    rec.samples(1)
    pulse(in_valid=1)
    rec.samples(pre + length + 4, trig=[pre + 1])
    rec.drain()


def check(rec, params, summary, record):
    del params
    lines = [line for line, _, _ in rec.rows]
    outs = [out for _, out, _ in rec.rows]
    for index, (cycle, before) in enumerate(rec.pulses):
        if not before["out_valid"] and index != 2:
            raise ValueError(f"pulse in cycle {cycle}: no word on the stream at its start")
        if index == 0 and (lines[cycle - 1]["out_ready"] or lines[cycle]["out_ready"]):
            raise ValueError(f"pulse in cycle {cycle}: out_ready high around it")
        if index == 3 and not (before["out_valid"] and lines[cycle]["out_ready"]):
            raise ValueError(f"pulse in cycle {cycle}: no word that would have been taken")
        # Every output 0 from the pulse through the first cycle out of reset.
        for offset in range(3):
            if any(outs[cycle + offset].values()):
                raise ValueError(f"pulse in cycle {cycle}: an output not 0 in cycle "
                                 f"{cycle + offset}")
        if lines[cycle]["rst_n"] or not lines[cycle]["rst_pulse"]:
            raise ValueError(f"pulse in cycle {cycle}: not a pulse")
    last = rec.pulses[-1][0]
    after = [event for event in record["read_events"] if event.trigger_cycle > last]
    if not after or summary["cut_by_reset"] < 3:
        raise ValueError("expected events read after the last pulse and samples cut by pulses")
