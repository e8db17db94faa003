"""Case k_m_extremes: k = 1 and RISE_MAX, m = 0 (triangle), 1 and FLAT_MAX, so l reaches
LINE2_DELAY_MAX and both delay lines run at delay 1 (bypass register) and at their full depth:
exponential pulses with M matched (2^sh = k (M + 1)) on low noise, each setting long enough for the
filter to fill, a trigger on each pulse taking the middle of its flat top."""

import math

NAME = "k_m_extremes"
SEED = 3005
MAX_CYCLES = 6000
J = 6


def settings_list(params):
    k_max, m_max = params.rise_max, params.flat_max
    return [(1, 0), (1, 1), (1, m_max), (2, 0), (k_max, 0), (k_max, 1), (k_max, m_max)]


def build(rec, params):
    decay = ((1 << J) - 1) << params.decay_frac
    tau = -1.0 / math.log(1.0 - 2.0 ** -J)
    rec.start()
    for k, m in settings_list(params):
        shift = int(round(math.log2(k))) + J
        ratio = k * (1 << J) / (1 << shift)
        span = 2 * k + m
        length = max(span + 40, 60)
        second = max(span // 2, 3)
        amplitude = int(0.4 * params.data_max / ratio)
        rec.capture(rise=k, flat=m, decay=decay, trap_shift=shift,
                    energy_shift=rec.energy_shift_for(shift), peak_delay=k - 1 + m // 2)
        samples = rec.exponentials(length, [(0, amplitude), (second, -amplitude // 2)], tau,
                                   noise=0.3)
        rec.play(samples, trig=[0, second])
        rec.idle(2)
    rec.idle(6)


def check(rec, params, summary, record):
    del summary
    lines = {(epoch.k, epoch.m): epoch for epoch in record["epochs"] if epoch.samples}
    for k, m in settings_list(params):
        epoch = lines.get((k, m))
        if epoch is None or epoch.survived < 2 * k + m:
            raise ValueError(f"k {k} m {m}: the filter never filled")
    del rec
