#!/usr/bin/env python3
"""Prove one mutant row equivalent to its unit by an inductive invariant.

The unit as it stands (gold) and a copy with the row applied (mutant) are
read, and every register of both is turned into a current-state input and a
next-state output. One step is then checked for all inputs and all current
states in which the invariant holds: the two copies share every input and
every register but those that the row names, the row's lemmas relate those,
and the outputs, the next state of every other register and the lemmas of
the next state must agree. The lemmas also hold where the named registers are
equal. Two copies that power up in one state therefore agree in every cycle
that follows, whatever the inputs and resets.

Single-port RAMs are cut: their read data is an input shared by both copies,
and their address, enable and write data are outputs that must agree.
"""
import argparse
import json
import os
import re
import shutil
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.abspath(os.path.join(HERE, "..", "..", ".."))


def sources(tree):
    """The RTL files of the design list in a copy, but the RAM, which is cut."""
    words = []
    with open(os.path.join(ROOT, "rtl", "rgl_link.f")) as f:
        for line in f:
            words += line.split("//")[0].split()
    return [os.path.join(tree, w) for w in words if not w.startswith("+") and not w.endswith("rgl_ram_1rw.v")]


def copy_tree(dest):
    if os.path.exists(dest):
        shutil.rmtree(dest)
    shutil.copytree(os.path.join(ROOT, "rtl"), os.path.join(dest, "rtl"))


def rename_modules(files):
    """Give every module of the mutant copy a name of its own."""
    names = set()
    for path in files:
        with open(path) as f:
            names.update(re.findall(r"^\s*module\s+(\w+)", f.read(), re.M))
    pattern = re.compile(r"\b(" + "|".join(sorted(names)) + r")\b")
    for path in files:
        with open(path) as f:
            text = f.read()
        with open(path, "w") as f:
            f.write(pattern.sub(r"\1_mutant", text))


def yosys(script, log):
    with open(log, "w") as out:
        done = subprocess.run(["yosys", "-q", "-s", script], stdout=out, stderr=subprocess.STDOUT)
    if done.returncode != 0:
        sys.exit(f"yosys failed, see {log}")


def ident(name):
    return re.sub(r"\W", "_", name)


def lemmas(path):
    """The row's lemmas, each ended by a semicolon; // starts a comment."""
    text = ""
    with open(path) as f:
        for line in f:
            text += line.split("//")[0] + " "
    found = [" ".join(part.split()) for part in text.split(";")]
    if found[-1]:
        sys.exit(f"{path}: the last lemma has no semicolon")
    return found[:-1]


def stage(lemma, names, when):
    """The lemma with gold.R and mutant.R taken now, next, or both as gold now (base)."""

    def value(match):
        side, name = match.group(1), match.group(2)
        if name not in names:
            sys.exit(f"lemma names {side}.{name}, which is no register")
        if when == "base":
            return f"now_gold_{ident(name)}"
        return f"{when}_{side}_{ident(name)}"

    return re.sub(r"\b(gold|mutant)\.([A-Za-z_][\w.\[\]]*?)(?=[^\w.\[\]]|$)", value, lemma)


def state_view(module, differ):
    """State inputs and next-state outputs by register, aliases of one register included.

    A register read under another name (an output port, say) is everted under
    that name, and its own R__q is then left unconnected. Each register is
    therefore found by the bits of the input that drives it.
    """
    ports = module["ports"]
    nets = {name: tuple(n["bits"]) for name, n in module["netnames"].items()}
    now = {}
    for name, bits in nets.items():
        if name.endswith("__q"):
            continue
        driving = [p for p, d in ports.items() if p.endswith("__q") and d["direction"] == "input"
                   and tuple(d["bits"]) == bits]
        if driving:
            now[name] = sorted(driving)[0]
    nexts = {name[:-3]: name for name, d in ports.items() if name.endswith("__d")}
    differ_ports = {now[r] for r in differ}
    differ_bits = {tuple(ports[nexts[r]]["bits"]) for r in differ}
    skip = {p for p, d in ports.items() if d["direction"] == "output" and tuple(d["bits"]) in differ_bits}
    return now, nexts, differ_ports, skip


def check_module(top, ports, now, nexts, differ_ports, skip, rows):
    """The one-step check over the two everted copies."""
    inputs = [(n, w) for n, d, w in ports if d == "input"]
    outputs = [(n, w) for n, d, w in ports if d == "output" and not n.endswith("__c")]
    width = dict(inputs + outputs)
    lines = ["module mutant_check ("]
    lines += [f"    input wire [{w - 1}:0] {ident(n)}," for n, w in inputs]
    lines += [f"    input wire [{w - 1}:0] mutant_{ident(n)}," for n, w in inputs if n in differ_ports]
    lines[-1] = lines[-1].rstrip(",")
    lines += [");", ""]
    for prefix, module in (("gold", top), ("mutant", top + "_mutant")):
        lines += [f"  wire [{w - 1}:0] {prefix}_{ident(n)};" for n, w in outputs]
        conns = []
        for n, w in inputs:
            own = prefix == "mutant" and n in differ_ports
            conns.append(f".\\{n} ({'mutant_' if own else ''}{ident(n)})")
        conns += [f".\\{n} ({prefix}_{ident(n)})" for n, w in outputs]
        lines += [f"  {module} {prefix} (", "      " + ",\n      ".join(conns), "  );", ""]
    for r, p in sorted(now.items()):
        lines.append(f"  wire [{width[p] - 1}:0] now_gold_{ident(r)} = {ident(p)};")
        lines.append(f"  wire [{width[p] - 1}:0] now_mutant_{ident(r)} = "
                     f"{'mutant_' if p in differ_ports else ''}{ident(p)};")
    for r, p in sorted(nexts.items()):
        for prefix in ("gold", "mutant"):
            lines.append(f"  wire [{width[p] - 1}:0] next_{prefix}_{ident(r)} = {prefix}_{ident(p)};")
    # some register that may differ does differ, for the check that the assumptions leave room
    differ_now = [f"(now_gold_{ident(r)} != now_mutant_{ident(r)})"
                  for r, p in sorted(now.items()) if p in differ_ports]
    lines.append(f"  (* keep *) wire differ_now = {' || '.join(differ_now) or '1'};")
    lines += ["", "  always @(*) begin"]
    lines += [f"    assume ({stage(l, now, 'now')});" for l in rows]
    lines += [f"    assert ({stage(l, now, 'base')});" for l in rows]
    lines += [f"    assert ({stage(l, nexts, 'next')});" for l in rows]
    lines += [f"    assert (gold_{ident(n)} == mutant_{ident(n)});" for n, w in outputs if n not in skip]
    lines += ["  end", "", "endmodule", ""]
    return "\n".join(lines)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("row", help="row id of dv/mutants/mutants.tsv")
    parser.add_argument("top", help="the unit's module")
    parser.add_argument("--lanes", type=int, default=16)
    parser.add_argument("--differ", nargs="*", default=[], help="registers that may differ")
    parser.add_argument("--lemmas", help="the lemma file, rowID.lemma beside this script by default")
    parser.add_argument("--work", required=True)
    args = parser.parse_args()

    work = os.path.abspath(args.work)
    os.makedirs(work, exist_ok=True)
    gold, mutant = os.path.join(work, "gold"), os.path.join(work, "mutant")
    copy_tree(gold)
    copy_tree(mutant)
    subprocess.run([sys.executable, os.path.join(ROOT, "dv", "mutants", "draw.py"), "--apply", args.row, mutant],
                   cwd=ROOT, check=True)
    changed = subprocess.run(["diff", "-r", gold, mutant], capture_output=True, text=True).stdout
    if not changed:
        sys.exit(f"row {args.row}: the copy did not change")
    print(changed, end="")
    gold_files, mutant_files = sources(gold), sources(mutant)
    rename_modules(mutant_files)
    tops = [args.top, args.top + "_mutant"]

    # EVERTED COPIES
    # Registers become ports R__q (now) and R__d (next); memories are mapped to
    # registers first, and the cut RAMs become ports of their own.
    stub = os.path.join(HERE, "rgl_ram_cut.v")
    everted = os.path.join(work, "everted.json")
    with open(os.path.join(work, "evert.ys"), "w") as f:
        f.write(f"read_slang --empty-blackboxes -I {gold}/rtl --top {tops[0]} --top {tops[1]} "
                f"-G LANES={args.lanes} {' '.join(gold_files + mutant_files + [stub])}\n"
                "proc\nopt_clean\nmemory_collect\nmemory_map\nopt_clean\ndffunmap\n"
                f"expose -evert -sep __ {tops[0]}/t:rgl_ram_1rw {tops[1]}/t:rgl_ram_1rw\n"
                f"expose -evert-dff -sep __ {tops[0]}/t:$dff {tops[1]}/t:$dff\n"
                "opt_clean\n"
                "select -assert-none " + " ".join(f"{t}/t:{c}" for t in tops
                                                  for c in ("$*dff*", "$*ff", "$*latch*", "$mem*")) + "\n"
                f"write_json {everted}\nwrite_rtlil {work}/everted.il\n")
    yosys(os.path.join(work, "evert.ys"), os.path.join(work, "evert.log"))
    with open(everted) as f:
        modules = json.load(f)["modules"]
    ports = [(n, p["direction"], len(p["bits"])) for n, p in modules[tops[0]]["ports"].items()]
    mutant_ports = [(n, p["direction"], len(p["bits"])) for n, p in modules[tops[1]]["ports"].items()]
    if sorted(ports) != sorted(mutant_ports):
        sys.exit(f"row {args.row}: the two copies differ in their ports after eversion")
    missing = [r for r in args.differ if r not in modules[tops[0]]["netnames"]]
    if missing:
        sys.exit(f"row {args.row}: no register {' '.join(missing)} in {args.top}")
    views = [state_view(modules[t], args.differ) for t in tops]
    if views[0] != views[1]:
        sys.exit(f"row {args.row}: the two copies differ in their registers after eversion")
    now, nexts, differ_ports, skip = views[0]
    if any(r not in now for r in args.differ):
        sys.exit(f"row {args.row}: a register that may differ has no state input")

    # CHECK
    rows = lemmas(args.lemmas or os.path.join(HERE, f"row{args.row}.lemma"))
    with open(os.path.join(work, "mutant_check.sv"), "w") as f:
        f.write(check_module(args.top, ports, now, nexts, differ_ports, skip, rows))
    with open(os.path.join(work, "check.ys"), "w") as f:
        f.write(f"read_rtlil {work}/everted.il\nread_verilog -sv -formal {work}/mutant_check.sv\n"
                "hierarchy -top mutant_check\nproc\nchformal -lower\nflatten\nopt -full\nopt_clean -purge\nstat\n"
                "sat -set-assumes -set differ_now 1 mutant_check\n"
                "sat -prove-asserts -set-assumes -verify -show-public mutant_check\n")
    print(f"row {args.row}: {args.top} at LANES={args.lanes}, {len(nexts)} registers, "
          f"{len(rows)} lemmas, may differ: {' '.join(args.differ) or 'none'}")
    log = os.path.join(work, "check.log")
    with open(log, "w") as out:
        done = subprocess.run(["yosys", "-s", os.path.join(work, "check.ys")], stdout=out, stderr=subprocess.STDOUT)
    text = open(log).read()
    room = "SAT solving finished - model found" in text
    proved = done.returncode == 0 and room and "SAT proof finished - no model found: SUCCESS!" in text
    if not room:
        print("the assumptions leave no state in which the named registers differ")
    print(f"one-step check: {'proved' if proved else 'not proved'}, log {log}")
    sys.exit(0 if proved else 1)


if __name__ == "__main__":
    main()
