"""Case windows_max: PRE = POST = WINDOW_MAX (pins at the maximum, no clamp): a pair at spacing
WINDOW_MAX (both piled up: on the edge of both windows) and a pair at WINDOW_MAX + 1 (both
accepted); decisions WINDOW_MAX + 4 after their triggers."""

NAME = "windows_max"
SEED = 4007
MAX_CYCLES = 6000


def build(rec, params):
    top = params.window_max
    rec.windows(top, top, holdoff=0)
    rec.reset(3)
    rec.idle(2)
    rec.idle(3)
    rec.train((0, top))
    rec.idle(2 * top + 2)
    rec.train((0, top + 1))
    rec.drain()


def check(rec, params, summary, record):
    del rec, record
    if (summary["pileup"], summary["accepted"], summary["config_error_rises"]) != (2, 2, 0) \
            or summary["latency_clocks"] != f"{params.window_max + 4}..{params.window_max + 4}":
        raise ValueError(f"two piled-up and two accepted at WINDOW_MAX expected: {summary}")
