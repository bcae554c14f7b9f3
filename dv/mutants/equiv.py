#!/usr/bin/env python3
import argparse
import os
import re
import shutil
import subprocess
import sys
import time

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
COLUMNS = ["id", "unit", "file", "line", "class", "old", "new", "test"]
TIMEOUT_S = 900

# Rows proved equivalent, with the packages their module imports. The module is the file's stem.
PROOFS = {
    "m51": ["rtl/common/eh_pkg.sv", "rtl/engine/eh_pe_pkg.sv"],
}

# Every net but the ports is left unmatched, so each output's partition holds its whole cone and starts
# from the reset that the wrapper applies in the first cycle. PDR finds the invariants that k-induction
# lacks, such as a register that differs only while the tracker is idle.
CONFIG = """[gold]
read_slang {packages} gold/{name}.sv wrapper.sv --top {top}
prep -top {top}

[gate]
read_slang {packages} gate/{name}.sv wrapper.sv --top {top}
prep -top {top}

[match *]
gold-nomatch /^(?!({ports})$).*$/

[strategy pdr]
use sby
engine abc pdr
xprop off
depth 1
"""


def row_of(identifier):
    with open(os.path.join(HERE, "mutants.tsv")) as handle:
        for line in handle:
            fields = dict(zip(COLUMNS, line.rstrip("\n").split("\t")))
            if fields["id"] == identifier:
                return fields
    sys.exit(f"{identifier} is not a row of dv/mutants/mutants.tsv")


def mutate(text, row):
    """The row applied as dv/mutants/run.py applies it: by its old text, at its line or where it is unique."""
    lines = text.split("\n")
    found = [index + 1 for index, line in enumerate(lines) if line.strip() == row["old"]]
    number = int(row["line"]) if int(row["line"]) in found else found[0] if len(found) == 1 else None
    if number is None:
        return None
    line = lines[number - 1]
    lines[number - 1] = line[:len(line) - len(line.lstrip())] + row["new"]
    return "\n".join(lines)


def zero(kind):
    return "'0" if kind.startswith("logic") else f"{kind.split()[0]}'(0)"


def wrapper(text, name):
    """The module's own header around an instance of it that is held in reset in the first cycle.

    Registers start from any value, and a synchronous reset acts at the first edge, so the outputs are
    compared from the second cycle on and read as zero in the first."""
    header = re.search(r"^module\s+" + name + r"\b(.*?)^\);", text, re.S | re.M).group(1)
    ports, outputs = [], []
    for direction, kind, port in re.findall(r"^\s*(input|output|inout)\b([^,\n]*?)(\w+)\s*(?:,|$)", header, re.M):
        ports.append(port)
        if direction == "output":
            outputs.append((kind.strip(), port))
    wires = "".join(f"  {kind} {port}_dut;\n" for kind, port in outputs)
    links = "".join(f"      .{port}({port}_dut),\n" for _, port in outputs)
    masks = "".join(f"  assign {port} = first_q ? {zero(kind)} : {port}_dut;\n" for kind, port in outputs)
    body = f"""
  logic first_q = 1'b1;

  always_ff @(posedge clk) first_q <= 1'b0;

{wires}
  {name} u_dut (
      .rst_n(rst_n && !first_q),
{links}      .*
  );

{masks}
endmodule
"""
    return f"module {name}_from_reset{header});\n{body}", ports


def prove(identifier, build):
    row = row_of(identifier)
    name = os.path.splitext(os.path.basename(row["file"]))[0]
    work = os.path.join(build, identifier)
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(os.path.join(work, "gold"))
    os.makedirs(os.path.join(work, "gate"))

    with open(os.path.join(ROOT, row["file"])) as handle:
        gold = handle.read()
    gate = mutate(gold, row)
    if gate is None:
        return "STALE", f"{row['file']} no longer holds the old text", 0.0
    for side, text in (("gold", gold), ("gate", gate)):
        with open(os.path.join(work, side, f"{name}.sv"), "w") as handle:
            handle.write(text)
    packages = []
    for package in PROOFS[identifier]:
        shutil.copy(os.path.join(ROOT, package), work)
        packages.append(os.path.basename(package))
    text, ports = wrapper(gold, name)
    with open(os.path.join(work, "wrapper.sv"), "w") as handle:
        handle.write(text)
    with open(os.path.join(work, f"{identifier}.eqy"), "w") as handle:
        handle.write(CONFIG.format(packages=" ".join(packages), name=name, top=f"{name}_from_reset",
                                   ports="|".join(ports)))

    start = time.monotonic()
    try:
        result = subprocess.run(["eqy", "-f", "-j", "1", f"{identifier}.eqy"], cwd=work, capture_output=True, text=True,
                                timeout=TIMEOUT_S)
    except subprocess.TimeoutExpired:
        return "TIMEOUT", f"no verdict within {TIMEOUT_S} s", time.monotonic() - start
    log = result.stdout + result.stderr
    with open(os.path.join(work, "eqy.log"), "w") as handle:
        handle.write(log)
    proved = re.search(r"Successfully proved designs equivalent", log)
    partitions = re.findall(r"Proved equivalence of partition '([^']+)'", log)
    if result.returncode == 0 and proved and partitions:
        return "PASS", f"{len(partitions)} partition(s) proved", time.monotonic() - start
    failed = re.findall(r"Could not prove equivalence of partition[^\n]*", log)
    return "FAIL", (failed[0] if failed else f"eqy ended with {result.returncode}, see {work}/eqy.log"), \
        time.monotonic() - start


def main():
    parser = argparse.ArgumentParser(description="Prove waived mutants equivalent to the original with eqy.")
    parser.add_argument("ids", nargs="*", default=sorted(PROOFS), help="mutant ids")
    parser.add_argument("--build", default=os.path.join(ROOT, os.environ.get("BUILD", "build"), "mutants",
                                                        "equiv"))
    args = parser.parse_args()
    unknown = [identifier for identifier in args.ids if identifier not in PROOFS]
    if unknown:
        sys.exit(f"no equivalence proof is set up for {' '.join(unknown)}")
    failed = 0
    for identifier in args.ids:
        status, detail, seconds = prove(identifier, os.path.abspath(args.build))
        print(f"{identifier:4} {status:8} {seconds:6.1f} s  {detail}", flush=True)
        failed += status != "PASS"
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
