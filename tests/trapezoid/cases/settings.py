"""Case settings: every setting out of range (rise 0, RISE_MAX + 1 and all ones; flat, both
shifts and peak_delay above their maximum and all ones), each clamped at its capture with
config_error; every setting at its maximum (no error); decay 0, 1 and all ones (always legal);
status_clear in the clamping flush clock (the clamp wins) and in the next clock (cleared); the
setting pins changed between captures (no effect)."""

import math

NAME = "settings"
SEED = 3012
MAX_CYCLES = 6000


def build(rec, params):
    p = params
    widths = {"rise": p.rise_pin_w, "flat": p.flat_pin_w, "trap_shift": p.shift_pin_w,
              "energy_shift": p.shift_pin_w, "peak_delay": p.peak_pin_w}
    k, m, j = (16, 8, 4) if p.rise_max >= 16 else (4, 2, 2)
    decay = ((1 << j) - 1) << p.decay_frac
    tau = -1.0 / math.log(1.0 - 2.0 ** -j)
    shift = int(math.log2(k)) + j
    base = {"rise": k, "flat": m, "decay": decay, "trap_shift": shift,
            "energy_shift": rec.energy_shift_for(shift), "peak_delay": k - 1 + m // 2}
    span = 2 * k + m + 12
    rec.start(**base)
    rec.captures = []

    def run(clear_with=False, clear_after=False, length=span, **values):
        rec.settings(**dict(base, **values))
        rec.captures.append((rec.now, dict(values, clear_after_mark=clear_after)))
        rec.flush(status_clear=int(clear_with))
        if clear_after:
            rec.cycle(status_clear=1)
        samples = rec.exponentials(length, [(0, p.data_max // 3)], tau, noise=0.3)
        rec.play(samples, trig=[0])
        rec.cycle(status_clear=1)
        rec.idle(2)

    maxima = {"rise": p.rise_max, "flat": p.flat_max, "trap_shift": p.shift_max,
              "energy_shift": p.shift_max, "peak_delay": p.peak_max}
    run(rise=0)
    run(rise=p.rise_max + 1)
    run(rise=(1 << widths["rise"]) - 1)
    for name in ("flat", "trap_shift", "energy_shift"):
        run(**{name: maxima[name] + 1})
        run(**{name: (1 << widths[name]) - 1})
    run(peak_delay=p.peak_max + 1, length=p.peak_max + 8)
    run(peak_delay=(1 << widths["peak_delay"]) - 1, clear_with=True, length=p.peak_max + 8)
    run(flat=p.flat_max + 1, clear_after=True)
    # Every setting at its maximum, and the decay extremes: no error.
    run(**maxima)
    for value in (0, 1, p.decay_all_ones):
        run(decay=value)
    # Pins changed between captures have no effect.
    rec.capture(**base)
    samples = rec.exponentials(span, [(0, p.data_max // 3)], tau)
    rec.play(samples[:span // 2], trig=[0])
    rec.settings(rise=1, flat=0, decay=0, trap_shift=0, peak_delay=0)
    rec.play(samples[span // 2:])
    rec.idle(6)


def check(rec, params, summary, record):
    del summary
    epochs = {epoch.capture_cycle: epoch for epoch in record["epochs"]}
    outs = [out for _, out, _ in rec.rows]
    for cycle, values in rec.captures:
        epoch = epochs[cycle]
        wants_error = any(values.get(name, 0) > limit for name, limit in
                          (("rise", params.rise_max), ("flat", params.flat_max),
                           ("trap_shift", params.shift_max), ("energy_shift", params.shift_max),
                           ("peak_delay", params.peak_max))) or values.get("rise", 1) == 0
        if epoch.clamped != wants_error or outs[cycle + 2]["config_error"] != wants_error:
            raise ValueError(f"capture at {cycle} {values}: clamp {epoch.clamped}, "
                             f"config_error {outs[cycle + 2]['config_error']}")
        if values.get("clear_after_mark") and outs[cycle + 3]["config_error"]:
            raise ValueError(f"capture at {cycle}: status_clear a clock later did not clear")
    last = record["epochs"][-1]
    if last.k == 1 or last.values["peak_delay"] == 0:
        raise ValueError("pins between captures changed the working set")
