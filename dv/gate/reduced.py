#!/usr/bin/env python3
"""Case generator and checker with the reference model resized to a reduced build."""

import argparse
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))
import pst_model as model  # noqa: E402

SIZE_NAMES = ("ARRAY_ROWS", "ARRAY_COLS", "KERNEL_SAMPLES", "KERNEL_LINES")


class Geometry:

    def __init__(self, rows, cols, kernel_samples, kernel_lines):
        self.rows, self.cols = rows, cols
        self.kernel_samples, self.kernel_lines = kernel_samples, kernel_lines

        # Candidate offsets, centred as in the peak unit (an even size has one more below zero)
        self.a_low, self.a_high = -(cols // 2), cols - 1 - cols // 2
        self.b_low, self.b_high = -(rows // 2), rows - 1 - rows // 2

        # Reach of the kernel and of the search window around a point
        self.kernel_before = kernel_samples // 2
        self.kernel_above = kernel_lines // 2
        self.x_before = cols // 2 + kernel_samples // 2
        self.x_after = (cols - 1 - cols // 2) + (kernel_samples - 1 - kernel_samples // 2)
        self.y_before = rows // 2 + kernel_lines // 2
        self.y_after = (rows - 1 - rows // 2) + (kernel_lines - 1 - kernel_lines // 2)


def out_of_frame(x, y, lines, samples):
    g = GEOMETRY
    return (y < g.y_before) | (y + g.y_after >= lines) | (x < g.x_before) \
        | (x + g.x_after >= samples)


def window_sums(ref, search):
    """Exact Sks, Ss, Sss per point and candidate, and Sk, Skk per point, at any size."""
    g = GEOMETRY
    ref = np.asarray(ref, np.int64)
    search = np.asarray(search, np.int64)
    lines, samples = ref.shape
    columns, rows = model.grid_size(lines, samples)
    line_pad = g.rows + g.kernel_lines
    sample_pad = g.cols + g.kernel_samples

    # Samples outside the frame read as zero
    ref_pad = np.zeros((lines + 2 * line_pad, samples + 2 * sample_pad), np.int64)
    ref_pad[line_pad:line_pad + lines, sample_pad:sample_pad + samples] = ref
    search_pad = np.zeros_like(ref_pad)
    search_pad[line_pad:line_pad + lines, sample_pad:sample_pad + samples] = search

    point_rows, point_columns = np.divmod(np.arange(columns * rows), columns)
    x = model.POINT_SPACING * point_columns + model.POINT_SPACING // 2 + sample_pad
    y = 2 * point_rows + line_pad
    kernel_top = y - g.kernel_above
    kernel_left = x - g.kernel_before
    b_range = np.arange(g.b_low, g.b_high + 1)
    a_range = np.arange(g.a_low, g.a_high + 1)
    tops = kernel_top[:, None, None] + b_range[None, :, None]
    lefts = kernel_left[:, None, None] + a_range[None, None, :]
    tops, lefts = np.broadcast_arrays(tops, lefts)

    sks = np.zeros(tops.shape, np.int64)
    for line in range(g.kernel_lines):
        for sample in range(g.kernel_samples):
            kernel = ref_pad[kernel_top + line, kernel_left + sample]
            sks += kernel[:, None, None] * search_pad[tops + line, lefts + sample]
    ss = model._box_sums(search_pad, tops, lefts)
    sss = model._box_sums(search_pad * search_pad, tops, lefts)
    sk = model._box_sums(ref_pad, kernel_top, kernel_left)
    skk = model._box_sums(ref_pad * ref_pad, kernel_top, kernel_left)
    return sks, ss, sss, sk, skk


class ReducedTracking(model.Tracking):
    """The model's tracking with edges and neighbours taken from the array's own rows and columns."""

    def __init__(self, ref, search, threshold=0):
        super().__init__(ref, search, threshold)
        g = GEOMETRY
        self.edge_axial = (self.a == g.a_low) | (self.a == g.a_high)
        self.edge_lateral = (self.b == g.b_low) | (self.b == g.b_high)
        self.axial_offset = model.fit_offset(self.lane_peak, self._neighbour(-1, 0),
                                             self._neighbour(1, 0), self.edge_axial)
        self.lateral_offset = model.fit_offset(self.lane_peak, self._neighbour(0, -1),
                                               self._neighbour(0, 1), self.edge_lateral)
        self.axial = self.a * 1024 + self.axial_offset
        self.lateral = self.b * 1024 + self.lateral_offset
        self.flagged = (self.edge_axial | self.edge_lateral | self.zero_energy
                        | self.out_of_frame)
        self.records = self.records_for(self.threshold)

    def _neighbour(self, da, db, values=None):
        g = GEOMETRY
        values = self.lanes if values is None else values
        a = np.clip(self.a + da, g.a_low, g.a_high)
        b = np.clip(self.b + db, g.b_low, g.b_high)
        return values[np.arange(len(self.a)), model.candidate_index(a, b)]


GEOMETRY = None


def resize(sizes):
    global GEOMETRY
    g = Geometry(sizes["ARRAY_ROWS"], sizes["ARRAY_COLS"], sizes["KERNEL_SAMPLES"],
                 sizes["KERNEL_LINES"])
    GEOMETRY = g
    model.ARRAY_ROWS, model.ARRAY_COLS = g.rows, g.cols
    model.KERNEL_SAMPLES, model.KERNEL_LINES = g.kernel_samples, g.kernel_lines
    model.N = g.kernel_samples * g.kernel_lines
    model.CANDIDATES = g.rows * g.cols
    model.CAND_A = np.tile(np.arange(g.a_low, g.a_high + 1), g.rows)
    model.CAND_B = np.repeat(np.arange(g.b_low, g.b_high + 1), g.cols)
    model.candidate_index = lambda a, b: (b - g.b_low) * g.cols + (a - g.a_low)
    model.TIE_ORDER = model._tie_order()
    model.out_of_frame = out_of_frame
    model.window_sums = window_sums
    model.Tracking = ReducedTracking


def parse_sizes(words):
    sizes = {}
    for word in words:
        name, _, value = word.partition("=")
        if name in SIZE_NAMES:
            sizes[name] = int(value)
    missing = [name for name in SIZE_NAMES if name not in sizes]
    if missing:
        raise SystemExit(f"reduced: no size given for {', '.join(missing)}")
    return sizes


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("step", choices=("gen", "check"))
    parser.add_argument("--sizes", required=True,
                        help="NAME=VALUE words; other names, such as RAM counts, are ignored")
    args, rest = parser.parse_known_args()
    resize(parse_sizes(args.sizes.split()))

    # The generator and checker read the model through its module, so they see the new sizes
    import check
    import gen
    sys.argv = [f"{args.step}.py"] + rest
    return gen.main() if args.step == "gen" else check.main()


if __name__ == "__main__":
    sys.exit(main())
