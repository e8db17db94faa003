"""Case poisson_mid: a Poisson trigger train (a trigger with probability p = 0.1 = 1 / (PRE +
POST) each clock, fixed seed), PRE 4, POST 6, HOLDOFF 3, with a random veto (pulses of 1 .. 6
clocks starting with probability 0.002 a clock); the accepted fraction of the live triggers
against (1 - p)^(PRE + POST)."""

NAME = "poisson_mid"
SEED = 4017
MAX_CYCLES = 4200
RATE = 0.1


def build(rec, params):
    del params
    rec.windows(4, 6, holdoff=3)
    rec.reset(3)
    rec.idle(2)
    rec.poisson = (RATE, 4, 6)
    rec.bernoulli(4000, RATE, veto_rate=0.002, veto_len=(1, 6))
    rec.drain()


def check(rec, params, summary, record):
    del rec, params, record
    poisson_check(summary, 300)


def poisson_check(summary, least):
    """The live accepted fraction within 5 binomial standard deviations of the theory."""
    theory = float(summary["accepted_fraction_theory"])
    live = summary["accepted"] + summary["pileup"]
    measured = summary["accepted"] / live
    sigma = (theory * (1 - theory) / live) ** 0.5
    if summary["decided"] < least or abs(measured - theory) > 5 * sigma + 0.01:
        raise ValueError(f"accepted fraction {measured:.4f} against {theory:.4f}: {summary}")
