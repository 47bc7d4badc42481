#!/usr/bin/env python3
# =============================================================================
# coverage_report.py : RTL line, branch and cover point figures
# =============================================================================
"""Merges the coverage data of a coverage run and reports the RTL figures."""

import argparse
import re
import shutil
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

REPO = Path(__file__).resolve().parent.parent

TARGET = 90.0
BUILD_LISTS = ["rtl/cas_m.f", "rtl/cas_n.f"]
CHECKERS = "rtl/chk/"
BRANCH_KINDS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}
LINE_KINDS = {"block"}
LISTED_PER_UNIT = 30

SUMMARY_LINE = re.compile(r"^\s*(\w+)\s*:\s*[\d.]+%\s*\(\s*(\d+)\s*/\s*(\d+)\s*\)\s*$")
WAIVER_LINE = re.compile(r"^(\S+):(\d+)\s*\|\s*(\w+)\s*\|(.*)\|\s*(\S.*)$")


class ReportError(Exception):
    pass


# -----------------------------------------------------------------------------
# Coverage data
# -----------------------------------------------------------------------------
def read_points(path):
    """Reads a SystemC::Coverage-3 file into a list of (fields, count)."""
    points = []
    lines = path.read_text(errors="replace").splitlines()
    if not lines or not lines[0].startswith("# SystemC::Coverage-3"):
        raise ReportError(f"{path.name}: not a SystemC::Coverage-3 file")
    for number, line in enumerate(lines[1:], 2):
        match = re.match(r"^C '(.*)' (\d+)$", line)
        if not match:
            raise ReportError(f"{path.name}:{number}: unparsed line")
        fields = {}
        for item in match.group(1).split("\x01")[1:]:
            name, _, value = item.partition("\x02")
            fields[name] = value
        points.append((fields, int(match.group(2))))
    return points


def line_set(text, default):
    """Expands an S field such as '12,14-16' into line numbers."""
    if not text:
        return {default}
    lines = set()
    for part in text.split(","):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def verilator_summary(text):
    figures = {}
    inside = False
    for line in text.splitlines():
        if line.startswith("Coverage Summary:"):
            inside = True
            continue
        if inside:
            match = SUMMARY_LINE.match(line)
            if not match:
                break
            figures[match.group(1)] = (int(match.group(2)), int(match.group(3)))
    return figures


def run(command, root):
    result = subprocess.run(command, capture_output=True, text=True, cwd=root)
    if result.returncode != 0:
        raise ReportError(f"{' '.join(command[:2])} failed (exit {result.returncode})\n"
                          f"{result.stdout}{result.stderr}")
    return result.stdout


# -----------------------------------------------------------------------------
# Scope and waivers
# -----------------------------------------------------------------------------
def rtl_scope(root):
    files = set()
    for name in BUILD_LISTS:
        for raw in (root / name).read_text().splitlines():
            entry = raw.strip()
            if entry.startswith("rtl/") and not entry.startswith(CHECKERS):
                files.add(entry)
    return files


def relative(root, name):
    path = Path(name)
    if path.is_absolute():
        try:
            return str(path.resolve().relative_to(root))
        except ValueError:
            return name
    return str(Path(*path.parts))


def read_waivers(root, path):
    """Reads 'FILE:LINE | KIND | SOURCE TEXT | REASON' lines."""
    waivers = []
    if not path.exists():
        return waivers
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        where = f"{path.name}:{number}"
        match = WAIVER_LINE.match(line)
        if not match or match.group(3) not in BRANCH_KINDS | {"line"}:
            raise ReportError(f"{where}: expected 'FILE:LINE | KIND | SOURCE TEXT | REASON'")
        name, line_number = match.group(1), int(match.group(2))
        source = (root / name).read_text(errors="replace").splitlines()
        found = source[line_number - 1] if 0 < line_number <= len(source) else ""
        if " ".join(found.split()) != " ".join(match.group(4).split()):
            raise ReportError(f"{where}: {name}:{line_number} no longer reads "
                              f"'{match.group(4).strip()}'")
        waivers.append({"file": name, "line": line_number, "kind": match.group(3),
                        "reason": match.group(5), "where": where})
    return waivers


# -----------------------------------------------------------------------------
# Figures
# -----------------------------------------------------------------------------
def rtl_figures(root, points, scope, waivers):
    """Folds every instance and bench into one count per source point."""
    merged = defaultdict(int)
    spans = {}
    unknown = set()
    for fields, count in points:
        if fields.get("t") not in ("line", "branch"):
            continue
        name = relative(root, fields.get("f", ""))
        if name not in scope:
            continue
        kind = fields.get("o", "")
        if kind not in BRANCH_KINDS | LINE_KINDS:
            unknown.add(kind)
            continue
        key = (name, int(fields["l"]), int(fields.get("n", 0)), kind)
        merged[key] += count
        spans[key] = line_set(fields.get("S"), int(fields["l"]))
    if unknown:
        raise ReportError(f"unknown coverage point kinds: {' '.join(sorted(unknown))}")

    lines = defaultdict(int)
    branches = {}
    for key, count in merged.items():
        if key[3] in BRANCH_KINDS:
            branches[key] = count
        for line in spans[key]:
            lines[(key[0], line)] += count

    # A waived branch also takes the lines that only it covers
    for waiver in waivers:
        place = (waiver["file"], waiver["line"])
        if waiver["kind"] == "line":
            matched = [place] if place in lines else []
            waiver["hit"] = sum(lines[key] for key in matched)
            for key in matched:
                del lines[key]
        else:
            matched = [key for key in branches
                       if key[:2] == place and key[3] == waiver["kind"]]
            waiver["hit"] = sum(branches[key] for key in matched)
            for key in matched:
                del branches[key]
                for line in spans[key]:
                    if lines.get((key[0], line)) == 0:
                        del lines[(key[0], line)]
        waiver["used"] = len(matched)
    return lines, branches


def unit_of(name):
    parts = Path(name).parts
    return parts[1] if len(parts) > 2 else parts[0]


def return_note(kind, text):
    # Verilator 5.052 never counts an if arm or case item that ends in return
    if kind in BRANCH_KINDS | {"line"} and re.search(r"\breturn\b", text):
        return "  [return arm, not counted by the simulator]"
    return ""


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def cover_bins(root, points):
    """Sums every cover bin over the benches; default, ignore and illegal bins are left out."""
    bins = defaultdict(int)
    homes = {}
    for fields, count in points:
        if fields.get("t") != "covergroup" or fields.get("bin_type"):
            continue
        page = fields.get("page", "").split("/", 1)[-1]
        path = fields.get("h", "")
        if not page or not path.startswith(page + "."):
            raise ReportError(f"unparsed cover bin '{path}' of page '{fields.get('page')}'")
        item, _, name = path[len(page) + 1:].partition(".")
        group = page.removeprefix("__vlAnonCG_")
        bins[(group, item, name)] += count
        homes[group] = relative(root, fields.get("f", ""))
    return bins, homes


def cover_properties(root, points):
    properties = defaultdict(int)
    for fields, count in points:
        if fields.get("t") == "user":
            name = f"{relative(root, fields.get('f', ''))}:{fields.get('l')} {fields.get('o')}"
            properties[name] += count
    return properties


# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------
def source_text(root, name, line, cache):
    if name not in cache:
        try:
            cache[name] = (root / name).read_text(errors="replace").splitlines()
        except OSError:
            cache[name] = []
    text = cache[name]
    return text[line - 1].strip() if 0 < line <= len(text) else ""


def report(root, dat_files, out_dir, waiver_path, started=None):
    merged_path = out_dir / "merged.dat"
    shutil.rmtree(out_dir / "annotated", ignore_errors=True)
    run(["verilator_coverage", "--write", str(merged_path), *map(str, dat_files)], root)
    run(["verilator_coverage", "--write-info", str(out_dir / "merged.info"), str(merged_path)],
        root)
    annotation = run(["verilator_coverage", "--annotate", str(out_dir / "annotated"),
                      "--annotate-min", "1", "--annotate-points", str(merged_path)], root)
    summary = verilator_summary(annotation)
    points = read_points(merged_path)

    # Cross-check the parse against the tool's own summary
    for kind in ("line", "branch", "covergroup"):
        if kind not in summary:
            raise ReportError(f"no '{kind}' figure in the verilator_coverage summary")
        mine = [count for fields, count in points if fields.get("t") == kind]
        parsed = (sum(1 for count in mine if count > 0), len(mine))
        if parsed != summary[kind]:
            raise ReportError(f"{kind} points: parsed {parsed[0]}/{parsed[1]}, "
                              f"verilator_coverage {summary[kind][0]}/{summary[kind][1]}")

    scope = rtl_scope(root)
    waivers = read_waivers(root, waiver_path)
    lines, branches = rtl_figures(root, points, scope, waivers)
    bins, homes = cover_bins(root, points)
    properties = cover_properties(root, points)
    if not lines or not branches:
        raise ReportError("no RTL line or branch points in the coverage data")
    if not bins:
        raise ReportError("no cover bins in the coverage data")

    problems = []
    for waiver in waivers:
        if not waiver["used"]:
            problems.append(f"waiver {waiver['where']} matches no point")
        elif waiver.get("hit"):
            problems.append(f"waiver {waiver['where']} covers a point that was reached")

    units = defaultdict(lambda: [0, 0, 0, 0])
    for (name, _), count in lines.items():
        units[unit_of(name)][0] += count > 0
        units[unit_of(name)][1] += 1
    for (name, *_), count in branches.items():
        units[unit_of(name)][2] += count > 0
        units[unit_of(name)][3] += 1
    total = [sum(figures[index] for figures in units.values()) for index in range(4)]

    out = []
    out.append("RTL coverage (build file lists, checkers excluded, all benches merged)")
    out.append(f"{'unit':10} {'lines':>15} {'branches':>15}")
    for unit in sorted(units):
        figures = units[unit]
        out.append(f"{unit:10} {figures[0]:6}/{figures[1]:<6} {percent(*figures[:2]):5.1f}%"
                   f" {figures[2]:6}/{figures[3]:<6} {percent(*figures[2:]):5.1f}%")
    out.append(f"{'total':10} {total[0]:6}/{total[1]:<6} {percent(*total[:2]):5.1f}%"
               f" {total[2]:6}/{total[3]:<6} {percent(*total[2:]):5.1f}%")
    out.append(f"waived: {len(waivers)} entries from {waiver_path.name}")
    if started is None:
        started = min(path.stat().st_mtime for path in dat_files)
    changed = sorted(name for name in scope if (root / name).stat().st_mtime > started)
    if changed:
        out.append("changed after the run started, so line numbers may be off: "
                   + " ".join(changed))
    silent = sorted(scope - {name for name, _ in lines})
    if silent:
        out.append("files without line points: " + " ".join(silent))

    # Cover bins
    out.append("")
    out.append("Cover points, hit bins of all bins (Verilator numbers the bins of 'x[]' from 0)")
    items = defaultdict(list)
    for (group, item, name), count in sorted(bins.items()):
        items[(group, item)].append((name, count))
    for (group, item), entries in items.items():
        missed = [name for name, count in entries if count == 0]
        hit = len(entries) - len(missed)
        out.append(f"  {group + '.' + item:32} {hit:4}/{len(entries):<4}"
                   + (f"  missed: {' '.join(missed)}" if missed else ""))
    bins_hit = sum(1 for count in bins.values() if count > 0)
    out.append(f"  {'total':32} {bins_hit:4}/{len(bins):<4}")
    for group in sorted(homes):
        out.append(f"  {group} is defined in {homes[group]}")
    if properties:
        out.append("")
        out.append("Cover properties of the checkers, times reached")
        for name, count in sorted(properties.items()):
            out.append(f"  {count:10}  {name}")

    # Uncovered points by unit
    detail = ["", "Uncovered RTL lines and branches by unit"]
    cache = {}
    missed_points = defaultdict(list)
    for (name, line), count in lines.items():
        if count == 0:
            missed_points[unit_of(name)].append((name, line, "line"))
    for (name, line, _, kind), count in branches.items():
        if count == 0:
            missed_points[unit_of(name)].append((name, line, kind))
    for unit in sorted(missed_points):
        entries = sorted(set(missed_points[unit]))
        detail.append(f"{unit} ({len(entries)})")
        for name, line, kind in entries[:LISTED_PER_UNIT]:
            text = source_text(root, name, line, cache)
            detail.append(f"  {name}:{line:<5} {kind:9} {text[:90]}{return_note(kind, text)}")
        if len(entries) > LISTED_PER_UNIT:
            detail.append(f"  {len(entries) - LISTED_PER_UNIT} more in "
                          f"{(out_dir / 'uncovered.txt').name}")
    full = ["Uncovered RTL lines and branches"]
    for unit in sorted(missed_points):
        for name, line, kind in sorted(set(missed_points[unit])):
            full.append(f"{name}:{line} {kind} {source_text(root, name, line, cache)}")
    (out_dir / "uncovered.txt").write_text("\n".join(full) + "\n")

    # Verdict
    verdict = []
    for label, hit, count in (("line", total[0], total[1]), ("branch", total[2], total[3])):
        if percent(hit, count) < TARGET:
            verdict.append(f"{label} coverage {percent(hit, count):.1f}% is below {TARGET:.0f}%")
    if bins_hit < len(bins):
        verdict.append(f"{len(bins) - bins_hit} of {len(bins)} cover bins were never hit")
    verdict += problems
    out.append("")
    out.extend(f"coverage: {line}" for line in verdict)
    text = "\n".join(out + detail) + "\n"
    (out_dir / "report.txt").write_text(text)
    print(text.rstrip())
    print(f"report: {out_dir / 'report.txt'}, every uncovered point: {out_dir / 'uncovered.txt'}")
    return not verdict


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("coverage_dir", type=Path,
                        help="folder of a coverage run, holding dat/")
    parser.add_argument("--root", type=Path, default=REPO)
    parser.add_argument("--waivers", type=Path, default=None)
    args = parser.parse_args()
    root = args.root.resolve()
    coverage_dir = args.coverage_dir.resolve()
    dat_files = sorted((coverage_dir / "dat").glob("*.dat"))
    if not dat_files:
        print("coverage: no coverage data was written")
        return 1
    try:
        ok = report(root, dat_files, coverage_dir,
                    args.waivers or root / "dv" / "coverage_waivers.txt")
    except (OSError, ValueError, KeyError, ReportError) as error:
        print(f"coverage: {error}")
        return 1
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
