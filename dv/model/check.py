#!/usr/bin/env python3
"""Check the records the design wrote and compute the accuracy and throughput figures."""

import argparse
import json
import math
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
import pst_model as model  # noqa: E402

MAKE_TARGET = "make test"
NCC_ERROR_LSB = 2.0
DISPLACEMENT_ERROR = 1.0 / 256
FIT_NCC_MIN = 0.3
SPECKLE_RMS = 0.05
SPECKLE_MISS = 0.25
FRAME_PAIR_CYCLES = 821_000
ARRAY_UTILIZATION = 0.90
FULL_FRAME_POINTS = 12_288
POINT_CYCLES_PER_ARRAY_PAIR = 60


class InputError(Exception):
    pass


def data_lines(path):
    try:
        text = Path(path).read_text()
    except OSError as error:
        raise InputError(f"cannot read {path}: {error}") from error
    for number, line in enumerate(text.splitlines(), 1):
        line = line.strip()
        if line and not line.startswith("#"):
            yield number, line.split()


def read_jobs(path):
    jobs = []
    after_reset = False
    for number, fields in data_lines(path):
        if fields == ["reset"]:
            after_reset = True
            continue
        if len(fields) != 11 or fields[0] != "job":
            raise InputError(f"{path}:{number}: not a job line")
        try:
            values = [int(field, 16) for field in fields[1:9]]
            tag = int(fields[9], 16)
        except ValueError as error:
            raise InputError(f"{path}:{number}: {error}") from error
        status = fields[10] if fields[10] in ("refused", "reset") else int(fields[10])
        threshold = values[7] - 0x10000 if values[7] & 0x8000 else values[7]
        jobs.append({
            "index": values[0], "ref_base": values[1], "search_base": values[2],
            "out_base": values[3], "pitch": values[4], "lines": values[5],
            "samples": values[6], "threshold": threshold, "tag": tag, "status": status,
            "after_reset": after_reset,
        })
    if not jobs:
        raise InputError(f"{path}: no jobs")
    return jobs


def read_memory(path):
    memory = {}
    for number, fields in data_lines(path):
        if len(fields) != 2 or len(fields[1]) != 32:
            raise InputError(f"{path}:{number}: not a memory line")
        try:
            address = int(fields[0], 16)
            bytes.fromhex(fields[1])
        except ValueError as error:
            raise InputError(f"{path}:{number}: {error}") from error
        memory[address] = fields[1]
    return memory


def read_records(path):
    records = []
    for number, fields in data_lines(path):
        if len(fields) != 4 or fields[0] != "rec" or len(fields[3]) > 16:
            raise InputError(f"{path}:{number}: not a record line")
        try:
            records.append((int(fields[1], 16), int(fields[2], 16), int(fields[3], 16)))
        except ValueError as error:
            raise InputError(f"{path}:{number}: {error}") from error
    return records


def read_figures(path):
    figures = {}
    for number, fields in data_lines(path):
        if len(fields) != 2:
            raise InputError(f"{path}:{number}: not a figure line")
        try:
            figures[fields[0]] = int(fields[1])
        except ValueError as error:
            raise InputError(f"{path}:{number}: {error}") from error
    return figures


def frame_from_memory(memory, base, pitch, lines, samples):
    zero = "0" * 32
    frame = np.zeros((lines, samples), np.int64)
    for line in range(lines):
        start = base + line * pitch
        text = "".join(memory.get(start + 16 * beat, zero) for beat in range(samples // 8))
        words = np.frombuffer(bytes.fromhex(text), ">u2").reshape(-1, 8)[:, ::-1].reshape(-1)
        values = words.astype(np.int64) & 0xFFF
        frame[line] = np.where(values >= 0x800, values - 0x1000, values)
    return frame


class Report:

    def __init__(self):
        self.lines = []
        self.failed = False

    def note(self, text):
        print(text)
        self.lines.append(text)

    def fail(self, text):
        self.failed = True
        self.note(f"FAIL {text}")

    def figure(self, name, value, unit, relation, target):
        met = value <= target if relation == "<=" else value >= target
        self.failed |= not met
        self.note(f"{name} = {value:.6g} {unit} (target {relation} {target:.6g} {unit}, "
                  f"measured by {MAKE_TARGET}) {'PASS' if met else 'MISS'}")


def check_records(report, jobs, trackings, actual):
    by_job = {job["index"]: job for job in jobs}
    seen = {}
    problems = []
    for job_index, raster, record in actual:
        job = by_job.get(job_index)
        if job is None or job["index"] not in trackings:
            problems.append(f"record for job {job_index:x}, which writes no records")
            continue
        expected = trackings[job_index]["records"]
        if raster >= len(expected):
            problems.append(f"job {job_index:x} index {raster:x}: past the last point")
            continue
        key = (job_index, raster)
        seen[key] = seen.get(key, 0) + 1
        if seen[key] > 1:
            problems.append(f"job {job_index:x} index {raster:x}: written again")
        if record != int(expected[raster]):
            problems.append(f"job {job_index:x} index {raster:x}: {record:016x}, "
                            f"model {int(expected[raster]):016x}")
    for job in jobs:
        if job["status"] == 0:
            missing = [raster for raster in range(len(trackings[job["index"]]["records"]))
                       if (job["index"], raster) not in seen]
            if missing:
                problems.append(f"job {job['index']:x}: {len(missing)} records missing, "
                                f"first index {missing[0]:x}")
    for problem in problems[:20]:
        report.fail(problem)
    if len(problems) > 20:
        report.fail(f"{len(problems) - 20} more record problems")
    report.note(f"records: {len(actual)} checked against the model, {len(problems)} problems")


def check_expected_file(report, trackings, path):
    """expected.txt must agree with the model on the memory image, else the flow is broken."""
    count = 0
    for job_index, raster, record in read_records(path):
        count += 1
        tracking = trackings.get(job_index)
        if tracking is None or raster >= len(tracking["records"]) \
                or int(tracking["records"][raster]) != record:
            report.fail(f"expected.txt job {job_index:x} index {raster:x} disagrees with the model")
            return
    report.note(f"expected.txt: {count} records agree with the model")


def actual_fields(jobs, trackings, actual):
    """Decoded design records per job in raster order, with a mask of the indices written."""
    result = {}
    for job in jobs:
        if job["status"] != 0:
            continue
        points = len(trackings[job["index"]]["records"])
        records = np.zeros(points, np.uint64)
        present = np.zeros(points, bool)
        for job_index, raster, record in actual:
            if job_index == job["index"] and raster < points:
                records[raster] = record
                present[raster] = True
        result[job["index"]] = (model.decode_record(records), present)
    return result


def check_accuracy(report, jobs, trackings, fields, listing):
    worst_ncc = (0.0, None)
    worst = {"axial": (0.0, None), "lateral": (0.0, None)}
    counted = {"axial": 0, "lateral": 0}
    flat = []
    points_used = 0
    for job in jobs:
        if job["index"] not in fields:
            continue
        tracking = trackings[job["index"]]["tracking"]
        record, present = fields[job["index"]]
        ncc = tracking.ncc_double()
        fit = tracking.fit_double(ncc)
        best = ncc.max(axis=1)
        for point in np.flatnonzero(present):
            points_used += 1
            where = (job["index"], int(tracking.i[point]), int(tracking.j[point]))
            error = abs(record["ncc"][point] / 32768.0 - best[point]) * 32768.0
            if error > worst_ncc[0] or worst_ncc[1] is None:
                worst_ncc = (error, where)
            if fit["peak"][point] < FIT_NCC_MIN:
                continue
            for axis, integer in (("axial", tracking.a), ("lateral", tracking.b)):
                curvature = fit[axis + "_curvature"][point]
                reference = integer[point] + fit[axis][point]
                error = abs(record[axis][point] / 1024.0 - reference)
                if curvature < model.CURVATURE_FLOOR:
                    flat.append(f"job {where[0]:x} point ({where[1]}, {where[2]}) {axis}: "
                                f"curvature {curvature:.3e} below the floor, error {error:.5f}")
                    continue
                counted[axis] += 1
                if error > worst[axis][0] or worst[axis][1] is None:
                    worst[axis] = (error, where)

    if points_used == 0:
        report.fail("accuracy: no records to measure")
        return
    report.figure("peak NCC error", worst_ncc[0], "LSB of Q1.15", "<=", NCC_ERROR_LSB)
    listing.append(f"peak NCC error: worst at job {worst_ncc[1][0]:x} point "
                   f"({worst_ncc[1][1]}, {worst_ncc[1][2]}) over {points_used} points")
    for axis in ("axial", "lateral"):
        if counted[axis] == 0:
            report.fail(f"{axis} displacement: no point with peak NCC of at least {FIT_NCC_MIN}")
            continue
        report.figure(f"{axis} displacement error", worst[axis][0], "samples" if axis == "axial"
                      else "lines", "<=", DISPLACEMENT_ERROR)
        listing.append(f"{axis} displacement error: worst at job {worst[axis][1][0]:x} point "
                       f"({worst[axis][1][1]}, {worst[axis][1][2]}) over {counted[axis]} fits")
    report.note(f"fits below the curvature floor, listed and not counted: {len(flat)}")
    listing.extend(flat)


def check_speckle(report, case, jobs, fields, listing):
    errors = []
    misses = []
    per_shift = {}
    for job in jobs:
        if job["index"] not in fields:
            continue
        pair = case["pairs"][case["jobs"][job["index"]]["pair"]]
        if pair.get("kind") != "speckle":
            continue
        shift = float(pair["shift"])
        record, present = fields[job["index"]]
        columns = job["samples"] // model.POINT_SPACING
        for point in np.flatnonzero(present & record["valid"]):
            error = record["axial"][point] / 1024.0 - shift
            errors.append(error)
            per_shift.setdefault(shift, []).append(error)
            if abs(error) > SPECKLE_MISS:
                misses.append(f"miss: shift {shift:+.4f}, job {job['index']:x} point "
                              f"({point % columns}, {point // columns}), axial "
                              f"{record['axial'][point] / 1024.0:+.4f}, error {error:+.4f}")
    if not errors:
        report.fail("speckle: no valid points to measure")
        return
    rms = math.sqrt(sum(error * error for error in errors) / len(errors))
    report.figure("speckle axial RMS error", rms, "samples", "<=", SPECKLE_RMS)
    report.note(f"speckle: {len(errors)} valid points, {len(misses)} misses beyond "
                f"{SPECKLE_MISS} sample")
    for shift in sorted(per_shift):
        values = np.array(per_shift[shift])
        listing.append(f"shift {shift:+.4f}: {len(values)} valid points, RMS error "
                       f"{math.sqrt(np.mean(values * values)):.4f}, mean {values.mean():+.4f}")
    for miss in misses:
        report.note(miss)
    listing.extend(misses)


def check_throughput(report, jobs, trackings, figures):
    full = [job for job in jobs if job["status"] == 0
            and len(trackings[job["index"]]["records"]) == FULL_FRAME_POINTS]
    if not full:
        report.fail("throughput: the case has no full-size job")
        return
    if "cycles_total" in figures:
        total = figures["cycles_total"]
    else:
        names = [f"cycles_job{job['index']}" for job in full]
        missing = [name for name in names if name not in figures]
        if missing:
            raise InputError(f"figures.txt lacks {', '.join(missing)}")
        total = sum(figures[name] for name in names)
    if total <= 0:
        raise InputError("figures.txt: cycle count is not positive")
    per_pair = total / len(full)
    report.figure("cycles per frame pair", per_pair, "cycles", "<=", FRAME_PAIR_CYCLES)
    report.note(f"frame pairs per second at 575 MHz: {575e6 / per_pair:.1f}")
    work = 100.0 * FULL_FRAME_POINTS * POINT_CYCLES_PER_ARRAY_PAIR / per_pair
    report.figure("array utilization from cycles", work, "%", ">=", 100 * ARRAY_UTILIZATION)
    if "array_busy_cycles" in figures:
        busy = 100.0 * figures["array_busy_cycles"] / (2.0 * total)
        report.figure("array utilization from busy cycles", busy, "%", ">=",
                      100 * ARRAY_UTILIZATION)


def run(case_path, out):
    report = Report()
    listing = []
    try:
        case = json.loads(Path(case_path).read_text())
    except (OSError, ValueError) as error:
        raise InputError(f"cannot read {case_path}: {error}") from error
    checks = set(case.get("checks", ["records"]))

    jobs = read_jobs(out / "jobs.txt")
    memory = read_memory(out / "memory.hex")
    actual = read_records(out / "actual.txt")
    figures = read_figures(out / "figures.txt") if "throughput" in checks else {}

    # Model per distinct frame pair
    cache = {}
    trackings = {}
    for job in jobs:
        if job["status"] == "refused":
            continue
        key = (job["ref_base"], job["search_base"], job["pitch"], job["lines"], job["samples"])
        if key not in cache:
            ref = frame_from_memory(memory, job["ref_base"], job["pitch"], job["lines"],
                                    job["samples"])
            search = frame_from_memory(memory, job["search_base"], job["pitch"], job["lines"],
                                       job["samples"])
            cache[key] = model.Tracking(ref, search)
        trackings[job["index"]] = {"tracking": cache[key],
                                   "records": cache[key].records_for(job["threshold"])}

    check_expected_file(report, trackings, out / "expected.txt")
    check_records(report, jobs, trackings, actual)
    fields = actual_fields(jobs, trackings, actual)
    if "accuracy" in checks:
        check_accuracy(report, jobs, trackings, fields, listing)
    if "speckle" in checks:
        check_speckle(report, case, jobs, fields, listing)
    if "throughput" in checks:
        check_throughput(report, jobs, trackings, figures)

    with open(out / "check.txt", "w") as handle:
        handle.write("\n".join(report.lines + listing) + "\n")
    return report


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("case")
    parser.add_argument("--out", required=True, type=Path)
    args = parser.parse_args()
    name = Path(args.case).stem
    try:
        report = run(args.case, args.out)
    except InputError as error:
        print(f"FAIL {name}: {error}")
        return 2
    print(f"{'FAIL' if report.failed else 'PASS'} check {name}")
    return 1 if report.failed else 0


if __name__ == "__main__":
    sys.exit(main())
