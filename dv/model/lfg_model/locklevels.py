"""Statistics of the phase-lock indicator on a noisy prompt, for choosing the lock levels."""

import math

import numpy as np

from .floatloop import effective_cn0

STEP = 2.0 ** -11
# Coherent SNR of 45 dB-Hz at 1 ms on one-bit samples, the case the levels are derived from
ACCURACY_GAMMA = effective_cn0(45.0) * 1e-3


def phase_density(phi, gamma):
    """Density of the prompt phase (radians) for a coherent SNR gamma = C/N0 T."""
    cosine = np.cos(phi)
    erfc = np.vectorize(math.erfc)
    return np.exp(-gamma) / (2 * np.pi) * (1 + np.sqrt(np.pi * gamma) * cosine * np.exp(gamma * cosine * cosine)
                                           * erfc(-np.sqrt(gamma) * cosine))


def error_pmf(gamma, costas, points=400_001):
    """Probabilities of |e_p| in bins of STEP cycles, up to a quarter cycle (Costas) or a half (pilot)."""
    top = 0.25 if costas else 0.5
    phi = np.linspace(-np.pi, np.pi, points)
    cycles = phi / (2 * np.pi)
    if costas:
        cycles = (cycles + 0.25) % 0.5 - 0.25
    bins = int(round(top / STEP))
    index = np.minimum((np.abs(cycles) / STEP).astype(int), bins - 1)
    pmf = np.bincount(index, weights=phase_density(phi, gamma), minlength=bins)
    return pmf / pmf.sum()


def indicator(gamma, costas, shift, iterations=200):
    """Stationary distribution of pli (values in cycles) and its transition matrix, pli' = pli + (|e| - pli) / 2^shift
    on independent integrations."""
    pmf = error_pmf(gamma, costas)
    bins = len(pmf)
    values = (np.arange(bins) + 0.5) * STEP
    alpha = 2.0 ** -shift
    following = np.minimum((((1 - alpha) * values[:, None] + alpha * values[None, :]) / STEP).astype(int), bins - 1)
    flat = (following + bins * np.arange(bins)[:, None]).ravel()
    matrix = np.bincount(flat, weights=np.tile(pmf, bins), minlength=bins * bins).reshape(bins, bins)
    density = np.zeros(bins)
    density[int(0.02 / STEP)] = 1.0
    # Tails below 1e-200 are cut, because subnormal values slow the products down a hundredfold
    matrix[matrix < 1e-200] = 0.0
    for _ in range(iterations):
        density = density @ matrix
        density[density < 1e-200] = 0.0
    return values, density, matrix


def summary(gamma, costas, shift, lock_on, lock_off):
    """Mean and deviation of pli in cycles, the share of integrations at or below lock_on, and the probability per
    integration that pli rises above lock_off (levels in cycles)."""
    values, density, matrix = indicator(gamma, costas, shift)
    mean = float(values @ density)
    deviation = math.sqrt(float(((values - mean) ** 2) @ density))
    on = int(round(lock_on / STEP))
    off = int(round(lock_off / STEP))
    loss = float(density[:off] @ matrix[:off, off:].sum(axis=1))
    return mean, deviation, float(density[:on].sum()), loss
