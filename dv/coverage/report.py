#!/usr/bin/env python3
import argparse
import collections
import glob
import os
import re
import subprocess
import sys


def known_measures(path):
    known = {}
    if os.path.exists(path):
        for line in open(path):
            line = line.strip()
            if line and not line.startswith("#"):
                kind, _, reason = line.partition(" ")
                known[kind] = reason.strip()
    return known


def measure_ok(totals, target):
    hit, total = totals
    return total > 0 and 100.0 * hit / total >= target


# coverage data file: C '<\001key\002value>...' count
def read_points(path):
    points = []
    with open(path, errors="replace") as handle:
        for line in handle:
            if not line.startswith("C '"):
                continue
            body, count = line.rstrip("\n").rsplit("' ", 1)
            fields = dict(item.split("\002", 1) for item in body[3:].split("\001") if item)
            points.append((fields, int(count)))
    return points


def preprocessor_regions(path, keyword):
    regions = []
    depth = 0
    start = None
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            directive = line.strip()
            if start is None and directive == "`" + keyword:
                start = number
                depth = 1
            elif start is not None and directive.startswith(("`ifdef", "`ifndef")):
                depth += 1
            elif start is not None and directive.startswith("`endif"):
                depth -= 1
                if depth == 0:
                    regions.append((start, number))
                    start = None
    return regions


# exclusion line: file-glob lines reason, where lines is N, N-M or a preprocessor condition
# (ifndef:NAME). A range may carry /text, which its first line must contain, so that a range
# left behind by an edit of the file is reported and not applied.
def read_exclusions(path, root):
    exclusions = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            if not line.strip():
                continue
            fields = line.split(None, 2)
            if len(fields) < 3:
                sys.exit("exclusions line %d: file, lines and reason are required" % number)
            pattern, lines, reason = fields
            files = sorted(os.path.relpath(name, root) for name in
                           glob.glob(os.path.join(root, pattern)))
            ranges = {}
            stale = not files
            for name in files:
                with open(os.path.join(root, name)) as source:
                    text = source.read().split("\n")
                condition = re.fullmatch(r"(ifn?def):(\w+)", lines)
                span = re.fullmatch(r"(\d+)(?:-(\d+))?(?:/(.+))?", lines)
                if condition:
                    ranges[name] = preprocessor_regions(
                        os.path.join(root, name), condition.group(1) + " " + condition.group(2))
                elif span:
                    first = int(span.group(1))
                    last = int(span.group(2) or first)
                    anchor = span.group(3)
                    if anchor and (first > len(text) or anchor not in text[first - 1]):
                        stale = True
                        continue
                    ranges[name] = [(first, last)]
                else:
                    sys.exit("exclusions line %d: cannot read lines '%s'" % (number, lines))
            exclusions.append({"where": pattern + " " + lines, "ranges": ranges, "hits": 0,
                               "stale": stale})
    return exclusions


def excluded_by(exclusions, name, line):
    for exclusion in exclusions:
        for first, last in exclusion["ranges"].get(name, []):
            if first <= line <= last:
                return exclusion
    return None


# the reason of an ignore or illegal bin is the comment right above its declaration
def bin_reason(path, line):
    try:
        with open(path) as handle:
            text = handle.read().split("\n")
    except OSError:
        return ""
    comment = []
    number = line - 1
    while number >= 1 and text[number - 1].strip().startswith("//"):
        comment.insert(0, text[number - 1].strip()[2:].strip())
        number -= 1
    return " ".join(comment)


def kind_of(fields):
    page = fields.get("page", "")
    if page.startswith("v_branch/"):
        return "branch"
    if page.startswith("v_line/"):
        return "line"
    if page.startswith(("v_user/", "v_covergroup/")):
        return "cover"
    return None


def report(args):
    data = sorted(os.path.join(args.data, name) for name in os.listdir(args.data)
                  if name.endswith(".dat"))
    os.makedirs(args.out, exist_ok=True)
    merged = os.path.join(args.out, "merged.dat")
    annotated = os.path.join(args.out, "annotated")
    if not data:
        print("coverage: no coverage data files in %s" % args.data)
    else:
        try:
            subprocess.run([args.tool, "--write", merged, *data], check=True,
                           stdout=subprocess.DEVNULL)

            # the data files name the sources relative to the repository
            subprocess.run([args.tool, "--annotate", annotated, "--annotate-min", "1",
                            "--write-info", os.path.join(args.out, "merged.info"), merged],
                           check=True, stdout=subprocess.DEVNULL, cwd=args.root)
        except (OSError, subprocess.CalledProcessError) as error:
            print("coverage: %s" % error)
            data = []

    exclusions = read_exclusions(args.exclusions, args.root)

    # a source point is covered when any instance of its module reached it
    counts = {}
    excluded_bins = {}
    for fields, count in (read_points(merged) if data else []):
        kind = kind_of(fields)
        name = os.path.normpath(fields.get("f", ""))
        # the testbench sources are named by absolute paths
        if os.path.isabs(name) and not os.path.relpath(name, args.root).startswith(".."):
            name = os.path.relpath(name, args.root)
        # cover points may sit in the testbench, lines and branches count in the RTL only
        if kind is None or (kind != "cover" and not name.startswith("rtl/")) or name.startswith("/"):
            continue
        line = int(fields.get("l", "0"))
        # a covergroup bin is named group.point.bin, the same in every instance
        comment = fields.get("o", "")
        if kind == "cover":
            comment = fields.get("h") or "%s:%d %s" % (name, line, comment)

            # ignore and illegal bins are declared unreachable and are neither hit nor missed
            if fields.get("bin_type") in ("ignore", "illegal"):
                entry = excluded_bins.setdefault(comment, {
                    "count": 0, "type": fields["bin_type"], "where": "%s:%d" % (name, line),
                    "reason": bin_reason(os.path.join(args.root, name), line)})
                entry["count"] += count
                continue
        key = (kind, name, line, fields.get("n", ""), comment)
        counts[key] = counts.get(key, 0) + count

    totals = collections.defaultdict(lambda: [0, 0])
    per_file = collections.defaultdict(lambda: [0, 0])
    missed = collections.defaultdict(list)
    bins = {}
    for (kind, name, line, column, comment), count in sorted(counts.items()):
        if kind == "cover":
            bins[comment] = bins.get(comment, 0) + count
        exclusion = excluded_by(exclusions, name, line)
        if exclusion:
            exclusion["hits"] += 1
            continue
        totals[kind][1] += 1
        if kind != "cover":
            per_file[name][1] += 1
        if count > 0:
            totals[kind][0] += 1
            if kind != "cover":
                per_file[name][0] += 1
        else:
            missed[name].append((line, kind, comment))

    with open(os.path.join(args.out, "missed.txt"), "w") as handle:
        for name in sorted(missed):
            for line, kind, comment in sorted(missed[name]):
                handle.write("%s:%d %s %s\n" % (name, line, kind, comment))

    print("annotated sources in %s, points never reached in %s" %
          (annotated, os.path.join(args.out, "missed.txt")))
    print("exclusions:")
    for exclusion in exclusions:
        if exclusion["stale"]:
            note = "  stale, its text has moved, not applied"
        elif not exclusion["hits"]:
            note = "  matches no point"
        else:
            note = ""
        print("  %4d points  %s%s" % (exclusion["hits"], exclusion["where"], note))

    print("least covered RTL files (lines and branches):")
    ranked = sorted(per_file.items(), key=lambda item: (item[1][0] / item[1][1], item[0]))
    for name, (hit, total) in ranked[:10]:
        print("  %6.1f%%  %5d/%-5d  %s" % (100.0 * hit / total, hit, total, name))

    passed = 0
    failed = 0
    expected = 0
    measures = [("line", "line coverage"), ("branch", "branch coverage")]
    known = known_measures(os.path.join(os.path.dirname(os.path.abspath(__file__)), "known.txt"))

    # every bin of the test plan must be hit, each one counts as a check of its own
    print("cover points by group (hits, bin):")
    groups = collections.OrderedDict()
    for name in sorted(bins):
        groups.setdefault(name.split(".")[0], []).append(name)
    for group, names in groups.items():
        hit = sum(1 for name in names if bins[name] > 0)
        print("  %s: %d of %d bins" % (group, hit, len(names)))
        for name in names:
            print("    %9d  %s" % (bins[name], name))
    for name in sorted(bins):
        if bins[name] > 0:
            passed += 1
            continue
        failed += 1
        if name in known:
            expected += 1
            print("uncovered bin %s (%s)  KNOWN" % (name, known[name]))
        else:
            print("uncovered bin %s  FAIL" % name)
    for name in sorted(known):
        if name in bins and bins[name] > 0:
            print("note: known.txt lists %s, which is now covered" % name)
        elif name not in bins and name not in dict(measures):
            print("note: known.txt lists %s, which is no bin" % name)

    # a bin declared unreachable must carry its reason and must stay unhit
    print("bins excluded as unreachable (hits, bin, reason):")
    for name in sorted(excluded_bins):
        entry = excluded_bins[name]
        print("    %9d  %s  %s" % (entry["count"], name, entry["reason"] or "no reason given"))
        if not entry["reason"]:
            failed += 1
            print("cover points: %s bin %s (%s) has no reason in a comment above it  FAIL" %
                  (entry["type"], name, entry["where"]))
        if entry["count"] > 0:
            failed += 1
            print("cover points: %s bin %s (%s) was hit although declared unreachable  FAIL" %
                  (entry["type"], name, entry["where"]))
    if bins:
        hit = sum(1 for count in bins.values() if count > 0)
        print("cover points: %.1f%% (%d of %d reachable bins, %d excluded as unreachable)" %
              (100.0 * hit / len(bins), hit, len(bins), len(excluded_bins)))
    else:
        failed += 1
        print("cover points: cannot be computed, no bins found  FAIL")

    for kind, label in measures:
        hit, total = totals[kind]
        if total == 0:
            failed += 1
            if kind in known:
                print("KNOWN %s: cannot be computed, no points found (%s)" % (label, known[kind]))
            else:
                print("%s: cannot be computed, no points found  FAIL" % label)
            continue
        percent = 100.0 * hit / total
        ok = percent >= args.target
        passed += ok
        failed += not ok
        verdict = "PASS" if ok else ("KNOWN" if kind in known else "FAIL")
        print("%s: %.1f%% (%d of %d)  %s" % (label, percent, hit, total, verdict))
    print("%d passed, %d failed" % (passed, failed))
    unexpected = failed - expected - sum(1 for kind, _ in measures
                                         if kind in known and not measure_ok(totals[kind], args.target))
    return 0 if unexpected == 0 else 1


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--root", required=True)
    parser.add_argument("--data", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("--tool", default="verilator_coverage")
    return report(parser.parse_args())


if __name__ == "__main__":
    sys.exit(main())
