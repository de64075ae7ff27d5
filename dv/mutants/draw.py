#!/usr/bin/env python3
"""Draw mutant lines and pick their faults"""

import argparse
import glob
import hashlib
import os
import re
import subprocess
import sys
import tempfile

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
TABLE = os.path.join("dv", "mutants", "mutants.tsv")
TOTAL = 30
SEED = "texoma-dfa-mutants-1"
COLUMNS = ["id", "unit", "file", "line", "class", "operator", "test", "old", "new", "waived"]

# Units, their RTL and the test that must catch their mutants
UNITS = {
    "lib": dict(files=["rtl/lib/*.sv"], test="lib_all"),
    "l2": dict(files=["rtl/l2/txd_l2*.sv"], test="l2_all"),
    "match": dict(files=["rtl/match/*.sv"], test="match_random"),
    "xpipe": dict(files=["rtl/cluster/txd_xpipe*.sv", "rtl/cluster/txd_bank_arb.sv",
                         "rtl/cluster/txd_l1*.sv", "rtl/cluster/txd_mshr*.sv"], test="xpipe_random"),
    "ingress": dict(files=["rtl/ingress/txd_ingress*.sv"], test="ingress_random"),
    "payload_buf": dict(files=["rtl/ingress/txd_payload_buf.sv"], test="pb_random"),
    "egress": dict(files=["rtl/egress/*.sv"], test=None),
    "ctrl": dict(files=["rtl/ctrl/*.sv"], test=None),
    "axi_master": dict(files=["rtl/l2/txd_axi_master.sv"], test=None),
    "fcm": dict(files=["rtl/fcm/*.sv"], test="fcm_ctx_random_1"),
    "cluster_front": dict(files=["rtl/cluster/*.sv"], test=None),
}

# Line sets drawn apart from the shares, each with its size, a filter on the
# line's code and the test of each file
EXTRA = {
    "parity": dict(
        count=6,
        words=re.compile(r"par_|parity|inject|reload|conv"),
        tests={
            "rtl/l2/txd_l2_bank.sv": "l2_par_data_merge",
            "rtl/cluster/txd_l1_bank.sv": "cluster_l1_parity",
            "rtl/cluster/txd_l1.sv": "cluster_l1_parity",
            "rtl/cluster/txd_hot_table.sv": "cluster_table_parity",
            "rtl/cluster/txd_opcoll.sv": "cluster_table_parity",
            "rtl/ctrl/txd_parity_log.sv": "ctrl_par_log",
            "rtl/ctrl/txd_reload_queue.sv": "ctrl_par_reload",
            "rtl/ctrl/txd_commit_seq.sv": "ctrl_par_reload",
        }),
}

CONTROL_WORDS = {
    "valid", "ready", "en", "enable", "we", "state", "grant", "req", "take", "push", "pop",
    "stall", "fire", "full", "empty", "busy", "done", "allow", "clear", "start", "finish",
    "wait", "want", "idle", "go", "ack", "advance", "accept", "hit", "miss", "replay", "lock",
    "flush", "room", "alloc", "release", "kill", "last", "first",
}

DECLARATION = re.compile(
    r"^(?!(return|assign|if|else|case|unique|priority|begin|end|default)\b)"
    r"[A-Za-z_][\w:]*(\s+(signed|unsigned))?(\s*\[[^\]]*\])*\s+[A-Za-z_]\w*(\s*\[[^\]]*\])*"
    r"(\s*,\s*[A-Za-z_]\w*(\s*\[[^\]]*\])*)*\s*;$")
ASSIGNMENT = re.compile(r"^(?P<head>(\w+\s*:\s*)?(assign\s+)?)(?P<lhs>[A-Za-z_][\w.\[\]+\-:]*)\s*"
                        r"(?P<op><=|=|\|=|&=|\^=|\+=)(?!=)\s*(?P<rhs>.*)$")
PRECEDENCE = {"+": 6, "-": 6, "&": 4, "^": 3, "|": 2, "&&": 1, "||": 0}
TERM = r"(!|~)?(\w*'\([^()]*\)|\([^()]*\)|\w+(\[[^\]]*\])*(\.\w+(\[[^\]]*\])*)*)"


def unit_files(unit):
    if unit in EXTRA:
        return sorted(EXTRA[unit]["tests"])
    files = set()
    for pattern in UNITS[unit]["files"]:
        files.update(glob.glob(pattern))
    if unit == "cluster_front":
        for other in ("xpipe",):
            for pattern in UNITS[other]["files"]:
                files.difference_update(glob.glob(pattern))
    return sorted(files)


def strip_comment(text):
    return text.split("//", 1)[0].rstrip()


def bracket_depth(code, position):
    return code[:position].count("[") - code[:position].count("]")


def control_lhs(lhs):
    base = re.split(r"[\[]", lhs)[0]
    return bool(set(re.split(r"[_.]", base.lower())) & CONTROL_WORDS)


# Fault operators, in the order they are tried
def op_invert_condition(code):
    match = re.search(r"\bif\s*\(", code)
    if not match:
        return None
    depth = 0
    for position in range(match.end() - 1, len(code)):
        depth += {"(": 1, ")": -1}.get(code[position], 0)
        if depth == 0:
            inner = code[match.end():position]
            return code[:match.end()] + "!(" + inner + ")" + code[position:]
    return None


def replace_first(pattern, replacement):
    def operator(code):
        match = re.search(pattern, code)
        if not match:
            return None
        return code[:match.start()] + replacement + code[match.end():]
    return operator


def op_flip_constant(code):
    match = re.search(r"1'b[01]|(?<![\w'])'[01](?!\w)", code)
    if not match:
        return None
    flipped = {"1'b0": "1'b1", "1'b1": "1'b0", "'0": "'1", "'1": "'0"}[match.group(0)]
    return code[:match.start()] + flipped + code[match.end():]


def op_drop_increment(code):
    match = re.search(r"\s*(?<![+\w'])\+\s*(\d*'[bdh])?1(?![\w'])", code)
    if not match or bracket_depth(code, match.start()) != 0:
        return None
    return code[:match.start()] + code[match.end():]


def op_drop_term(code):
    found = None
    pattern = (r"\s*(?P<op>&&|\|\||(?<![&|])[&|^](?![&|=>-])|(?<![+\-])[+-](?![+\-=:]))\s*" + TERM +
               r"(?=\s*(?P<next>&&|\|\||[&|^+\-]|[)\];,?:]|$))")
    for match in re.finditer(pattern, code):
        before = code[:match.start()].rstrip()
        follower = match.group("next")
        if follower in PRECEDENCE and PRECEDENCE[follower] > PRECEDENCE[match.group("op")]:
            continue
        if before and (before[-1].isalnum() or before[-1] in ")]_'") and \
                bracket_depth(code, match.start()) == 0 and not re.search(r"[<=]=?$|[?:]$", before):
            found = match
    if not found:
        return None
    return code[:found.start()] + code[found.end():]


def op_drop_not(code):
    match = re.search(r"(?<![!=<>~^])[!~](?![=^])", code)
    if not match:
        return None
    return code[:match.start()] + code[match.end():]


def op_stuck_at_zero(code):
    match = ASSIGNMENT.match(code)
    if not match or not code.endswith(";") or not control_lhs(match.group("lhs")):
        return None
    if match.group("rhs").rstrip(";").strip() in ("'0", "1'b0"):
        return None
    return code[:match.start("rhs")] + "'0;"


OPERATORS = [
    ("invert-condition", op_invert_condition),
    ("eq-to-ne", replace_first(r"==", "!=")),
    ("ne-to-eq", replace_first(r"!=", "==")),
    ("and-to-or", replace_first(r"&&", "||")),
    ("or-to-and", replace_first(r"\|\|", "&&")),
    ("lt-to-le", replace_first(r"(?<![<|=!\-])<(?![<=])", "<=")),
    ("gt-to-ge", replace_first(r"(?<![>|=\-])>(?![>=])", ">=")),
    ("ge-to-gt", replace_first(r"(?<![>])>=", ">")),
    ("flip-constant", op_flip_constant),
    ("plus-to-minus", replace_first(r"(?<![+\w'])\+(?=\s*(\d*'[bdh])?1(?![\w']))", "-")),
    ("drop-increment", op_drop_increment),
    ("drop-term", op_drop_term),
    ("drop-not", op_drop_not),
    ("stuck-at-zero", op_stuck_at_zero),
]


def faults(code):
    result = []
    for name, operator in OPERATORS:
        new = operator(code)
        if new is not None and new != code:
            result.append((name, new))
    return result


def candidates(path):
    """Yield (line number, text, class, faults) for each logic line of a file"""
    skip_stack = []
    block_comment = False
    skip_until_semicolon = False
    header_depth = None
    header_paren = False
    statement_control = None
    with open(path) as f:
        lines = f.read().splitlines()
    for number, text in enumerate(lines, 1):
        code = text
        # Drop comments
        if block_comment:
            if "*/" not in code:
                continue
            code = code.split("*/", 1)[1]
            block_comment = False
        if "/*" in code:
            block_comment = "*/" not in code.split("/*", 1)[1]
            code = code.split("/*", 1)[0]
        code = strip_comment(code).strip()

        # Skip simulation-only blocks
        directive = re.match(r"`(ifdef|ifndef|else|elsif|endif)\b\s*(\w*)", code)
        if directive:
            kind, name = directive.groups()
            if kind in ("ifdef", "ifndef"):
                skip_stack.append(kind == "ifndef" and name == "SYNTHESIS")
            elif kind == "endif" and skip_stack:
                skip_stack.pop()
            elif skip_stack:
                skip_stack[-1] = False
            continue
        if any(skip_stack) or not code:
            continue

        # Skip module and function headers, types and parameters
        if re.match(r"(module|function|task)\b", code):
            header_depth = 0
            header_paren = False
        if header_depth is not None:
            header_depth += code.count("(") - code.count(")")
            header_paren = header_paren or "(" in code
            if header_depth <= 0 and code.endswith(";") and (header_paren or code == ";"):
                header_depth = None
            continue
        if skip_until_semicolon:
            skip_until_semicolon = not code.endswith(";")
            continue
        if re.match(r"(typedef|localparam|parameter|import|package|genvar)\b", code):
            skip_until_semicolon = not code.endswith(";")
            continue
        if DECLARATION.match(code) or re.match(r"(logic|wire|reg|bit|int|integer)\b[^=]*;$", code):
            continue
        if re.search(r"\b(assert|assume|cover)\b|\$(error|fatal|display|warning|info)", code):
            continue
        if re.match(r"(for|while|repeat)\b", code) or re.match(r"\.[A-Z][A-Z0-9_]*\s*\(", code):
            continue
        if re.match(r"(end)?(module|package|function|task|generate|case)\b", code):
            continue

        # Classify by condition or by the signal assigned
        assignment = ASSIGNMENT.match(code)
        continued = statement_control is not None
        if re.search(r"\b(if|case|casez|casex)\s*\(", code) or code.startswith("else"):
            kind = "control"
        elif assignment:
            kind = "control" if control_lhs(assignment.group("lhs")) else "data"
        elif continued:
            kind = statement_control
        else:
            port = re.match(r"\.(\w+)\s*\(", code)
            kind = "control" if port and control_lhs(port.group(1)) else "data"
        if code.endswith((";", "begin", "end", ",", ")")) and not code.endswith(("&&", "||")):
            statement_control = None
        elif statement_control is None:
            statement_control = kind

        found = faults(code)
        if found:
            yield number, text, kind, found


def read_table(path):
    header, rows = [], []
    if not os.path.exists(path):
        return header, rows
    with open(path) as f:
        for line in f.read().splitlines():
            if line.startswith("#") or not line.strip():
                header.append(line)
                continue
            values = line.split("\t")
            if values[0] == "id":
                continue
            rows.append(dict(zip(COLUMNS, values + [""] * (len(COLUMNS) - len(values)))))
    return header, rows


def header_value(header, key):
    for line in header:
        match = re.match(rf"#\s*{key}:\s*(.*)$", line)
        if match:
            return match.group(1).strip()
    return None


def random_source(seed):
    """Write a byte stream that depends only on the seed, for shuf"""
    handle = tempfile.NamedTemporaryFile(prefix="shuf-", delete=False)
    for block in range(2048):
        handle.write(hashlib.sha256(f"{seed}:{block}".encode()).digest())
    handle.close()
    return handle.name


def shuf(items, count, seed):
    if count <= 0 or not items:
        return []
    source = random_source(seed)
    try:
        result = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}"],
                                input="\n".join(items) + "\n", capture_output=True, text=True,
                                check=True)
    finally:
        os.unlink(source)
    return result.stdout.splitlines()


def logic_counts():
    counts = {}
    for unit in UNITS:
        counts[unit] = sum(1 for path in unit_files(unit) for _ in candidates(path))
    return counts


def compute_shares(counts):
    """Split the total by lines of logic, largest remainder first"""
    total = sum(counts.values())
    exact = {unit: TOTAL * count / total for unit, count in counts.items()}
    shares = {unit: int(value) for unit, value in exact.items()}
    left = TOTAL - sum(shares.values())
    for unit in sorted(exact, key=lambda u: (shares[u] - exact[u], u))[:left]:
        shares[unit] += 1
    return shares


def split_shares(shares):
    """Give half of every share to control, the odd ones alternately"""
    control = {}
    odd = 0
    for unit in UNITS:
        control[unit] = shares[unit] // 2
        if shares[unit] % 2:
            control[unit] += 1 if odd % 2 == 0 else 0
            odd += 1
    return control


def known_tests():
    tests = set()
    for path in glob.glob("dv/unit/*/test.list") + glob.glob("dv/top/test.list"):
        with open(path) as f:
            for line in f:
                words = line.split("#", 1)[0].split()
                if words:
                    tests.add(words[0])
    return tests


def write_table(path, header, rows):
    with open(path, "w") as f:
        for line in header:
            f.write(line + "\n")
        f.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            f.write("\t".join(str(row[column]) for column in COLUMNS) + "\n")


def unit_candidates(unit):
    words = EXTRA[unit]["words"] if unit in EXTRA else None
    for path in unit_files(unit):
        for number, text, kind, found in candidates(path):
            if words is None or words.search(strip_comment(text)):
                yield path, number, text, kind, found


def draw_unit(unit, count, control_count, test, seed, rows):
    used = {(row["file"], row["line"]) for row in rows}
    pool = {"control": [], "data": []}
    texts = {}
    for path, number, text, kind, found in unit_candidates(unit):
        key = f"{path}:{number}"
        if (path, str(number)) in used:
            continue
        pool[kind].append(key)
        texts[key] = (text, found, kind)

    # Draw half control, half data
    drawn = shuf(pool["control"], control_count, f"{seed}:{unit}:control")
    drawn += shuf(pool["data"], count - len(drawn), f"{seed}:{unit}:data")
    if len(drawn) < count:
        sys.exit(f"{unit}: only {len(drawn)} lines to draw from, {count} wanted")

    # Pick one fault per line
    new_rows = []
    for key in drawn:
        text, found, kind = texts[key]
        path, number = key.rsplit(":", 1)
        names = [name for name, _ in found]
        name = shuf(names, 1, f"{seed}:{key}")[0]
        new_code = dict(found)[name]
        row_test = test or EXTRA[unit]["tests"][path]
        new_rows.append(dict(unit=unit, file=path, line=number, **{"class": kind},
                             operator=name, test=row_test, old=text.strip(), new=new_code,
                             waived=""))
    return new_rows


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("units", nargs="*", help="units whose own tests pass")
    parser.add_argument("--test", help="test that must catch the mutants (a unit without a default)")
    parser.add_argument("--top-up", action="store_true",
                        help="add rows up to the unit's share after rows were removed")
    parser.add_argument("--count", type=int, help="rows of a line set to draw (parity)")
    parser.add_argument("--no-ci", action="store_true", help="do not add the units to CI")
    parser.add_argument("--list", action="store_true", help="show the lines of logic and shares")
    parser.add_argument("--candidates", metavar="UNIT", help="print the candidate lines of a unit")
    options = parser.parse_args()
    os.chdir(ROOT)

    header, rows = read_table(TABLE)

    # Show candidates or shares
    if options.candidates:
        for path, number, text, kind, found in unit_candidates(options.candidates):
            print(f"{path}:{number}\t{kind}\t{','.join(n for n, _ in found)}\t{text.strip()}")
        return 0
    recorded = header_value(header, "shares")
    if recorded:
        shares = {unit: int(value) for unit, value in
                  (item.split("=") for item in recorded.split())}
    else:
        counts = logic_counts()
        shares = compute_shares(counts)
        print("lines of logic: " + " ".join(f"{u}={c}" for u, c in counts.items()))
    control = split_shares(shares)
    if options.list:
        for unit in UNITS:
            drawn = sum(1 for row in rows if row["unit"] == unit)
            print(f"{unit:14} share {shares[unit]:2} ({control[unit]} control), {drawn} drawn")
        return 0

    # Start a table
    if not header:
        header = [
            "# Mutant table. Every row is a deliberate bug, planted only to check that the",
            "# named test fails. run.py applies a row to a copy of the tree under",
            "# build/mutants/, never to rtl/. Rows are only ever added by draw.py, and a row",
            "# is removed only when it does not build or its line is gone.",
            f"# seed: {SEED}",
            "# shares: " + " ".join(f"{u}={shares[u]}" for u in UNITS),
            "# ci:",
        ]
    seed = header_value(header, "seed")
    tests = known_tests()
    ci = (header_value(header, "ci") or "").split()

    # Draw each unit
    for unit in options.units:
        if unit not in UNITS and unit not in EXTRA:
            sys.exit(f"unknown unit {unit}; units: {' '.join(list(UNITS) + list(EXTRA))}")
        if unit in EXTRA:
            test = options.test
            unit_tests = {test} if test else set(EXTRA[unit]["tests"].values())
            share = options.count or EXTRA[unit]["count"]
            share_control = (share + 1) // 2
        else:
            test = options.test or UNITS[unit]["test"]
            unit_tests = {test}
            share = shares[unit]
            share_control = control[unit]
        for name in sorted(unit_tests):
            if name not in tests:
                sys.exit(f"{unit}: test {name} is in no test.list; give --test")
        have = [row for row in rows if row["unit"] == unit]
        if have and not options.top_up:
            sys.exit(f"{unit}: already drawn ({len(have)} rows); existing rows are never redrawn")
        want = share - len(have)
        have_control = sum(1 for row in have if row["class"] == "control")
        round_seed = seed if not have else f"{seed}:top-up:{len(have)}"
        print(f"drawing {want} lines of {unit} ({share_control - have_control} control)")
        new_rows = draw_unit(unit, want, max(0, share_control - have_control), test,
                             round_seed, rows)
        number = max([int(row["id"][1:]) for row in rows] + [0])
        for row in new_rows:
            number += 1
            row["id"] = f"M{number:02d}"
            rows.append(row)
            print(f"  {row['id']} {row['class']:7} {row['file']}:{row['line']} {row['operator']}")
        if not options.no_ci and unit not in ci:
            ci.append(unit)

    header = [f"# ci: {' '.join(ci)}" if line.startswith("# ci:") else line for line in header]
    write_table(TABLE, header, rows)
    print(f"{len(rows)} rows in {TABLE}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
