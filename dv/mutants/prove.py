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
    proofs = {row["id"]: row for row in read_tsv(args.proofs)}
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

    for ident in args.ids:
        if ident not in mutants or ident not in proofs:
            print("%s: no mutant or no proof set-up" % ident)
            failed += 1
            continue
        row = mutants[ident]
        proof = proofs[ident]
        work = os.path.abspath(os.path.join(args.build, ident))
        os.makedirs(work, exist_ok=True)

        # Write the design and its mutated copy
        with open(os.path.join(ROOT, row["file"])) as handle:
            lines = handle.read().split("\n")
        index, note = locate(ROOT, row)
        if index is None:
            print("%s: %s" % (ident, note))
            failed += 1
            continue
        with open(os.path.join(work, "gold.v"), "w") as handle:
            handle.write("\n".join(lines))
        indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
        lines[index] = indent + row["new"]
        with open(os.path.join(work, "gate.v"), "w") as handle:
            handle.write("\n".join(lines))

        # Read the units the module instantiates, the same in both copies
        units = []
        for name in sorted(set(re.findall(r"^\s*(tbl_\w+)\s*#\s*\(", "\n".join(lines), re.M))):
            for folder, _, names in os.walk(os.path.join(ROOT, "rtl")):
                if name + ".v" in names:
                    units.append("read_verilog -sv -I%s %s" % (
                        os.path.join(ROOT, "rtl", "include"), os.path.join(folder, name + ".v")))

        # Build the miter of the two
        module = proof["module"]
        params = " ".join("-set %s %s" % tuple(p.split("=", 1)) for p in proof["params"].split())
        script = "\n".join(units + [
            "read_verilog -sv -I%s gold.v" % os.path.join(ROOT, "rtl", "include"),
            "rename %s gold" % module,
            "read_verilog -sv -I%s gate.v" % os.path.join(ROOT, "rtl", "include"),
            "rename %s gate" % module,
            "chparam %s gold gate" % params if params else "",
            "hierarchy -check",
            "proc",
            "opt -fast",
            "miter -equiv -flatten -make_outputs gold gate miter",
            "hierarchy -top miter",
            "opt_clean",
            "write_verilog -noattr miter.v",
        ]) + "\n"
        with open(os.path.join(work, "miter.ys"), "w") as handle:
            handle.write(script)
        print("%s: building the miter of %s" % (ident, module), flush=True)
        subprocess.run([args.yosys, "-q", "-l", "miter.log", "miter.ys"], cwd=work, check=True,
                       stdout=subprocess.DEVNULL, stderr=subprocess.DEVNULL)

        # Start both in reset, compare outputs and assert every register equal but the faulted ones
        with open(os.path.join(work, "miter.v")) as handle:
            text = handle.read()
        gold = sorted(re.findall(REG % "gold", text, re.M))
        if gold != sorted(re.findall(REG % "gate", text, re.M)) or not gold:
            print("%s: the two copies do not hold the same registers" % ident)
            failed += 1
            continue
        differ = proof["differ"].split(",")
        checks = ["  reg mt_init = 1'b1;",
                  "  always @(posedge in_clk) mt_init <= 1'b0;",
                  "  always @* begin",
                  "    if (mt_init) assume (!in_rst_n);",
                  "    assert (!trigger);",
                  "    if (!mt_init) begin"]
        checks += ["      assert (\\gold.%s  == \\gate.%s );" % (name, name)
                   for name in gold if name not in differ]
        checks += ["      assert (%s);" % escaped(proof["invariant"]), "    end", "  end"]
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
            code = subprocess.run([args.sby, "-f", "proof.sby"], cwd=work,
                                  stdout=open(os.path.join(work, "sby.log"), "w"),
                                  stderr=subprocess.STDOUT, timeout=args.wall).returncode
        except subprocess.TimeoutExpired:
            code = None
        if code == 0:
            print("%s: equivalent, proved by induction (%s)" % (ident, proof["params"]))
        else:
            failed += 1
            print("%s: not proved (%s), see %s" % (
                ident, "time-out" if code is None else "exit %d" % code,
                os.path.join(work, "sby.log")))

    print("%d passed, %d failed" % (len(args.ids) - failed, failed))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
