"""Reference model of the Pomfret-STE beamformer, bit-exact, with a float delay-and-sum."""

import numpy as np

ELEMENTS = 128
GROUP_LINES = 4
BAND_SAMPLES = 256
WORD_SAMPLES = 16
WINDOW_MAX = 512
MAX_LINES = 192
MAX_SAMPLES = 2048
MAX_ANGLES = 8
MAX_RECORD = 32768
MAX_SHIFT = 23
WEIGHTS = 32
QUEUE_DEPTH = 4
MIN_Z0 = 1024
MIN_FNUM = 32
MAX_LINE_PITCH = 224
MAX_SIN = 11207
MIN_COS = 30792
COUNT_MAX = (1 << 24) - 1
ADDRESS_MASK = (1 << 40) - 1
OUT_MIN = -2048
OUT_MAX = 2047

# Register offsets
ID = 0x000
CONFIG = 0x004
CONTROL = 0x008
STATUS = 0x00C
IRQ_STATUS = 0x010
IRQ_ENABLE = 0x014
COMPLETION = 0x018
COMPLETION_OVERFLOW = 0x01C
COMPLETION_SATURATED = 0x020
CH_BASE_LO = 0x040
CH_BASE_HI = 0x044
CH_PITCH = 0x048
ANGLE_STRIDE = 0x04C
RECORD_SAMPLES = 0x050
OUT_BASE_LO = 0x054
OUT_BASE_HI = 0x058
OUT_PITCH = 0x05C
LINES = 0x060
SAMPLES = 0x064
ANGLES = 0x068
WINDOW = 0x06C
SHIFT = 0x070
TAG = 0x074
ELEM_PITCH = 0x080
LINE_PITCH = 0x084
X0 = 0x088
Z0 = 0x08C
FNUM = 0x090
ANGLE_TRIG = 0x100
ANGLE_TIME = 0x104
WEIGHT = 0x200
ID_VALUE = 0x5042_0100
CONFIG_VALUE = 0x2040_1080
ADDRESS_TOP = 1 << 40

# Stored bits of every read-write register
REGISTER_FIELDS = {
    IRQ_ENABLE: 0x3, CH_BASE_LO: 0xFFFF_FFFF, CH_BASE_HI: 0xFF, CH_PITCH: 0xFFFF_FFFF,
    ANGLE_STRIDE: 0xFFFF_FFFF, RECORD_SAMPLES: 0xFFFF, OUT_BASE_LO: 0xFFFF_FFFF, OUT_BASE_HI: 0xFF,
    OUT_PITCH: 0xFFFF_FFFF, LINES: 0xFF, SAMPLES: 0xFFF, ANGLES: 0xF, WINDOW: 0x3FF, SHIFT: 0x1F,
    TAG: 0xFF, ELEM_PITCH: 0x3FF, LINE_PITCH: 0xFF, X0: 0x3FFFF, Z0: 0x1FFFF, FNUM: 0xFF,
}
for _a in range(8):
    REGISTER_FIELDS[ANGLE_TRIG + 8 * _a] = 0xFFFF_FFFF
    REGISTER_FIELDS[ANGLE_TIME + 8 * _a] = 0x3F_FFFF
for _i in range(32):
    REGISTER_FIELDS[WEIGHT + 4 * _i] = 0xFFF
READ_ONLY = (ID, CONFIG, STATUS, IRQ_STATUS, COMPLETION, COMPLETION_OVERFLOW, COMPLETION_SATURATED)


def unmapped_offsets():
    """Every word offset of the 10-bit APB space that holds no register."""
    mapped = set(REGISTER_FIELDS) | set(READ_ONLY) | {CONTROL}
    return [offset for offset in range(0, 0x400, 4) if offset not in mapped]


def strobed(old, data, strobe, mask):
    """A register after a write of data with these byte strobes."""
    bytes_written = sum(0xFF << (8 * b) for b in range(4) if strobe >> b & 1)
    return ((old & ~bytes_written) | (data & bytes_written)) & mask


# Build parameters of pst_bf_top and their full values
FULL_SIZES = {"ELEMENTS": 128, "BAND_SAMPLES": 256, "WINDOW_WORDS": 32, "MAX_LINES": 192,
              "MAX_SAMPLES": 2048}
SIZES = dict(FULL_SIZES)


def parse_sizes(text):
    """Parameters from "NAME=VALUE ...", full values for the ones not given."""
    sizes = dict(FULL_SIZES)
    for item in (text or "").split():
        name, _, value = item.partition("=")
        if name not in FULL_SIZES or not value.isdigit():
            raise ValueError(f"bad size setting '{item}', expected NAME=VALUE with NAME one of "
                             f"{', '.join(FULL_SIZES)}")
        sizes[name] = int(value)
    band = sizes["BAND_SAMPLES"]
    if band < 16 or band & (band - 1):
        raise ValueError(f"BAND_SAMPLES {band} is not a power of two of at least 16")
    if sizes["ELEMENTS"] < 1 or sizes["WINDOW_WORDS"] < 2:
        raise ValueError("ELEMENTS must be at least 1 and WINDOW_WORDS at least 2")
    return sizes


def configure(sizes):
    """Model the build with these parameters from here on."""
    global ELEMENTS, BAND_SAMPLES, WINDOW_MAX, MAX_LINES, MAX_SAMPLES, CONFIG_VALUE
    SIZES.clear()
    SIZES.update(sizes)
    ELEMENTS = sizes["ELEMENTS"]
    BAND_SAMPLES = sizes["BAND_SAMPLES"]
    WINDOW_MAX = 16 * sizes["WINDOW_WORDS"]
    MAX_LINES = sizes["MAX_LINES"]
    MAX_SAMPLES = sizes["MAX_SAMPLES"]
    CONFIG_VALUE = ((sizes["WINDOW_WORDS"] & 0xFF) << 24 | (BAND_SAMPLES & 0x3FF) << 14
                    | GROUP_LINES << 10 | ELEMENTS & 0x3FF)

# Job fields, all plain integers in register units (signed fields as signed values)
JOB_FIELDS = ("ch_base", "ch_pitch", "angle_stride", "record", "out_base", "out_pitch", "lines",
              "samples", "angles", "window", "shift", "tag", "elem_pitch", "line_pitch", "x0",
              "z0", "fnum", "sin", "cos", "time", "weights")


def default_job():
    return {
        "ch_base": 0, "ch_pitch": 0, "angle_stride": 0, "record": 0, "out_base": 0,
        "out_pitch": 0, "lines": 0, "samples": 0, "angles": 0, "window": 0, "shift": 0,
        "tag": 0, "elem_pitch": 0, "line_pitch": 0, "x0": 0, "z0": 0, "fnum": 0,
        "sin": [0] * MAX_ANGLES, "cos": [0] * MAX_ANGLES, "time": [0] * MAX_ANGLES,
        "weights": [0] * WEIGHTS,
    }


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def register_writes(job):
    """APB writes that load a job's registers, as (offset, 32-bit value) in map order."""
    writes = [
        (CH_BASE_LO, job["ch_base"] & 0xFFFF_FFFF), (CH_BASE_HI, (job["ch_base"] >> 32) & 0xFF),
        (CH_PITCH, job["ch_pitch"] & 0xFFFF_FFFF),
        (ANGLE_STRIDE, job["angle_stride"] & 0xFFFF_FFFF),
        (RECORD_SAMPLES, job["record"] & 0xFFFF),
        (OUT_BASE_LO, job["out_base"] & 0xFFFF_FFFF), (OUT_BASE_HI, (job["out_base"] >> 32) & 0xFF),
        (OUT_PITCH, job["out_pitch"] & 0xFFFF_FFFF), (LINES, job["lines"] & 0xFF),
        (SAMPLES, job["samples"] & 0xFFF), (ANGLES, job["angles"] & 0xF),
        (WINDOW, job["window"] & 0x3FF), (SHIFT, job["shift"] & 0x1F), (TAG, job["tag"] & 0xFF),
        (ELEM_PITCH, job["elem_pitch"] & 0x3FF), (LINE_PITCH, job["line_pitch"] & 0xFF),
        (X0, job["x0"] & 0x3FFFF), (Z0, job["z0"] & 0x1FFFF), (FNUM, job["fnum"] & 0xFF),
    ]
    for a in range(MAX_ANGLES):
        trig = ((job["cos"][a] & 0xFFFF) << 16) | (job["sin"][a] & 0xFFFF)
        writes.append((ANGLE_TRIG + 8 * a, trig))
        writes.append((ANGLE_TIME + 8 * a, job["time"][a] & 0x3F_FFFF))
    for i in range(WEIGHTS):
        writes.append((WEIGHT + 4 * i, job["weights"][i] & 0xFFF))
    return writes


def stored(job):
    """The job as the registers hold it, every field cut to its width and sign-extended."""
    out = dict(job)
    out["ch_base"] = job["ch_base"] & ADDRESS_MASK
    out["out_base"] = job["out_base"] & ADDRESS_MASK
    out["ch_pitch"] = job["ch_pitch"] & 0xFFFF_FFFF
    out["angle_stride"] = job["angle_stride"] & 0xFFFF_FFFF
    out["out_pitch"] = job["out_pitch"] & 0xFFFF_FFFF
    out["record"] = job["record"] & 0xFFFF
    out["lines"] = job["lines"] & 0xFF
    out["samples"] = job["samples"] & 0xFFF
    out["angles"] = job["angles"] & 0xF
    out["window"] = job["window"] & 0x3FF
    out["shift"] = job["shift"] & 0x1F
    out["tag"] = job["tag"] & 0xFF
    out["elem_pitch"] = job["elem_pitch"] & 0x3FF
    out["line_pitch"] = job["line_pitch"] & 0xFF
    out["x0"] = signed(job["x0"], 18)
    out["z0"] = job["z0"] & 0x1FFFF
    out["fnum"] = job["fnum"] & 0xFF
    out["sin"] = [signed(v, 16) for v in job["sin"]]
    out["cos"] = [signed(v, 16) for v in job["cos"]]
    out["time"] = [signed(v, 22) for v in job["time"]]
    out["weights"] = [v & 0xFFF for v in job["weights"]]
    return out


# Push checks
def push_refusals(job, queue_level=0, sizes=None):
    """Reasons a push of this register set is refused, empty when it is accepted."""
    sizes = sizes or {}
    max_lines = sizes.get("max_lines", MAX_LINES)
    max_samples = sizes.get("max_samples", MAX_SAMPLES)
    window_max = sizes.get("window_max", WINDOW_MAX)
    elements = sizes.get("elements", ELEMENTS)
    job = stored(job)
    reasons = []
    if queue_level >= QUEUE_DEPTH:
        reasons.append("queue_full")
    for name in ("ch_base", "ch_pitch", "angle_stride"):
        if job[name] & 0x1F:
            reasons.append(f"{name}_align")
    record = job["record"]
    if record < 16 or record > MAX_RECORD or record % 16:
        reasons.append("record")
    for name in ("out_base", "out_pitch"):
        if job[name] & 0xFF:
            reasons.append(f"{name}_align")
    if job["out_pitch"] < 2 * job["samples"]:
        reasons.append("out_pitch_short")
    if not 1 <= job["lines"] <= max_lines:
        reasons.append("lines")
    if job["samples"] < 16 or job["samples"] > max_samples or job["samples"] % 16:
        reasons.append("samples")
    if not 1 <= job["angles"] <= MAX_ANGLES:
        reasons.append("angles")
    if job["window"] < 32 or job["window"] > window_max or job["window"] % 16:
        reasons.append("window")
    if job["shift"] > MAX_SHIFT:
        reasons.append("shift")
    if job["elem_pitch"] == 0:
        reasons.append("elem_pitch")
    if not 1 <= job["line_pitch"] <= MAX_LINE_PITCH:
        reasons.append("line_pitch")
    if job["z0"] < MIN_Z0:
        reasons.append("z0")
    if job["fnum"] < MIN_FNUM:
        reasons.append("fnum")
    for a in range(job["angles"] if job["angles"] <= MAX_ANGLES else 0):
        if abs(job["sin"][a]) > MAX_SIN:
            reasons.append(f"sin{a}")
        if job["cos"][a] < MIN_COS:
            reasons.append(f"cos{a}")

    # Buffers that would pass the top of the address space, summed without wrapping
    channel_end = (job["ch_base"] + max(job["angles"] - 1, 0) * job["angle_stride"]
                   + (elements - 1) * job["ch_pitch"] + 2 * record)
    if channel_end > ADDRESS_TOP:
        reasons.append("ch_end")
    out_end = job["out_base"] + max(job["lines"] - 1, 0) * job["out_pitch"] + 2 * job["samples"]
    if out_end > ADDRESS_TOP:
        reasons.append("out_end")
    return reasons


# Memory
class Memory:
    """Sparse byte-addressed memory of 16-bit words; anything not loaded reads as zero."""

    def __init__(self):
        self.segments = []

    def load(self, address, words):
        self.segments.append((address & ADDRESS_MASK, np.asarray(words, dtype=np.uint16)))

    def read(self, address, count):
        address &= ADDRESS_MASK
        out = np.zeros(count, dtype=np.uint16)
        for base, words in self.segments:
            start = max(base, address)
            end = min(base + 2 * len(words), address + 2 * count)
            if start >= end:
                continue
            if (start - base) % 2 or (start - address) % 2:
                raise ValueError("misaligned word access")
            src = (start - base) // 2
            dst = (start - address) // 2
            length = (end - start) // 2
            out[dst:dst + length] = words[src:src + length]
        return out


def sample_value(words):
    raw = np.asarray(words, dtype=np.int64) & 0xFFF
    return np.where(raw >= 2048, raw - 4096, raw)


def records(job, memory, elements=None):
    """Channel samples of every angle and element as int64, shape (N, E, R)."""
    elements = elements or ELEMENTS
    job = stored(job)
    out = np.zeros((job["angles"], elements, job["record"]), dtype=np.int64)
    for a in range(job["angles"]):
        for e in range(elements):
            address = job["ch_base"] + a * job["angle_stride"] + e * job["ch_pitch"]
            out[a, e] = sample_value(memory.read(address, job["record"]))
    return out


# Traffic
def read_words(job, elements=None, band_samples=None):
    """Every 32-byte word the job reads, as address >> 5, in the order of the read traffic rule."""
    elements = elements or ELEMENTS
    band_samples = band_samples or BAND_SAMPLES
    job = stored(job)
    words = []
    for band in range(-(-job["samples"] // band_samples)):
        for a in range(job["angles"]):
            start = window_start(job, band, a, band_samples)
            for e in range(elements):
                base = job["ch_base"] + a * job["angle_stride"] + e * job["ch_pitch"]
                for first in range(start, start + job["window"], WORD_SAMPLES):
                    if 0 <= first < job["record"]:
                        words.append((base + 2 * first) >> 5)
    return words


def write_bursts(job, band_samples=None):
    """Every write burst of the job as (address, beats - 1), in the order of the write traffic
    rule: bands, then groups and lines, each segment in bursts that end at 256-byte boundaries."""
    band_samples = band_samples or BAND_SAMPLES
    job = stored(job)
    bursts = []
    for band in range(-(-job["samples"] // band_samples)):
        length = 2 * min(band_samples, job["samples"] - band * band_samples)
        for line in range(job["lines"]):
            address = job["out_base"] + line * job["out_pitch"] + 2 * band_samples * band
            end = address + length
            while address < end:
                stop = min(end, (address // 256 + 1) * 256)
                bursts.append((address, (stop - address) // 16 - 1))
                address = stop
    return bursts


# Integer helpers
def isqrt(values):
    values = np.asarray(values, dtype=np.int64)
    q = np.floor(np.sqrt(values.astype(np.float64))).astype(np.int64)
    for _ in range(2):
        q -= (q * q > values).astype(np.int64)
        q += ((q + 1) * (q + 1) <= values).astype(np.int64)
    return q


def window_start(job, band, angle, band_samples=None):
    band_samples = band_samples or BAND_SAMPLES
    job = stored(job)
    lines = job["lines"]
    sin = job["sin"][angle]
    top = job["z0"] + 32 * band_samples * band
    last_x = job["x0"] + (lines - 1) * job["line_pitch"]
    lowest = (job["time"][angle] * (1 << 15) + top * ((1 << 15) + job["cos"][angle])
              + min(job["x0"] * sin, last_x * sin))
    return (((lowest >> 21) - 1) >> 4) * 16


def element_positions(job, elements=None):
    elements = elements or ELEMENTS
    return (2 * np.arange(elements, dtype=np.int64) - (elements - 1)) * job["elem_pitch"]


def line_positions(job):
    return job["x0"] + np.arange(job["lines"], dtype=np.int64) * job["line_pitch"]


def reciprocals(job, segments):
    depth = job["z0"] + 512 * np.arange(segments, dtype=np.int64)
    return (1 << 26) // depth


def lane_word(lowest, start, window):
    """First of the two window words a lane holds, for the lowest n of its group's live lines."""
    return np.clip((np.asarray(lowest, dtype=np.int64) - start) >> 4, 0, window // 16 - 2)


class Result:
    def __init__(self, frame, overflow_count, saturated_count, tag, peak=0):
        self.frame = frame
        self.peak = peak
        self.overflow_count = overflow_count
        self.saturated_count = saturated_count
        self.tag = tag

    @property
    def overflow(self):
        return int(self.overflow_count > 0)

    def completion(self, status=0):
        return (self.tag, status, self.overflow, min(self.overflow_count, COUNT_MAX),
                min(self.saturated_count, COUNT_MAX))


def _band_terms(job, lines, k0, k1, elements):
    """Line positions, depths, receive distances and weights of a chunk of lines in one band."""
    xe = element_positions(job, elements)
    xl = job["x0"] + lines * job["line_pitch"]
    dx = 2 * xl[:, None] - xe[None, :]
    zk = job["z0"] + 32 * np.arange(k0, k1, dtype=np.int64)
    rt = (2 * zk)[None, :, None] ** 2 + (dx * dx)[:, None, :]
    rx = (isqrt(rt) + 1) >> 1

    segments = np.arange(k0 // 16, k1 // 16, dtype=np.int64)
    recip = (1 << 26) // (job["z0"] + 512 * segments)
    index = (job["fnum"] * np.abs(dx)[:, None, :] * recip[None, :, None]) >> 26
    table = np.array(job["weights"] + [0], dtype=np.int64)
    weight = table[np.minimum(index, WEIGHTS)]
    weight = np.repeat(weight, 16, axis=1)
    return xl, zk, rx, weight


def _sample_tables(samples, first, width, record):
    """Samples first .. first + width - 1 of every element, zero outside the record, and the
    difference of each to the next, both (E, width) int32."""
    table = np.zeros((samples.shape[0], width + 1), dtype=np.int32)
    low, high = max(first, 0), min(first + width + 1, record)
    if low < high:
        table[:, low - first:high - first] = samples[:, low:high]
    return table[:, :-1], np.diff(table, axis=1)


def beamform(job, channel, elements=None, band_samples=None, chunk_lines=32):
    """Bit-exact output frame and counts of one job; channel is the (N, E, R) sample array."""
    elements = elements or ELEMENTS
    band_samples = band_samples or BAND_SAMPLES
    job = stored(job)
    lines, samples, angles = job["lines"], job["samples"], job["angles"]
    record = job["record"]
    padded = -(-lines // GROUP_LINES) * GROUP_LINES
    chunk_lines = max(GROUP_LINES, chunk_lines // GROUP_LINES * GROUP_LINES)
    frame = np.zeros((lines, samples), dtype=np.int64)
    overflow = 0
    saturated = 0
    peak = 0

    # Delays, sample indices, samples and weights all fit in int32, which halves the traffic of
    # the (lines, samples, elements) arrays below. Only the sums over elements need int64.
    channel = np.asarray(channel)
    if channel.size and np.abs(channel).max() >= 1 << 16:
        raise ValueError("channel samples must lie within 16 bits")

    for band_first in range(0, samples, band_samples):
        band = band_first // band_samples
        band_last = min(band_first + band_samples, samples)
        width = band_last - band_first
        starts = [window_start(job, band, a, band_samples) for a in range(angles)]
        for first in range(0, padded, chunk_lines):
            chunk = np.arange(first, min(first + chunk_lines, padded), dtype=np.int64)
            live = chunk < lines
            all_live = bool(live.all())
            groups = len(chunk) // GROUP_LINES
            xl, zk, rx, weight = _band_terms(job, chunk, band_first, band_last, elements)
            rounded_rx = (rx + 2).astype(np.int32)
            weight = weight.astype(np.int32)
            weighted = int(np.count_nonzero(weight if all_live else weight[live]))
            total = np.zeros((len(chunk), width), dtype=np.int64)

            for a in range(angles):
                # Transmit and total delay, with the D16 rounding's +2 already in rounded_rx
                acc = (job["time"][a] * (1 << 15) + zk[None, :] * job["cos"][a]
                       + xl[:, None] * job["sin"][a])
                tx = ((acc + (1 << 14)) >> 15).astype(np.int32)
                f = tx[:, :, None] + rounded_rx
                f >>= 2
                n = f >> 4
                f &= 15

                # Lane word from the lowest n of each group's live lines, and the inside test
                tracked = n if all_live else np.where(live[:, None, None], n, np.iinfo(np.int32).max)
                lowest = tracked.reshape(groups, GROUP_LINES, width, elements).min(axis=1)
                low = (starts[a] + 16 * lane_word(lowest, starts[a], job["window"])).astype(np.int32)
                offset = n.reshape(groups, GROUP_LINES, width, elements) - low[:, None]
                inside = (offset.view(np.uint32) <= 30).reshape(n.shape)

                # Interpolation from tables that cover every lane's two words, read at n and n + 1
                table_first = int(low.min())
                table_width = int(low.max()) + 32 - table_first
                values, steps = _sample_tables(channel[a], table_first, table_width, record)
                index = n - table_first
                np.clip(index, 0, table_width - 2, out=index)
                index += (np.arange(elements, dtype=np.int32) * table_width)[None, None, :]
                v = steps.ravel()[index]
                v *= f
                v += 8
                v >>= 4
                v += values.ravel()[index]
                kept = np.where(inside, weight, 0)
                v *= kept
                total += v.sum(axis=2, dtype=np.int64)
                overflow += weighted - int(np.count_nonzero(kept if all_live else kept[live]))

            # Output rounding and saturation
            peak = max(peak, int(np.abs(total[live]).max()))
            shift = job["shift"]
            y = total if shift == 0 else (total + (1 << (shift - 1))) >> shift
            clipped = np.clip(y, OUT_MIN, OUT_MAX)
            saturated += int(np.count_nonzero((clipped != y)[live]))
            frame[chunk[live], band_first:band_last] = clipped[live]

    return Result(frame.astype(np.int16), overflow, saturated, job["tag"], peak)


def run(job, memory, elements=None, band_samples=None):
    return beamform(job, records(job, memory, elements), elements, band_samples)


# Double-precision delay-and-sum
def delay_and_sum(job, channel, elements=None, chunk_lines=32):
    """Float frame with exact delays, linear interpolation and the same apodization and scaling."""
    elements = elements or ELEMENTS
    job = stored(job)
    lines, samples, angles = job["lines"], job["samples"], job["angles"]
    record = job["record"]
    xe = (np.arange(elements) - (elements - 1) / 2) * job["elem_pitch"] / 64
    z = job["z0"] / 64 + np.arange(samples) / 2
    z_segment = job["z0"] / 64 + 8 * np.arange(samples // 16)
    z_segment = np.repeat(z_segment, 16)
    fnum = job["fnum"] / 32
    table = np.array(job["weights"] + [0], dtype=np.float64)
    element_base = (np.arange(elements, dtype=np.int64) * record)[None, None, :]
    frame = np.zeros((lines, samples))

    for first in range(0, lines, chunk_lines):
        x = (job["x0"] + np.arange(first, min(first + chunk_lines, lines)) * job["line_pitch"]) / 64
        lateral = x[:, None] - xe[None, :]
        rx = np.sqrt(z[None, :, None] ** 2 + lateral[:, None, :] ** 2)
        index = np.floor(64 * fnum * np.abs(lateral)[:, None, :] / z_segment[None, :, None])
        weight = table[np.minimum(index, WEIGHTS).astype(np.int64)]
        total = np.zeros((len(x), samples))
        for a in range(angles):
            flat = np.ascontiguousarray(channel[a]).ravel().astype(np.float64)
            sin = job["sin"][a] / 32768
            cos = job["cos"][a] / 32768
            tx = job["time"][a] / 64 + z[None, :] * cos + x[:, None] * sin
            delay = tx[:, :, None] + rx
            n = np.floor(delay).astype(np.int64)
            frac = delay - n
            ok0 = (n >= 0) & (n < record)
            ok1 = (n + 1 >= 0) & (n + 1 < record)
            s0 = np.where(ok0, flat[element_base + np.clip(n, 0, record - 1)], 0.0)
            s1 = np.where(ok1, flat[element_base + np.clip(n + 1, 0, record - 1)], 0.0)
            total += ((s0 + frac * (s1 - s0)) * weight).sum(axis=2)
        frame[first:first + len(x)] = total
    return frame / 2.0 ** job["shift"]
