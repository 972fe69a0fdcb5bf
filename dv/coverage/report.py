#!/usr/bin/env python3
import argparse
import collections
import fnmatch
import os
import re
import sys

TARGET_PCT = 90.0
RTL_ROOT = "rtl/"
ASSERT_MACRO = re.compile(r"`DGS_(ASSERT\w*|COVER)\b")
FIELD = re.compile("\x01([^\x02]*)\x02([^\x01]*)")
DAT_LINE = re.compile(r"^C '(.*)' (\d+)$")


def fail(errors, text):
    errors.append(text)
    print("ERROR: " + text)


def read_dat(path, errors):
    points = []
    with open(path, encoding="latin-1") as handle:
        for number, line in enumerate(handle, 1):
            line = line.rstrip("\n")
            if not line or line.startswith("#"):
                continue
            match = DAT_LINE.match(line)
            if not match:
                fail(errors, f"{path}:{number}: unparsed line")
                continue
            fields = dict(FIELD.findall(match.group(1)))
            if not all(key in fields for key in ("f", "l", "page")):
                fail(errors, f"{path}:{number}: point without file, line or page")
                continue
            points.append((fields, int(match.group(2))))
    return points


def rtl_path(name):
    path = os.path.normpath(name)
    index = path.find(RTL_ROOT)
    if path.startswith(RTL_ROOT):
        return path
    if index > 0 and path[index - 1] == "/":
        return path[index:]
    return None


def assertion_lines(path):
    """Lines of assertion macros and of `ifndef SYNTHESIS blocks in one RTL file."""
    lines = set()
    with open(path, encoding="utf-8") as handle:
        text = handle.read().splitlines()
    depth = 0
    synth_depth = None
    open_macro = 0
    for number, line in enumerate(text, 1):
        stripped = line.split("//")[0]
        if re.match(r"\s*`if(n?)def\b", stripped):
            depth += 1
            if re.match(r"\s*`ifndef\s+SYNTHESIS\b", stripped) and synth_depth is None:
                synth_depth = depth
        if synth_depth is not None:
            lines.add(number)
        if re.match(r"\s*`else\b", stripped) and synth_depth == depth:
            synth_depth = None
        if re.match(r"\s*`endif\b", stripped):
            if synth_depth == depth:
                synth_depth = None
            depth -= 1
        if ASSERT_MACRO.search(stripped):
            open_macro = 0
            lines.add(number)
            rest = stripped[ASSERT_MACRO.search(stripped).start():]
            open_macro = rest.count("(") - rest.count(")")
        elif open_macro > 0:
            lines.add(number)
            open_macro += stripped.count("(") - stripped.count(")")
    return lines


def read_exclusions(path, errors):
    rules = []
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            parts = line.split(None, 2)
            if len(parts) < 3 or parts[0] not in ("line", "file", "module", "cover"):
                fail(errors, f"{path}:{number}: expected 'line|file|module|cover WHERE reason'")
                continue
            kind, where, reason = parts
            entry = {"kind": kind, "where": where, "reason": reason, "used": 0, "at": number}
            if kind == "line":
                match = re.match(r"^(.+):(\d+)(?:-(\d+))?$", where)
                if not match:
                    fail(errors, f"{path}:{number}: expected FILE:LINE or FILE:FIRST-LAST")
                    continue
                entry["file"] = match.group(1)
                entry["first"] = int(match.group(2))
                entry["last"] = int(match.group(3) or match.group(2))
            rules.append(entry)
    return rules


def excluded(rules, path, module, line):
    for rule in rules:
        if rule["kind"] == "file" and fnmatch.fnmatch(path, rule["where"]):
            return rule
        if rule["kind"] == "module" and module == rule["where"]:
            return rule
        if rule["kind"] == "line" and path == rule["file"] and rule["first"] <= line <= rule["last"]:
            return rule
    return None


def filelist_modules(filelists, errors):
    """Module names of every RTL file reached from the shipped builds' file lists."""
    modules = {}
    seen = set()

    def walk(listfile):
        if listfile in seen:
            return
        seen.add(listfile)
        if not os.path.exists(listfile):
            fail(errors, f"missing file list {listfile}")
            return
        base = os.path.dirname(listfile)
        with open(listfile, encoding="utf-8") as handle:
            for line in handle:
                line = line.split("//")[0].strip()
                if not line or line.startswith("+"):
                    continue
                if line.startswith("-F") or line.startswith("-f"):
                    walk(os.path.normpath(os.path.join(base, line[2:].strip())))
                    continue
                source = os.path.normpath(os.path.join(base, line))
                with open(source, encoding="utf-8") as text:
                    for name in re.findall(r"^\s*module\s+(\w+)", text.read(), re.M):
                        modules[name] = source

    for listfile in filelists:
        walk(listfile)
    return modules


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--merged", required=True)
    parser.add_argument("--runs", required=True)
    parser.add_argument("--tests", required=True)
    parser.add_argument("--known-fail", default="")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--filelists", required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    errors = []
    lines_out = []

    def say(text=""):
        print(text)
        lines_out.append(text)

    # RUNS
    known = set(args.known_fail.split())
    for test in args.tests.split():
        status = os.path.join(args.runs, test + ".status")
        dat = os.path.join(args.runs, test + ".dat")
        if not os.path.exists(status):
            fail(errors, f"test {test} did not run")
            continue
        with open(status, encoding="utf-8") as handle:
            fields = handle.read().split()
        if len(fields) != 2 or not all(f.isdigit() for f in fields):
            fail(errors, f"test {test}: unparsed status")
            continue
        rc, seconds = (int(f) for f in fields)
        no_data = not os.path.exists(dat) or os.path.getsize(dat) == 0
        if rc != 0 and test in known:
            say(f"test {test}: fails, listed known issue ({seconds} s)"
                + (", no coverage file" if no_data else ""))
        elif rc != 0:
            fail(errors, f"test {test} failed with exit code {rc} ({seconds} s)")
        elif no_data:
            fail(errors, f"test {test} wrote no coverage file")

    # POINTS
    rules = read_exclusions(args.exclusions, errors)
    points = read_dat(args.merged, errors)
    expected = filelist_modules(args.filelists.split(), errors)
    assert_cache = {}
    merged = {}
    covers = {}
    seen = set()
    for fields, count in points:
        kind = fields.get("t", "")
        page = fields["page"]
        if page.startswith("v_user/"):
            if page.split("/", 1)[1].split("__", 1)[0] == "tb_cover":
                scope = fields.get("h", "").split(".u_tb_cover", 1)[-1].lstrip(".")
                label = fields.get("o", "")
                name = scope if scope.endswith(label) else ".".join(filter(None, (scope, label)))
                covers[name] = covers.get(name, 0) + count
            continue
        path = rtl_path(fields["f"])
        if path is None:
            continue
        if kind not in ("line", "branch"):
            fail(errors, f"unknown point type '{kind}' in {path}:{fields['l']}")
            continue
        module = page.split("/", 1)[1].split("__", 1)[0]
        seen.add(module)
        line = int(fields["l"])
        key = (path, module, line, fields.get("n", ""), kind, fields.get("o", ""))
        merged[key] = merged.get(key, 0) + count

    # FIGURES
    total = collections.defaultdict(lambda: [0, 0, 0, 0])
    units = collections.defaultdict(lambda: [0, 0, 0, 0])
    missed = []
    assert_points = 0
    by_rule = collections.Counter()
    for (path, module, line, _, kind, comment), count in sorted(merged.items()):
        if path not in assert_cache:
            assert_cache[path] = assertion_lines(path) if os.path.exists(path) else set()
        if line in assert_cache[path]:
            assert_points += 1
            continue
        rule = excluded(rules, path, module, line)
        if rule:
            rule["used"] += 1
            by_rule[rule["at"]] += 1
            continue
        slot = 0 if kind == "line" else 2
        for table in (total[module], units[path.split("/")[1]]):
            table[slot] += 1
            table[slot + 1] += 1 if count > 0 else 0
        if count == 0:
            missed.append(f"{path}:{line} {kind} {comment} ({module})")

    def pct(hit, of):
        return 100.0 * hit / of if of else 100.0

    say(f"{'module':34} {'lines':>15} {'branches':>15}")
    for module in sorted(total):
        lines, lines_hit, branches, branches_hit = total[module]
        say(f"{module:34} {lines_hit:5}/{lines:<5} {pct(lines_hit, lines):5.1f}% "
            f"{branches_hit:5}/{branches:<5} {pct(branches_hit, branches):5.1f}%")
    say()
    say(f"{'unit':34} {'lines':>15} {'branches':>15}")
    sums = [0, 0, 0, 0]
    for unit in sorted(units):
        lines, lines_hit, branches, branches_hit = units[unit]
        sums = [a + b for a, b in zip(sums, units[unit])]
        say(f"{unit:34} {lines_hit:5}/{lines:<5} {pct(lines_hit, lines):5.1f}% "
            f"{branches_hit:5}/{branches:<5} {pct(branches_hit, branches):5.1f}%")
    line_pct = pct(sums[1], sums[0])
    branch_pct = pct(sums[3], sums[2])
    say(f"{'total':34} {sums[1]:5}/{sums[0]:<5} {line_pct:5.1f}% "
        f"{sums[3]:5}/{sums[2]:<5} {branch_pct:5.1f}%")
    say(f"points in assertion macros and `ifndef SYNTHESIS blocks, not counted: {assert_points}")
    for rule in rules:
        if rule["kind"] in ("line", "file", "module"):
            say(f"excluded by line {rule['at']} of the exclusion file: {by_rule[rule['at']]} points")

    # MODULES WITHOUT DATA
    # A module of continuous assignments without a conditional operator has no points at all
    for module, source in sorted(expected.items()):
        if module in seen:
            continue
        rule = next((r for r in rules if (r["kind"] == "module" and r["where"] == module) or
                     (r["kind"] == "file" and fnmatch.fnmatch(source, r["where"]))), None)
        if rule:
            rule["used"] += 1
            continue
        skip = assertion_lines(source)
        with open(source, encoding="utf-8") as handle:
            code = [line.split("//")[0] for number, line in enumerate(handle, 1)
                    if number not in skip]
        if any(re.search(r"\balways|\?", line) for line in code):
            fail(errors, f"module {module} ({source}) has no coverage data")
        else:
            say(f"module {module} has continuous assignments only and no points")

    for rule in rules:
        if rule["kind"] != "cover" and rule["used"] == 0:
            fail(errors, f"exclusion at line {rule['at']} ({rule['where']}) matches nothing")

    # COVER POINTS
    say()
    waived = {r["where"]: r["reason"] for r in rules if r["kind"] == "cover"}
    if not covers:
        fail(errors, "no cover points in the merged file")
    hit = sum(1 for c in covers.values() if c > 0)
    say(f"cover points: {hit} of {len(covers)} hit")
    for name in sorted(covers):
        if covers[name] > 0:
            if name in waived:
                fail(errors, f"cover point {name} is hit but listed as a hole")
            continue
        if name in waived:
            say(f"  hole {name}: {waived[name]}")
        else:
            fail(errors, f"cover point {name} not hit and not listed")
    for name in waived:
        if name not in covers:
            fail(errors, f"listed cover point {name} does not exist")

    say()
    say(f"uncovered points counted: {len(missed)}")
    for text in missed:
        lines_out.append("  " + text)
    if line_pct < TARGET_PCT:
        fail(errors, f"line coverage {line_pct:.1f}% below {TARGET_PCT}%")
    if branch_pct < TARGET_PCT:
        fail(errors, f"branch coverage {branch_pct:.1f}% below {TARGET_PCT}%")

    with open(args.out, "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines_out + ["ERROR: " + e for e in errors]) + "\n")
    print(f"report written to {args.out}")
    if errors:
        print(f"coverage: FAIL, {len(errors)} errors")
        return 1
    print("coverage: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
