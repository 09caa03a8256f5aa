"""Synthetic RF frames: cardiac speckle with a known axial shift, and smooth random fields."""

import math

import numpy as np
from scipy import ndimage, signal

CENTRE_FREQUENCY = 3.5e6
SAMPLE_RATE = 20e6
FRACTIONAL_BANDWIDTH = 0.6
BANDWIDTH_LEVEL_DB = -6
BEAM_SIGMA_LINES = 0.8
SHIFT_PAD = 64
TARGET_RMS = 400
SAMPLE_LIMIT = 2047


def pulse():
    cutoff = signal.gausspulse("cutoff", fc=CENTRE_FREQUENCY, bw=FRACTIONAL_BANDWIDTH,
                               bwr=BANDWIDTH_LEVEL_DB, tpr=-60)
    half = int(math.ceil(cutoff * SAMPLE_RATE))
    time = np.arange(-half, half + 1) / SAMPLE_RATE
    return signal.gausspulse(time, fc=CENTRE_FREQUENCY, bw=FRACTIONAL_BANDWIDTH,
                             bwr=BANDWIDTH_LEVEL_DB)


def rf_lines(rng, lines, width):
    """Beamformed RF of independent Gaussian scatterers, `lines` by `width` samples."""
    taps = pulse()
    half = len(taps) // 2
    margin = int(math.ceil(4 * BEAM_SIGMA_LINES)) + 1
    scatterers = rng.standard_normal((lines + 2 * margin, width + 2 * half))
    axial = signal.fftconvolve(scatterers, taps[None, :], mode="valid", axes=1)
    beam = ndimage.gaussian_filter1d(axial, BEAM_SIGMA_LINES, axis=0, mode="constant",
                                     truncate=4.0)
    return beam[margin:margin + lines]


def shift_axial(rf, shift):
    """Delay every line by `shift` samples with a phase ramp, so out[s] = in[s - shift]."""
    width = rf.shape[1]
    spectrum = np.fft.rfft(rf, axis=1)
    ramp = np.exp(-2j * np.pi * np.fft.rfftfreq(width) * shift)
    return np.fft.irfft(spectrum * ramp[None, :], width, axis=1)


def quantize(frame, scale):
    return np.clip(np.rint(frame * scale), -SAMPLE_LIMIT, SAMPLE_LIMIT).astype(np.int64)


def rms_scale(frame, rms=TARGET_RMS):
    return rms / math.sqrt(float(np.mean(frame * frame)))


def speckle_pair(rng, lines, samples, shift):
    # The ramp wraps around the padded line, so the pad keeps the wrapped ends out of the frame
    rf = rf_lines(rng, lines, samples + 2 * SHIFT_PAD)
    moved = shift_axial(rf, shift)
    window = slice(SHIFT_PAD, SHIFT_PAD + samples)

    # One scale for both frames keeps the search frame an exact shifted copy
    scale = rms_scale(rf[:, window])
    return quantize(rf[:, window], scale), quantize(moved[:, window], scale)


def smooth_field(rng, lines, samples, sigma_lines, sigma_samples, rms=TARGET_RMS):
    margin_lines = int(math.ceil(4 * sigma_lines)) + 1
    margin_samples = int(math.ceil(4 * sigma_samples)) + 1
    noise = rng.standard_normal((lines + 2 * margin_lines, samples + 2 * margin_samples))
    field = ndimage.gaussian_filter(noise, (sigma_lines, sigma_samples), mode="constant")
    frame = field[margin_lines:margin_lines + lines, margin_samples:margin_samples + samples]
    return quantize(frame, rms_scale(frame, rms))
