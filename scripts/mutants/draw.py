#!/usr/bin/env python3
"""Draw one-line RTL mutants into dv/mutants/table.tsv, or add rows to it."""

import argparse
import os
import random
import re
import subprocess
import sys
import tempfile

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
TABLE = os.path.join(ROOT, "dv", "mutants", "table.tsv")
COLUMNS = ["id", "unit", "file", "line", "class", "operator", "test", "outcome", "note", "old", "new"]

# unit and test folder of every file, units in the order of the unit list
UNITS = [
    ("regs", "regs", ["rtl/lds_regs.sv"]),
    ("fsync", "fsync", ["rtl/lds_fsync.sv", "rtl/lds_fsync_hunt.sv", "rtl/lds_fsync_chain_head.sv",
                        "rtl/lds_fsync_chain_body.sv", "rtl/lds_fsync_lane.sv",
                        "rtl/lds_fsync_check.sv", "rtl/lds_fsync_state.sv", "rtl/lds_fsync_cand.sv"]),
    ("foe", "fsync", ["rtl/lds_foe.sv", "rtl/lds_foe_angle.sv", "rtl/lds_foe_lane.sv",
                      "rtl/lds_foe_nco.sv", "rtl/lds_foe_window.sv", "rtl/lds_foe_update.sv",
                      "rtl/lds_foe_product.sv", "rtl/lds_foe_weight.sv"]),
    ("xpose_in", "xpose_pair", ["rtl/lds_xpose_in.sv", "rtl/lds_xpose_banks.sv",
                                "rtl/lds_xpose_bank.sv"]),
    ("pll", "pll_lane", ["rtl/lds_pll.sv", "rtl/lds_pll_lane.sv", "rtl/lds_pll_seed.sv",
                         "rtl/lds_headphase.sv", "rtl/lds_headphase_pair.sv"]),
    ("iqest", "iqest", ["rtl/lds_iqest.sv"]),
    ("bps", "bps_lane", ["rtl/lds_bps.sv", "rtl/lds_bps_lane.sv"]),
    ("slip", "slip", ["rtl/lds_slip.sv", "rtl/lds_slip_lane.sv"]),
    ("xpose_out", "xpose_pair", ["rtl/lds_xpose_out.sv", "rtl/lds_xpose_side.sv"]),
    ("skew", "skew", ["rtl/lds_skew.sv", "rtl/lds_skew_fir.sv", "rtl/lds_skew_lms.sv"]),
    ("demap", "demap", ["rtl/lds_demap.sv", "rtl/lds_demap_llr.sv", "rtl/lds_demap_scale.sv",
                        "rtl/lds_demap_noise.sv", "rtl/lds_recip.sv",
                        "rtl/lds_sum_tree.sv", "rtl/lds_delay.sv"]),
    ("mon", "regs", ["rtl/lds_mon.sv"]),
    ("lib", None, ["rtl/lib/lds_barrel.sv", "rtl/lib/lds_cordic.sv", "rtl/lib/lds_delay_line.sv",
                   "rtl/lib/lds_pilot_gen.sv",
                   "rtl/lib/lds_ram_1r1w.sv", "rtl/lib/lds_ram_sp.sv", "rtl/lib/lds_sincos.sv"]),
]

# shared modules are run against the cheapest unit test that instantiates them
LIB_TESTS = {
    "rtl/lib/lds_barrel.sv": "xpose_pair",
    "rtl/lib/lds_cordic.sv": "pll_lane",
    "rtl/lib/lds_delay_line.sv": "fsync",
    "rtl/lib/lds_pilot_gen.sv": "demap",
    "rtl/lib/lds_ram_1r1w.sv": "bps_lane",
    "rtl/lib/lds_ram_sp.sv": "xpose_pair",
    "rtl/lib/lds_sincos.sv": "pll_lane",
}

TOP_TEST = "dv/top/top_lanes8"

OPERATORS = ["eq_ne", "lt_le", "gt_ge", "add_sub", "and_or", "shift", "invert", "drop_term",
             "bit_const", "off_by_one"]

CONTROL_WORDS = {
    "abandon", "act", "active", "addr", "advance", "apply", "armed", "bank", "body", "busy", "ce",
    "changed", "cnt", "commit", "complete", "count", "discard", "done", "drop", "en", "enable",
    "eof", "epoch", "fill", "first", "flag", "freeze", "gained", "hit", "hold", "in_progress",
    "issue", "last", "load", "lock", "locked", "lost", "match", "miss", "mode", "ok", "pass",
    "pending", "pick", "pilot", "ptr", "pulse", "re", "ready", "refused", "run", "sel", "sof",
    "start", "state", "take", "tag", "valid", "we", "wrap", "write",
}

DECLARATION = re.compile(
    r"^(logic|wire|reg|bit|int|integer|byte|typedef|localparam|parameter|input|output|inout|module|"
    r"endmodule|import|function|endfunction|task|endtask|genvar|always_ff|always_comb|always_latch|"
    r"initial|case|unique|priority|default|endcase|begin|end|else|for|`|\)|\.|[A-Za-z_]\w*_[te]\s)")

ASSIGNMENT = re.compile(
    r"^(assign\s+)?([A-Za-z_]\w*(\s*\[([^\[\]]|\[[^\]]*\])*\]|\.\w+)*)\s*(<=|=)\s(.*)$")
CASE_ITEM = re.compile(r"^(-?[\w']+(\s*,\s*-?[\w']+)*)\s*:(?!:)\s*(.*)$")
CONDITION = re.compile(r"^(end\s+else\s+)?if\s*\((.*)\)\s*begin$")
RETURN = re.compile(r"^return\s+(.*)$")


def git(*args):
    return subprocess.run(["git", "-C", ROOT, *args], check=True, capture_output=True,
                          text=True).stdout


def shuffled(items, seed):
    # shuf reads its randomness from a seeded byte stream, so the order is fixed by the seed
    with tempfile.NamedTemporaryFile() as source:
        source.write(random.Random(seed).randbytes(1 << 16))
        source.flush()
        result = subprocess.run(["shuf", "--random-source=" + source.name], input="\n".join(items) + "\n",
                                check=True, capture_output=True, text=True)
    return result.stdout.splitlines()


def depth_map(text):
    # nesting depth of (), [] and {} at every character
    depth = []
    square = []
    level = 0
    brackets = 0
    for char in text:
        if char in ")]}":
            level -= 1
        if char == "]":
            brackets -= 1
        depth.append(level)
        square.append(brackets)
        if char in "([{":
            level += 1
        if char == "[":
            brackets += 1
    return depth, square


def operand_before(text, position):
    before = text[:position].rstrip()
    return bool(before) and (before[-1].isalnum() or before[-1] in "_)]'}")


def sites(operator, text):
    """(start, end, replacement) of every place the operator applies in text."""
    depth, square = depth_map(text)
    found = []

    def add(start, end, new):
        if square[start] == 0:
            found.append((start, end, new))

    if operator == "eq_ne":
        for match in re.finditer(r"(?<![=!<>])(==|!=)(?!=)", text):
            add(match.start(), match.end(), "!=" if match.group() == "==" else "==")
    elif operator == "lt_le":
        for match in re.finditer(r"(?<![<>=!])(<=|<)(?![<=])", text):
            if operand_before(text, match.start()):
                add(match.start(), match.end(), "<" if match.group() == "<=" else "<=")
    elif operator == "gt_ge":
        for match in re.finditer(r"(?<![<>=!-])(>=|>)(?![>=])", text):
            if operand_before(text, match.start()):
                add(match.start(), match.end(), ">" if match.group() == ">=" else ">=")
    elif operator == "add_sub":
        for match in re.finditer(r"(?<![+\-])([+-])(?![+\-:>=])", text):
            if operand_before(text, match.start()):
                add(match.start(), match.end(), "-" if match.group() == "+" else "+")
    elif operator == "and_or":
        for match in re.finditer(r"&&|\|\||(?<![&|~^])[&|](?![&|=])", text):
            if operand_before(text, match.start()):
                new = {"&&": "||", "||": "&&", "&": "|", "|": "&"}[match.group()]
                add(match.start(), match.end(), new)
    elif operator == "shift":
        for match in re.finditer(r"(?<![<>])(<<|>>>|>>)(?![<>=])", text):
            new = {"<<": ">>", ">>": "<<", ">>>": ">>"}[match.group()]
            add(match.start(), match.end(), new)
    elif operator == "drop_term":
        tops = [index for index in range(len(text) - 1)
                if text.startswith("&&", index) and depth[index] == 0 and square[index] == 0]
        others = [index for index, char in enumerate(text)
                  if char in "?|" and depth[index] == 0]
        if tops and not others:
            start = len(text[:tops[-1]].rstrip())
            end = len(text.rstrip().rstrip(";").rstrip())
            found.append((start, end, ""))
    elif operator == "bit_const":
        for match in re.finditer(r"1'b[01]", text):
            add(match.start(), match.end(), "1'b0" if match.group() == "1'b1" else "1'b1")
    elif operator == "off_by_one":
        for match in re.finditer(r"(?<![\w'$.])(\d+'[sS]?[dh])?([0-9a-fA-F_]+)(?![\w'.])", text):
            size, digits = match.group(1), match.group(2)
            if size and size[-1] in "bB":
                continue
            base = 16 if size and size[-1] in "hH" else 10
            try:
                value = int(digits.replace("_", ""), base)
            except ValueError:
                continue
            if not size and not digits.isdigit():
                continue
            value = value - 1 if value > 0 else value + 1
            body = format(value, "x") if base == 16 else str(value)
            add(match.start(2), match.end(2), body)
    return found


def mutable_region(code):
    """(offset, text, kind) of the part of a line that a mutant may change."""
    match = CASE_ITEM.match(code)
    if match and not code.startswith(("assign", "end", "if", "return")):
        offset, region, kind = mutable_region(match.group(3))
        if not match.group(3) or match.group(3) == "begin":
            return 0, "", "label"
        return match.start(3) + offset, region, kind
    match = CONDITION.match(code)
    if match:
        return match.start(2), match.group(2), "condition"
    match = RETURN.match(code)
    if match:
        return match.start(1), match.group(1), "expression"
    match = ASSIGNMENT.match(code)
    if match and not code.startswith(("if", "for")):
        return match.start(6), match.group(6), "assignment"
    return 0, code, "fragment"


def operators_for(code):
    offset, region, kind = mutable_region(code)
    if kind == "label":
        return []
    if not re.search(r"[a-z]\w*", re.sub(r"\d+'[sS]?[bdhBDH][0-9a-fA-F_]+", "", region)):
        return []
    result = []
    for operator in OPERATORS:
        if operator == "invert":
            if kind == "condition":
                result.append((operator, [(offset, offset + len(region), "!(" + region + ")")]))
            continue
        if operator == "drop_term" and kind == "fragment":
            continue
        found = [(offset + start, offset + end, new) for start, end, new in sites(operator, region)
                 if not (kind == "fragment" and new == "<")]
        if found:
            result.append((operator, found))
    return result


def constant_functions(lines):
    """Line numbers of functions that are only called to size or pick parameters."""
    bodies = {}
    name = None
    for number, line in enumerate(lines, start=1):
        code = strip_comment(line).strip()
        match = re.match(r"^function\s+(automatic\s+)?.*?(\w+)\s*\(", code)
        if match:
            name = match.group(2)
            bodies[name] = [number, number]
        elif code.startswith("endfunction") and name:
            bodies[name][1] = number
            name = None
    skipped = set()
    for name, (first, last) in bodies.items():
        calls = [number for number, line in enumerate(lines, start=1)
                 if re.search(rf"\b{name}\s*\(", line) and not first <= number <= last]
        constant = all(re.match(r"^\s*(localparam|parameter)\b", lines[number - 1])
                       or any(f <= number <= l for f, l in bodies.values())
                       for number in calls)
        if constant:
            skipped.update(range(first, last + 1))
    return skipped


def strip_comment(line):
    return line.split("//", 1)[0].rstrip()


def candidates(path, text):
    """(line number, code, class) of every line that may be drawn."""
    result = []
    skip_indent = None
    in_block = False
    lines = text.splitlines()
    elaboration = constant_functions(lines)
    for number, raw in enumerate(lines, start=1):
        code = strip_comment(raw)
        indent = len(code) - len(code.lstrip())
        body = code.strip()

        if in_block:
            if "*/" in body:
                in_block = False
            continue
        if body.startswith("/*") and "*/" not in body:
            in_block = True
            continue

        # reset branches and macro-only branches are not drawn
        if skip_indent is not None:
            if indent == skip_indent and body.startswith("end"):
                skip_indent = None
            continue
        if re.match(r"^if\s*\(!rst_n\)", body) or re.search(r":\s*g_macro$", body):
            skip_indent = indent
            continue

        if number in elaboration or re.search(r"begin\s*:\s*g_\w+$", body):
            continue
        if not body or body.startswith("/*") or DECLARATION.match(body) and not body.startswith(
                "end else if"):
            continue
        if "$" in body.replace("$bits", "").replace("$clog2", "") or "rst_n" in body:
            continue
        if not operators_for(body):
            continue

        offset, region, kind = mutable_region(body)
        if kind == "assignment":
            label = CASE_ITEM.match(body)
            statement = label.group(3) if label and not body.startswith("assign") else body
            names = [ASSIGNMENT.match(statement).group(2)]
        else:
            names = re.findall(r"[A-Za-z_][\w.]*", region)
        words = {word for name in names if not name.isupper() for word in re.split(r"[_.]", name)}
        control = kind == "condition" or bool(words & CONTROL_WORDS)
        result.append((number, body, "control" if control else "datapath"))
    return result


def read_table():
    rows = []
    if not os.path.exists(TABLE):
        return [], []
    header = []
    with open(TABLE) as handle:
        for line in handle:
            line = line.rstrip("\n")
            if line.startswith("#"):
                header.append(line)
            elif line and not line.startswith("id\t"):
                rows.append(dict(zip(COLUMNS, line.split("\t"))))
    return header, rows


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--rev", default="HEAD")
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", default="lodestone-1")
    parser.add_argument("--units", default="")
    args = parser.parse_args()

    commit = git("rev-parse", args.rev).strip()
    tracked = set(git("ls-tree", "-r", "--name-only", commit, "rtl").split())
    header, rows = read_table()
    taken = {(row["file"], row["old"]) for row in rows}
    wanted = set(filter(None, args.units.split(",")))

    # candidate pools per unit and class
    pools = {"control": {}, "datapath": {}}
    units = []
    for unit, test, files in UNITS:
        if wanted and unit not in wanted:
            continue
        present = [path for path in files if path in tracked]
        if not present:
            continue
        units.append(unit)
        for path in present:
            text = git("show", f"{commit}:{path}")
            for number, code, kind in candidates(path, text):
                if (path, code) in taken:
                    continue
                folder = test or LIB_TESTS[path]
                entry = f"{unit}\t{path}\t{number}\t{folder}"
                pools[kind].setdefault(unit, []).append(entry)

    # round robin over the units in a drawn order, half control and half datapath
    order = shuffled(units, args.seed + ":units")
    drawn = []
    for kind, share in (("control", args.count // 2), ("datapath", args.count - args.count // 2)):
        queues = {unit: shuffled(pool, f"{args.seed}:{kind}:{unit}")
                  for unit, pool in pools[kind].items()}
        while share > 0 and any(queues.values()):
            for unit in order:
                if share > 0 and queues.get(unit):
                    drawn.append((kind, queues[unit].pop(0)))
                    share -= 1

    # one operator per line, picked from those that apply
    next_id = 1 + max([int(row["id"][1:]) for row in rows] or [0])
    for kind, entry in drawn:
        unit, path, number, folder = entry.split("\t")
        text = git("show", f"{commit}:{path}").splitlines()[int(number) - 1]
        code = strip_comment(text).strip()
        pick = random.Random(f"{args.seed}:{path}:{number}")
        operator, found = pick.choice(operators_for(code))
        start, end, new = pick.choice(found)
        mutated = code[:start] + new + code[end:]
        test = folder if folder.startswith("dv/") else "dv/unit/" + folder
        rows.append({"id": f"m{next_id:02d}", "unit": unit, "file": path, "line": number,
                     "class": kind, "operator": operator, "test": test, "outcome": "-", "note": "-",
                     "old": code, "new": mutated})
        next_id += 1

    if not header:
        header = [
            "# Deliberate test bugs. Every row is applied to a copy of the repository by",
            "# scripts/mutants/run.sh and is never part of the design.",
        ]
    header.append(f"# draw --seed {args.seed} --count {args.count}"
                  f"{' --units ' + args.units if args.units else ''} from commit {commit}")

    os.makedirs(os.path.dirname(TABLE), exist_ok=True)
    with open(TABLE, "w") as handle:
        handle.write("\n".join(header) + "\n")
        handle.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            handle.write("\t".join(str(row[column]) for column in COLUMNS) + "\n")
    print(f"{len(drawn)} rows drawn from {commit[:12]}, {len(rows)} in the table", file=sys.stderr)


if __name__ == "__main__":
    main()
