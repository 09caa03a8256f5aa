#!/usr/bin/env python3
"""Build the memory image, testbench script and expected results of a beamformer case.

A case is a JSON object with these keys:

  seed        integer seed of every random choice
  testbench   {"latency": cycles, "write_latency": cycles, "stall": percent, "clocked_start":
              edges}, all optional. With clocked_start the clock runs with rst_n high for that
              many edges from the random start state before the power-on reset.
  size        "full" for a case that needs the full build, which runs in Verilator only. Every
              other case is generated for the build that --sizes names.
  description why the case runs at full size, or anything else worth knowing about it
  checks      any of "exact", "accuracy", "throughput", "traffic" ("exact" is always on).
              "traffic" compares every read and write address with the traffic rules, job by job.
  throughput  {"start": mark, "end": mark, "frames": count} for the throughput check
  jobs        named register sets, keys as in JOB_DEFAULTS, lengths in samples:
    lines, samples, degrees (one steering angle per transmit), time (t_a per angle), elem_pitch,
    line_pitch, x0 (default centres the lines), z0, fnum
    window      16-sample multiple, "auto" (the sufficient length), "tight" (the shortest with no
                overflow on this job's data) or "tight-1" (one word shorter than that)
    shift       integer, or "auto": the smallest shift that keeps the largest sum below peak, or
                one less than the smallest that avoids saturation when saturate is true
    weights     "hann", "cosine", "random" (one zero entry) or 32 integers
    record      record length R, or "auto": the highest window end plus record_margin
    channels    {"kind": "random", "range": [low, high]} or {"kind": "targets", "targets":
                [[x, z, amplitude], ...], "scatterers": n, "scatter_level": sigma, "noise": sigma,
                "peak": largest quantized sample, "pulse_period" and "pulse_sigma": the echo's
                period and Gaussian width in samples, 4 and 2 by default}
    raw         register fields set after everything else, in register units
    out_tail    bytes of every output line past 2S that must stay untouched
    ch_gap      bytes added to the channel pitch and the angle stride
    at_top      true to place the channel records so that the last one ends exactly at 2^40
  steps       the program, a list of one-key objects run in order:
    {"push": job, "tag": t, "status": s}   load the job's registers and push it. s is "done"
                                           (default), "read_error", "write_error", "aborted" or
                                           "reset" (the job is cut by a reset and posts nothing).
                                           "mark": name puts a timing mark right before the push,
                                           and "abort": true sets the abort bit in the same write.
                                           "overflow": true or false requires the model's overflow
                                           count of the job to be nonzero or zero.
                                           "out_top": true places the frame so that it ends exactly
                                           at 2^40 (its pitch must be 2S), and "out_at": address
                                           puts its frame there. "then_write": [addr, data]
                                           writes a register in the access right after the push.
    {"load": job}                          load the job's registers without a push
    {"refuse": job, "field": f, "value": v, "reason": r}
                                           load the job with one field changed and expect the push
                                           to be refused for reason r (a push_refusals name, or
                                           "queue_full" for an unchanged valid job). The sticky
                                           bit is checked and cleared unless "keep" is true.
                                           "past_top": "ch" or "out" moves the channel base or the
                                           frame base one unit past the highest one allowed.
    {"wait": n, "timeout": cycles}         poll until the completion queue holds n entries, by
                                           default for three times the estimate of every job so far
    {"pop": n}                             pop n completions, expected in push order
    {"pop_empty": n}                       pop n times from an empty queue
    {"abort": 1}                           software abort
    {"read_error": {"job", "band", "angle", "element", "word", "beat"}}
                                           error on the window word of that load (word counts from
                                           the window start and must lie inside the record), on
                                           its first beat or, with "beat": 1, its second. "beat":
                                           "last" takes the first beat from that word on that
                                           ends a 256-byte block, which ends its burst
    {"write_error": {"tag", "line", "band", "burst"}}
                                           error on the first burst of that line segment, or on
                                           the burst that starts "burst" 256-byte blocks later
    {"delay": n}, {"reset": n}, {"reset_apb_first": 1}, {"mark": name}, {"wait_irq": cycles}
    {"latency": n}, {"write_latency": n}   change the memory's read or write latency from here on
    {"reset_on": {"traffic": "ar", "aw" or "now", "count": n, "cycles": c, "first_write": [a, d]}}
                                           reset once n more AR or AW handshakes have happened, with
                                           that traffic still in flight, then write d to a in the
                                           first cycle after rst_n rises (an ID read without it)
    {"hold": tag}                          hold the write response of that push's last burst, or
                                           with "line", "band" and "burst" of that burst
    {"aim": offset, access}                release the held response in a cycle Y and put the
                                           access's setup phase in Y + offset, where "post" in
                                           offset stands for the measured latency from the last
                                           write response to the completion's posting. With
                                           "release": "r" the aim releases the R channel, held off
                                           before, so that its first beat (an armed read error)
                                           comes in Y, and "rb" releases both in Y. The access
                                           is "push": job with "tag" (and "refused": true for a
                                           refused push), "pop": 1 or "empty", "abort": 1,
                                           "write": [addr, data], "read": [addr, expect, mask] or
                                           "none": 1. "expect": ["post", "start:offset"] checks
                                           right after the access as expect_post and expect_start.
    {"calibrate_post": 1}                  release the held response, measure that latency by irq
    {"calibrate_start": 1}                 after a push to an idle block, measure the cycles from
                                           the start condition to the job's first AR
    {"expect_post": 1}                     after an aim, check by irq that the completion was posted
                                           in the aimed cycle. An aim's "start:offset" check finds
                                           the cycle the next job's start condition held from its
                                           first AR and compares it with Y + offset.
    {"read": [addr, expect, mask]}, {"write": [addr, data]}, {"poll": [addr, expect, mask, cycles]}
    {"irq": level}                         irq two cycles after the access before, or "rise" or
                                           "fall" for an edge that must come exactly then
    {"block": [channel, count, cycles]}    hold AXI channel ar, r, aw, w or b off for the cycles,
                                           once count more of its handshakes have happened
    {"block_reads_before": {"tag", "band", "angle", "cycles"}}
                                           right after that push, hold R off from the first beat
                                           of that load on
    {"after_reads": {"tag", "band", "angle"}, "before": k, "gap": n}
                                           wait until the R beat that ends that load of the push
                                           has been taken, or the beat k beats before it. Beats
                                           are counted from the push, so no other job's reads
                                           may come between. The beat may have passed only if
                                           no beat came after it. With "gap" the case fails
                                           unless the beat came n cycles after the beat waited
                                           for before.
    {"at": offset, access}                 put the access's setup phase in the cycle of the beat
                                           that after_reads waited for plus offset. The access
                                           is "abort": 1, "read": [addr, expect, mask] or none,
                                           and "release": "b", "r" or "rb" releases the held
                                           write response, the held R channel or both so that
                                           the handshake falls in that cycle.
    {"register_rules": 1}                  every register's stored bits, byte strobes, read-only
                                           and unmapped words, each write read back
    {"load_bytes": job, "tag": t}          load the job's registers as the later push of that tag
                                           will, each byte by a write with that byte's strobe
                                           alone and other data in the other bytes
    {"write_strobe": [addr, data, strobe]}, {"expect_start": offset}
    {"stage": job, "tag": t}               load the registers as the later push of that tag will,
                                           so that the push itself writes none
    {"back_to_back": [step, ...]}          run the steps' accesses with every setup phase right
                                           after the access phase before. Each access's wait
                                           states are checked against the specification's, and a
                                           push step may carry "aim": offset, which aims its last
                                           register write so that the push follows it directly.
  Any step may carry "waits": n, the wait states the specification gives its push (push and
  refuse) or its last access. The generator refuses a case whose n differs from the rule.
"""

import argparse
import json
import math
import sys
import time
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
import bf_channels as channels  # noqa: E402
import pst_bf_model as model  # noqa: E402

JOB_DEFAULTS = {
    "lines": 16, "samples": 256, "degrees": [0.0], "time": None, "elem_pitch": 2.0,
    "line_pitch": 4 / 3, "x0": None, "z0": 32.0, "fnum": 1.5, "window": "auto", "shift": "auto",
    "peak": 1600, "saturate": False, "weights": "hann", "record": "auto", "record_margin": 32,
    "channels": {"kind": "random"}, "raw": {}, "out_tail": 256, "ch_gap": 0, "at_top": False,
    "ch_pitch": None, "angle_stride": None, "out_pitch": None,
}
STATUS_CODES = {"done": 0, "read_error": 1, "write_error": 2, "aborted": 3, "reset": None}
ADDRESS_TOP = 1 << 40
CHANNEL_BASE = 0x12_4000_0000
OUT_BASE = 0x34_8000_0000
REGION_GAP = 0x1_0000
GUARD_BYTES = 512
# Buffers spanning more than this are laid out and dumped record by record and line by line
SPARSE_BYTES = 1 << 24
READ_RATE = 0.8
START_CYCLES = 300


class CaseError(Exception):
    pass


def pattern_words(address, count):
    """Fill of output regions before a job: top nibble 0xA, never a sign-extended output."""
    index = (np.int64(address) >> 1) + np.arange(count, dtype=np.int64)
    return (0xA000 | ((index * 2654435761) >> 7) & 0xFFF).astype(np.uint16)


# Job registers
def quantized(value, scale):
    return int(round(value * scale))


def build_job(name, spec, rng):
    settings = dict(JOB_DEFAULTS)
    unknown = set(spec) - set(JOB_DEFAULTS)
    if unknown:
        raise CaseError(f"job {name}: unknown keys {sorted(unknown)}")
    settings.update(spec)
    job = model.default_job()
    degrees = list(settings["degrees"])
    lines, samples = settings["lines"], settings["samples"]
    pitch = settings["line_pitch"]
    x0 = settings["x0"] if settings["x0"] is not None else -(lines - 1) * pitch / 2
    times = settings["time"] or [0.0] * len(degrees)
    job.update(lines=lines, samples=samples, angles=len(degrees),
               elem_pitch=quantized(settings["elem_pitch"], 64),
               line_pitch=quantized(pitch, 64), x0=quantized(x0, 64),
               z0=quantized(settings["z0"], 64), fnum=quantized(settings["fnum"], 32))
    for a, degree in enumerate(degrees):
        radians = math.radians(degree)
        job["sin"][a] = quantized(math.sin(radians), 32768)
        job["cos"][a] = min(quantized(math.cos(radians), 32768), 32767)
        job["time"][a] = quantized(times[a], 64)
    for a in range(len(degrees), model.MAX_ANGLES):
        job["sin"][a] = int(rng.integers(-32768, 32768))
        job["cos"][a] = int(rng.integers(-32768, 32768))
        job["time"][a] = int(rng.integers(-(1 << 21), 1 << 21))

    weights = settings["weights"]
    if weights == "hann":
        job["weights"] = [round(4095 * math.cos(math.pi * i / 64) ** 2) for i in range(32)]
    elif weights == "cosine":
        job["weights"] = [round(4095 * math.cos(math.pi * i / 64)) for i in range(32)]
    elif weights == "random":
        job["weights"] = [int(v) for v in rng.integers(0, 4096, 32)]
        job["weights"][int(rng.integers(1, 32))] = 0
    else:
        job["weights"] = [int(v) for v in weights]

    window = settings["window"]
    if isinstance(window, int):
        job["window"] = window
    else:
        job["window"] = sufficient_window(job)
    job["record"] = record_length(job, settings)
    job["ch_pitch"] = 2 * job["record"] + settings["ch_gap"]
    job["angle_stride"] = model.ELEMENTS * job["ch_pitch"] + settings["ch_gap"]
    job["out_pitch"] = -(-2 * samples // 256) * 256 + settings["out_tail"]
    for name in ("ch_pitch", "angle_stride", "out_pitch"):
        if settings[name] is not None:
            job[name] = settings[name]
    if sparse_channel(job) and (job["ch_pitch"] < 2 * job["record"] + 2 * GUARD_BYTES
                                or job["angle_stride"] < 2 * job["record"] + 2 * GUARD_BYTES):
        raise CaseError(f"job {name}: records this far apart need room for their guards")
    return job, settings


def sufficient_window(job):
    stored = model.stored(job)
    band = min(model.BAND_SAMPLES, stored["samples"])
    span = abs((stored["lines"] - 1) * stored["line_pitch"]) / 64
    sin_max = max(abs(s) for s in stored["sin"][:stored["angles"]]) / 32768
    z_max = stored["z0"] / 64 + (stored["samples"] - 1) / 2
    fnum = stored["fnum"] / 32
    length = band + 19 + span * sin_max + z_max * (math.sqrt(1 + 1 / (4 * fnum * fnum)) - 1)
    return min(16 * math.ceil(length / 16), model.WINDOW_MAX)


def record_length(job, settings):
    if isinstance(settings["record"], int):
        return settings["record"]
    stored = model.stored(job)
    top = 16
    for band in range(-(-stored["samples"] // model.BAND_SAMPLES)):
        for a in range(stored["angles"]):
            top = max(top, model.window_start(job, band, a) + stored["window"])
    top += settings["record_margin"]
    return min(model.MAX_RECORD, 16 * math.ceil(top / 16))


def tight_window(job, channel):
    """Shortest window with no overflow on this job, searched upwards from 32."""
    for window in range(32, model.WINDOW_MAX + 1, 16):
        trial = dict(job, window=window)
        if model.beamform(trial, channel).overflow_count == 0:
            return window
    raise CaseError("no window up to 512 avoids overflow")


# Channel data
def make_channel(job, settings, rng):
    spec = settings["channels"]
    kind = spec.get("kind", "random")
    shape = (job["angles"], model.ELEMENTS, job["record"])
    info = {"kind": kind, "clipped": 0, "targets": []}
    if kind == "random":
        low, high = spec.get("range", [-2048, 2047])
        return rng.integers(low, high + 1, shape, dtype=np.int64), info
    if kind == "targets":
        x, z, amplitude = channels.scene(job, spec, rng)
        signal = channels.synthesize(job, x, z, amplitude,
                                     sigma=spec.get("pulse_sigma", channels.PULSE_SIGMA),
                                     period=spec.get("pulse_period", channels.SAMPLES_PER_PERIOD))
        if spec.get("noise", 0):
            signal += rng.normal(0, spec["noise"], signal.shape)
        data, clipped = channels.quantize(signal, spec.get("peak", 1500))
        info["clipped"] = clipped
        info["targets"] = spec.get("targets", [])
        return data, info
    raise CaseError(f"unknown channel kind {kind}")


def channel_words(data, rng):
    # Bits 15:12 of a channel word are ignored, so fill them with noise
    junk = rng.integers(0, 16, data.shape, dtype=np.int64) << 12
    return ((data & 0xFFF) | junk).astype(np.uint16)


def channel_span(job):
    """Bytes from the channel base to the end of the last record."""
    stored = model.stored(job)
    return ((stored["angles"] - 1) * stored["angle_stride"]
            + (model.ELEMENTS - 1) * stored["ch_pitch"] + 2 * stored["record"])


def frame_span(job):
    """Bytes from the frame base to the end of the last line's samples."""
    stored = model.stored(job)
    return (stored["lines"] - 1) * stored["out_pitch"] + 2 * stored["samples"]


def last_write_address(job, out_base):
    """Start of the last write burst of a job: the last line's last burst of the last band."""
    stored = model.stored(job)
    band = (stored["samples"] - 1) // model.BAND_SAMPLES
    start = out_base + (stored["lines"] - 1) * stored["out_pitch"] + 2 * model.BAND_SAMPLES * band
    end = out_base + (stored["lines"] - 1) * stored["out_pitch"] + 2 * stored["samples"]
    return max(start, (end - 1) // 256 * 256)


def sparse_channel(job):
    return channel_span(job) > SPARSE_BYTES


def sparse_frame(job):
    stored = model.stored(job)
    return stored["lines"] * stored["out_pitch"] > SPARSE_BYTES


def place_records(job, settings, data, rng, memory, image):
    """Lay records spread far apart out one by one, each with noise in guards around it."""
    stored = model.stored(job)
    record = stored["record"]
    words = channel_words(data, rng)
    guard = GUARD_BYTES // 2
    for a in range(stored["angles"]):
        for e in range(model.ELEMENTS):
            start = stored["ch_base"] + a * stored["angle_stride"] + e * stored["ch_pitch"]
            after = 0 if start + 2 * record == ADDRESS_TOP else guard
            block = rng.integers(0, 1 << 16, guard + record + after, dtype=np.int64).astype(np.uint16)
            block[guard:guard + record] = words[a, e]
            memory.load(start - GUARD_BYTES, block)
            image.append((start - GUARD_BYTES, block))
    return stored["ch_base"] + channel_span(job) + GUARD_BYTES


def place_channel(job, settings, data, rng, memory, image):
    """Lay the records out at the job's base with noise in every gap and in guards around them."""
    if sparse_channel(job):
        return place_records(job, settings, data, rng, memory, image)
    stored = model.stored(job)
    angles, record = stored["angles"], stored["record"]
    stride_words = stored["angle_stride"] // 2
    pitch_words = stored["ch_pitch"] // 2
    total = (angles - 1) * stride_words + (model.ELEMENTS - 1) * pitch_words + record
    guard = GUARD_BYTES // 2
    after = 0 if settings["at_top"] else guard
    block = rng.integers(0, 1 << 16, guard + total + after, dtype=np.int64).astype(np.uint16)
    words = channel_words(data, rng)
    for a in range(angles):
        for e in range(model.ELEMENTS):
            start = guard + a * stride_words + e * pitch_words
            block[start:start + record] = words[a, e]
    base = stored["ch_base"] - GUARD_BYTES
    memory.load(base, block)
    image.append((base, block))
    return base + 2 * len(block)


# Script
# Commands that take no simulated time and make no access, so an access after them still follows
# the one before directly in a back-to-back run
ZERO_TIME = {"mark", "hold_write", "expect_waits", "apb_back_to_back", "latency", "write_latency",
             "stall", "read_error", "write_error", "watchdog", "dump", "count_from"}


def push_waits(previous, write, address, data):
    """Wait states of an access: one for a push right after a write at 0x040 or above."""
    if not (write and address == model.CONTROL and data & 1 and previous):
        return 0
    previous_write, previous_address = previous
    return 1 if previous_write and previous_address >= model.CH_BASE_LO else 0


class Script:
    def __init__(self):
        self.lines = []
        self.shadow = {}
        self.back_to_back = False
        self.previous = None
        self.waits = 0
        self.push_waits = None

    def emit(self, *tokens):
        self.lines.append(" ".join(str(t) for t in tokens))
        self.follow([str(t) for t in tokens])

    def follow(self, tokens):
        """Track the access that the next one follows directly. In a run, every access is followed
        by a check of its wait states."""
        name = tokens[0]
        if name in ("write", "write_refused", "write_strobe"):
            accesses = [(True, int(tokens[1], 16), int(tokens[2], 16))]
        elif name in ("read", "poll"):
            accesses = [(False, int(tokens[1], 16), 0)]
        elif name == "pop_completion":
            accesses = [(False, model.COMPLETION, 0)]
        elif name == "aim":
            self.previous = None
            kind = tokens[2]
            if kind in ("write", "write_refused"):
                accesses = [(True, int(tokens[3], 16), int(tokens[4], 16))]
            elif kind in ("read", "pop"):
                accesses = [(False, model.COMPLETION, 0)]
            else:
                accesses = []
        elif name in ZERO_TIME:
            return
        else:
            self.previous = None
            return
        for write, address, data in accesses:
            self.waits = push_waits(self.previous, write, address, data)
            if write and address == model.CONTROL and data & 1:
                self.push_waits = self.waits
            self.previous = (write, address) if self.back_to_back else None
        if self.back_to_back and accesses:
            self.lines.append(f"expect_waits {self.waits}")

    def write(self, offset, value):
        self.emit("write", f"{offset:03x}", f"{value & 0xFFFF_FFFF:x}")

    def load(self, job, aim=None):
        """Write the registers that differ. With aim, the last of them is an aimed access."""
        writes = [(offset, value) for offset, value in model.register_writes(job)
                  if self.shadow.get(offset, 0) != value]
        for number, (offset, value) in enumerate(writes):
            if aim is not None and number == len(writes) - 1:
                self.emit("aim", aim, "write", f"{offset:03x}", f"{value & 0xFFFF_FFFF:x}")
            else:
                self.write(offset, value)
            self.shadow[offset] = value
        if aim is not None and not writes:
            raise CaseError("an aimed push needs a register to write before it")

    def reset(self):
        self.shadow = {}


def register_rules(script, rng):
    """Writes and read-backs of every register word: stored bits, byte strobes, read-only words and
    unmapped words. The block must be idle with both queues empty and IRQ_STATUS clear."""
    fields = model.REGISTER_FIELDS
    held = {offset: 0 for offset in fields}

    def write(offset, data, strobe=0xF):
        script.emit("write_strobe", f"{offset:03x}", f"{data & 0xFFFF_FFFF:x}", f"{strobe:x}")
        if offset in fields:
            held[offset] = model.strobed(held[offset], data, strobe, fields[offset])

    def read_back(offset):
        value = held[offset] if offset in fields else 0
        script.emit("read", f"{offset:03x}", f"{value:x}", "ffffffff")

    # Stored bits, then each byte alone under random data in every byte
    for offset in fields:
        write(offset, 0xFFFF_FFFF)
        read_back(offset)
        write(offset, 0)
        read_back(offset)
        for byte in range(4):
            write(offset, int(rng.integers(0, 1 << 32)), 1 << byte)
            read_back(offset)
        write(offset, int(rng.integers(0, 1 << 32)), int(rng.integers(0, 16)))
        read_back(offset)

    # Read-only words keep their values, and CONTROL without its action bits does nothing
    fixed = {model.ID: model.ID_VALUE, model.CONFIG: model.CONFIG_VALUE}
    for offset in model.READ_ONLY + (model.CONTROL,):
        write(offset, 0xFFFF_FFFC if offset == model.CONTROL else 0xFFFF_FFFF)
        script.emit("read", f"{offset:03x}", f"{fixed.get(offset, 0):x}", "ffffffff")

    # Unmapped words read zero and a write to one reaches no register
    for offset in model.unmapped_offsets():
        write(offset, int(rng.integers(0, 1 << 32)))
        read_back(offset)
    for offset in fields:
        read_back(offset)

    # Back to the reset values the script assumes
    for offset in fields:
        if held[offset]:
            write(offset, 0)
    script.reset()


def load_bytes(script, job, rng):
    """Load every job register one byte at a time, each write carrying other data in the bytes its
    strobe leaves out, and read each register back."""
    for offset, value in model.register_writes(job):
        mask = model.REGISTER_FIELDS[offset]
        script.emit("write", f"{offset:03x}", f"{int(rng.integers(0, 1 << 32)):x}")
        for byte in range(4):
            noise = int(rng.integers(0, 1 << 32)) & ~(0xFF << (8 * byte))
            data = noise | (value & (0xFF << (8 * byte)))
            script.emit("write_strobe", f"{offset:03x}", f"{data:x}", f"{1 << byte:x}")
        script.emit("read", f"{offset:03x}", f"{value & mask:x}", "ffffffff")
        script.shadow[offset] = value


def load_words(job, band, angle):
    """Read words of the load of this band and angle."""
    stored = model.stored(job)
    start = model.window_start(job, band, angle)
    inside = sum(1 for first in range(start, start + stored["window"], model.WORD_SAMPLES)
                 if 0 <= first < stored["record"])
    return inside * model.ELEMENTS


def load_words_before(job, band, angle):
    """Read words of the loads that come before the load of this band and angle."""
    stored = model.stored(job)
    words = 0
    for b in range(band + 1):
        for a in range(stored["angles"]):
            if (b, a) == (band, angle):
                return words
            words += load_words(job, b, a)
    raise CaseError(f"no load of band {band} and angle {angle}")


def line_dump_bytes(item, after):
    """Bytes of one line's dump in a frame dumped line by line: a guard, the line's samples rounded
    up to a whole beat, and the guard after."""
    return item["guard"] + -(-2 * item["samples"] // 16) * 16 + after


def estimate_cycles(job, latency, stall):
    """Rough simulated cycles of one job: window loads against compute per band and angle."""
    stored = model.stored(job)
    rate = READ_RATE * (1 - stall / 100)
    load = model.ELEMENTS * stored["window"] / 8 / rate + latency
    groups = -(-stored["lines"] // model.GROUP_LINES)
    total = START_CYCLES + load
    for first in range(0, stored["samples"], model.BAND_SAMPLES):
        band = min(model.BAND_SAMPLES, stored["samples"] - first)
        total += stored["angles"] * max(groups * band, load * 0.9)
    return int(total - load * 0.9 + 2 * groups * 256 + latency)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("case")
    parser.add_argument("--out", required=True)
    parser.add_argument("--sizes", default="",
                        help='parameters of the build, "NAME=VALUE ..."; empty for the full build')
    args = parser.parse_args()
    started = time.time()
    try:
        model.configure(model.parse_sizes(args.sizes))
        generate(Path(args.case), Path(args.out))
    except (CaseError, ValueError) as error:
        print(f"bf_gen: {args.case}: {error}")
        return 1
    print(f"bf_gen: {args.case} done in {time.time() - started:.1f} s")
    return 0


# Steps that may stand in a back-to-back run: accesses and steps that take no time
RUN_STEPS = {"write", "write_strobe", "read", "push", "refuse", "pop", "pop_empty", "abort", "load",
             "stage", "poll", "wait", "aim", "hold", "mark", "register_rules", "load_bytes"}


def expand_runs(steps):
    """Open and close each back-to-back run around its steps."""
    expanded = []
    for number, step in enumerate(steps):
        if next(iter(step)) != "back_to_back":
            expanded.append(step)
            continue
        inner = step["back_to_back"]
        for item in inner:
            key = next(iter(item))
            if key not in RUN_STEPS or item.get("then_write"):
                raise CaseError(f"step {number}: {key} cannot stand in a back-to-back run")
        expanded += [{"apb_run": True}, *inner, {"apb_run": False}]
    return expanded


def generate(case_path, out):
    try:
        case = json.loads(case_path.read_text())
    except (OSError, ValueError) as error:
        raise CaseError(f"cannot read case: {error}") from error
    unknown = set(case) - {"seed", "testbench", "checks", "throughput", "jobs", "steps", "size",
                           "description"}
    if unknown:
        raise CaseError(f"unknown case keys {sorted(unknown)}")
    if case.get("size", "reduced") not in ("full", "reduced"):
        raise CaseError(f"size must be \"full\" or absent, not {case['size']!r}")
    if case.get("size") == "full" and model.SIZES != model.FULL_SIZES:
        raise CaseError("the case needs the full build")
    case["steps"] = expand_runs(case["steps"])
    rng = np.random.default_rng(case.get("seed", 0))
    bench = case.get("testbench", {})
    latency = bench.get("latency", 20)
    stall = bench.get("stall", 0)
    checks = set(case.get("checks", [])) | {"exact"}
    if checks - {"exact", "accuracy", "throughput", "traffic"}:
        raise CaseError(f"unknown checks {sorted(checks - {'exact', 'accuracy', 'throughput', 'traffic'})}")
    out.mkdir(parents=True, exist_ok=True)

    # Jobs and their channel data
    memory = model.Memory()
    image = []
    jobs = {}
    next_channel = CHANNEL_BASE
    for name, spec in case["jobs"].items():
        job, settings = build_job(name, spec, rng)
        job["ch_base"] = next_channel + GUARD_BYTES
        if settings["at_top"]:
            job["ch_base"] = ADDRESS_TOP - channel_span(job)
            if job["ch_base"] % 32:
                raise CaseError(f"job {name}: a channel base ending at 2^40 is not aligned")
        data, info = make_channel(job, settings, rng)
        if settings["window"] == "tight":
            job["window"] = tight_window(job, data)
        elif settings["window"] == "tight-1":
            job["window"] = tight_window(job, data) - 16
        if settings["shift"] == "auto":
            # Saturating jobs take one shift less than the largest sum needs
            peak = max(model.beamform(dict(job, shift=0), data).peak, 1)
            if settings["saturate"]:
                shift = math.ceil(math.log2(peak / 2048)) - 1
            else:
                shift = math.ceil(math.log2(peak / settings["peak"]))
            job["shift"] = max(0, min(model.MAX_SHIFT, shift))
        else:
            job["shift"] = settings["shift"]
        for field, value in settings["raw"].items():
            job[field] = value
        end = place_channel(job, settings, data, rng, memory, image)
        if not settings["at_top"]:
            next_channel = (end + REGION_GAP) & ~0xFFFF
        jobs[name] = {"job": job, "settings": settings, "data": data, "info": info}
        if info["kind"] == "targets":
            print(f"bf_gen: job {name}: {info['clipped']} channel samples clipped")

    # Output regions, one per push
    pushes = {}
    next_out = OUT_BASE
    for step in case["steps"]:
        if "push" in step and not step.get("refused"):
            tag = step["tag"]
            if tag in pushes:
                raise CaseError(f"tag {tag} pushed twice")
            source = jobs[step["push"]]["job"]
            if "out_at" in step:
                pushes[tag] = {"name": step["push"], "out_base": step["out_at"],
                               "guard_after": GUARD_BYTES}
                continue
            if step.get("out_top"):
                if source["out_pitch"] != 2 * source["samples"] and not sparse_frame(source):
                    raise CaseError(f"tag {tag}: a frame at the top needs a pitch of 2S")
                base = ADDRESS_TOP - frame_span(source)
                if base % 256:
                    raise CaseError(f"tag {tag}: a frame ending at 2^40 is not aligned")
                pushes[tag] = {"name": step["push"], "out_base": base, "guard_after": 0}
                continue
            size = source["lines"] * source["out_pitch"]
            if next_out + size + 2 * GUARD_BYTES > ADDRESS_TOP:
                raise CaseError(f"tag {tag}: the output regions run past 2^40")
            pushes[tag] = {"name": step["push"], "out_base": next_out + GUARD_BYTES,
                           "guard_after": GUARD_BYTES}
            next_out = (next_out + size + 2 * GUARD_BYTES + REGION_GAP) & ~0xFFFF

    # Pushes whose reads an after_reads step counts
    counted = {step["after_reads"]["tag"] for step in case["steps"] if "after_reads" in step}
    counted_seen = set()

    # Program
    script = Script()
    if "clocked_start" in bench:
        edges = bench["clocked_start"]
        if not isinstance(edges, int) or edges < 1:
            raise CaseError(f"clocked_start must be a positive number of edges, not {edges!r}")
        script.emit("clocked_start", edges)
    script.emit("latency", latency)
    script.emit("stall", stall)
    if "write_latency" in bench:
        script.emit("write_latency", bench["write_latency"])
    pending = []
    expected_completions = []
    records = []
    estimate = 0
    def push(number, step, emit_push, aim=None):
        nonlocal estimate
        tag = step["tag"]
        entry = jobs[step["push"]]
        job = dict(entry["job"], tag=tag, out_base=pushes[tag]["out_base"])
        reasons = model.push_refusals(job)
        if reasons:
            raise CaseError(f"step {number}: push of {step['push']} would be refused: {reasons}")
        status = step.get("status", "done")
        if status not in STATUS_CODES:
            raise CaseError(f"step {number}: unknown status {status}")
        script.load(job, aim)
        if "mark" in step:
            script.emit("mark", step["mark"])
        if tag in counted:
            script.emit("count_from")
            counted_seen.add(tag)
        emit_push()
        pending.append(tag)
        records.append({"tag": tag, "name": step["push"], "job": job, "status": status,
                        "overflow": step.get("overflow")})
        estimate += estimate_cycles(job, latency, stall)

    def refused_push(job):
        script.emit("read", f"{model.IRQ_STATUS:03x}", "2", "2")
        script.write(model.IRQ_STATUS, 2)
        script.emit("read", f"{model.IRQ_STATUS:03x}", "0", "2")

    for number, step in enumerate(case["steps"]):
        key = next(iter(step))
        if key == "push":
            if "then_write" in step:
                address, data = step["then_write"]

                def emit_push():
                    script.emit("push_then_write", f"{address:03x}", f"{data & 0xFFFF_FFFF:x}")
                    script.shadow[address] = None
            else:
                def emit_push():
                    script.write(model.CONTROL, 3 if step.get("abort") else 1)
            push(number, step, emit_push, step.get("aim"))
        elif key == "aim":
            offset = str(step["aim"])
            release = step.get("release", "b")
            if release not in ("b", "r", "rb"):
                raise CaseError(f"step {number}: an aim releases b, r or rb")
            if release != "b":
                script.emit("aim_release", release)
            if "push" in step and step.get("refused"):
                job = dict(jobs[step["push"]]["job"], tag=step["tag"])
                if model.push_refusals(job):
                    raise CaseError(f"step {number}: refused push is invalid, not refused for a "
                                    "full queue")
                script.load(job)
                script.emit("aim", offset, "write_refused", f"{model.CONTROL:03x}", "1")
                refused_push(job)
            elif "push" in step:
                push(number, step, lambda: script.emit("aim", offset, "write",
                                                       f"{model.CONTROL:03x}", "1"))
            elif "pop" in step:
                if step["pop"] == "empty":
                    expected_completions.append("empty")
                else:
                    if not pending:
                        raise CaseError(f"step {number}: pop with nothing pushed")
                    expected_completions.append(pending.pop(0))
                script.emit("aim", offset, "pop")
            elif "abort" in step:
                script.emit("aim", offset, "write", f"{model.CONTROL:03x}", "2")
            elif "write" in step:
                address, data = step["write"]
                script.emit("aim", offset, "write", f"{address:03x}", f"{data & 0xFFFF_FFFF:x}")
                script.shadow[address] = None
            elif "read" in step:
                address, expect, mask = step["read"]
                script.emit("aim", offset, "read", f"{address:03x}", f"{expect:x}", f"{mask:x}")
            elif "none" in step:
                script.emit("aim", offset, "none")
            else:
                raise CaseError(f"step {number}: aim without an access")
            for check in step.get("expect", []):
                name, _, argument = check.partition(":")
                if name not in ("post", "start") or bool(argument) != (name == "start"):
                    raise CaseError(f"step {number}: unknown aim check {check}")
                script.emit(f"expect_{name}", *([argument] if argument else []))
        elif key == "hold":
            if step["hold"] not in pushes:
                raise CaseError(f"step {number}: hold of tag {step['hold']}, never pushed")
            target = pushes[step["hold"]]
            address = last_write_address(jobs[target["name"]]["job"], target["out_base"])
            if "line" in step:
                job = jobs[target["name"]]["job"]
                address = (target["out_base"] + step["line"] * job["out_pitch"]
                           + 2 * model.BAND_SAMPLES * step["band"] + 256 * step.get("burst", 0))
            script.emit("hold_write", f"{address:x}")
        elif key in ("calibrate_post", "calibrate_start", "expect_post"):
            script.emit(key)
        elif key == "reset_on":
            spec = step["reset_on"]
            first = spec.get("first_write")
            tokens = [spec["traffic"], spec.get("count", 1), spec.get("cycles", 4)]
            if first:
                tokens += [f"{first[0]:03x}", f"{first[1] & 0xFFFF_FFFF:x}"]
            else:
                tokens.append("id")
            script.emit("reset_on", *tokens)
            script.reset()
            if first:
                script.shadow[first[0]] = first[1] & 0xFFFF_FFFF
            for tag in pending:
                if next(r for r in records if r["tag"] == tag)["status"] != "reset":
                    raise CaseError(f"step {number}: tag {tag} pending at a reset")
            pending = []
        elif key == "load":
            script.load(jobs[step["load"]]["job"])
        elif key == "refuse":
            job = dict(jobs[step["refuse"]]["job"])
            if "field" in step:
                value = step["value"]
                if isinstance(value, list):
                    job[step["field"]] = list(value) + job[step["field"]][len(value):]
                else:
                    job[step["field"]] = value
            if step.get("past_top") == "ch":
                job["ch_base"] = ADDRESS_TOP - channel_span(job) + 32
            elif step.get("past_top") == "out":
                job["out_base"] = ADDRESS_TOP - frame_span(job) + 256
            elif "past_top" in step:
                raise CaseError(f"step {number}: past_top must be ch or out")
            reasons = model.push_refusals(job)
            expect = step["reason"]
            if expect == "queue_full":
                if reasons:
                    raise CaseError(f"step {number}: job for a full queue is invalid: {reasons}")
            elif reasons != [expect]:
                raise CaseError(f"step {number}: refusal reasons {reasons}, case expects {expect}")
            script.load(job)
            script.emit("write_refused", f"{model.CONTROL:03x}", "1")
            script.emit("read", f"{model.IRQ_STATUS:03x}", "2", "2")
            if not step.get("keep"):
                script.write(model.IRQ_STATUS, 2)
                script.emit("read", f"{model.IRQ_STATUS:03x}", "0", "2")
        elif key == "wait":
            timeout = step.get("timeout", 3 * estimate + 50_000)
            script.emit("poll", f"{model.STATUS:03x}", f"{step['wait'] << 8:x}", "700", timeout)
        elif key == "pop":
            for _ in range(step["pop"]):
                if not pending:
                    raise CaseError(f"step {number}: pop with nothing pushed")
                expected_completions.append(pending.pop(0))
                script.emit("pop_completion")
        elif key == "pop_empty":
            for _ in range(step["pop_empty"]):
                expected_completions.append("empty")
                script.emit("pop_completion")
        elif key == "abort":
            script.write(model.CONTROL, 2)
        elif key == "read_error":
            spec = step["read_error"]
            job = jobs[spec["job"]]["job"]
            start = model.window_start(job, spec["band"], spec["angle"])
            sample = start + 16 * spec["word"]
            if not 0 <= sample < job["record"]:
                raise CaseError(f"step {number}: read error word outside the record")
            if not 0 <= spec["element"] < model.ELEMENTS:
                raise CaseError(f"step {number}: element {spec['element']} is not in the build")
            beat = spec.get("beat", 0)
            if beat not in (0, 1, "last"):
                raise CaseError(f"step {number}: a word has beats 0 and 1")
            address = (job["ch_base"] + spec["angle"] * job["angle_stride"]
                       + spec["element"] * job["ch_pitch"] + 2 * sample)
            if beat == "last":
                # No burst crosses a 256-byte boundary, so the beat below one ends its burst
                while (address + 16) % 256 != 240:
                    address += 32
                    sample += 16
                if sample >= min(job["record"], start + job["window"]):
                    raise CaseError(f"step {number}: no block end left in the window")
                beat = 1
            address += 16 * beat
            script.emit("read_error", f"{address:x}")
        elif key == "write_error":
            spec = step["write_error"]
            job = jobs[pushes[spec["tag"]]["name"]]["job"]
            address = (pushes[spec["tag"]]["out_base"] + spec["line"] * job["out_pitch"]
                       + 2 * model.BAND_SAMPLES * spec["band"] + 256 * spec.get("burst", 0))
            if 256 * spec.get("burst", 0) >= 2 * model.BAND_SAMPLES:
                raise CaseError(f"step {number}: the segment has no burst {spec['burst']}")
            script.emit("write_error", f"{address:x}")
        elif key == "reset":
            script.emit("reset", step["reset"])
            script.reset()
            for tag in pending:
                if next(r for r in records if r["tag"] == tag)["status"] != "reset":
                    raise CaseError(f"step {number}: tag {tag} pending at a reset")
            pending = []
        elif key == "reset_apb_first":
            script.emit("reset_apb_first")
            script.reset()
        elif key in ("latency", "write_latency"):
            script.emit(key, step[key])
        elif key in ("delay", "wait_irq"):
            script.emit(key, step[key])
        elif key == "mark":
            script.emit("mark", step["mark"])
        elif key == "read":
            address, expect, mask = step["read"]
            if expect == "config":
                expect = model.CONFIG_VALUE
            script.emit("read", f"{address:03x}", f"{expect:x}", f"{mask:x}")
        elif key == "write":
            address, data = step["write"]
            script.write(address, data)
            script.shadow[address] = None
        elif key == "write_strobe":
            address, data, strobe = step["write_strobe"]
            script.emit("write_strobe", f"{address:03x}", f"{data & 0xFFFF_FFFF:x}", f"{strobe:x}")
            script.shadow[address] = None
        elif key == "stage":
            tag = step["tag"]
            if tag not in pushes:
                raise CaseError(f"step {number}: stage of tag {tag}, never pushed")
            script.load(dict(jobs[step["stage"]]["job"], tag=tag, out_base=pushes[tag]["out_base"]))
        elif key == "apb_run":
            script.back_to_back = step["apb_run"]
            script.previous = None
            script.emit("apb_back_to_back", int(step["apb_run"]))
        elif key == "expect_start":
            script.emit("expect_start", step["expect_start"])
        elif key == "irq":
            if step["irq"] in ("rise", "fall"):
                script.emit("expect_irq_edge", step["irq"])
            else:
                script.emit("expect_irq", int(bool(step["irq"])))
        elif key == "after_reads":
            spec = step["after_reads"]
            if spec["tag"] not in counted_seen:
                raise CaseError(f"step {number}: after_reads of tag {spec['tag']}, not pushed yet")
            job = jobs[pushes[spec["tag"]]["name"]]["job"]
            words = load_words_before(job, spec["band"], spec["angle"])
            words += load_words(job, spec["band"], spec["angle"])
            beats = 2 * words - step.get("before", 0)
            if beats < 1 or step.get("before", 0) < 0:
                raise CaseError(f"step {number}: no such beat before the end of the load")
            gap = [step["gap"]] if "gap" in step else []
            script.emit("wait_handshakes", "r", beats, *gap)
        elif key == "at":
            release = step.get("release", "none")
            if release not in ("none", "b", "r", "rb"):
                raise CaseError(f"step {number}: at releases b, r or rb")
            access = ["none"]
            if "abort" in step:
                access = ["write", f"{model.CONTROL:03x}", "2"]
            elif "read" in step:
                address, expect, mask = step["read"]
                access = ["read", f"{address:03x}", f"{expect:x}", f"{mask:x}"]
            if release == "none" and access == ["none"]:
                raise CaseError(f"step {number}: at without an access or a release")
            script.emit("at", int(step["at"]), release, *access)
        elif key == "block_reads_before":
            spec = step["block_reads_before"]
            target = pushes[spec["tag"]]
            job = dict(jobs[target["name"]]["job"], tag=spec["tag"], out_base=target["out_base"])
            # The memory has already put up the beat after the one whose handshake the block
            # waits for, so it waits for one handshake fewer
            beats = 2 * load_words_before(job, spec["band"], spec["angle"])
            script.emit("block", "r", max(beats - 1, 0), spec["cycles"])
        elif key == "block":
            channel, count, cycles = step["block"]
            if channel not in ("ar", "r", "aw", "w", "b"):
                raise CaseError(f"step {number}: no AXI channel {channel}")
            script.emit("block", channel, count, cycles)
        elif key == "register_rules":
            register_rules(script, rng)
        elif key == "load_bytes":
            tag = step["tag"]
            if tag not in pushes:
                raise CaseError(f"step {number}: load of tag {tag}, never pushed")
            job = dict(jobs[step["load_bytes"]]["job"], tag=tag, out_base=pushes[tag]["out_base"])
            load_bytes(script, job, rng)
        elif key == "poll":
            address, expect, mask, timeout = step["poll"]
            script.emit("poll", f"{address:03x}", f"{expect:x}", f"{mask:x}", timeout)
        else:
            raise CaseError(f"step {number}: unknown step {key}")
        if "waits" in step:
            seen = script.push_waits if key in ("push", "refuse") else script.waits
            if seen != step["waits"]:
                raise CaseError(f"step {number}: the specification gives {seen} wait states, the "
                                f"case expects {step['waits']}")
            if not script.back_to_back:
                if key == "refuse":
                    raise CaseError(f"step {number}: a refused push's waits are checked in a run")
                script.emit("expect_waits", seen)

    # Expected frames
    expected = {"checks": sorted(checks), "pushes": [], "completions": [],
                "throughput": case.get("throughput"), "sizes": model.SIZES}
    cache = {}
    for record in records:
        name, job, tag = record["name"], record["job"], record["tag"]
        entry = jobs[name]
        started = time.time()
        key = (name, job["shift"])
        if key not in cache:
            channel = model.records(job, memory)
            if not np.array_equal(channel, entry["data"]):
                raise CaseError(f"job {name}: memory image does not hold its channel data")
            cache[key] = model.beamform(job, channel)
        result = cache[key]
        seconds = time.time() - started
        if record["overflow"] is not None and record["overflow"] != bool(result.overflow_count):
            raise CaseError(f"tag {tag}: model overflow count {result.overflow_count}, case "
                            f"expects {'some' if record['overflow'] else 'none'}")
        np.save(out / f"expected_{tag}.npy", result.frame)
        item = {
            "tag": tag, "status": record["status"], "out_base": job["out_base"],
            "out_pitch": job["out_pitch"], "lines": job["lines"], "samples": job["samples"],
            "dump": f"out_{tag}.hex", "guard": GUARD_BYTES,
            "guard_after": pushes[tag]["guard_after"],
            "completion": list(result.completion()), "x0": job["x0"],
            "line_pitch": job["line_pitch"], "z0": job["z0"],
            "targets": entry["info"]["targets"],
        }
        if sparse_frame(job):
            item["line_dumps"] = [f"out_{tag}_{line}.hex" for line in range(job["lines"])]
        if "traffic" in checks:
            item["reads"] = model.read_words(job)
            item["writes"] = [list(burst) for burst in model.write_bursts(job)]
        if "accuracy" in checks and entry["info"]["targets"]:
            reference = model.delay_and_sum(job, entry["data"])
            np.save(out / f"reference_{tag}.npy", reference)
            item["reference"] = f"reference_{tag}.npy"
        expected["pushes"].append(item)
        print(f"bf_gen: tag {tag}: {job['lines']} x {job['samples']} x {job['angles']} angles, "
              f"W {job['window']}, shift {job['shift']}, overflow {result.overflow_count}, "
              f"saturated {result.saturated_count}, model {seconds:.1f} s")
    for tag in expected_completions:
        if tag == "empty":
            expected["completions"].append("empty")
            continue
        record = next(r for r in records if r["tag"] == tag)
        expected["completions"].append({"tag": tag, "status": STATUS_CODES[record["status"]]})

    # Dumps, output fills and memory image. An output region over channel data would change the
    # data the block reads, so the generator refuses it.
    channel_blocks = [(base, base + 2 * len(words)) for base, words in image]
    for item in expected["pushes"]:
        if item.get("line_dumps"):
            spans = [(item["out_base"] + line * item["out_pitch"] - item["guard"],
                      item["out_base"] + line * item["out_pitch"]
                      + line_dump_bytes(item, item["guard"])) for line in range(item["lines"])]
        else:
            spans = [(item["out_base"] - item["guard"], item["out_base"] + item["lines"]
                      * item["out_pitch"] + item["guard_after"])]
        for low, high in spans:
            if any(low < end and start < high for start, end in channel_blocks):
                raise CaseError(f"tag {item['tag']}: output region at {low:x} overlaps channel data")
    for item in expected["pushes"]:
        if item.get("line_dumps"):
            for line, dump in enumerate(item["line_dumps"]):
                low = item["out_base"] + line * item["out_pitch"] - item["guard"]
                last = line == item["lines"] - 1
                size = line_dump_bytes(item, item["guard_after"] if last else item["guard"])
                image.append((low, pattern_words(low, size // 2)))
                script.emit("dump", f"{low:x}", size, dump)
            continue
        low = item["out_base"] - item["guard"]
        size = item["lines"] * item["out_pitch"] + item["guard"] + item["guard_after"]
        image.append((low, pattern_words(low, size // 2)))
        script.emit("dump", f"{low:x}", size, item["dump"])
    script.emit("end")
    (out / "script.txt").write_text("\n".join(script.lines) + "\n")
    write_image(out / "memory.hex", image)
    (out / "expected.json").write_text(json.dumps(expected, indent=1) + "\n")
    print(f"bf_gen: about {estimate} simulated cycles")


def write_image(path, image):
    with open(path, "w") as handle:
        for base, words in image:
            if base % 16:
                raise CaseError(f"image block at {base:x} not 16-byte aligned")
            count = -(-len(words) // 8) * 8
            padded = np.zeros(count, dtype=np.uint16)
            padded[:len(words)] = words
            beats = padded.reshape(-1, 8)[:, ::-1].astype(">u2")
            text = beats.tobytes().hex()
            addresses = base + 16 * np.arange(len(beats))
            handle.writelines(f"{address:x} {text[32 * i:32 * i + 32]}\n"
                              for i, address in enumerate(addresses.tolist()))


if __name__ == "__main__":
    sys.exit(main())
