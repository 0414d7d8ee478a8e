#!/usr/bin/env python3
"""Line, branch and cover-point coverage of rtl/ from Verilator coverage data."""

import argparse
import fnmatch
import glob
import os
import re
import subprocess
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
HERE = os.path.dirname(os.path.abspath(__file__))
POINT_RE = re.compile(r"^C '(.*)' (\d+)$")


def fail(message):
    print(f"coverage: {message}", file=sys.stderr)
    sys.exit(1)


def read_table(path, fields):
    """Rows of a '|'-separated table, skipping comments and blank lines."""
    if not os.path.isfile(path):
        fail(f"missing {os.path.relpath(path, ROOT)}")
    rows = []
    with open(path) as table:
        for number, text in enumerate(table, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            parts = [part.strip() for part in text.split("|", fields - 1)]
            if len(parts) != fields or not all(parts):
                fail(f"{os.path.relpath(path, ROOT)}:{number}: expected {fields} fields, "
                     f"each filled in: {text}")
            rows.append((number, parts))
    return rows


def simulation_only_lines(path):
    """Lines that only simulation sees: `ifndef SYNTHESIS and `else of `ifdef SYNTHESIS."""
    lines = set()
    stack = []
    with open(os.path.join(ROOT, path)) as source:
        for number, text in enumerate(source, 1):
            word = text.strip().split()
            directive = word[0] if word else ""
            if directive in ("`ifdef", "`ifndef"):
                stack.append([directive, word[1] if len(word) > 1 else "", False])
            elif directive in ("`else", "`elsif") and stack:
                stack[-1][2] = True
            elif directive == "`endif" and stack:
                stack.pop()
                continue
            for kind, name, in_else in stack:
                if name == "SYNTHESIS" and ((kind == "`ifndef") != in_else):
                    lines.add(number)
    return lines


class Exclusion:
    def __init__(self, number, path, where, reason):
        self.number = number
        self.path = path
        self.where = where
        self.reason = reason
        self.used = set()
        self.lines = None
        self.pattern = None
        if where in ("*", "simulation-only"):
            pass
        elif re.fullmatch(r"\d+(-\d+)?", where):
            first, _, last = where.partition("-")
            self.lines = range(int(first), int(last or first) + 1)
        elif where.startswith("/") and where.endswith("/") and len(where) > 2:
            self.pattern = re.compile(where[1:-1])
        else:
            fail(f"exclusions.txt:{number}: cannot read the place '{where}'")
        self.cache = {}

    def matches(self, path, line, text):
        if not fnmatch.fnmatchcase(path, self.path):
            return False
        if self.where == "*":
            return True
        if self.where == "simulation-only":
            if path not in self.cache:
                self.cache[path] = simulation_only_lines(path)
            return line in self.cache[path]
        if self.lines is not None:
            return line in self.lines
        return bool(self.pattern.search(text))


def source_line(path, line, cache={}):
    if path not in cache:
        with open(os.path.join(ROOT, path)) as source:
            cache[path] = source.read().split("\n")
    lines = cache[path]
    return lines[line - 1] if 0 < line <= len(lines) else None


def repository_path(name, data_file):
    """The repository-relative path of a point's file, or a failure."""
    candidates = [name] if os.path.isabs(name) else [os.path.join(ROOT, name)]
    for candidate in candidates:
        candidate = os.path.realpath(candidate)
        if os.path.isfile(candidate) and candidate.startswith(ROOT + os.sep):
            return os.path.relpath(candidate, ROOT)
    # Data written in a copy of the tree names the copy's files
    marker = "/rtl/" if "/rtl/" in name else "/dv/"
    if marker in name:
        relative = name[name.index(marker) + 1:]
        if os.path.isfile(os.path.join(ROOT, relative)):
            return relative
    # Simulator library code lies outside the repository and is not measured
    if os.path.isabs(name) and os.path.isfile(name):
        return name
    if not os.path.isabs(name) and "/" not in name:
        return name
    fail(f"{data_file}: point in unknown file {name}")


def read_points(data_file):
    points = []
    with open(data_file, errors="replace") as data:
        for number, text in enumerate(data, 1):
            text = text.rstrip("\n")
            if number == 1 and text.startswith("# SystemC::Coverage"):
                continue
            match = POINT_RE.match(text)
            if not match:
                fail(f"{data_file}:{number}: cannot parse: {text[:80]}")
            fields = {}
            for item in match.group(1).split("\x01")[1:]:
                key, separator, value = item.partition("\x02")
                if not separator:
                    fail(f"{data_file}:{number}: cannot parse field {item!r}")
                fields[key] = value
            for key in ("f", "l", "t"):
                if key not in fields:
                    fail(f"{data_file}:{number}: point without '{key}'")
            points.append((match.group(1), fields, int(match.group(2))))
    return points


def encode(fields):
    return "".join(f"\x01{key}\x02{value}" for key, value in fields.items())


def known_failures(bench):
    """Tests of a bench that run but whose failure make test does not count."""
    path = os.path.join(ROOT, "dv", bench, "known_failures.txt")
    if not os.path.isfile(path):
        return set()
    with open(path) as listing:
        return {text.split()[0] for text in listing if text.strip() and not text.startswith("#")}


def expected_runs(bench):
    path = os.path.join(ROOT, "dv", bench, "tests.txt")
    if not os.path.isfile(path):
        return ["run"]
    with open(path) as listing:
        return [text.strip() for text in listing if text.strip()]


def unit_of(path):
    parts = path.split("/")
    return parts[1] if len(parts) > 2 else "top"


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True, help="folder with tests/<bench>/coverage")
    parser.add_argument("--benches", required=True, nargs="+")
    parser.add_argument("--verdicts", nargs="*", default=[],
                        help="benches whose verdict of the same make test must be a pass")
    parser.add_argument("--apart", action="append", default=[], metavar="BENCH=FOLDER",
                        help="a bench whose run with coverage has a build folder of its own")
    parser.add_argument("--minimum", type=float, default=90.0)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)

    folders = {bench: os.path.join(args.build, "tests", bench) for bench in args.benches}
    runs_to_check = [os.path.join(args.build, "tests", bench)
                     for bench in dict.fromkeys(args.verdicts + args.benches)]
    for entry in args.apart:
        bench, separator, folder = entry.partition("=")
        if not separator:
            fail(f"--apart {entry}: expected BENCH=FOLDER")
        folders[bench] = os.path.join(folder, "tests", bench)
        runs_to_check.append(folders[bench])

    # The figures only stand on a test run that passed
    failed_runs = []
    for run_folder in runs_to_check:
        bench = os.path.basename(run_folder)
        result = os.path.join(run_folder, "result")
        if not os.path.isfile(result):
            failed_runs.append(f"{bench} (no verdict)")
            continue
        with open(result, errors="replace") as verdict:
            first = verdict.readline().strip()
        if not first.startswith("PASS "):
            failed_runs.append(first or f"{bench} (empty verdict)")
        summary = os.path.join(run_folder, "logs", "summary.txt")
        if os.path.isfile(summary):
            known = known_failures(bench)
            with open(summary, errors="replace") as lines:
                for text in lines:
                    words = text.split()
                    if len(words) > 1 and words[0] == "FAIL" and words[1] not in known:
                        failed_runs.append(f"{bench} {text.strip()[5:]}")
    for entry in failed_runs:
        print(f"FAIL test run: {entry}")

    exclusions = [Exclusion(number, *parts)
                  for number, parts in read_table(os.path.join(HERE, "exclusions.txt"), 3)]
    cover_rows = read_table(os.path.join(HERE, "cover_points.txt"), 3)
    cover_names = {parts[0]: parts for _, parts in cover_rows}
    if len(cover_names) != len(cover_rows):
        fail("cover_points.txt names a cover point twice")

    # In-source waivers would bypass the exclusion file
    for path in sorted(glob.glob(os.path.join(ROOT, "rtl", "**", "*.sv"), recursive=True)):
        with open(path) as source:
            if re.search(r"coverage_off|coverage_block_off", source.read()):
                fail(f"{os.path.relpath(path, ROOT)} turns coverage off in the source")

    normalized = []
    excluded_files = set()
    cover_hits = {}
    cover_seen = {}
    runs = 0
    missing = []
    missing_known = []
    for bench in args.benches:
        folder = os.path.join(folders[bench], "coverage")
        files = sorted(glob.glob(os.path.join(folder, "*.dat")))
        if not files:
            missing.append(f"{bench} (no data at all; run make test with COVERAGE=1)")
            continue
        # A bench with a test list writes one file per test, any other one run.dat
        known = known_failures(bench)
        for name in expected_runs(bench):
            if not os.path.isfile(os.path.join(folder, f"{name}.dat")):
                if name in known:
                    missing_known.append(f"{bench} {name}")
                else:
                    missing.append(f"{bench} {name}")
        runs += len(files)
        kept = []
        for data_file in files:
            for _, fields, count in read_points(data_file):
                if fields["t"] == "user":
                    name = fields.get("o", "")
                    cover_seen.setdefault(name, set()).add(bench)
                    cover_hits[name] = cover_hits.get(name, 0) + count
                    continue
                path = repository_path(fields["f"], data_file)
                if not path.startswith("rtl/"):
                    continue
                if fields["t"] not in ("line", "branch"):
                    fail(f"{data_file}: unexpected point type {fields['t']}")
                line = int(fields["l"])
                text = source_line(path, line)
                if text is None:
                    fail(f"{data_file}: {path} has no line {line}; the data is older than the source")
                excluded = False
                for exclusion in exclusions:
                    if exclusion.matches(path, line, text):
                        exclusion.used.add((path, line, fields.get("n"), fields["t"],
                                            fields.get("o")))
                        excluded = True
                        break
                if excluded:
                    excluded_files.add(path)
                    continue
                # One point per place in the source, whatever the parameters
                # of the module copy that reached it
                fields["f"] = path
                fields.pop("h", None)
                if "page" in fields:
                    fields["page"] = re.sub(r"__.*$", "", fields["page"])
                kept.append(f"C '{encode(fields)}' {count}")
        out_file = os.path.join(args.out, f"{bench}.dat")
        with open(out_file, "w") as out:
            out.write("# SystemC::Coverage-3\n")
            out.write("\n".join(kept) + ("\n" if kept else ""))
        normalized.append(out_file)

    for entry in missing:
        print(f"FAIL no coverage data from {entry}")
    if not normalized:
        fail("no coverage data from any bench")

    for exclusion in exclusions:
        if not exclusion.used:
            fail(f"exclusions.txt:{exclusion.number}: '{exclusion.path} | {exclusion.where}' "
                 "excludes nothing; remove it or fix its place")

    # Merge with Verilator's own tool, which also turns points into lines and branches
    merged = os.path.join(args.out, "merged.dat")
    info = os.path.join(args.out, "merged.info")
    for command in (["verilator_coverage", "--write", merged] + normalized,
                    ["verilator_coverage", "--write-info", info, merged]):
        result = subprocess.run(command, cwd=ROOT, capture_output=True, text=True)
        if result.returncode != 0:
            fail(f"{' '.join(command[:3])} failed: {result.stderr.strip()}")

    lines = {}
    branches = {}
    source = None
    with open(info) as records:
        for number, text in enumerate(records, 1):
            text = text.strip()
            if text in ("", "end_of_record") or text.startswith("TN:"):
                continue
            key, _, value = text.partition(":")
            try:
                if key == "SF":
                    source = value
                elif key == "DA":
                    line, count = value.split(",")[:2]
                    lines[(source, int(line))] = max(lines.get((source, int(line)), 0), int(count))
                elif key == "BRDA":
                    line, block, branch, count = value.split(",")
                    branches[(source, int(line), block, branch)] = int(count)
                elif key in ("LF", "LH", "BRF", "BRH", "FN", "FNDA", "FNF", "FNH"):
                    pass
                else:
                    raise ValueError(key)
            except ValueError:
                fail(f"{info}:{number}: cannot parse: {text}")

    # A module that no bench elaborates has no points at all, so it would
    # drop out of the figures instead of counting as missed
    measured = {path for path, _ in lines} | {path for path, *_ in branches}
    measured |= excluded_files
    unmeasured = []
    for path in sorted(glob.glob(os.path.join(ROOT, "rtl", "**", "*.sv"), recursive=True)):
        relative = os.path.relpath(path, ROOT)
        with open(path) as source:
            has_logic = re.search(r"^\s*(always|always_ff|always_comb|always_latch)\b",
                                  source.read(), re.MULTILINE)
        if has_logic and relative not in measured:
            unmeasured.append(relative)

    units = {}
    for (path, line), count in lines.items():
        entry = units.setdefault(unit_of(path), [0, 0, 0, 0])
        entry[0] += count > 0
        entry[1] += 1
    for (path, *_), count in branches.items():
        entry = units.setdefault(unit_of(path), [0, 0, 0, 0])
        entry[2] += count > 0
        entry[3] += 1

    # Gaps, for closing them with tests
    with open(os.path.join(args.out, "gaps.txt"), "w") as gaps:
        for (path, line), count in sorted(lines.items()):
            if count == 0:
                gaps.write(f"line   {path}:{line}: {source_line(path, line).strip()}\n")
        for (path, line, block, branch), count in sorted(branches.items()):
            if count == 0:
                gaps.write(f"branch {path}:{line} {branch}: {source_line(path, line).strip()}\n")

    print(f"coverage of rtl/ from {runs} runs of {len(args.benches)} benches")
    for entry in missing_known:
        print(f"MISSING data of known failure {entry}, so the figures leave it out")
    print(f"{'unit':<12} {'lines':>16} {'branches':>16}")
    total = [0, 0, 0, 0]
    for unit in sorted(units):
        hit_lines, all_lines, hit_branches, all_branches = units[unit]
        total = [a + b for a, b in zip(total, units[unit])]
        print(f"{unit:<12} {percent(hit_lines, all_lines):6.1f}% {hit_lines:4}/{all_lines:<4}"
              f" {percent(hit_branches, all_branches):6.1f}% {hit_branches:4}/{all_branches:<4}")
    line_percent = percent(total[0], total[1])
    branch_percent = percent(total[2], total[3])
    print(f"{'total':<12} {line_percent:6.1f}% {total[0]:4}/{total[1]:<4}"
          f" {branch_percent:6.1f}% {total[2]:4}/{total[3]:<4}")
    for exclusion in exclusions:
        print(f"excluded {len(exclusion.used):5} points: {exclusion.path} | {exclusion.where}")

    for path in unmeasured:
        print(f"FAIL {path} has logic but no coverage point in any bench")
    failed = []
    print("cover points")
    for name, (_, bench, _) in sorted(cover_names.items()):
        if name not in cover_seen:
            print(f"  MISSING {name} (not in the data of any bench)")
            failed.append(name)
        elif cover_hits[name] == 0:
            print(f"  MISSED  {name} ({bench})")
            failed.append(name)
        else:
            print(f"  hit     {name} {cover_hits[name]} times")

    verdict = True
    if line_percent < args.minimum:
        print(f"FAIL line coverage {line_percent:.1f}% is below {args.minimum:g}%")
        verdict = False
    if branch_percent < args.minimum:
        print(f"FAIL branch coverage {branch_percent:.1f}% is below {args.minimum:g}%")
        verdict = False
    if failed:
        print(f"FAIL {len(failed)} of {len(cover_names)} cover points not hit")
        verdict = False
    if unmeasured:
        verdict = False
    if missing:
        print("FAIL coverage data missing: " + ", ".join(missing))
        verdict = False
    if failed_runs:
        print("FAIL the figures come from a test run that failed: " + ", ".join(failed_runs))
        verdict = False
    print(f"gaps listed in {os.path.relpath(os.path.join(args.out, 'gaps.txt'), ROOT)}")
    print("PASS coverage" if verdict else "FAIL coverage")
    sys.exit(0 if verdict else 1)


if __name__ == "__main__":
    main()
