"""Case trains: trains of 3 to 12 triggers closer than both windows (PRE = POST = 6, regular
spacing 1 .. 5 and random spacing below 6: all piled up); trains spaced between the windows,
PRE 3 < spacing <= POST 8 (each piled up by its post window, the last accepted) and POST 3 <
spacing <= PRE 8 (the first accepted, the others piled up by their pre window)."""

NAME = "trains"
SEED = 4004
MAX_CYCLES = 2500


def train(rec, spacings):
    offsets = [0]
    for spacing in spacings:
        offsets.append(offsets[-1] + spacing)
    rec.train(offsets)


def build(rec, params):
    del params
    rng = rec.rng
    rec.windows(6, 6, holdoff=0)
    rec.reset(3)
    rec.idle(2)
    for spacing in range(1, 6):
        rec.idle(14)
        train(rec, [spacing] * int(rng.integers(2, 11)))
    for _ in range(8):
        rec.idle(14)
        train(rec, [int(value) for value in rng.integers(1, 6, int(rng.integers(2, 12)))])
    rec.drain()
    for pre, post in ((3, 8), (8, 3)):
        rec.windows(pre, post)
        rec.flush()
        for spacing in range(4, 9):
            rec.idle(20)
            train(rec, [spacing] * int(rng.integers(2, 8)))
        for _ in range(4):
            rec.idle(20)
            train(rec, [int(value) for value in rng.integers(4, 9, int(rng.integers(2, 8)))])
        rec.drain()


def check(rec, params, summary, record):
    del rec, params
    if summary["pileup_pre_only"] < 20 or summary["pileup_post_only"] < 20 \
            or summary["accepted"] < 16 or summary["decided"] != summary["triggers"]:
        raise ValueError(f"piled-up trains by both windows expected: {summary}")
