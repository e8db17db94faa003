"""Case settings_range: setting pins above their maxima, clamped at capture with config_error:
PRE = WINDOW_MAX + 1 (at reset release), HOLDOFF = HOLDOFF_MAX + 1 and POST = WINDOW_MAX + 1 each
alone, every pin at all ones (PRE = POST = WINDOW_MAX, HOLDOFF = HOLDOFF_MAX); no error at 0 and
at the maxima; pins changed between captures have no effect. A probe after each capture shows
the set in force: a pair at spacing PRE (and PRE + 1 when PRE is small), the decision latency
(POST + 4), a one-clock veto with triggers HOLDOFF and HOLDOFF + 1 after it; status_clear after
each clamp."""

NAME = "settings_range"
SEED = 4015
MAX_CYCLES = 6600


def pair(rec, pre):
    rec.idle(4)
    rec.train((0, pre))
    rec.drain()
    if pre < 8:
        rec.train((0, pre + 1))
        rec.drain()


def veto(rec, holdoff):
    """A one-clock veto at v; triggers at v + HOLDOFF (the last dead clock) and one after."""
    rec.idle(4)
    rec.cycle(veto=1, in_trig=int(holdoff == 0))
    if holdoff == 0:
        rec.trig()
    else:
        rec.train((holdoff - 1, holdoff))
    rec.drain()


def latency(rec):
    rec.idle(4)
    rec.trig()
    rec.drain()


def clear(rec):
    rec.cycle(status_clear=1)
    rec.idle(2)


def build(rec, params):
    wmax, hmax = params.window_max, params.holdoff_max
    wtop, htop = (1 << params.window_pin_w) - 1, (1 << params.holdoff_pin_w) - 1
    small = rec.win(3)
    # PRE above its maximum at reset release.
    rec.settings(pre_window=wmax + 1, post_window=small, veto_holdoff=2)
    rec.reset(3)
    rec.idle(2)
    pair(rec, wmax)
    veto(rec, 2)
    clear(rec)
    # HOLDOFF above its maximum.
    rec.capture(pre_window=small, post_window=small, veto_holdoff=hmax + 1)
    pair(rec, small)
    veto(rec, hmax)
    clear(rec)
    # Zero everywhere: no error.
    rec.capture(pre_window=0, post_window=0, veto_holdoff=0)
    pair(rec, 1)
    veto(rec, 0)
    # POST above its maximum.
    rec.capture(pre_window=small, post_window=wmax + 1, veto_holdoff=1)
    latency(rec)
    clear(rec)
    # Every pin at all ones: one trigger (its latency shows POST), a veto after it and
    # triggers HOLDOFF and HOLDOFF + 1 after the veto.
    rec.capture(pre_window=wtop, post_window=wtop, veto_holdoff=htop)
    rec.idle(4)
    rec.trig()
    rec.cycle(veto=1)
    rec.train((hmax - 1, hmax))
    rec.drain()
    clear(rec)
    # A legal set, then pins changed without a capture: the probe still sees the legal set.
    rec.capture(pre_window=2, post_window=small, veto_holdoff=3)
    rec.settings(pre_window=0, post_window=wmax + 1, veto_holdoff=0)
    pair(rec, 2)
    veto(rec, 3)
    # The maxima exactly: no error.
    rec.capture(pre_window=wmax, post_window=wmax, veto_holdoff=hmax)
    latency(rec)


def check(rec, params, summary, record):
    del rec, params, record
    if summary["config_error_rises"] != 4 or summary["vetoed"] < 5:
        raise ValueError(f"config_error should rise four times: {summary}")
