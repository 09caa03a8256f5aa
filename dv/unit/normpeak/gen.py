#!/usr/bin/env python3
"""Candidate streams, lane values and records for tb_normpeak, computed from the specification."""

import argparse
import math
from pathlib import Path

import numpy as np

N = 120
KERNEL_LINES, KERNEL_SAMPLES = 5, 24
LANES = 4
LANE_ONE = 1 << 20
SAMPLE_MIN, SAMPLE_MAX = -2048, 2047
GRID_X = 128


def configure(rows, cols):
    """Array size; b runs from -(rows // 2) and a from -(cols // 2)."""
    global ROWS, COLS, SEARCH_LINES, SEARCH_SAMPLES, A_MAX, B_MAX, CANDIDATES, BEATS
    ROWS, COLS = rows, cols
    SEARCH_LINES = KERNEL_LINES + ROWS - 1
    SEARCH_SAMPLES = KERNEL_SAMPLES + COLS - 1
    A_MAX, B_MAX = COLS // 2, ROWS // 2
    CANDIDATES = ROWS * COLS
    BEATS = (CANDIDATES + LANES - 1) // LANES


configure(7, 31)

# Field widths of the beat, for two's complement in hex
SKS_W, SUM_W, SQUARE_SUM_W, LANE_W = 30, 19, 29, 22


def rsqrt_table():
    # T[e] = floor(2^16 / sqrt((512 + e + 0.5) / 2048) + 0.5), which is
    # floor((sqrt(2^46 / (1025 + 2e)) + 1) / 2), settled exactly with integer square roots
    return [(math.isqrt((1 << 46) // (1025 + 2 * e)) + 1) // 2 for e in range(1536)]


TABLE = rsqrt_table()


def lane_value(num, ek, es):
    """The lane value, step by step as the specification defines it."""
    if ek == 0 or es == 0:
        return 0
    magnitude = abs(num)
    if magnitude == 0:
        return 0
    product = ek * es
    assert product < 1 << 72
    z = 72 - product.bit_length()
    m = z >> 1
    normalized = product << (2 * m)
    assert 1 << 70 <= normalized < 1 << 72
    y0 = TABLE[(normalized >> 61) - 512]
    u = normalized >> 40
    t = (u * y0 * y0) >> 32
    h = 3 * (1 << 32) - t
    y1 = (y0 * h) >> 19
    n = 37 - magnitude.bit_length()
    a24 = (magnitude << n) >> 13
    assert 1 << 23 <= a24 < 1 << 24
    p = a24 * (y1 >> 7)
    s = 26 + n - m
    assert 27 <= s <= 62
    v = min((p + (1 << (s - 1))) >> s, LANE_ONE)
    return v if num > 0 else -v


def table_entries(points):
    """Table indices that the lane values of these points read."""
    used = set()
    for point in points:
        for c in range(CANDIDATES):
            product = point.ek * point.es[c]
            if product and point.num[c]:
                shift = (72 - product.bit_length()) >> 1
                used.add(((product << (2 * shift)) >> 61) - 512)
    return used


def exact_ncc(num, ek, es, frac=40):
    """num / sqrt(Ek x Es) in units of 2^-frac, rounded down in magnitude."""
    if ek == 0 or es == 0 or num == 0:
        return 0
    magnitude = math.isqrt((num * num << (2 * frac)) // (ek * es))
    return magnitude if num > 0 else -magnitude


def candidate_ab(c):
    return c % COLS - A_MAX, c // COLS - B_MAX


def window(search, a, b):
    return search[b + B_MAX:b + B_MAX + KERNEL_LINES, a + A_MAX:a + A_MAX + KERNEL_SAMPLES]


class Point:
    """One point: its sums, lane values and record."""

    def __init__(self, name, kernel, search, out_of_frame=False):
        kernel = np.asarray(kernel, dtype=np.int64)
        search = np.asarray(search, dtype=np.int64)
        assert kernel.shape == (KERNEL_LINES, KERNEL_SAMPLES)
        assert search.shape == (SEARCH_LINES, SEARCH_SAMPLES)
        assert kernel.min() >= SAMPLE_MIN and kernel.max() <= SAMPLE_MAX
        assert search.min() >= SAMPLE_MIN and search.max() <= SAMPLE_MAX
        self.name = name
        self.out_of_frame = out_of_frame
        self.sk = int(kernel.sum())
        self.skk = int((kernel * kernel).sum())
        self.ek = N * self.skk - self.sk * self.sk
        # Every candidate window at once, in candidate order c = (b + B_MAX) x COLS + a + A_MAX
        windows = np.lib.stride_tricks.sliding_window_view(search, kernel.shape)
        windows = windows.reshape(CANDIDATES, KERNEL_LINES, KERNEL_SAMPLES)
        self.sks = [int(v) for v in (windows * kernel).sum(axis=(1, 2))]
        self.ss = [int(v) for v in windows.sum(axis=(1, 2))]
        self.sss = [int(v) for v in (windows * windows).sum(axis=(1, 2))]
        self.es = [N * self.sss[c] - self.ss[c] ** 2 for c in range(CANDIDATES)]
        self.num = [N * self.sks[c] - self.sk * self.ss[c] for c in range(CANDIDATES)]
        assert 0 <= self.ek < 1 << 36 and all(0 <= e < 1 << 36 for e in self.es)
        assert all(-(1 << 37) <= v < 1 << 37 for v in self.num)
        self.lanes = [lane_value(self.num[c], self.ek, self.es[c]) for c in range(CANDIDATES)]
        self.exact = [exact_ncc(self.num[c], self.ek, self.es[c]) for c in range(CANDIDATES)]
        self.peak = max(range(CANDIDATES), key=self.rank)
        self.record_fields()

    def rank(self, c):
        a, b = candidate_ab(c)
        return (self.lanes[c], -abs(b), -abs(a), -b, -a)

    def lane_at(self, a, b):
        return self.lanes[(b + B_MAX) * COLS + a + A_MAX]

    def fit(self, c0, cm, cp, edge):
        if edge:
            return 0
        d = 2 * c0 - cm - cp
        f = cp - cm
        if d == 0:
            return 0
        q = (abs(f) << 14) // d
        offset = (q + 16) >> 5
        return offset if f >= 0 else -offset

    def record_fields(self):
        a, b = candidate_ab(self.peak)
        c0 = self.lanes[self.peak]
        self.axial_edge = a in (-A_MAX, COLS - 1 - A_MAX)
        self.lateral_edge = b in (-B_MAX, ROWS - 1 - B_MAX)
        self.zero_energy = self.ek == 0 or self.es[self.peak] == 0
        axial_offset = self.fit(c0, *self.neighbours(a, b, 1, 0), self.axial_edge)
        lateral_offset = self.fit(c0, *self.neighbours(a, b, 0, 1), self.lateral_edge)
        self.axial = a * 1024 + axial_offset
        self.lateral = b * 1024 + lateral_offset
        self.ncc = min((c0 + 16) >> 5, 0x7FFF)

    def neighbours(self, a, b, da, db):
        if not (-A_MAX <= a - da and a + da <= COLS - 1 - A_MAX
                and -B_MAX <= b - db and b + db <= ROWS - 1 - B_MAX):
            return 0, 0
        return self.lane_at(a - da, b - db), self.lane_at(a + da, b + db)

    def record(self, threshold):
        flagged = self.axial_edge or self.lateral_edge or self.zero_energy or self.out_of_frame
        valid = not flagged and self.ncc >= threshold
        word = (self.axial & 0xFFFF) | (self.lateral & 0xFFFF) << 16 | (self.ncc & 0xFFFF) << 32
        word |= valid << 48 | self.axial_edge << 49 | self.lateral_edge << 50
        word |= self.zero_energy << 51 | self.out_of_frame << 52
        return word

    def double_fit(self, axis):
        """Sub-sample offset on one axis fitted in double precision from the exact NCC."""
        a, b = candidate_ab(self.peak)
        da, db = (1, 0) if axis == 0 else (0, 1)

        def ncc(x, y):
            c = (y + B_MAX) * COLS + x + A_MAX
            return self.num[c] / math.sqrt(self.ek * self.es[c])

        cm, c0, cp = ncc(a - da, b - db), ncc(a, b), ncc(a + da, b + db)
        d = 2 * c0 - cm - cp
        return (cp - cm) / (2 * d), d


# Sample data

def clip(values):
    return np.clip(np.rint(values), SAMPLE_MIN, SAMPLE_MAX).astype(np.int64)


def speckle(rng, lines, samples, rms):
    """Scatterers convolved with a 3.5 MHz pulse at 20 MHz axially and a Gaussian beam laterally."""
    margin = 12
    scatter = rng.standard_normal((lines + 2 * margin, samples + 2 * margin))
    cycles_per_sample = 3.5 / 20
    taps = np.arange(-12, 13)
    # Gaussian envelope whose spectrum is 60 % of the centre frequency wide at half amplitude
    sigma = math.sqrt(2 * math.log(2)) / (math.pi * 0.6 * cycles_per_sample)
    pulse = np.cos(2 * np.pi * cycles_per_sample * taps) * np.exp(-0.5 * (taps / sigma) ** 2)
    beam = np.exp(-0.5 * (np.arange(-3, 4) / 0.8) ** 2)
    field = np.apply_along_axis(lambda row: np.convolve(row, pulse, mode="same"), 1, scatter)
    field = np.apply_along_axis(lambda col: np.convolve(col, beam, mode="same"), 0, field)
    field = field[margin:margin + lines, margin:margin + samples]
    return field * (rms / field.std())


def tracked(rng, rms, shift_a, shift_b, noise=0.0, dc=0.0):
    """Kernel and search region cut from one speckle field, the kernel found at (a, b)."""
    field = speckle(rng, SEARCH_LINES + 2 * B_MAX + 2, SEARCH_SAMPLES + 2 * A_MAX + 4, rms)
    whole = int(math.floor(shift_a))
    fraction = shift_a - whole
    top, left = B_MAX + 1, A_MAX + 2
    kernel = field[top + B_MAX:top + B_MAX + KERNEL_LINES, left + A_MAX:left + A_MAX + KERNEL_SAMPLES]
    base = field[top - shift_b:top - shift_b + SEARCH_LINES,
                 left - whole - 1:left - whole + SEARCH_SAMPLES]
    search = fraction * base[:, :-1] + (1 - fraction) * base[:, 1:]
    search = search + noise * rms * rng.standard_normal(search.shape)
    return clip(kernel + dc), clip(search + dc)


def random_point(rng, name):
    rms = math.exp(rng.uniform(math.log(1.0), math.log(900.0)))
    shift_a = rng.uniform(-A_MAX, COLS - 1 - A_MAX)
    shift_b = int(rng.integers(-B_MAX, ROWS - B_MAX))
    noise = rng.choice([0.0, 0.05, 0.3, 1.0])
    dc = rng.choice([0.0, 0.0, rng.uniform(-300, 300)])
    kernel, search = tracked(rng, rms, shift_a, shift_b, noise, dc)
    if rng.random() < 0.15:
        search = clip(-search)
    if rng.random() < 0.1:
        search = clip(rng.uniform(-rms, rms, search.shape) * 2)
    return Point(name, kernel, search, out_of_frame=bool(rng.random() < 0.15))


def embed(search, patch, a, b):
    out = search.copy()
    out[b + B_MAX:b + B_MAX + KERNEL_LINES, a + A_MAX:a + A_MAX + KERNEL_SAMPLES] = patch
    return out


def identical_point(rng, name, a, b):
    kernel, search = tracked(rng, 400, a, b)
    point = Point(name, kernel, search)
    assert candidate_ab(point.peak) == (a, b) and point.lanes[point.peak] == LANE_ONE, name
    return point


def tie_point(rng, name, first, second, winner, scale, identical):
    """Equal lane values at two positions, from the same window or a power-of-two multiple."""
    kernel = clip(speckle(rng, KERNEL_LINES, KERNEL_SAMPLES, 300))
    patch = kernel if identical else clip(kernel + 60 * rng.standard_normal(kernel.shape))
    if scale < 1:
        patch = patch - patch % round(1 / scale)
    background = clip(20 * rng.standard_normal((SEARCH_LINES, SEARCH_SAMPLES)))
    search = embed(background, patch, *first)
    search = embed(search, clip(patch * scale), *second)
    point = Point(name, kernel, search)
    assert point.lane_at(*first) == point.lane_at(*second), name
    assert candidate_ab(point.peak) == winner, (name, candidate_ab(point.peak))
    return point


def triple_point():
    """Windows P and 3P are equal in exact NCC but not always in lane value.

    P sits at (-12, 1) and 3P at (12, 1), so the tie rule alone would pick P for its smaller a.
    The first data found from seed 9000 on gives an exact NCC of 952750.669 x 2^-20 for both.
    For P the energy product reads table entry 122 and the lane falls 0.23 units short before
    rounding, which gives 952750. For 3P the product is nine times larger, reads entry 914 with a
    smaller seed error, falls only 0.07 units short and rounds to 952751. So 3P wins on the lane
    value, which is the block's NCC, and the tie rule is never consulted.
    """
    for seed in range(1000):
        rng = np.random.default_rng(9000 + seed)
        kernel = clip(speckle(rng, KERNEL_LINES, KERNEL_SAMPLES, 200))
        patch = clip(np.clip(kernel + 80 * rng.standard_normal(kernel.shape), -680, 680))
        background = clip(10 * rng.standard_normal((SEARCH_LINES, SEARCH_SAMPLES)))
        search = embed(embed(background, patch, -12, 1), clip(3 * patch), 12, 1)
        point = Point("triple", kernel, search)
        if point.lane_at(12, 1) > point.lane_at(-12, 1) and candidate_ab(point.peak) == (12, 1):
            return point, seed
    raise RuntimeError("no 3x window with distinct lane values")


def flat_point(rng):
    """Flat lateral peak, NCC 0.900, 0.910 and 0.905 at b = -1, 0 and +1, a = 0."""
    line = speckle(rng, 1, KERNEL_SAMPLES, 400)[0]
    line = line - line.mean()
    kernel = clip(np.tile(line, (KERNEL_LINES, 1)))
    k = kernel[0].astype(float) - kernel[0].mean()
    noise = rng.standard_normal((SEARCH_LINES, KERNEL_SAMPLES))
    for j in range(SEARCH_LINES):
        noise[j] -= noise[j].mean()
        noise[j] -= k * (noise[j] @ k) / (k @ k)
        noise[j] *= math.sqrt(KERNEL_LINES * (k @ k)) / np.linalg.norm(noise[j])
    background = speckle(rng, SEARCH_LINES, SEARCH_SAMPLES, 400)
    targets = {-1: 0.900, 0: 0.910, 1: 0.905}
    energy = {b: 1 / t**2 - 1 for b, t in targets.items()}
    weight = np.full(SEARCH_LINES, 0.6)
    weight[3:8] = energy[0] / 5
    weight[2] = energy[-1] - 4 * energy[0] / 5
    weight[8] = energy[1] - 4 * energy[0] / 5
    for _ in range(30):
        search = background.copy()
        search[:, A_MAX:A_MAX + KERNEL_SAMPLES] = kernel[0] + np.sqrt(weight)[:, None] * noise
        point = Point("flat", kernel, clip(search))
        actual = {b: point.num[(b + B_MAX) * COLS + A_MAX]
                  / math.sqrt(point.ek * point.es[(b + B_MAX) * COLS + A_MAX]) for b in targets}
        error = {b: energy[b] - (1 / actual[b] ** 2 - 1) for b in targets}
        weight[3:8] += error[0] / 5
        weight[2] += error[-1] - 4 * error[0] / 5
        weight[8] += error[1] - 4 * error[0] / 5
    assert candidate_ab(point.peak) == (0, 0)
    assert all(abs(actual[b] - targets[b]) < 2e-4 for b in targets), actual
    return point, actual


def zero_at_peak_point():
    """Es = 0 at the peak (0, 0): that window is constant and every other one anti-correlates."""
    ramp = 40 * np.arange(KERNEL_SAMPLES) - 460
    kernel = np.tile(ramp, (KERNEL_LINES, 1))
    search = np.tile(-40 * np.arange(SEARCH_SAMPLES) + 1000, (SEARCH_LINES, 1))
    search[B_MAX:B_MAX + KERNEL_LINES, :] = 7
    point = Point("es zero at peak", kernel, search)
    assert candidate_ab(point.peak) == (0, 0) and point.zero_energy
    return point


def directed_points(rng):
    points = []
    for a, b in ((0, 0), (5, -1), (-9, 2)):
        points.append(identical_point(rng, f"identical ({a}, {b})", a, b))

    # Full scale
    kernel = rng.choice([SAMPLE_MIN, SAMPLE_MAX], (KERNEL_LINES, KERNEL_SAMPLES))
    search = rng.choice([SAMPLE_MIN, SAMPLE_MAX], (SEARCH_LINES, SEARCH_SAMPLES))
    points.append(Point("full scale identical", kernel, embed(search, kernel, -7, 2)))
    assert points[-1].lane_at(-7, 2) == LANE_ONE
    kernel = rng.integers(SAMPLE_MIN, SAMPLE_MAX + 1, (KERNEL_LINES, KERNEL_SAMPLES))
    search = rng.integers(SAMPLE_MIN, SAMPLE_MAX + 1, (SEARCH_LINES, SEARCH_SAMPLES))
    search = embed(embed(search, kernel, 3, -1), np.clip(-kernel, SAMPLE_MIN, SAMPLE_MAX), -3, 1)
    points.append(Point("full scale opposite", kernel, search))
    points.append(Point("kernel all -2048", np.full((KERNEL_LINES, KERNEL_SAMPLES), SAMPLE_MIN),
                        search))
    points.append(Point("search all +2047", kernel,
                        np.full((SEARCH_LINES, SEARCH_SAMPLES), SAMPLE_MAX)))

    # Zero and constant windows
    points.append(Point("all zero", np.zeros((KERNEL_LINES, KERNEL_SAMPLES)),
                        np.zeros((SEARCH_LINES, SEARCH_SAMPLES))))
    points.append(Point("constant kernel", np.full((KERNEL_LINES, KERNEL_SAMPLES), 100), search))
    points.append(Point("constant search", kernel, np.full((SEARCH_LINES, SEARCH_SAMPLES), -5)))
    points.append(zero_at_peak_point())

    # Ties at each step of the tie rule
    steps = (
        ("abs b", (-14, 1), (10, -2), (-14, 1)),
        ("abs a", (-14, -1), (10, 1), (10, 1)),
        ("b", (-12, 2), (12, -2), (12, -2)),
        ("a", (-12, 1), (12, 1), (-12, 1)),
    )
    for step, first, second, winner in steps:
        points.append(tie_point(rng, f"tie {step} identical", first, second, winner, 1, True))
        points.append(tie_point(rng, f"tie {step} x2", first, second, winner, 2, False))
        points.append(tie_point(rng, f"tie {step} x1/4", first, second, winner, 0.25, False))
    triple, _ = triple_point()
    # The description of triple_point quotes these values
    assert (triple.lane_at(-12, 1), triple.lane_at(12, 1)) == (952750, 952751)
    points.append(triple)

    # Search edges
    for a, b in ((15, 0), (-15, 1), (2, 3), (-4, -3), (15, -3)):
        points.append(identical_point(rng, f"edge ({a}, {b})", a, b))

    flat, _ = flat_point(rng)
    points.append(flat)
    return points


# Files

def hex_field(value, width):
    return f"{value & ((1 << width) - 1):x}"


def write_files(out, groups):
    out.mkdir(parents=True, exist_ok=True)
    points = [p for g in groups for p in g["points"]]
    with open(out / "sizes.txt", "w") as f:
        f.write(f"{len(groups)} {len(points)}\n")
    with open(out / "groups.txt", "w") as f:
        first = 0
        for g in groups:
            f.write(f"{hex_field(g['threshold'], 16)} {int(g['pace'])} {g['ready']} {first} "
                    f"{len(g['points'])}\n")
            first += len(g["points"])
    with open(out / "points.txt", "w") as pf, open(out / "beats.txt", "w") as bf, \
            open(out / "lanes.txt", "w") as lf, open(out / "exact.txt", "w") as ef, \
            open(out / "records.txt", "w") as rf:
        for g in groups:
            for index, point in enumerate(g["points"]):
                last = index == len(g["points"]) - 1
                pf.write(f"{index:x} {index // GRID_X:x} {index % GRID_X:x} "
                         f"{int(point.out_of_frame)} {int(last)}\n")
                for beat in range(BEATS):
                    fields = {"valid": 0, "sks": [], "ss": [], "sss": [], "lane": [], "es": 0,
                              "exact": []}
                    for lane in range(LANES):
                        c = LANES * beat + lane
                        inside = c < CANDIDATES
                        fields["valid"] |= inside << lane
                        fields["sks"].append(hex_field(point.sks[c] if inside else 0, SKS_W))
                        fields["ss"].append(hex_field(point.ss[c] if inside else 0, SUM_W))
                        fields["sss"].append(hex_field(point.sss[c] if inside else 0,
                                                       SQUARE_SUM_W))
                        fields["lane"].append(hex_field(point.lanes[c] if inside else 0, LANE_W))
                        fields["es"] |= (inside and point.es[c] == 0) << lane
                        fields["exact"].append(hex_field(point.exact[c] if inside else 0, 64))
                    bf.write(" ".join([f"{fields['valid']:x}"] + fields["sks"] + fields["ss"]
                                      + fields["sss"] + [hex_field(point.sk, SUM_W),
                                                         hex_field(point.skk, SQUARE_SUM_W)]))
                    bf.write("\n")
                    lf.write(" ".join(fields["lane"] + [f"{fields['es']:x}",
                                                        f"{int(point.ek == 0)}"]) + "\n")
                    ef.write(" ".join(fields["exact"]) + "\n")
                rf.write(f"{point.record(g['threshold']):016x}\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", type=Path, required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--sweep", type=int, default=400, help="points in the accuracy sweep")
    parser.add_argument("--rows", type=int, default=7, help="array rows, as ARRAY_ROWS")
    parser.add_argument("--cols", type=int, default=31, help="array columns, as ARRAY_COLS")
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    configure(args.rows, args.cols)
    if (ROWS, COLS) != (7, 31):
        # The directed cases are laid out for the full array, so a reduced one gets random points
        groups = [{"threshold": 0x4000, "pace": True, "ready": 50,
                   "points": [random_point(rng, f"paced {i}") for i in range(40)]},
                  {"threshold": 0x2000, "pace": False, "ready": 1,
                   "points": [random_point(rng, f"blocked {i}") for i in range(20)]},
                  {"threshold": 0, "pace": False, "ready": 90,
                   "points": [random_point(rng, f"sweep {i}") for i in range(args.sweep)]}]
        write_files(args.out, groups)
        print(f"gen: {ROWS} x {COLS} array, {sum(len(g['points']) for g in groups)} points")
        return

    directed = directed_points(rng)
    flat = next(p for p in directed if p.name == "flat")
    offset, curvature = flat.double_fit(1)
    assert abs(flat.lateral / 1024 - offset) <= 1 / 256, (flat.lateral, offset)

    # Threshold around a clean peak's NCC
    while True:
        kernel, search = tracked(rng, 400, 4.3, 1, noise=0.4)
        probe = Point("threshold probe", kernel, search)
        if not (probe.axial_edge or probe.lateral_edge or probe.zero_energy):
            break

    groups = [{"threshold": 0, "pace": True, "ready": 100, "points": directed}]
    for delta in (-1, 0, 1):
        groups.append({"threshold": probe.ncc + delta, "pace": True, "ready": 100,
                       "points": [probe]})
    groups.append({"threshold": -0x8000, "pace": True, "ready": 100, "points": [probe]})
    groups.append({"threshold": 0x4000, "pace": True, "ready": 50,
                   "points": [random_point(rng, f"paced {i}") for i in range(40)]})
    groups.append({"threshold": 0x2000, "pace": False, "ready": 100,
                   "points": [random_point(rng, f"back to back {i}") for i in range(20)]})
    groups.append({"threshold": 0x6000, "pace": False, "ready": 30,
                   "points": [random_point(rng, f"stalled {i}") for i in range(20)]})
    groups.append({"threshold": 0x5000, "pace": False, "ready": 1,
                   "points": [random_point(rng, f"blocked {i}") for i in range(12)]})
    sweep = [random_point(rng, f"sweep {i}") for i in range(args.sweep)]
    # Top up the sweep until every table entry has been used
    missing = set(range(len(TABLE))) - table_entries(p for g in groups for p in g["points"])
    missing -= table_entries(sweep)
    while missing and len(sweep) < 4 * args.sweep:
        point = random_point(rng, f"sweep {len(sweep)}")
        if table_entries([point]) & missing:
            sweep.append(point)
            missing -= table_entries([point])
    assert not missing, f"{len(missing)} table entries unused"
    groups.append({"threshold": 0, "pace": False, "ready": 90, "points": sweep})
    write_files(args.out, groups)

    points = [p for g in groups for p in g["points"]]
    error = max(abs((p.lanes[c] << 20) - p.exact[c]) for p in points for c in range(CANDIDATES))
    print(f"gen: {len(groups)} groups, {len(points)} points, {len(points) * CANDIDATES} lane values")
    print(f"gen: model lane error at most {error / (1 << 21):.3f} x 2^-19")
    centre = B_MAX * COLS + A_MAX
    print("gen: flat lateral peak, NCC " + " ".join(
        f"{flat.exact[centre + db * COLS] / 2**40:.4f}" for db in (-1, 0, 1))
        + f", fit {flat.lateral / 1024:.5f} line against {offset:.5f} in double precision")
    triple = next(p for p in directed if p.name == "triple")
    print(f"gen: 3x windows, lane {triple.lane_at(-12, 1)} for P at (-12, 1) and "
          f"{triple.lane_at(12, 1)} for 3P at (12, 1), peak {candidate_ab(triple.peak)}")
    print(f"gen: threshold probe NCC {probe.ncc:#06x}")


if __name__ == "__main__":
    main()
