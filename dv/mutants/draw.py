#!/usr/bin/env python3
import argparse
import hashlib
import os
import random
import re
import subprocess
import sys
import tempfile

UNITS = ["tx_packer", "tx_protect", "replay", "lane_stripe", "width_ctrl", "rx_fec",
         "rx_sequencer", "rx_unpacker", "flow_control", "regs"]
# the unit testbench that exercises each unit, run by the simulator alone
TEST_FOLDERS = {"tx_packer": "packer", "tx_protect": "fec", "rx_fec": "fec", "replay": "seq_replay",
                "rx_sequencer": "seq_replay", "rx_unpacker": "formatter", "flow_control": "ctrl",
                "width_ctrl": "ctrl", "lane_stripe": "ctrl", "regs": "regs"}
COLUMNS = ["id", "unit", "file", "line", "old", "new", "test", "status"]
# a stuck value is drawn only where no other operator fits, as it fits nearly every line
OPERATORS = ["eq", "and", "add", "const", "cond", "swap", "stuck"]
NOT_UNITS = ["rgl_link.v", "rgl_ram_1rw.v"]
STATUSES = ["new", "killed", "survived", "equivalent", "waived"]
SKIP = re.compile(r"\s*((module|endmodule|input|output|inout|wire|reg|integer|genvar|localparam|parameter|for"
                  r"|`include|`define|`undef|`ifdef|`ifndef|`else|`elsif|`endif|`timescale)\b|[).])")
ASSIGN = re.compile(r"^(\s*(?:assign\s+)?(?:[\w`']+\s*:\s*)?(\w+)(?:\[[^\]]*\])*\s*(?:<=|=)(?!=)\s*)"
                    r"(.+?)(;\s*)$")
CONDITION = re.compile(r"\s*(?:end\s+)?(?:else\s+)?(?:if|case)\s*\(")


def mutations(code, clocked, names):
    """Every fault of the fixed operator list that fits the line, by operator."""
    found = {}

    def add(op, start, end, text):
        found.setdefault(op, []).append(code[:start] + text + code[end:])

    for m in re.finditer(r" (==|!=) ", code):
        add("eq", m.start(), m.end(), " != " if m.group(1) == "==" else " == ")
    for m in re.finditer(r" (&&|&) ", code):
        add("and", m.start(), m.end(), " || " if m.group(1) == "&&" else " | ")
    for m in re.finditer(r" \+ ", code):
        add("add", m.start(), m.end(), " - ")
    depth = 0
    literal = r"\[|\]|(?<![\w$`'.])(\d+)'([bdh])([0-9a-fA-F_]+)|(?<![\w$`'.])(\d+)(?![\w'.])"
    for m in re.finditer(literal, code):
        if m.group(0) in "[]":
            depth += 1 if m.group(0) == "[" else -1
        elif depth == 0 and m.group(1):
            size, base = int(m.group(1)), {"b": 2, "d": 10, "h": 16}[m.group(2)]
            value = (int(m.group(3).replace("_", ""), base) + 1) % (1 << size)
            digits = {2: format(value, "b"), 10: str(value), 16: format(value, "x")}[base]
            add("const", m.start(), m.end(), f"{size}'{m.group(2)}{digits}")
        elif depth == 0 and m.group(4):
            add("const", m.start(), m.end(), str(int(m.group(4)) + 1))
    m = re.match(r"\s*(?:end\s+)?(?:else\s+)?if\s*\(", code)
    if m:
        level, end = 1, m.end()
        while level and end < len(code):
            level += {"(": 1, ")": -1}.get(code[end], 0)
            end += 1
        if level == 0:
            add("cond", m.end(), end - 1, "!(" + code[m.end():end - 1] + ")")
    assign = ASSIGN.match(code)
    rhs_start = assign.end(1) if assign else 0
    for m in re.finditer(r"\b(\w+)_(reg|next)\b", code):
        other = m.group(1) + ("_reg" if m.group(2) == "next" else "_next")
        # reading _next in place of _reg only where that makes no loop
        early_ok = clocked or code.lstrip().startswith("assign")
        if other in names and m.start() >= rhs_start and (m.group(2) == "next" or early_ok):
            add("swap", m.start(), m.end(), other)
    if assign and assign.group(3).strip() not in ("0", "~0"):
        for value in ("0", "~0"):
            add("stuck", assign.start(3), assign.end(3), value)
    return found


def scan(root, path):
    """(line, text, control, faults) for every line of an RTL file that a fault fits."""
    clocked = in_always = opened = False
    depth = 0
    with open(os.path.join(root, path)) as f:
        lines = f.read().splitlines()
    names = set(re.findall(r"\w+", "\n".join(lines)))
    for number, text in enumerate(lines, 1):
        code = re.sub(r"//.*", "", text).rstrip()
        if re.match(r"\s*always\b", code):
            in_always, opened, depth = True, False, 0
            clocked = "posedge" in code or "negedge" in code
        inside = in_always
        if in_always:
            depth += len(re.findall(r"\bbegin\b", code)) - len(re.findall(r"\bend\b", code))
            opened = opened or depth > 0
            if depth <= 0 and (opened or code.endswith(";")):
                in_always = False
        if "\t" in text or SKIP.match(code) or re.match(r"\s*always\b", code):
            continue
        faults = mutations(code, clocked and inside, names)
        if faults:
            assign = ASSIGN.match(code)
            state = assign and re.search(r"_(next|reg)$", assign.group(2))
            yield number, text.strip(), inside and bool(CONDITION.match(code) or state), faults


def unit_files(root):
    """Unit of each RTL file: by its name, or else by the unit whose files instantiate its module."""
    names = sorted(f for f in os.listdir(os.path.join(root, "rtl"))
                   if f.endswith(".v") and f not in NOT_UNITS)
    units = {}
    for name in names:
        matches = [u for u in UNITS if name[4:-2] == u or name[4:-2].startswith(u + "_")]
        if matches:
            units[name] = max(matches, key=len)
    texts = {name: open(os.path.join(root, "rtl", name)).read() for name in names}
    changed = True
    while changed:
        changed = False
        for name in names:
            users = [units[f] for f in units if re.search(rf"^\s*{name[:-2]}\b", texts[f], re.M)]
            if name not in units and users:
                units[name] = min(users, key=UNITS.index)
                changed = True
    return {"rtl/" + name: unit for name, unit in units.items()}


def read_table(path):
    if not os.path.exists(path):
        return []
    with open(path) as f:
        lines = f.read().splitlines()
    if not lines or lines[0].split("\t") != COLUMNS:
        sys.exit(f"{path}: the first line must be the columns {' '.join(COLUMNS)}")
    rows = [dict(zip(COLUMNS, line.split("\t"))) for line in lines[1:] if line]
    for row in rows:
        if len(row) != len(COLUMNS) or None in row.values():
            sys.exit(f"{path}: row {row.get('id')} does not have {len(COLUMNS)} columns")
    return rows


def locate(root, row):
    """Index of the row's line in its file now: at its number, else the one line with its text."""
    path = os.path.join(root, row["file"])
    if not os.path.exists(path):
        return None, []
    with open(path) as f:
        lines = f.read().splitlines()
    number = int(row["line"])
    if 0 < number <= len(lines) and lines[number - 1].strip() == row["old"]:
        return number - 1, lines
    same = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
    return (same[0] if len(same) == 1 else None), lines


def shuf(items, count, seed):
    with tempfile.NamedTemporaryFile() as source:
        for block in range(1 << 15):
            source.write(hashlib.sha256(f"{seed}:{block}".encode()).digest())
        source.flush()
        drawn = subprocess.run(["shuf", "-n", str(count), "--random-source", source.name],
                               input="\n".join(items) + "\n", capture_output=True, text=True, check=True)
    return drawn.stdout.split()


def draw(args, rows):
    taken = {(row["file"], row["old"]) for row in rows}
    pools = {True: [], False: []}
    lines = {}
    units = unit_files(args.root)
    for path in sorted(units):
        if args.units and units[path] not in args.units:
            continue
        for number, text, control, faults in scan(args.root, path):
            if (path, text) not in taken:
                pools[control].append(f"{path}:{number}")
                lines[f"{path}:{number}"] = (text, faults)
    with open(os.path.join(args.root, "Makefile")) as f:
        top_test = "top-" + re.search(r"^TOP_TESTS\s*\??=\s*(\S+)", f.read(), re.M).group(1)
    unit_dir = os.path.join(args.root, "dv/unit")
    folders = sorted(os.listdir(unit_dir)) if os.path.isdir(unit_dir) else []
    next_id = max([int(row["id"]) for row in rows] + [0]) + 1
    seed = f"{args.seed}:{next_id}"
    picked = shuf(pools[True], (args.count + 1) // 2, seed + ":control")
    picked += shuf(pools[False], args.count // 2, seed + ":other")
    for key in picked:
        path, number = key.split(":")
        text, faults = lines[key]
        choice = random.Random(f"{seed}:{key}")
        ops = [op for op in OPERATORS if op in faults]
        op = choice.choice(ops[:-1] if len(ops) > 1 and ops[-1] == "stuck" else ops)
        unit = units[path]
        folder = TEST_FOLDERS.get(unit, "")
        test = ("usim-" + folder if os.path.isfile(os.path.join(unit_dir, folder, "Makefile"))
                else top_test)
        rows.append(dict(id=str(next_id), unit=unit, file=path, line=number, old=text,
                         new=choice.choice(faults[op]).strip(), test=test, status="new"))
        next_id += 1
    print(f"drew {len(picked)} of {args.count} lines, from {len(pools[True])} in control logic"
          f" and {len(pools[False])} elsewhere")
    with open(args.table, "w") as f:
        for row in [dict(zip(COLUMNS, COLUMNS))] + rows:
            f.write("\t".join(row[c] for c in COLUMNS) + "\n")


def main():
    parser = argparse.ArgumentParser(description="Draw RTL lines for mutants, check the table or apply a row.")
    parser.add_argument("--root", default=os.path.join(os.path.dirname(os.path.abspath(__file__)), "../.."))
    parser.add_argument("--table")
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", default="redgum-ll")
    parser.add_argument("--units", nargs="*", help="draw only in these units")
    parser.add_argument("--check", action="store_true", help="check every row against the RTL")
    parser.add_argument("--apply", nargs=2, metavar=("ID", "COPY"), help="apply row ID to a copy of the tree")
    args = parser.parse_args()
    args.root = os.path.normpath(args.root)
    args.table = args.table or os.path.join(args.root, "dv/mutants/mutants.tsv")
    rows = read_table(args.table)
    if args.apply:
        row = next((r for r in rows if r["id"] == args.apply[0]), None)
        index, lines = locate(args.apply[1], row) if row else (None, [])
        if index is None:
            sys.exit(f"mutant {args.apply[0]}: line gone")
        lines[index] = lines[index][:len(lines[index]) - len(lines[index].lstrip())] + row["new"]
        with open(os.path.join(args.apply[1], row["file"]), "w") as f:
            f.write("\n".join(lines) + "\n")
        print(f"mutant {row['id']}: {row['file']}:{index + 1}: {row['old']} -> {row['new']}")
    elif args.check:
        if not os.path.exists(args.table):
            sys.exit(f"{args.table} is missing")
        problems = [f"{r['id']}: line gone" for r in rows if locate(args.root, r)[0] is None]
        problems += [f"{r['id']}: unknown unit {r['unit']}" for r in rows if r["unit"] not in UNITS]
        problems += [f"{r['id']}: unknown status {r['status']}" for r in rows
                     if (r["status"].split() or [""])[0] not in STATUSES]
        problems += [f"id {i} twice" for i in {r["id"] for r in rows} if [r["id"] for r in rows].count(i) > 1]
        print("\n".join(problems) or f"{len(rows)} rows")
        sys.exit(1 if problems else 0)
    else:
        draw(args, rows)


if __name__ == "__main__":
    main()
