"""Self-tests of the beamformer model against hand-worked pixels and a plain scalar rendering."""

import math
import sys
import unittest
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
import pst_bf_model as model  # noqa: E402
from bf_channels import pulse  # noqa: E402
from bf_check import envelope_peak  # noqa: E402


def small_job(**fields):
    job = model.default_job()
    job.update(ch_base=0x1000, ch_pitch=256, angle_stride=256, record=128, out_base=0x10000,
               out_pitch=256, lines=1, samples=16, angles=1, window=64, shift=0, tag=5,
               elem_pitch=64, line_pitch=64, x0=0, z0=1024, fnum=32)
    job["sin"] = [0] * 8
    job["cos"] = [32752] * 8
    job["time"] = [0] * 8
    job["weights"] = [1] + [0] * 31
    for name, value in fields.items():
        job[name] = value
    return job


def ramp(record=128, angles=1, elements=1):
    # s[i] = 16 i, so a pixel with weight 1 reads back its D16 while 0 <= n < record - 1
    values = 16 * np.arange(record, dtype=np.int64)
    values = np.clip(values, -2048, 2047)
    return np.broadcast_to(values, (angles, elements, record)).copy()


def scalar_frame(job, channel, elements):
    """The arithmetic written out one pixel and element at a time on Python integers."""
    job = model.stored(job)
    lines, samples, angles, record = job["lines"], job["samples"], job["angles"], job["record"]
    words = job["window"] // 16
    out = [[0] * samples for _ in range(lines)]
    overflow = 0
    saturated = 0
    acc = [[0] * samples for _ in range(lines)]

    def sample(a, e, i):
        return int(channel[a][e][i]) if 0 <= i < record else 0

    for a in range(angles):
        for k in range(samples):
            band = k // 256
            ws = model.window_start(job, band, a)
            zk = job["z0"] + 32 * k
            rz = (1 << 26) // (job["z0"] + 512 * (k // 16))
            tx_of = []
            for l in range(lines):
                xl = job["x0"] + l * job["line_pitch"]
                tx_acc = job["time"][a] * 2**15 + zk * job["cos"][a] + xl * job["sin"][a]
                tx_of.append((tx_acc + 2**14) >> 15)
            for e in range(elements):
                xe = (2 * e - (elements - 1)) * job["elem_pitch"]
                ns = {}
                for l in range(lines):
                    xl = job["x0"] + l * job["line_pitch"]
                    dx = 2 * xl - xe
                    rx = (math.isqrt((2 * zk) ** 2 + dx * dx) + 1) >> 1
                    d16 = (tx_of[l] + rx + 2) >> 2
                    index = (job["fnum"] * abs(dx) * rz) >> 26
                    weight = job["weights"][index] if index < 32 else 0
                    ns[l] = (d16 >> 4, d16 & 15, weight)
                for g in range(0, lines, 4):
                    group = [l for l in range(g, g + 4) if l < lines]
                    lowest = min(ns[l][0] for l in group)
                    c = min(max((lowest - ws) >> 4, 0), words - 2)
                    low = ws + 16 * c
                    for l in group:
                        n, f, weight = ns[l]
                        if low <= n and n + 1 <= low + 31:
                            s0, s1 = sample(a, e, n), sample(a, e, n + 1)
                            acc[l][k] += (s0 + (((s1 - s0) * f + 8) >> 4)) * weight
                        elif weight:
                            overflow += 1
    shift = job["shift"]
    for l in range(lines):
        for k in range(samples):
            y = acc[l][k] if shift == 0 else (acc[l][k] + (1 << (shift - 1))) >> shift
            clipped = min(max(y, -2048), 2047)
            saturated += clipped != y
            out[l][k] = clipped
    return np.array(out, dtype=np.int16), overflow, saturated


class IsqrtTest(unittest.TestCase):

    def test_edges(self):
        roots = np.array([1, 2, 3, 1000, 2**19 - 1, 741455], dtype=np.int64)
        values = np.concatenate([roots * roots - 1, roots * roots, roots * roots + 1])
        expect = [math.isqrt(int(v)) for v in values]
        self.assertEqual(list(model.isqrt(values)), expect)

    def test_largest(self):
        top = (1 << 39) - 1
        self.assertEqual(int(model.isqrt(np.array([top]))[0]), math.isqrt(top))


class PixelTest(unittest.TestCase):

    def pixel(self, job, k=0, line=0, channel=None):
        channel = ramp() if channel is None else channel
        result = model.beamform(job, channel, elements=1)
        return int(result.frame[line, k]), result

    def test_broadside_half_up(self):
        # TXACC = 1024 * 32752 = 1023.5 * 2^15, so TX rounds up to 1024 and RX = 1024:
        # D = 2048, D16 = 512, y = 512
        value, result = self.pixel(small_job())
        self.assertEqual(value, 512)
        self.assertEqual(result.overflow_count, 0)

    def test_second_depth(self):
        # ZK = 1056: TX = floor((34586112 + 16384) / 32768) = 1055, RX = (2112 + 1) >> 1 = 1056,
        # D = 2111, D16 = 2113 >> 2 = 528
        value, _ = self.pixel(small_job(), k=1)
        self.assertEqual(value, 528)

    def test_delay_half_up(self):
        # T = 2 adds 2 to TX: D = 2050, D16 = 2052 >> 2 = 513 (512.5 rounds up)
        value, _ = self.pixel(small_job(time=[2] * 8))
        self.assertEqual(value, 513)

    def test_receive_half_up(self):
        # X0 = 33: DX = 66, RT = 2048^2 + 4356 = 4198660, isqrt = 2049 (odd), RX = 1025,
        # D = 2049, D16 = 2051 >> 2 = 512
        value, _ = self.pixel(small_job(x0=33, weights=[1] * 32))
        self.assertEqual(value, 512)
        # X0 = 66: DX = 132, RT = 4211728, isqrt = 2052, RX = 1026, D = 2050, D16 = 513
        value, _ = self.pixel(small_job(x0=66, weights=[1] * 32))
        self.assertEqual(value, 513)

    def test_negative_delay(self):
        # T = -2090: TXACC + 2^14 = -1066 * 2^15, TX = -1066, D = -42, D16 = -40 >> 2 = -10,
        # n = -1, f = 6. s[-1] = 0 and s[0] = 2000, v = (2000 * 6 + 8) >> 4 = 750.
        # LB = -2090 * 2^15 + 1024 * 65520 = -1392640, LB >> 21 = -1, WS = ((-2) >> 4) * 16 = -16
        job = small_job(time=[-2090] * 8)
        self.assertEqual(model.window_start(job, 0, 0), -16)
        channel = ramp()
        channel[0, 0, 0] = 2000
        value, result = self.pixel(job, channel=channel)
        self.assertEqual(value, 750)
        self.assertEqual(result.overflow_count, 0)

    def test_interpolation_rounding(self):
        # T = 32 gives TX = 1056, D = 2080, D16 = 520: n = 32, f = 8.
        # s[32] = 5, s[33] = 4: (-8 + 8) >> 4 = 0, v = 5.
        # s[32] = 4, s[33] = 5: (8 + 8) >> 4 = 1, v = 5.
        # s[32] = 10, s[33] = 3: (-56 + 8) >> 4 = -3, v = 7
        job = small_job(time=[32] * 8)
        for s0, s1, expect in ((5, 4, 5), (4, 5, 5), (10, 3, 7), (-2048, 2047, 0)):
            channel = ramp()
            channel[0, 0, 32] = s0
            channel[0, 0, 33] = s1
            value, _ = self.pixel(job, channel=channel)
            self.assertEqual(value, expect, (s0, s1))

    def test_window_start_top_band(self):
        # Band 1: ZT = 1024 + 8192 = 9216, LB = 9216 * 65520 = 603832320, LB >> 21 = 287,
        # WS = (286 >> 4) * 16 = 272
        job = small_job(samples=512)
        self.assertEqual(model.window_start(job, 1, 0), 272)
        # With a steered line set the lower of the two ends counts:
        # SIN = 5000, X0 = -640, L = 3, PL = 64: XL_2 = -512, min(-640, -512) * 5000 = -3200000,
        # LB = 67092480 - 3200000 = 63892480, LB >> 21 = 30, WS = (29 >> 4) * 16 = 16
        job = small_job(lines=3, x0=-640, sin=[5000] * 8)
        self.assertEqual(model.window_start(job, 0, 0), 16)

    def test_lane_word_clamps(self):
        self.assertEqual(int(model.lane_word(10, 16, 64)), 0)
        self.assertEqual(int(model.lane_word(-100, -16, 64)), 0)
        self.assertEqual(int(model.lane_word(47, 16, 64)), 1)
        self.assertEqual(int(model.lane_word(500, 16, 64)), 2)
        self.assertEqual(int(model.lane_word(500, 16, 512)), 30)

    def test_window_end_overflow(self):
        # W = 32 keeps c at 0, so the lane holds samples 16 to 47. Depth k gives
        # D16 = 512 + 16k, n = 32 + k, so n + 1 <= 47 fails from k = 15 on: one pair counted
        # with v = 0, while a weight of zero would not count it
        job = small_job(window=32)
        frame, overflow, _ = scalar_frame(job, ramp(), 1)
        result = model.beamform(job, ramp(), elements=1)
        self.assertEqual(result.overflow_count, 1)
        self.assertEqual(int(result.frame[0, 15]), 0)
        self.assertEqual(int(result.frame[0, 14]), 16 * 46)
        self.assertEqual(overflow, 1)
        job["weights"] = [0] * 32
        self.assertEqual(model.beamform(job, ramp(), elements=1).overflow_count, 0)

    def test_masked_line_not_tracked(self):
        # Lines 0 to 2 at x = 0, 3 and 6 samples from one element at 0. Line 0 has weight 1, the
        # others index 12 and 24 and get weight 0. With L = 1 the far lines are masked and c follows
        # line 0 only; with L = 3 the lowest n still comes from line 0, so both agree on line 0
        base = small_job(lines=1, line_pitch=64 * 3)
        one = model.beamform(base, ramp(), elements=1)
        three = model.beamform(dict(base, lines=3), ramp(), elements=1)
        self.assertTrue(np.array_equal(one.frame[0], three.frame[0]))
        self.assertEqual(three.overflow_count, 0)

    def test_overflow_counted_per_angle(self):
        job = small_job(window=32, angles=2)
        result = model.beamform(job, ramp(angles=2), elements=1)
        self.assertEqual(result.overflow_count, 2)
        self.assertEqual(result.overflow, 1)
        self.assertEqual(int(result.frame[0, 0]), 1024)

    def test_shift_and_saturation(self):
        # Weight 7 on v = 512: A = 3584. Shift 1 gives 1792, shift 0 saturates to 2047.
        # Weight 3 with shift 1: 1536 / 2 = 768 exactly. Weight 3 on D16 = 513 (T = 2) with
        # shift 1: 1539 + 1 >> 1 = 770 (half up)
        job = small_job(weights=[7] + [0] * 31, shift=1)
        self.assertEqual(self.pixel(job)[0], 1792)
        value, result = self.pixel(dict(job, shift=0))
        self.assertEqual(value, 2047)
        self.assertEqual(result.saturated_count, 16)
        self.assertEqual(self.pixel(dict(job, weights=[3] + [0] * 31))[0], 768)
        self.assertEqual(self.pixel(dict(job, weights=[3] + [0] * 31, time=[2] * 8))[0], 770)

    def test_negative_saturation(self):
        channel = -ramp()
        job = small_job(weights=[7] + [0] * 31, shift=0)
        value, result = self.pixel(job, channel=channel)
        self.assertEqual(value, -2048)
        self.assertEqual(result.saturated_count, 16)

    def test_shift_rounds_negative_halves_up(self):
        # v = -512 with weight 3 and shift 10: (-1536 + 512) >> 10 = -1 (-1.5 rounds to -1)
        job = small_job(weights=[3] + [0] * 31, shift=10)
        self.assertEqual(self.pixel(job, channel=-ramp())[0], -1)

    def test_one_angle(self):
        job = small_job(angles=1, shift=0)
        self.assertEqual(self.pixel(job)[0], 512)

    def test_weight_index(self):
        # Z0 = 1024: RZ_0 = 65536. F5 = 48, DX = 2 * 640 = 1280:
        # idx = (48 * 1280 * 65536) >> 26 = 60
        # beyond the table, and X0 = 128: DX = 256, idx = 12
        job = small_job(fnum=48, x0=640, weights=list(range(1, 33)))
        self.assertEqual(self.pixel(job)[0], 0)
        job = small_job(fnum=48, x0=128, weights=[0] * 12 + [1] + [0] * 19)
        self.assertNotEqual(self.pixel(job)[0], 0)


class ScalarTest(unittest.TestCase):

    def compare(self, job, elements, seed):
        rng = np.random.default_rng(seed)
        channel = rng.integers(-2048, 2048, (job["angles"], elements, job["record"]))
        result = model.beamform(job, channel, elements=elements)
        frame, overflow, saturated = scalar_frame(job, channel, elements)
        self.assertTrue(np.array_equal(result.frame, frame))
        self.assertEqual(result.overflow_count, overflow)
        self.assertEqual(result.saturated_count, saturated)
        return result

    def steered(self, degrees, **fields):
        job = small_job(**fields)
        unused = [0] * (8 - len(degrees))
        job["sin"] = [round(math.sin(math.radians(d)) * 32768) for d in degrees] + unused
        job["cos"] = [round(math.cos(math.radians(d)) * 32768) for d in degrees] + unused
        job["angles"] = len(degrees)
        return job

    def test_random_small(self):
        job = self.steered([-20, 7], lines=6, samples=32, elem_pitch=128,
                           line_pitch=224, x0=-200, record=256, window=48, fnum=40, shift=9,
                           weights=[4095 - 100 * i for i in range(32)], time=[-700, 300] + [0] * 6)
        result = self.compare(job, 8, 1)
        self.assertGreater(result.overflow_count, 0)

    def test_random_wide_window(self):
        job = self.steered([20, 0, -11], lines=5, samples=48, elem_pitch=100, line_pitch=85,
                           x0=300, record=512, window=128, fnum=32, shift=11,
                           weights=[(37 * i) % 4096 for i in range(32)])
        self.compare(job, 16, 2)

    def test_full_array_two_bands(self):
        job = self.steered([-13], lines=3, samples=272, elem_pitch=128, line_pitch=85,
                           x0=-4000, record=1024, window=304, fnum=48, shift=14,
                           weights=[round(4095 * math.cos(math.pi * i / 64) ** 2)
                                    for i in range(32)], time=[150] + [0] * 7)
        self.compare(job, 128, 4)

    def test_record_ends(self):
        # The window runs below sample 0 and past the record's end
        job = self.steered([10], lines=4, samples=64, elem_pitch=90, record=48, window=96,
                           time=[-3000] + [0] * 7, shift=6, weights=[2000] * 32)
        self.compare(job, 4, 3)


class MemoryTest(unittest.TestCase):

    def test_upper_bits_ignored(self):
        words = np.array([0x0800, 0xF7FF, 0x1FFF, 0xA001], dtype=np.uint16)
        self.assertEqual(list(model.sample_value(words)), [-2048, 2047, -1, 1])

    def test_records_layout(self):
        # Two elements of R = 16 at pitch 64 bytes, angle stride 256: the gaps hold junk the
        # model must never see, and unloaded memory reads zero
        memory = model.Memory()
        block = np.arange(256, dtype=np.uint16) | 0x5000
        memory.load(0x1000, block)
        job = small_job(ch_base=0x1000, ch_pitch=64, angle_stride=256, record=16, angles=2)
        channel = model.records(job, memory, elements=2)
        self.assertEqual(channel.shape, (2, 2, 16))
        self.assertEqual(int(channel[0, 1, 0]), 32)
        self.assertEqual(int(channel[1, 0, 15]), 128 + 15)
        job["ch_base"] = 0x1000 + 480
        channel = model.records(job, memory, elements=2)
        self.assertEqual(list(channel[0, 0, :]), list(range(240, 256)))
        self.assertEqual(int(np.abs(channel[1]).sum()), 0)


class PushTest(unittest.TestCase):

    def valid(self):
        job = small_job(angles=2, out_pitch=0x1100)
        job["sin"] = [11207, -11207] + [30000] * 6
        job["cos"] = [30792, 30792] + [0] * 6
        return job

    def test_valid(self):
        self.assertEqual(model.push_refusals(self.valid()), [])
        self.assertEqual(model.push_refusals(self.valid(), queue_level=4), ["queue_full"])

    def test_each_field(self):
        cases = [
            ("ch_base", 0x1010, "ch_base_align"), ("ch_pitch", 272, "ch_pitch_align"),
            ("angle_stride", 16, "angle_stride_align"), ("record", 0, "record"),
            ("record", 32784, "record"), ("record", 40, "record"), ("record", 32768, None),
            ("out_base", 0x10080, "out_base_align"), ("out_pitch", 0x1180, "out_pitch_align"),
            ("lines", 0, "lines"), ("lines", 193, "lines"), ("lines", 192, None),
            ("samples", 0, "samples"), ("samples", 24, "samples"), ("samples", 2064, "samples"),
            ("angles", 0, "angles"), ("angles", 9, "angles"), ("window", 16, "window"),
            ("window", 528, "window"), ("window", 40, "window"), ("window", 512, None),
            ("shift", 24, "shift"), ("shift", 23, None), ("elem_pitch", 0, "elem_pitch"),
            ("line_pitch", 0, "line_pitch"), ("line_pitch", 225, "line_pitch"),
            ("line_pitch", 224, None), ("z0", 1023, "z0"), ("fnum", 31, "fnum"),
        ]
        for name, value, reason in cases:
            job = self.valid()
            job[name] = value
            got = model.push_refusals(job)
            self.assertEqual(got, [reason] if reason else [], (name, value))

    def test_out_pitch_short(self):
        job = self.valid()
        job["samples"] = 2048
        job["out_pitch"] = 0xF00
        self.assertEqual(model.push_refusals(job), ["out_pitch_short"])

    def test_angles(self):
        for index, field, value in ((0, "sin", 11208), (1, "sin", -11208), (1, "cos", 30791),
                                    (0, "cos", -32768)):
            job = self.valid()
            job[field][index] = value
            self.assertEqual(model.push_refusals(job), [f"{field}{index}"])
        job = self.valid()
        job["angles"] = 1
        job["sin"][1] = 20000
        self.assertEqual(model.push_refusals(job), [])

    def test_field_widths(self):
        # Register bits beyond a field are not stored: LINES = 0x101 reads as 1
        job = self.valid()
        job["lines"] = 0x101
        self.assertEqual(model.push_refusals(job), [])

    def test_address_top(self):
        # Channel records end at CH_BASE + (N - 1) ANGLE_STRIDE + 127 CH_PITCH + 2R
        job = self.valid()
        span = job["angle_stride"] + 127 * job["ch_pitch"] + 2 * job["record"]
        job["ch_base"] = (1 << 40) - span
        self.assertEqual(model.push_refusals(job), [])
        job["ch_base"] += 32
        self.assertEqual(model.push_refusals(job), ["ch_end"])

        # The frame ends at OUT_BASE + (L - 1) OUT_PITCH + 2S, and the line tail does not count
        job = self.valid()
        job["lines"] = 3
        job["out_base"] = (1 << 40) - 2 * job["out_pitch"] - 0x100
        self.assertEqual(model.push_refusals(job), [])
        job["out_base"] += 0x100
        self.assertEqual(model.push_refusals(job), ["out_end"])

        # With 16 elements the same channel base fits again
        job = self.valid()
        job["ch_base"] = (1 << 40) - span + 32
        self.assertEqual(model.push_refusals(job, sizes={"elements": 16}), [])


class SizesTest(unittest.TestCase):

    def tearDown(self):
        model.configure(model.FULL_SIZES)

    def test_parse(self):
        self.assertEqual(model.parse_sizes(""), model.FULL_SIZES)
        self.assertEqual(model.parse_sizes(None), model.FULL_SIZES)
        sizes = model.parse_sizes("ELEMENTS=16 MAX_LINES=64")
        self.assertEqual((sizes["ELEMENTS"], sizes["MAX_LINES"], sizes["BAND_SAMPLES"]),
                         (16, 64, 256))
        for text in ("ELEMENT=16", "ELEMENTS=", "ELEMENTS=x", "BAND_SAMPLES=48"):
            with self.assertRaises(ValueError, msg=text):
                model.parse_sizes(text)

    def test_config_register(self):
        model.configure(model.parse_sizes(""))
        self.assertEqual(model.CONFIG_VALUE, 0x2040_1080)
        model.configure(model.parse_sizes("ELEMENTS=16 BAND_SAMPLES=64 WINDOW_WORDS=8"))
        self.assertEqual(model.CONFIG_VALUE, 8 << 24 | 64 << 14 | 4 << 10 | 16)

    def test_reduced_limits(self):
        model.configure(model.parse_sizes("ELEMENTS=16 WINDOW_WORDS=8 MAX_LINES=32 "
                                          "MAX_SAMPLES=512"))
        job = PushTest().valid()
        for name, value, reason in (("lines", 33, "lines"), ("lines", 32, None),
                                    ("samples", 528, "samples"), ("window", 144, "window"),
                                    ("window", 128, None)):
            trial = dict(job, **{name: value})
            self.assertEqual(model.push_refusals(trial), [reason] if reason else [], name)

    def test_reduced_frame(self):
        # A 16-element build uses elements 0 to 15 at (2e - 15) PE, so the default follows it
        model.configure(model.parse_sizes("ELEMENTS=16"))
        job = small_job(lines=4, samples=32, window=64)
        job["weights"] = [1] * 32
        rng = np.random.default_rng(3)
        channel = rng.integers(-2048, 2048, (1, 16, 128))
        self.assertEqual(model.element_positions(job).tolist(),
                         [(2 * e - 15) * 64 for e in range(16)])
        self.assertTrue(np.array_equal(model.beamform(job, channel).frame,
                                       model.beamform(job, channel, elements=16).frame))



class RegisterTrafficTest(unittest.TestCase):
    def test_strobes(self):
        self.assertEqual(model.strobed(0x1122_3344, 0xAABB_CCDD, 0b0101, 0xFFFF_FFFF), 0x11BB_33DD)
        self.assertEqual(model.strobed(0, 0xFFFF, 0b0010, 0xFFF), 0xF00)
        self.assertEqual(model.strobed(0x3F, 0, 0b0000, 0x3FF), 0x3F)

    def test_unmapped(self):
        unmapped = model.unmapped_offsets()
        self.assertEqual(len(unmapped), 180)
        for offset in (0x024, 0x03C, 0x078, 0x094, 0x0FC, 0x140, 0x1FC, 0x280, 0x3FC):
            self.assertIn(offset, unmapped)
        for offset in (0x008, 0x020, 0x040, 0x090, 0x13C, 0x27C):
            self.assertNotIn(offset, unmapped)

    def test_read_words(self):
        # LB = 1,024 x 65,520, so n >= 31 and the window starts at sample 16
        job = small_job(record=128)
        self.assertEqual(model.read_words(job, elements=2),
                         [0x81, 0x82, 0x83, 0x84, 0x89, 0x8A, 0x8B, 0x8C])
        job = small_job(record=64)
        self.assertEqual(model.read_words(job, elements=2), [0x81, 0x82, 0x83, 0x89, 0x8A, 0x8B])

    def test_write_bursts(self):
        job = small_job(lines=2, samples=272, out_pitch=768)
        self.assertEqual(model.write_bursts(job, band_samples=256),
                         [(0x10000, 15), (0x10100, 15), (0x10300, 15), (0x10400, 15),
                          (0x10200, 1), (0x10500, 1)])

class EnvelopePeakTest(unittest.TestCase):
    def setUp(self):
        lines, samples = np.meshgrid(np.arange(12), np.arange(32), indexing="ij")
        self.lines, self.samples = lines, samples

    def test_parabola_vertex(self):
        # A sampled parabola gives back its vertex on both axes
        envelope = 100 - (self.lines - 5.3) ** 2 - 2 * (self.samples - 17.6) ** 2
        line, sample = envelope_peak(envelope, 6.0, 16.0)
        self.assertAlmostEqual(line, 5.3)
        self.assertAlmostEqual(sample, 17.6)

    def test_frame_edge(self):
        envelope = 100 - (self.lines - 5.0) ** 2 + self.samples
        self.assertEqual(envelope_peak(envelope, 5.0, 28.0), (5.0, 31.0))

    def test_search_edge(self):
        # The search reaches samples 0 to 13, and sample 14 outside it is larger
        envelope = 100 - (self.lines - 5.0) ** 2 - (self.samples - 14) ** 2
        self.assertEqual(envelope_peak(envelope, 5.0, 1.0), (5.0, 13.0))

    def test_pulse_shape(self):
        values = pulse(np.array([0.0, 2.5, 5.0]), sigma=1e9, period=5.0)
        self.assertTrue(np.allclose(values, [1.0, -1.0, 1.0]))
        self.assertAlmostEqual(float(pulse(np.array([2.0]))[0]), -math.exp(-0.5))


def main():
    suite = unittest.defaultTestLoader.loadTestsFromModule(sys.modules[__name__])
    result = unittest.TextTestRunner(verbosity=1).run(suite)
    failed = len(result.failures) + len(result.errors)
    print(f"{result.testsRun - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
