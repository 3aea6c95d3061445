#!/usr/bin/env python3
"""Draws one-line RTL faults across the units and appends them to the mutant table.

Half of the drawn lines are control logic (conditions, handshakes and state updates in
always_ff, always_comb and assign), the rest other logic lines. Lines are picked with shuf
from a fixed random source, so a draw is repeatable, and lines already in the table are
passed over. With --since REV only the lines that `git diff REV HEAD -- rtl/` adds or changes
are drawn. random_source holds the first 256 KiB of
`openssl enc -aes-256-ctr -pass pass:nikko-ntb-mutants -nosalt -pbkdf2 < /dev/zero`.
"""

import argparse
import re
import subprocess
import tempfile
from pathlib import Path

HERE = Path(__file__).resolve().parent
SHARED_AREAS = {"common", "if", "pkg", "top"}
CONTROL_NAMES = re.compile(r"valid|ready|state|stall|push|pop|grant|credit|busy|full|empty|"
                           r"enable|_en\b|count|ptr|req|ack|done|start|flush|squash|park|hit")
DECLARATION = re.compile(r"(input|output|inout|logic|bit|int|integer|byte|localparam|parameter|"
                         r"typedef|var|wire|reg|genvar)\b|\w+_[te]\s+\w+(\[.*\])?\s*[;,=]")
COLUMNS = ["id", "unit", "file", "line", "operator", "old", "new", "test", "waiver", "caught_by"]
HEADER = """\
# Deliberate test bugs. Each row is a one-line fault in the RTL, which make mutants applies to a
# copy of rtl/ under build/mutants/<id>/ and runs against the row's test. The design itself never
# carries them. Rows come from dv/mutants/draw.py and are only added; a row leaves the table only
# when it does not build or its line is gone. A survivor that is waived gives its reason in the
# last column.
"""


def read_operators():
    operators = []
    for line in (HERE / "operators.tsv").read_text().splitlines():
        if line and not line.startswith("#"):
            name, scope, pattern, replacement = line.split("\t")
            operators.append((name, scope, re.compile(pattern), replacement))
    return operators


def read_table(path):
    if not path.exists():
        return []
    rows = []
    for line in path.read_text().splitlines():
        if line and not line.startswith("#"):
            rows.append(dict(zip(COLUMNS, line.split("\t"))))
    return rows


def list_sources(list_file, area):
    sources = []
    for line in Path(list_file).read_text().splitlines():
        line = re.sub(r"(//|#).*", "", line).strip()
        if line.startswith("-f "):
            sources += list_sources(line[3:].strip(), area)
        elif line.endswith(".sv") and line.startswith(f"rtl/{area}/"):
            sources.append(line)
    return sources


def logic_lines(path):
    """Yields (number, code) of the lines inside always blocks, assigns and functions."""
    depth = 0
    single = in_assign = in_function = False
    # Text for synthesis alone, or for simulation alone, is passed over.
    branches = []
    for number, raw in enumerate(Path(path).read_text().splitlines(), 1):
        code = raw.split("//", 1)[0].rstrip()
        stripped = code.strip()
        directive = re.match(r"`(ifdef|ifndef|else|endif)\b\s*(\w*)", stripped)
        if directive:
            word, name = directive.groups()
            if word in ("ifdef", "ifndef"):
                branches.append(word if name == "SYNTHESIS" else None)
            elif word == "endif" and branches:
                branches.pop()
            elif word == "else" and branches and branches[-1]:
                branches[-1] = "ifndef" if branches[-1] == "ifdef" else "ifdef"
            continue
        if any(branches):
            continue
        change = len(re.findall(r"\bbegin\b", code)) - len(re.findall(r"\bend\b", code))
        if re.match(r"always(_ff|_comb|_latch)?\b", stripped):
            depth = change
            single = change == 0
            inside = True
        else:
            inside = depth > 0 or single or in_assign or in_function
            depth = max(depth + change, 0) if depth > 0 else 0
            if single and code.endswith(";"):
                single = False
        if stripped.startswith("assign "):
            in_assign = inside = True
        if re.match(r"(static\s+|automatic\s+)?function\b", stripped):
            in_function = True
        skip = (not stripped or "$" in code or re.search(r"\b(assert|assume|cover)\b", code)
                or DECLARATION.match(stripped)
                or re.fullmatch(r"(end|begin|else|end else( begin)?|endcase|default:)", stripped)
                or re.match(r"(always|function|endfunction|automatic)", stripped))
        if inside and not skip:
            yield number, code
        if in_assign and code.endswith(";"):
            in_assign = False
        if stripped.startswith("endfunction"):
            in_function = False


def is_control(code):
    lhs = code.split("<=", 1)[0] if "<=" in code else code.split("=", 1)[0]
    return bool(re.search(r"\bif \(|\bcase\b|\?|==|!=|&&|\|\||<(?!=)|>", code)
                or CONTROL_NAMES.search(lhs))


def mutate(code, operator):
    name, scope, pattern, replacement = operator
    match = pattern.search(code)
    if not match:
        return None
    if "{inc}" in replacement or "{dec}" in replacement:
        value = int(match.group(1))
        text = replacement.replace("{inc}", str(value + 1)).replace("{dec}", str(value - 1))
    else:
        text = match.expand(replacement)
    new = code[:match.start()] + text + code[match.end():]
    return new if new != code else None


def changed_lines(revision):
    """Returns the (file, line number) pairs that HEAD adds or changes in rtl/ since revision."""
    # The numbers are those of HEAD, so the RTL in the worktree must not differ from it.
    if subprocess.run(["git", "diff", "--quiet", "HEAD", "--", "rtl/"]).returncode != 0:
        raise SystemExit("draw.py: rtl/ differs from HEAD, so --since cannot place its lines")
    diff = subprocess.run(["git", "diff", "--no-ext-diff", "--no-color", "--unified=0",
                           "--src-prefix=a/", "--dst-prefix=b/",
                           revision, "HEAD", "--", "rtl/"],
                          capture_output=True, text=True, check=True).stdout
    lines = set()
    source = None
    for line in diff.splitlines():
        if line.startswith("+++ "):
            source = line[6:] if line.startswith("+++ b/") else None
            continue
        hunk = re.match(r"@@ -\S+ \+(\d+)(?:,(\d+))? @@", line)
        if hunk and source:
            start, length = int(hunk.group(1)), int(hunk.group(2) or 1)
            lines.update((source, number) for number in range(start, start + length))
    if not lines:
        raise SystemExit(f"draw.py: no RTL line changed since {revision}")
    return lines


def shuffled(items):
    with tempfile.NamedTemporaryFile("w", suffix=".txt") as listing:
        listing.write("".join(f"{index}\n" for index in range(len(items))))
        listing.flush()
        order = subprocess.run(["shuf", f"--random-source={HERE / 'random_source'}",
                                listing.name], capture_output=True, text=True, check=True)
    return [items[int(index)] for index in order.stdout.split()]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--count", type=int, default=30, help="rows to add")
    parser.add_argument("--table", type=Path, default=HERE / "table.tsv")
    parser.add_argument("--units", nargs="*", help="units to draw from (default: all)")
    parser.add_argument("--test", action="append", default=[], metavar="UNIT=SUITE/TEST",
                        help="test that should catch faults in a unit, or in one file "
                        "(rtl/front/nk_xlat.sv=xlat/random)")
    parser.add_argument("--default-test", default="top/smoke")
    parser.add_argument("--since", metavar="REV",
                        help="draw only from lines added or changed since this revision")
    args = parser.parse_args()

    tests = dict(item.split("=", 1) for item in args.test)
    operators = read_operators()
    rows = read_table(args.table)
    taken = {(row["file"], row["old"]) for row in rows}
    changed = changed_lines(args.since) if args.since else None

    units = args.units or sorted(path.name for path in Path("rtl").iterdir()
                                 if (path / f"{path.name}.f").exists()
                                 and path.name not in SHARED_AREAS)
    candidates = {"control": [], "other": []}
    for unit in units:
        for source in list_sources(f"rtl/{unit}/{unit}.f", unit):
            # A row finds its line again by its text, so the text must be unique in the file.
            texts = [line.split("//", 1)[0].strip() for line in Path(source).read_text().splitlines()]
            for number, code in logic_lines(source):
                if texts.count(code.strip()) > 1:
                    continue
                if changed is not None and (source, number) not in changed:
                    continue
                kind = "control" if is_control(code) else "other"
                for operator in operators:
                    if operator[1] == "control" and kind != "control":
                        continue
                    new = mutate(code, operator)
                    if new is not None:
                        candidates[kind].append((unit, source, number, code, operator[0], new))

    drawn = []
    for kind, quota in (("control", (args.count + 1) // 2), ("other", args.count // 2)):
        picked = 0
        for unit, source, number, code, name, new in shuffled(candidates[kind]):
            if picked == quota:
                break
            if (source, code.strip()) in taken:
                continue
            taken.add((source, code.strip()))
            drawn.append((unit, source, number, name, code.strip(), new.strip()))
            picked += 1
        print(f"{kind}: {picked} of {quota} drawn from {len(candidates[kind])} candidates")

    next_id = 1 + max((int(row["id"][1:]) for row in rows), default=0)
    if not args.table.exists():
        args.table.write_text(HEADER + "# " + "\t".join(COLUMNS) + "\n")
    with open(args.table, "a") as table:
        for offset, (unit, source, number, name, old, new) in enumerate(drawn):
            test = tests.get(source, tests.get(unit, args.default_test))
            fields = [f"M{next_id + offset:03d}", unit, source, str(number), name, old, new, test, ""]
            table.write("\t".join(fields) + "\n")
    print(f"{len(drawn)} rows added to {args.table}")


if __name__ == "__main__":
    main()
