"""Proves mutant rows equal to the original module at every output, from reset.

The mutated module and everything below it are renamed and placed beside the
original in one wrapper. Both start in reset, registers without reset start
equal, and both see the same inputs, kept to the interface rule that a row
may name. The miter goes to ABC's dprove, which proves it by induction with
signal correspondence.
"""
import argparse
import csv
import json
import pathlib
import re
import shutil
import subprocess
import sys

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent))
import run as mutants  # noqa: E402


def rename(text):
    """Gives every rgv_ module of the mutated copy its own name, leaving the included headers."""
    return re.sub(r"\brgv_(\w+)\b(?!\.vh)", r"mut_rgv_\1", text)


def ports(module, sources, work):
    script = (f"read_slang -I {sources} {' '.join(str(p) for p in sorted(sources.glob('*.v')))} "
              f"--top {module}; hierarchy -top {module}; write_json {work / 'ports.json'}")
    subprocess.run(["yosys", "-q", "-p", script], check=True, cwd=work)
    design = json.loads((work / "ports.json").read_text())
    return [(name, port["direction"], len(port["bits"]))
            for name, port in design["modules"][module]["ports"].items()]


def wrapper(module, port_list, assumption):
    inputs = [p for p in port_list if p[1] == "input" and p[0] != "clk_i"]
    outputs = [p for p in port_list if p[1] == "output"]
    has_reset = any(name == "rst_ni" for name, _, _ in inputs)
    lines = ["module equiv_top (", "    input logic clk_i,"]
    lines += [f"    input logic [{width - 1}:0] {name}," for name, _, width in inputs]
    lines[-1] = lines[-1].rstrip(",")
    lines.append(");")
    for side in ("gold", "gate"):
        for name, _, width in outputs:
            lines.append(f"  logic [{width - 1}:0] {side}_{name};")
    for side, name in (("gold", module), ("gate", f"mut_{module}")):
        lines.append(f"  {name} {side} (")
        connections = ["      .clk_i(clk_i)"] + [f"      .{p}({p})" for p, _, _ in inputs]
        connections += [f"      .{p}({side}_{p})" for p, _, _ in outputs]
        lines.append(",\n".join(connections))
        lines.append("  );")
    lines += [
        "  logic started_q;",
        "  initial started_q = 1'b0;",
        "  always_ff @(posedge clk_i) started_q <= 1'b1;",
        "  always_comb begin",
    ]
    if has_reset:
        lines.append("    assume (started_q || !rst_ni);")
    if assumption != "-":
        lines.append(f"    assume ({assumption});")
    lines.append("    if (started_q && rst_ni) begin" if has_reset else "    begin")
    lines += [f"      assert (gold_{name} == gate_{name});" for name, _, _ in outputs]
    lines += ["    end", "  end", "endmodule", ""]
    return "\n".join(lines)


def prove(proof, row, rtl, build, timeout):
    work = pathlib.Path(build).resolve() / proof["id"]
    shutil.rmtree(work, ignore_errors=True)
    gold = work / "gold"
    gate = work / "gate"
    shutil.copytree(rtl, gold)
    shutil.copytree(rtl, gate)
    try:
        mutants.apply(row, gate)
    except RuntimeError as err:
        return "ERROR", str(err)
    # the row's own folder of rtl/ holds its block, rtl/lks/ for the lockstep controller
    folder = pathlib.Path(row["file"]).parent.relative_to("rtl")
    for path in (gate / folder).glob("*.v"):
        path.write_text(rename(path.read_text()))
    port_list = ports(proof["module"], gold / folder, work)
    (work / "equiv_top.sv").write_text(wrapper(proof["module"], port_list, proof["assume"]))
    script = "; ".join([
        f"read_slang -I {gold / folder} "
        + " ".join(str(s.relative_to(work)) for s in sorted((gold / folder).glob("*.v"))) + " "
        + " ".join(str(s.relative_to(work)) for s in sorted((gate / folder).glob("*.v")))
        + " equiv_top.sv --top equiv_top",
        "prep -flatten -top equiv_top",
        # registers without reset, and bits of a part-select out of range, start equal
        "techmap t:$shiftx",
        "setundef -zero -init",
        "async2sync",
        "dffunmap",
        "formalff -clk2ff -ff2anyinit",
        "setundef -undriven -anyseq",
        "memory_map",
        "techmap",
        "opt -fast",
        "aigmap",
        "write_aiger -zinit equiv.aig",
    ])
    output = ""
    try:
        build_run = subprocess.run(["yosys", "-ql", "equiv_build.log", "-p", script], cwd=work,
                                   capture_output=True, text=True, timeout=timeout, check=False)
        output = build_run.stdout + build_run.stderr
        if build_run.returncode != 0:
            verdict = "ERROR"
        else:
            # The reachability stage keeps its own wall-clock limit (60 s by default), which a
            # loaded machine can reach on the larger units; the step limit above still bounds it.
            result = subprocess.run(["yosys-abc", "-c", "read_aiger equiv.aig; fold; strash; dprove -T 900"],
                                    cwd=work, capture_output=True, text=True, timeout=timeout,
                                    check=False)
            output += result.stdout + result.stderr
            # without latches ABC checks the miter combinationally, and an unsatisfiable
            # miter output is equivalence
            if "Networks are equivalent" in output or re.search(r"Running CEC\.\s+UNSATISFIABLE", output):
                verdict = "PASS"
            elif re.search(r"not equivalent", output, re.I):
                verdict = "FAIL"
            else:
                verdict = "UNDECIDED"
    except subprocess.TimeoutExpired:
        verdict = "TIMEOUT"
    (work / "equiv.log").write_text(output)
    return verdict, f"{proof['module']}, {work / 'equiv.log'}"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default=str(HERE.parent / "mutants.tsv"))
    parser.add_argument("--proofs", default=str(HERE / "proofs.tsv"))
    parser.add_argument("--build", required=True)
    parser.add_argument("--rtl", default="rtl")
    parser.add_argument("--timeout", type=int, default=600, help="seconds per step")
    parser.add_argument("ids", nargs="*")
    args = parser.parse_args()

    with open(args.table) as handle:
        rows = {r["id"]: r for r in csv.DictReader(
            (line for line in handle if not line.startswith("#")), delimiter="\t")}
    with open(args.proofs) as handle:
        proofs = list(csv.DictReader((line for line in handle if not line.startswith("#")),
                                     delimiter="\t"))
    chosen = [p for p in proofs if not args.ids or p["id"] in args.ids]
    missing = set(args.ids) - {p["id"] for p in chosen}
    if not chosen or missing:
        print(f"no equivalence proof for {' '.join(sorted(missing)) or 'any row'}")
        return 1

    bad = 0
    for proof in chosen:
        verdict, message = prove(proof, rows[proof["id"]], args.rtl, args.build, args.timeout)
        print(f"{verdict:9} {proof['id']} {message}")
        bad += verdict != "PASS"
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
