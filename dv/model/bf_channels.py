"""Plane-wave channel records synthesized from point targets and random scatterers."""

import numpy as np

import pst_bf_model as model

SAMPLES_PER_PERIOD = 4
PULSE_SIGMA = 2.0
PULSE_REACH = 4.0


def pulse(t, sigma=PULSE_SIGMA, period=SAMPLES_PER_PERIOD):
    return np.exp(-0.5 * (t / sigma) ** 2) * np.cos(2 * np.pi * t / period)


def geometry(job, elements=None):
    """Float geometry of a job exactly as its registers hold it."""
    elements = elements or model.ELEMENTS
    job = model.stored(job)
    angles = job["angles"]
    return {
        "xe": (np.arange(elements) - (elements - 1) / 2) * job["elem_pitch"] / 64,
        "sin": np.array(job["sin"][:angles]) / 32768,
        "cos": np.array(job["cos"][:angles]) / 32768,
        "time": np.array(job["time"][:angles]) / 64,
    }


def arrivals(job, x, z, elements=None):
    """Arrival time of each target's echo, shape (targets, angles, elements), in samples."""
    elements = elements or model.ELEMENTS
    g = geometry(job, elements)
    x = np.asarray(x, dtype=np.float64)[:, None, None]
    z = np.asarray(z, dtype=np.float64)[:, None, None]
    transmit = g["time"][None, :, None] + z * g["cos"][None, :, None] + x * g["sin"][None, :, None]
    receive = np.sqrt(z * z + (x - g["xe"][None, None, :]) ** 2)
    return transmit + receive


def synthesize(job, x, z, amplitude, elements=None, batch=256, sigma=PULSE_SIGMA,
               period=SAMPLES_PER_PERIOD):
    """Float records (angles, elements, record) holding the sum of every target's echo."""
    elements = elements or model.ELEMENTS
    job = model.stored(job)
    angles, record = job["angles"], job["record"]
    out = np.zeros(angles * elements * record)
    reach = int(np.ceil(PULSE_REACH * sigma))
    offsets = np.arange(-reach, reach + 2)
    row = (np.arange(angles)[:, None] * elements + np.arange(elements)[None, :]) * record
    x = np.asarray(x, dtype=np.float64)
    z = np.asarray(z, dtype=np.float64)
    amplitude = np.asarray(amplitude, dtype=np.float64)

    for first in range(0, len(x), batch):
        part = slice(first, first + batch)
        tau = arrivals(job, x[part], z[part], elements)
        index = np.floor(tau).astype(np.int64)[..., None] + offsets
        values = amplitude[part, None, None, None] * pulse(index - tau[..., None], sigma, period)
        keep = (index >= 0) & (index < record)
        flat = (row[None, :, :, None] + index)[keep]
        out += np.bincount(flat, weights=values[keep], minlength=out.size)
    return out.reshape(angles, elements, record)


def quantize(signal, peak):
    """Scale so that the largest magnitude becomes peak, round to 12 bits and count clipping."""
    top = np.max(np.abs(signal))
    scale = peak / top if top > 0 else 1.0
    scaled = np.rint(signal * scale)
    clipped = int(np.count_nonzero((scaled < -2048) | (scaled > 2047)))
    return np.clip(scaled, -2048, 2047).astype(np.int64), clipped


def scene(job, spec, rng, elements=None):
    """Point targets and scatterers of a case's channel description, as float arrays."""
    elements = elements or model.ELEMENTS
    job = model.stored(job)
    targets = np.array(spec.get("targets", []), dtype=np.float64).reshape(-1, 3)
    count = int(spec.get("scatterers", 0))
    x_first = job["x0"] / 64
    x_last = x_first + (job["lines"] - 1) * job["line_pitch"] / 64
    z_first = job["z0"] / 64
    z_last = z_first + (job["samples"] - 1) / 2
    sx = rng.uniform(min(x_first, x_last) - 8, max(x_first, x_last) + 8, count)
    sz = rng.uniform(z_first, z_last + 8, count)
    sa = rng.normal(0.0, spec.get("scatter_level", 0.05), count)
    x = np.concatenate([targets[:, 0], sx])
    z = np.concatenate([targets[:, 1], sz])
    amplitude = np.concatenate([targets[:, 2], sa])
    return x, z, amplitude
