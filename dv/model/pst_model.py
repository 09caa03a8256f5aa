"""Reference model of the Pomfret-STE tracking arithmetic."""

import math

import numpy as np

KERNEL_SAMPLES = 24
KERNEL_LINES = 5
ARRAY_COLS = 31
ARRAY_ROWS = 7
N = KERNEL_SAMPLES * KERNEL_LINES
CANDIDATES = ARRAY_COLS * ARRAY_ROWS
A_MAX = ARRAY_COLS // 2
B_MAX = ARRAY_ROWS // 2
LANE_ONE = 1 << 20
POINT_SPACING = 16
CURVATURE_FLOOR = 1.2e-3

# Candidate grid
CAND_A = np.tile(np.arange(-A_MAX, A_MAX + 1), ARRAY_ROWS)
CAND_B = np.repeat(np.arange(-B_MAX, B_MAX + 1), ARRAY_COLS)


def candidate_index(a, b):
    return (b + B_MAX) * ARRAY_COLS + (a + A_MAX)


def _tie_order():
    keys = [(abs(int(b)), abs(int(a)), int(b), int(a), c)
            for c, (a, b) in enumerate(zip(CAND_A, CAND_B))]
    return np.array([k[-1] for k in sorted(keys)], dtype=np.int64)


TIE_ORDER = _tie_order()


# Reciprocal square-root table
def _table_entry(e):
    # Settle floor(w + 0.5) in integers, with 4w^2 = 2^46 / (1025 + 2e), so that no float
    # rounding can move an entry
    denominator = 1025 + 2 * e
    t = int(math.floor(2.0**16 / math.sqrt((512 + e + 0.5) / 2048) + 0.5))
    while (2 * t - 1) ** 2 * denominator > 1 << 46:
        t -= 1
    while (2 * t + 1) ** 2 * denominator <= 1 << 46:
        t += 1
    return t


RSQRT_TABLE = [_table_entry(e) for e in range(1536)]
RSQRT_TABLE_NP = np.array(RSQRT_TABLE, dtype=np.int64)


def lane_value(num, ek, es):
    """Bit-exact lane value of one candidate, on Python integers."""
    if ek == 0 or es == 0:
        return 0
    magnitude = abs(num)
    if magnitude == 0:
        return 0

    product = ek * es
    z = 72 - product.bit_length()
    m = z >> 1
    normalized = product << (2 * m)

    y0 = RSQRT_TABLE[(normalized >> 61) - 512]
    u = normalized >> 40
    t = (u * y0 * y0) >> 32
    h = 3 * (1 << 32) - t
    y1 = (y0 * h) >> 19

    n = 37 - magnitude.bit_length()
    a24 = (magnitude << n) >> 13
    p = a24 * (y1 >> 7)
    s = 26 + n - m

    v = min((p + (1 << (s - 1))) >> s, LANE_ONE)
    return v if num > 0 else -v


def _bit_length(values):
    # Exact for values below 2^53
    return np.frexp(values.astype(np.float64))[1].astype(np.int64)


def lane_values(num, ek, es):
    """Vectorized lane values; arrays of int64 with exact 64-bit split arithmetic."""
    num, ek, es = np.broadcast_arrays(np.asarray(num, np.int64), np.asarray(ek, np.int64),
                                      np.asarray(es, np.int64))
    if np.any((ek < 0) | (ek >= 1 << 36) | (es < 0) | (es >= 1 << 36) | (np.abs(num) >= 1 << 37)):
        raise ValueError("sums outside the widths of the specification")
    magnitude = np.abs(num)
    live = (ek != 0) & (es != 0) & (magnitude != 0)
    ek = np.where(live, ek, 1)
    es = np.where(live, es, 1)
    magnitude = np.where(live, magnitude, 1)

    # P = Ek * Es as 36-bit halves
    mask18 = (1 << 18) - 1
    mask36 = (1 << 36) - 1
    k1, k0 = ek >> 18, ek & mask18
    e1, e0 = es >> 18, es & mask18
    middle = k1 * e0 + k0 * e1
    low_sum = k0 * e0 + ((middle & mask18) << 18)
    product_lo = low_sum & mask36
    product_hi = k1 * e1 + (middle >> 18) + (low_sum >> 36)

    bits = np.where(product_hi > 0, 36 + _bit_length(product_hi), _bit_length(product_lo))
    m = (72 - bits) >> 1

    # u = (P << 2m) >> 40
    shift = 40 - 2 * m
    left = np.maximum(-shift, 0)
    right = np.maximum(shift, 0)
    low_part = np.where(right <= 36, product_lo >> np.minimum(right, 36), 0)
    high_part = np.where(right <= 36,
                         product_hi << np.maximum(36 - right, 0),
                         product_hi >> np.clip(right - 36, 0, 62))
    u = np.where(shift >= 0, high_part + low_part, product_lo << np.minimum(left, 62))

    y0 = RSQRT_TABLE_NP[(u >> 21) - 512]
    y0_squared = y0 * y0
    u1, u0 = u >> 16, u & 0xFFFF
    t = (u1 * y0_squared + ((u0 * y0_squared) >> 16)) >> 16
    h = 3 * (1 << 32) - t
    y1 = (y0 * h) >> 19

    n = 37 - _bit_length(magnitude)
    a24 = (magnitude << n) >> 13
    p = a24 * (y1 >> 7)
    s = 26 + n - m
    if np.any(live & ((s < 1) | (s > 62))):
        raise ArithmeticError("lane shift outside 1..62")
    s = np.clip(s, 1, 62)

    v = np.minimum((p + (np.int64(1) << (s - 1))) >> s, LANE_ONE)
    return np.where(live, np.where(num > 0, v, -v), 0)


def select_peak(lanes):
    """Candidate index of the largest lane value per row, ties resolved by the tie rule."""
    return TIE_ORDER[np.argmax(np.asarray(lanes)[:, TIE_ORDER], axis=1)]


# Geometry
def grid_size(lines, samples):
    return samples // POINT_SPACING, (lines + 1) // 2


def point_position(i, j):
    return POINT_SPACING * i + POINT_SPACING // 2, 2 * j


def out_of_frame(x, y, lines, samples):
    return (y < 5) | (y + 5 > lines - 1) | (x < 27) | (x + 26 > samples - 1)


def peak_ncc(lane):
    return np.minimum((np.asarray(lane, np.int64) + 16) >> 5, 0x7FFF)


def fit_offset(c0, cm, cp, edge):
    """Sub-sample offset in units of 2^-10, vectorized over int64 arrays."""
    c0, cm, cp, edge = np.broadcast_arrays(c0, cm, cp, edge)
    d = 2 * c0 - cm - cp
    f = cp - cm
    safe_d = np.where(d > 0, d, 1)
    q = (np.abs(f) << 14) // safe_d
    magnitude = (q + 16) >> 5
    offset = np.where(f < 0, -magnitude, magnitude)
    return np.where(edge | (d == 0), 0, offset)


def encode_record(axial, lateral, ncc, valid, edge_axial, edge_lateral, zero_energy,
                  out_of_frame_flag):
    record = (np.asarray(axial, np.int64) & 0xFFFF).astype(np.uint64)
    record |= (np.asarray(lateral, np.int64) & 0xFFFF).astype(np.uint64) << np.uint64(16)
    record |= (np.asarray(ncc, np.int64) & 0xFFFF).astype(np.uint64) << np.uint64(32)
    for flag, bit in ((valid, 48), (edge_axial, 49), (edge_lateral, 50), (zero_energy, 51),
                      (out_of_frame_flag, 52)):
        record |= np.asarray(flag, np.uint64) << np.uint64(bit)
    return record


def _signed16(value):
    value = np.asarray(value, np.int64) & 0xFFFF
    return np.where(value >= 0x8000, value - 0x10000, value)


def decode_record(record):
    record = np.asarray(record, np.uint64)
    fields = {
        "axial": _signed16(record & np.uint64(0xFFFF)),
        "lateral": _signed16((record >> np.uint64(16)) & np.uint64(0xFFFF)),
        "ncc": _signed16((record >> np.uint64(32)) & np.uint64(0xFFFF)),
        "upper": (record >> np.uint64(53)).astype(np.int64),
    }
    for name, bit in (("valid", 48), ("edge_axial", 49), ("edge_lateral", 50),
                      ("zero_energy", 51), ("out_of_frame", 52)):
        fields[name] = ((record >> np.uint64(bit)) & np.uint64(1)).astype(bool)
    return fields


# Window sums
def _box_sums(padded, tops, lefts):
    integral = np.zeros((padded.shape[0] + 1, padded.shape[1] + 1), np.int64)
    integral[1:, 1:] = padded.cumsum(0).cumsum(1)
    bottoms = tops + KERNEL_LINES
    rights = lefts + KERNEL_SAMPLES
    return (integral[bottoms, rights] - integral[tops, rights] - integral[bottoms, lefts]
            + integral[tops, lefts])


LINE_PAD = 8
SAMPLE_PAD = 32


def window_sums(ref, search):
    """Exact Sks, Ss, Sss per point and candidate (shape P x 7 x 31), and Sk, Skk per point."""
    ref = np.asarray(ref, np.int64)
    search = np.asarray(search, np.int64)
    lines, samples = ref.shape
    columns, rows = grid_size(lines, samples)

    ref_pad = np.zeros((lines + 2 * LINE_PAD, samples + 2 * SAMPLE_PAD), np.int64)
    ref_pad[LINE_PAD:LINE_PAD + lines, SAMPLE_PAD:SAMPLE_PAD + samples] = ref
    search_pad = np.zeros_like(ref_pad)
    search_pad[LINE_PAD:LINE_PAD + lines, SAMPLE_PAD:SAMPLE_PAD + samples] = search

    points = columns * rows
    sks = np.zeros((points, ARRAY_ROWS, ARRAY_COLS), np.int64)
    centres = POINT_SPACING * np.arange(columns) + POINT_SPACING // 2 + SAMPLE_PAD
    a_range = np.arange(-A_MAX, A_MAX + 1)
    search_windows = np.lib.stride_tricks.sliding_window_view(search_pad.astype(np.float64),
                                                              KERNEL_SAMPLES, axis=1)
    for j in range(rows):
        line = 2 * j + LINE_PAD

        # Products are below 2^22 and sums below 2^30, so float64 is exact here
        kernels = np.stack([ref_pad[line - 2:line + 3, x - 12:x + 12] for x in centres])
        starts = centres[:, None] + a_range[None, :] - 12
        block = search_windows[line - 5:line + 6][:, starts]
        block = block.transpose(1, 0, 2, 3).reshape(columns, 11 * ARRAY_COLS, KERNEL_SAMPLES)
        partial = np.matmul(block, kernels.astype(np.float64).transpose(0, 2, 1))
        partial = partial.reshape(columns, 11, ARRAY_COLS, KERNEL_LINES)
        total = sum(partial[:, k:k + ARRAY_ROWS, :, k] for k in range(KERNEL_LINES))
        sks[j * columns:(j + 1) * columns] = np.rint(total).astype(np.int64)

    point_rows, point_columns = np.divmod(np.arange(points), columns)
    x = POINT_SPACING * point_columns + POINT_SPACING // 2 + SAMPLE_PAD
    y = 2 * point_rows + LINE_PAD
    b_range = np.arange(-B_MAX, B_MAX + 1)
    tops = y[:, None, None] + b_range[None, :, None] - 2
    lefts = x[:, None, None] + a_range[None, None, :] - 12
    tops, lefts = np.broadcast_arrays(tops, lefts)
    ss = _box_sums(search_pad, tops, lefts)
    sss = _box_sums(search_pad * search_pad, tops, lefts)
    sk = _box_sums(ref_pad, y - 2, x - 12)
    skk = _box_sums(ref_pad * ref_pad, y - 2, x - 12)
    return sks, ss, sss, sk, skk


class Tracking:
    """Bit-exact and double-precision results of one frame pair, in raster order."""

    def __init__(self, ref, search, threshold=0):
        ref = np.asarray(ref, np.int64)
        search = np.asarray(search, np.int64)
        self.lines, self.samples = ref.shape
        self.columns, self.rows = grid_size(self.lines, self.samples)
        self.threshold = int(threshold)
        points = self.columns * self.rows
        self.j, self.i = np.divmod(np.arange(points), self.columns)
        self.x, self.y = point_position(self.i, self.j)
        self.out_of_frame = out_of_frame(self.x, self.y, self.lines, self.samples)

        sks, ss, sss, sk, skk = window_sums(ref, search)
        self.num = (N * sks - sk[:, None, None] * ss).reshape(points, CANDIDATES)
        self.ek = N * skk - sk * sk
        self.es = (N * sss - ss * ss).reshape(points, CANDIDATES)
        self.lanes = lane_values(self.num, self.ek[:, None], self.es)

        self.peak = select_peak(self.lanes)
        self.a = CAND_A[self.peak]
        self.b = CAND_B[self.peak]
        point_index = np.arange(points)
        self.lane_peak = self.lanes[point_index, self.peak]

        # Fit
        self.edge_axial = np.abs(self.a) == A_MAX
        self.edge_lateral = np.abs(self.b) == B_MAX
        self.axial_offset = fit_offset(self.lane_peak, self._neighbour(-1, 0),
                                       self._neighbour(1, 0), self.edge_axial)
        self.lateral_offset = fit_offset(self.lane_peak, self._neighbour(0, -1),
                                         self._neighbour(0, 1), self.edge_lateral)
        self.axial = self.a * 1024 + self.axial_offset
        self.lateral = self.b * 1024 + self.lateral_offset

        # Flags and record
        self.ncc = peak_ncc(self.lane_peak)
        self.zero_energy = (self.ek == 0) | (self.es[point_index, self.peak] == 0)
        self.flagged = (self.edge_axial | self.edge_lateral | self.zero_energy
                        | self.out_of_frame)
        self.records = self.records_for(self.threshold)

    def records_for(self, threshold):
        valid = ~self.flagged & (self.ncc >= int(threshold))
        return encode_record(self.axial, self.lateral, self.ncc, valid, self.edge_axial,
                             self.edge_lateral, self.zero_energy, self.out_of_frame)

    def _neighbour(self, da, db, values=None):
        values = self.lanes if values is None else values
        a = np.clip(self.a + da, -A_MAX, A_MAX)
        b = np.clip(self.b + db, -B_MAX, B_MAX)
        return values[np.arange(len(self.a)), candidate_index(a, b)]

    def tie_count(self):
        """Candidates sharing the maximum lane value, per point."""
        return (self.lanes == self.lane_peak[:, None]).sum(axis=1)

    # Double precision
    def ncc_double(self):
        energy = self.ek[:, None].astype(np.float64) * self.es.astype(np.float64)
        with np.errstate(divide="ignore", invalid="ignore"):
            ncc = self.num.astype(np.float64) / np.sqrt(energy)
        return np.where(energy > 0, ncc, 0.0)

    def fit_double(self, ncc=None):
        """Double-precision fit around the bit-exact peak: offsets and curvatures per axis."""
        ncc = self.ncc_double() if ncc is None else ncc
        point_index = np.arange(len(self.a))
        c0 = ncc[point_index, self.peak]
        result = {}
        for axis, edge, step in (("axial", self.edge_axial, (1, 0)),
                                 ("lateral", self.edge_lateral, (0, 1))):
            cm = self._neighbour(-step[0], -step[1], ncc)
            cp = self._neighbour(step[0], step[1], ncc)
            d = 2 * c0 - cm - cp
            f = cp - cm
            with np.errstate(divide="ignore", invalid="ignore"):
                offset = np.where(edge | (d == 0), 0.0, f / (2 * d))
            result[axis] = offset
            result[axis + "_curvature"] = np.where(edge, np.inf, d)
        result["peak"] = c0
        return result


# Straightforward per-point reference, for cross-checking the vectorized path
def _sample(frame, line, sample):
    lines, samples = len(frame), len(frame[0])
    if 0 <= line < lines and 0 <= sample < samples:
        return int(frame[line][sample])
    return 0


def reference_point(ref, search, i, j, threshold=0):
    lines, samples = len(ref), len(ref[0])
    x, y = point_position(i, j)
    kernel = [_sample(ref, y + dl, x + dt) for dl in range(-2, 3) for dt in range(-12, 12)]
    sk = sum(kernel)
    skk = sum(k * k for k in kernel)
    ek = N * skk - sk * sk
    lanes = {}
    zero = {}
    for b in range(-B_MAX, B_MAX + 1):
        for a in range(-A_MAX, A_MAX + 1):
            window = [_sample(search, y + b + dl, x + a + dt)
                      for dl in range(-2, 3) for dt in range(-12, 12)]
            ss = sum(window)
            sss = sum(w * w for w in window)
            sks = sum(k * w for k, w in zip(kernel, window))
            es = N * sss - ss * ss
            lanes[a, b] = lane_value(N * sks - sk * ss, ek, es)
            zero[a, b] = ek == 0 or es == 0
    a, b = reference_peak(lanes)
    axial_offset = 0 if abs(a) == A_MAX else reference_fit(lanes[a, b], lanes[a - 1, b],
                                                           lanes[a + 1, b])
    lateral_offset = 0 if abs(b) == B_MAX else reference_fit(lanes[a, b], lanes[a, b - 1],
                                                             lanes[a, b + 1])
    ncc = min((lanes[a, b] + 16) >> 5, 0x7FFF)
    flags = [abs(a) == A_MAX, abs(b) == B_MAX, zero[a, b],
             bool(out_of_frame(x, y, lines, samples))]
    valid = not any(flags) and ncc >= threshold
    record = ((a * 1024 + axial_offset) & 0xFFFF) | (((b * 1024 + lateral_offset) & 0xFFFF) << 16)
    record |= (ncc & 0xFFFF) << 32
    for bit, flag in enumerate([valid] + flags):
        record |= int(flag) << (48 + bit)
    return record


def reference_peak(lanes):
    best = None
    for (a, b), value in lanes.items():
        key = (-value, abs(b), abs(a), b, a)
        if best is None or key < best[0]:
            best = (key, (a, b))
    return best[1]


def reference_fit(c0, cm, cp):
    d = 2 * c0 - cm - cp
    if d == 0:
        return 0
    f = cp - cm
    q = (abs(f) << 14) // d
    magnitude = (q + 16) >> 5
    return magnitude if f >= 0 else -magnitude
