#!/usr/bin/env python3
"""Mutant equivalence proof."""

import argparse
import os
import re
import subprocess
import sys

from run import locate

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
PROOFS = os.path.join(ROOT, "dv", "mutants", "proofs.tsv")
WAIVERS = os.path.join(ROOT, "dv", "mutants", "waivers.tsv")

# Raise the elaborator's loop limit, since the arbiters' nested loops over sources exceed it
UNROLL = 100000

REG = r"^\s*reg\s+(?:signed\s+)?(?:\[[^\]]*\]\s*)?\\%s\.(\S+)\s*;"


def read_tsv(path):
    rows = []
    columns = None
    with open(path) as handle:
        for line in handle:
            line = line.rstrip("\n")
            if not line.strip() or line.startswith("#"):
                continue
            fields = line.split("\t")
            if columns is None:
                columns = fields
            else:
                rows.append(dict(zip(columns, fields)))
    return rows


def escaped(expression):
    """Turn gold.x and gate.x into the escaped names of the flattened miter."""
    return re.sub(r"\b(gold|gate)\.(\w+)", r"\\\1.\2 ", expression)


def prove(ident, row, proof, work, args):
    """Build the miter of one set-up and prove it; return a verdict line, or None on a pass."""
    os.makedirs(work, exist_ok=True)

    # Write the design and its mutated copy, each under its own module name
    with open(os.path.join(ROOT, row["file"])) as handle:
        lines = handle.read().split("\n")
    index, note = locate(ROOT, row)
    if index is None:
        return note
    module = proof["module"]
    header = re.compile(r"^(\s*module\s+)%s\b" % re.escape(module), re.M)
    if len(header.findall("\n".join(lines))) != 1:
        return "module %s is not declared once in %s" % (module, row["file"])
    with open(os.path.join(work, "gold.v"), "w") as handle:
        handle.write(header.sub(r"\1gold", "\n".join(lines)))
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    with open(os.path.join(work, "gate.v"), "w") as handle:
        handle.write(header.sub(r"\1gate", "\n".join(lines)))

    # Find the units the module instantiates, the same in both copies
    units = []
    for name in sorted(set(re.findall(r"^\s*(tbl_\w+)\s*#\s*\(", "\n".join(lines), re.M))):
        for folder, _, names in os.walk(os.path.join(ROOT, "rtl")):
            if name + ".v" in names:
                units.append(os.path.join(folder, name + ".v"))

    # Elaborate both copies as two tops with the same parameters, and build their miter. Keep
    # the registers that may differ, even where a parameter set leaves them unread, so that the
    # invariant can name them. Split each net at its drivers, so that every register of an
    # array gets a name of its own.
    params = " ".join("-G %s" % p for p in proof["params"].split())
    differ = [name for name in proof["differ"].split(",") if name]
    script = "\n".join([
        "read_slang --std 1364-2005 --unroll-limit %d -I%s %s --top gold --top gate "
        "gold.v gate.v %s" % (UNROLL, os.path.join(ROOT, "rtl", "include"), params,
                              " ".join(units))] +
        ["setattr -set keep 1 gold/w:%s gate/w:%s" % (name, name) for name in differ] + [
        "proc",
        "opt -fast",
        "miter -equiv -flatten -make_outputs gold gate miter",
        "hierarchy -top miter",
        "opt_clean",
        "splitnets -driver",
        "write_verilog -noattr miter.v",
    ]) + "\n"
    with open(os.path.join(work, "miter.ys"), "w") as handle:
        handle.write(script)
    print("%s: building the miter of %s (%s)" % (ident, module, proof["params"]), flush=True)
    try:
        code = subprocess.run([args.yosys, "-q", "-l", "miter.log", "miter.ys"], cwd=work,
                              stdout=subprocess.DEVNULL, stderr=subprocess.DEVNULL,
                              timeout=args.wall).returncode
    except subprocess.TimeoutExpired:
        return "the miter was not built within %d s" % args.wall
    if code != 0:
        return "the miter was not built, see %s" % os.path.join(work, "miter.log")

    # Start both in reset, compare outputs and assert every register equal but the faulted ones
    with open(os.path.join(work, "miter.v")) as handle:
        text = handle.read()
    gold = sorted(re.findall(REG % "gold", text, re.M))
    if gold != sorted(re.findall(REG % "gate", text, re.M)) or not gold:
        return "the two copies do not hold the same registers"
    missing = [name for name in differ if name not in gold]
    if missing:
        return "no register %s in the miter" % ", ".join(missing)
    checks = ["  reg mt_init = 1'b1;",
              "  always @(posedge in_clk) mt_init <= 1'b0;",
              "  always @* begin",
              "    if (mt_init) assume (!in_rst_n);",
              "    assert (!trigger);",
              "    if (!mt_init) begin"]
    checks += ["      assert (\\gold.%s  == \\gate.%s );" % (name, name)
               for name in gold if name not in differ]
    if proof["invariant"].strip():
        checks.append("      assert (%s);" % escaped(proof["invariant"]))
    checks += ["    end", "  end"]
    cut = text.rindex("endmodule")
    with open(os.path.join(work, "miter_proof.v"), "w") as handle:
        handle.write(text[:cut] + "\n".join(checks) + "\n" + text[cut:])
    with open(os.path.join(work, "proof.sby"), "w") as handle:
        handle.write("[options]\nmode prove\ndepth 1\n\n[engines]\nsmtbmc bitwuzla\n\n"
                     "[script]\nread_verilog -formal miter_proof.v\nprep -top miter\n\n"
                     "[files]\nmiter_proof.v\n")

    # Prove by induction over one step
    print("%s: proving, %d registers matched, %s may differ" %
          (ident, len(gold) - len(differ), ", ".join(differ)), flush=True)
    try:
        with open(os.path.join(work, "sby.log"), "w") as log:
            code = subprocess.run([args.sby, "-f", "proof.sby"], cwd=work, stdout=log,
                                  stderr=subprocess.STDOUT, timeout=args.wall).returncode
    except subprocess.TimeoutExpired:
        return "not proved within %d s, see %s" % (args.wall, os.path.join(work, "sby.log"))
    if code != 0:
        return "not proved (exit %d), see %s" % (code, os.path.join(work, "sby.log"))
    return None


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("ids", nargs="*")
    parser.add_argument("--waived", action="store_true", help="prove every waived survivor")
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "mutants", "proofs"))
    parser.add_argument("--proofs", default=PROOFS)
    parser.add_argument("--wall", type=int, default=1200)
    parser.add_argument("--yosys", default=os.environ.get("YOSYS", "yosys"))
    parser.add_argument("--sby", default=os.environ.get("SBY", "sby"))
    args = parser.parse_args()
    mutants = {row["id"]: row for row in read_tsv(TABLE)}
    proofs = {}
    for row in read_tsv(args.proofs):
        proofs.setdefault(row["id"], []).append(row)
    failed = 0
    if args.waived:
        with open(WAIVERS) as handle:
            args.ids += [line.split("\t", 1)[0] for line in handle
                         if line.strip() and not line.startswith("#")]
    if not args.ids:
        if args.waived:
            print("prove: no waived mutant")
            return 0
        parser.error("give mutant ids or --waived")

    # Prove each mutant under every parameter set it is listed with
    for ident in args.ids:
        if ident not in mutants or ident not in proofs:
            print("%s: no mutant or no proof set-up" % ident)
            failed += 1
            continue
        verdicts = []
        for number, proof in enumerate(proofs[ident]):
            work = os.path.abspath(os.path.join(args.build, ident, str(number)))
            verdict = prove(ident, mutants[ident], proof, work, args)
            if verdict:
                print("%s: %s (%s)" % (ident, verdict, proof["params"]), flush=True)
            else:
                print("%s: proved by induction (%s)" % (ident, proof["params"]), flush=True)
            verdicts.append(verdict)
        if any(verdicts):
            failed += 1
        else:
            print("%s: equivalent under all %d parameter sets" % (ident, len(verdicts)))

    print("%d passed, %d failed" % (len(args.ids) - failed, failed))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
