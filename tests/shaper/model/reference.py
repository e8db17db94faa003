"""opah-shaper accuracy reference: SciPy float64 sosfilt with the quantized coefficients.

Also the specification's worst-case internal rounding error (error_bound) and small float design
helpers for the checks and cases.
"""

import math

import numpy as np
from scipy import signal


def quantize_coef(params, value):
    """A real coefficient as a COEF_W-bit word, rounded to nearest; out of range is an error."""
    word = math.floor(value * params.coef_one + 0.5)
    if not params.coef_min <= word <= params.coef_max:
        raise ValueError(f"coefficient {value} outside the Q{params.coef_w - params.coef_frac - 1}."
                         f"{params.coef_frac} range")
    return word


def quantize_sos(params, sos):
    """SciPy sos rows (b0 b1 b2 a0 a1 a2) as coefficient sets (b0, b1, b2, a1, a2), a0 divided
    out."""
    sets = []
    for row in np.atleast_2d(np.asarray(sos, dtype=np.float64)):
        b0, b1, b2, _, a1, a2 = (float(value) / float(row[3]) for value in row)
        sets.append(tuple(quantize_coef(params, value) for value in (b0, b1, b2, a1, a2)))
    return sets


def sos_from_coefsets(params, coefsets):
    """The exactly quantized filter as float64 sos rows (c / 2^COEF_FRAC)."""
    scale = float(params.coef_one)
    return np.array([[b0 / scale, b1 / scale, b2 / scale, 1.0, a1 / scale, a2 / scale]
                     for (b0, b1, b2, a1, a2) in coefsets],
                    dtype=np.float64)


def sosfilt_reference(params, coefsets, samples):
    """float64 sosfilt of the samples (output LSB units) with the quantized coefficients."""
    return signal.sosfilt(sos_from_coefsets(params, coefsets), np.asarray(samples, np.float64))


def pole_radius(params, coefs):
    """Largest pole magnitude of one section."""
    _, _, _, a1, a2 = coefs
    return float(max(abs(np.roots([1.0, a1 / params.coef_one, a2 / params.coef_one])), default=0.0))


def _impulse_l1(sos, radius):
    """L1 norm of a stable sos cascade's impulse response, run until it has decayed."""
    if sos.shape[0] == 0:
        return 1.0
    length = int(min(80.0 / max(1.0 - radius, 1e-6), 4.0e6)) + 1000
    impulse = np.zeros(length)
    impulse[0] = 1.0
    response = signal.sosfilt(sos, impulse)
    return float(np.sum(np.abs(response)))


def rounding_gains(params, coefsets):
    """||g_k||_1 for every section k: 1/A_k(z) followed by sections k+1 .. SECTIONS."""
    sos = sos_from_coefsets(params, coefsets)
    radii = [pole_radius(params, coefs) for coefs in coefsets]
    gains = []
    for index in range(len(coefsets)):
        path = sos[index:].copy()
        path[0, 0:3] = (1.0, 0.0, 0.0)
        radius = max(radii[index:])
        gains.append(math.inf if radius >= 1.0 else _impulse_l1(path, radius))
    return gains


def error_bound(params, coefsets):
    """The specification's worst-case internal rounding error at the output, in output LSB:
    sum over the sections of 2^-(GUARD_W+1) x ||g_k||_1 (output rounding's 0.5 LSB not included)."""
    return sum(rounding_gains(params, coefsets)) * 2.0**-(params.guard_w + 1)


def recursive_l1(radius, angle):
    """||1/A||_1 of a section with a conjugate pole pair (the specification's error table)."""
    sos = np.array([[1.0, 0.0, 0.0, 1.0, -2.0 * radius * math.cos(angle), radius * radius]])
    return _impulse_l1(sos, radius)


def section_sos(pole_radius_value, pole_angle, zero_radius, zero_angle, gain=1.0):
    """One float sos row from a conjugate pole pair and zero pair (angle 0: double real)."""
    b = gain * np.array([1.0, -2.0 * zero_radius * math.cos(zero_angle), zero_radius**2])
    a = np.array([1.0, -2.0 * pole_radius_value * math.cos(pole_angle), pole_radius_value**2])
    return np.concatenate([b, a])


def scale_peak(sos, target=0.9):
    """Scale each section's numerator so the L1 norm of the cascade's impulse response up to that
    section is `target`: no section output can then exceed target x the input's peak."""
    sos = np.array(sos, dtype=np.float64)
    for index in range(sos.shape[0]):
        radius = max(float(max(abs(np.roots(row[3:6])), default=0.0)) for row in sos[:index + 1])
        gain = _impulse_l1(sos[:index + 1], radius)
        sos[index, 0:3] *= target / gain
    return sos


def random_stable_sos(rng, sections, max_radius=0.999, min_angle=math.pi / 16, min_radius=0.3):
    """Random stable sections: conjugate pole pairs, zeros on or inside the unit circle."""
    rows = []
    for _ in range(sections):
        radius = float(rng.uniform(min_radius, max_radius))
        angle = float(rng.uniform(min_angle, math.pi - min_angle))
        zero_radius = float(rng.uniform(0.0, 1.0))
        zero_angle = float(rng.uniform(0.0, math.pi))
        rows.append(section_sos(radius, angle, zero_radius, zero_angle))
    return np.array(rows)
