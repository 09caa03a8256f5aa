"""Self-tests of the reference model against hand-worked examples."""

import math
import sys
import unittest
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
import pst_model as model  # noqa: E402


def window_terms(kernel, window):
    kernel = np.asarray(kernel, np.int64)
    window = np.asarray(window, np.int64)
    sk, ss = int(kernel.sum()), int(window.sum())
    num = model.N * int((kernel * window).sum()) - sk * ss
    ek = model.N * int((kernel * kernel).sum()) - sk * sk
    es = model.N * int((window * window).sum()) - ss * ss
    return num, ek, es


def lane_of(kernel, window):
    return model.lane_value(*window_terms(kernel, window))


class TableTest(unittest.TestCase):

    def test_ends_and_width(self):
        table = model.RSQRT_TABLE
        self.assertEqual(len(table), 1536)
        self.assertEqual(table[0], 131008)
        self.assertEqual(table[1535], 65544)
        self.assertTrue(all(0 < entry < 1 << 17 for entry in table))
        self.assertTrue(all(a >= b for a, b in zip(table, table[1:])))

    def test_formula(self):
        for e, entry in enumerate(model.RSQRT_TABLE):
            value = 2.0**16 / math.sqrt((512 + e + 0.5) / 2048)
            self.assertEqual(entry, math.floor(value + 0.5), e)


class LaneTest(unittest.TestCase):

    def test_identical_window(self):
        kernel = [(7 * t) % 41 - 20 for t in range(model.N)]
        self.assertEqual(lane_of(kernel, kernel), model.LANE_ONE)
        self.assertEqual(int(model.peak_ncc(model.LANE_ONE)), 0x7FFF)

    def test_identical_window_rounds_below_one(self):
        # Some full-scale kernels land one unit short of 2^20 and still read 0x7FFF
        rng = np.random.default_rng(4)
        kernels = rng.integers(-2048, 2048, (20000, model.N))
        sk = kernels.sum(axis=1)
        ek = model.N * (kernels * kernels).sum(axis=1) - sk * sk
        lanes = model.lane_values(ek, ek, ek)
        self.assertTrue(np.all(lanes >= model.LANE_ONE - 1))
        self.assertTrue(np.all(model.peak_ncc(lanes) == 0x7FFF))

    def test_negated_window(self):
        kernel = [(5 * t) % 29 - 14 for t in range(model.N)]
        self.assertEqual(lane_of(kernel, [-k for k in kernel]), -model.LANE_ONE)
        self.assertEqual(int(model.peak_ncc(-model.LANE_ONE)), -0x8000)

    def test_power_of_two_scaling(self):
        rng = np.random.default_rng(5)
        for _ in range(300):
            kernel = rng.integers(-250, 251, model.N)
            window = rng.integers(-250, 251, model.N)
            window[:60] += kernel[:60]
            base = lane_of(kernel, window)
            for kernel_scale, window_scale in ((2, 1), (1, 4), (8, 2), (4, 8)):
                self.assertEqual(lane_of(kernel * kernel_scale, window * window_scale), base)

    def test_zero_energy(self):
        flat = [37] * model.N
        ramp = list(range(model.N))
        self.assertEqual(lane_of(flat, ramp), 0)
        self.assertEqual(lane_of(ramp, flat), 0)
        self.assertEqual(model.lane_value(0, 1000, 1000), 0)

    def test_against_double_precision(self):
        rng = np.random.default_rng(6)
        count = 200000
        amplitude = rng.choice([1, 3, 40, 700, 2047], count)[:, None]
        kernels = rng.integers(-2048, 2048, (count, model.N)) * amplitude // 2048
        windows = rng.integers(-2048, 2048, (count, model.N)) * amplitude // 2048
        related = rng.random(count) < 0.5
        windows[related] = np.clip(kernels[related] * rng.choice([1, -1, 2, 3], related.sum())
                                   [:, None] + rng.integers(-4, 5, (related.sum(), model.N)),
                                   -2048, 2047)
        sk, ss = kernels.sum(axis=1), windows.sum(axis=1)
        num = model.N * (kernels * windows).sum(axis=1) - sk * ss
        ek = model.N * (kernels * kernels).sum(axis=1) - sk * sk
        es = model.N * (windows * windows).sum(axis=1) - ss * ss
        lanes = model.lane_values(num, ek, es)
        live = (ek > 0) & (es > 0)
        exact = np.zeros(count)
        exact[live] = num[live] / np.sqrt(ek[live].astype(float) * es[live])
        self.assertLessEqual(np.max(np.abs(lanes / 2.0**20 - exact)), 2.0**-19)

        for point in rng.choice(count, 3000, replace=False):
            args = int(num[point]), int(ek[point]), int(es[point])
            self.assertEqual(model.lane_value(*args), lanes[point])
            if args[0] and args[1] and args[2]:
                m = (72 - (args[1] * args[2]).bit_length()) >> 1
                n = 37 - abs(args[0]).bit_length()
                self.assertTrue(27 <= 26 + n - m <= 62)


class PeakTest(unittest.TestCase):

    def lanes_with(self, maxima, value=5000):
        lanes = np.full((1, model.CANDIDATES), -100, np.int64)
        for a, b in maxima:
            lanes[0, model.candidate_index(a, b)] = value
        return lanes

    def test_three_way_tie(self):
        cases = [
            ([(5, 1), (-5, 1), (3, -2)], (-5, 1)),
            ([(0, 3), (14, 0), (-14, 0)], (-14, 0)),
            ([(12, -1), (-12, 1), (2, 2)], (12, -1)),
            ([(-15, 0), (1, -3), (9, 2)], (-15, 0)),
        ]
        for maxima, winner in cases:
            lanes = self.lanes_with(maxima)
            peak = int(model.select_peak(lanes)[0])
            self.assertEqual((int(model.CAND_A[peak]), int(model.CAND_B[peak])), winner)
            table = {(int(a), int(b)): int(lanes[0, c])
                     for c, (a, b) in enumerate(zip(model.CAND_A, model.CAND_B))}
            self.assertEqual(model.reference_peak(table), winner)

    def test_larger_lane_beats_tie_rule(self):
        lanes = self.lanes_with([(0, 0)])
        lanes[0, model.candidate_index(14, 3)] = 5001
        self.assertEqual(int(model.select_peak(lanes)[0]), model.candidate_index(14, 3))

    def test_fit_by_hand(self):
        # D = 600, F = 200, q = 5461, (5461 + 16) >> 5 = 171
        self.assertEqual(model.reference_fit(1000, 600, 800), 171)
        self.assertEqual(model.reference_fit(1000, 800, 600), -171)
        self.assertEqual(model.reference_fit(1000, 1000, 1000), 0)
        self.assertEqual(model.reference_fit(1000, 200, 1000), 512)
        offsets = model.fit_offset(np.array([1000, 1000, 1000]), np.array([600, 1000, 200]),
                                   np.array([800, 1000, 1000]), np.array([False, False, True]))
        self.assertEqual(offsets.tolist(), [171, 0, 0])

    def test_peak_ncc_rounding(self):
        lanes = [1 << 20, (1 << 20) - 16, (1 << 20) - 49, 15, 16, -16, -17, -(1 << 20)]
        self.assertEqual(model.peak_ncc(lanes).tolist(),
                         [0x7FFF, 0x7FFF, 32766, 0, 1, 0, -1, -0x8000])


class FrameTest(unittest.TestCase):

    def test_points_example(self):
        self.assertEqual(model.grid_size(13, 64), (4, 7))
        i, j = np.meshgrid(np.arange(4), np.arange(7))
        x, y = model.point_position(i, j)
        self.assertTrue(np.all(model.out_of_frame(x, y, 13, 64)))
        self.assertEqual(model.point_position(2, 3), (40, 6))
        self.assertEqual((6 - 5, 6 + 5, 40 - 27, 40 + 26), (1, 11, 13, 66))
        self.assertFalse(model.out_of_frame(40, 6, 13, 67))

    def test_record_layout(self):
        record = model.encode_record(-1536, 1024, 0x4000, True, False, False, False, False)
        self.assertEqual(int(record), 0x0001_4000_0400_FA00)
        fields = model.decode_record(record)
        self.assertEqual((int(fields["axial"]), int(fields["lateral"])), (-1536, 1024))
        flags = model.encode_record(0, 0, -1, False, True, True, True, True)
        self.assertEqual(int(flags), 0x001E_FFFF_0000_0000)

    def test_identical_frames(self):
        rng = np.random.default_rng(7)
        frame = rng.integers(-2048, 2048, (16, 96))
        tracking = model.Tracking(frame, frame, threshold=0x7FFF)
        self.assertTrue(np.all(tracking.a == 0) and np.all(tracking.b == 0))
        self.assertTrue(np.all(tracking.ncc == 0x7FFF))
        fields = model.decode_record(tracking.records)
        self.assertTrue(np.array_equal(fields["valid"], ~fields["out_of_frame"]))
        self.assertEqual(int(np.sum(~fields["out_of_frame"])), 6)

    def test_constant_kernel(self):
        rng = np.random.default_rng(8)
        tracking = model.Tracking(np.full((12, 64), -2048), rng.integers(-2048, 2048, (12, 64)))

        # Zero padding makes the kernels at the frame edge non-constant
        inside = ((tracking.y >= 2) & (tracking.y <= 9) & (tracking.x >= 12)
                  & (tracking.x <= 52))
        self.assertEqual(int(inside.sum()), 8)
        self.assertTrue(np.all(tracking.lanes[inside] == 0))
        self.assertTrue(np.all((tracking.a[inside] == 0) & (tracking.b[inside] == 0)))
        fields = model.decode_record(tracking.records[inside])
        self.assertTrue(np.all(fields["zero_energy"] & ~fields["valid"]))
        self.assertTrue(np.all((fields["axial"] == 0) & (fields["lateral"] == 0)))
        self.assertTrue(np.all(tracking.ek[~inside] > 0))

    def test_threshold_is_inclusive(self):
        rng = np.random.default_rng(9)
        frame = rng.integers(-900, 900, (16, 96))
        search = np.clip(frame + rng.integers(-600, 600, frame.shape), -2048, 2047)
        tracking = model.Tracking(frame, search)
        point = int(np.flatnonzero(~tracking.flagged)[0])
        level = int(tracking.ncc[point])
        at = model.decode_record(tracking.records_for(level)[point])
        above = model.decode_record(tracking.records_for(level + 1)[point])
        self.assertTrue(at["valid"])
        self.assertFalse(above["valid"])

    def test_vectorized_matches_reference(self):
        rng = np.random.default_rng(10)
        shapes = [(1, 16), (13, 64), (12, 16), (16, 80)]
        for lines, samples in shapes:
            ref = rng.integers(-2048, 2048, (lines, samples))
            search = np.clip(np.roll(ref, (1, -2), (0, 1)) + rng.integers(-300, 300, ref.shape),
                             -2048, 2047)
            search[:, :8] = 5
            tracking = model.Tracking(ref, search, threshold=6000)
            for point in range(len(tracking.records)):
                expected = model.reference_point(ref.tolist(), search.tolist(),
                                                 int(tracking.i[point]), int(tracking.j[point]),
                                                 6000)
                self.assertEqual(int(tracking.records[point]), expected, (lines, samples, point))


class SpeckleTest(unittest.TestCase):

    def test_pulse_band(self):
        import speckle
        taps = speckle.pulse()
        spectrum = np.abs(np.fft.rfft(taps, 8192))
        frequency = np.fft.rfftfreq(8192, 1 / speckle.SAMPLE_RATE)
        band = frequency[spectrum >= spectrum.max() * 10 ** (-6 / 20)]
        self.assertAlmostEqual(frequency[np.argmax(spectrum)] / 3.5e6, 1.0, delta=0.01)
        self.assertAlmostEqual((band.max() - band.min()) / 3.5e6, 0.6, delta=0.01)

    def test_integer_shift_moves_samples(self):
        import speckle
        ref, search = speckle.speckle_pair(np.random.default_rng(11), 8, 128, 2.0)
        self.assertAlmostEqual(float(np.sqrt(np.mean(ref * ref.astype(float)))), 400, delta=1)
        self.assertLessEqual(int(np.max(np.abs(search[:, 2:] - ref[:, :-2]))), 1)
        self.assertLessEqual(int(np.max(np.abs(ref))), 2047)

    def test_tracks_sub_sample_shift(self):
        import speckle
        ref, search = speckle.speckle_pair(np.random.default_rng(12), 24, 256, -1.3)
        tracking = model.Tracking(ref, search, threshold=int(0.3 * 32768))
        fields = model.decode_record(tracking.records)
        errors = fields["axial"][fields["valid"]] / 1024 + 1.3
        self.assertGreater(len(errors), 50)
        self.assertLess(float(np.sqrt(np.mean(errors * errors))), 0.05)


if __name__ == "__main__":
    unittest.main()
