"""Sequential equivalence of a mutant with its original unit, by a miter proved with sby.

Usage: python3 dv/mutants/sec.py GOLD GATE ROW.sec WORKDIR

GOLD and GATE are repository roots (the original and the mutated copy). ROW.sec holds:

  top     <module>                   the unit that is compared
  files   <path> ...                 its sources, relative to the roots (may repeat)
  read    <argument> ...             more read_slang arguments (-G NAME=VALUE)
  free    <register> ...             registers left out of the compared state (never a
                                     port of the unit)
  assert  <expression>               an extra assertion over the compared copies, written
                                     with gold.<reg> and gate.<reg> (may repeat)
  assume  <expression>               a rule of the unit's inputs (in.<port>) from the
                                     interface document, held in every clock (may repeat).
                                     It may read gold.<reg> but never the gate copy.
  invariant <expression>             an assertion on registers that have no reset, assumed
                                     in the start state and asserted in every later clock
                                     (may repeat)
  depth   <n>                        induction depth (default 2)
  engine  <sby engine line>          default smtbmc bitwuzla

Both copies are flattened, their memories mapped to registers and every register driven out
as a port. The state after one reset clock is simulated into the registers' initial values,
so every run starts from that state, and a register bit that the reset leaves unknown starts
from the same arbitrary value in both copies. The reset stays an input of the miter, shared by
both copies, so a reset in mid-run and the outputs while it is low are compared too. The
miter asserts in every clock, the first one included, that each output and each register
other than the free ones agree, and the extra assertions. A register bit that nothing
reads is removed by Yosys, and its bit of the exposed port is tied to zero, because an
undriven bit would take a different arbitrary value in each copy. Other undriven nets, ports
of the unit among them, are left undriven and can differ between the copies. sby proves the
assertions by k-induction (smtbmc with bitwuzla). A passing proof counts only when a cover run
then finds a run of depth + 1 clocks that meets every assumption.
"""

import json
import re
import subprocess
import sys
from pathlib import Path


def read_row(path):
    row = {"files": [], "read": [], "free": [], "assert": [], "assume": [], "invariant": [],
           "depth": "2", "engine": "smtbmc bitwuzla"}
    for raw in Path(path).read_text().splitlines():
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        key, _, rest = line.partition(" ")
        rest = rest.strip()
        if key in ("files", "read", "free"):
            row[key] += rest.split()
        elif key in ("assert", "assume", "invariant"):
            if key == "assume" and re.search(r"\bgate\.", rest):
                sys.exit(f"{path}: an assumption may not name the gate copy: {rest}")
            row[key].append(rest)
        elif key in ("top", "depth", "engine"):
            row[key] = rest
        else:
            sys.exit(f"{path}: unknown key {key}")
    if "top" not in row or not row["files"]:
        sys.exit(f"{path}: top and files are required")
    return row


def build(root, row, name, work):
    files = " ".join(f"{root}/{f}" for f in row["files"])
    script = f"""
read_slang {files} --top {row['top']} -D SYNTHESIS {' '.join(row['read'])}
prep -flatten -top {row['top']}
memory_map
opt_clean
write_json {work}/{name}_unit.json
sim -clock i_clk -resetn i_rst_n -rstlen 1 -n 1 -w
select -set unit_ports o:*
expose -dff
setundef -undriven -zero o:* @unit_ports %d
rename {row['top']} {name}
write_rtlil {work}/{name}.il
write_json {work}/{name}.json
"""
    (work / f"{name}.ys").write_text(script)
    log = work / f"{name}_yosys.log"
    with open(log, "w") as out:
        rc = subprocess.call(["yosys", "-q", "-l", str(log), "-s", str(work / f"{name}.ys")],
                             stdout=out, stderr=subprocess.STDOUT)
    if rc != 0:
        sys.exit(f"yosys failed on {name}, see {log}")
    unit = json.loads((work / f"{name}_unit.json").read_text())["modules"][row["top"]]
    module = json.loads((work / f"{name}.json").read_text())["modules"][name]
    return module["ports"], set(unit["ports"]), unset_bits(module)


def unset_bits(module):
    flops = set()
    for cell in module["cells"].values():
        if "dff" in cell["type"] or cell["type"] == "$ff":
            flops.update(b for b in cell["connections"].get("Q", []) if isinstance(b, int))
    init = {}
    for net in module["netnames"].values():
        value = net.get("attributes", {}).get("init")
        if isinstance(value, str) and re.fullmatch(r"[01xz]+", value):
            for index, bit in enumerate(net["bits"]):
                if index < len(value):
                    init[bit] = value[-1 - index]
    return {name: {index for index, bit in enumerate(port["bits"])
                   if bit in flops and init.get(bit, "x") not in "01"}
            for name, port in module["ports"].items() if port["direction"] == "output"}


def ident(name):
    return name if re.fullmatch(r"[A-Za-z_][A-Za-z0-9_]*", name) else f"\\{name} "


def flat(name):
    return re.sub(r"[^A-Za-z0-9_]", "_", name)


def main():
    gold_root, gate_root, row_path, work = sys.argv[1:5]
    work = Path(work).resolve()
    work.mkdir(parents=True, exist_ok=True)
    row = read_row(row_path)
    gold_ports, unit_ports, gold_unset = build(gold_root, row, "gold", work)
    gate_ports, _, gate_unset = build(gate_root, row, "gate", work)

    inputs = {n: len(p["bits"]) for n, p in gold_ports.items() if p["direction"] == "input"}
    outputs = {n: len(p["bits"]) for n, p in gold_ports.items() if p["direction"] == "output"}
    gate_outputs = {n for n, p in gate_ports.items() if p["direction"] == "output"}
    for name in row["free"]:
        if name not in outputs or name in unit_ports:
            sys.exit(f"free register {name} is not a register of {row['top']}")
    missing = sorted(set(outputs) - gate_outputs)
    if missing:
        sys.exit(f"outputs of gold missing in gate: {missing[:5]}")
    resized = sorted(n for n, p in gold_ports.items()
                     if n in gate_ports and len(gate_ports[n]["bits"]) != len(p["bits"]))
    if resized:
        sys.exit(f"ports of different width in gold and gate: {resized[:5]}")

    # MITER
    lines = ["module sec_top (", "    input logic i_clk"]
    for n, w in inputs.items():
        if n != "i_clk":
            lines.append(f"  , input logic [{w - 1}:0] in_{flat(n)}")
    lines.append(");")
    for side in ("gold", "gate"):
        for n, w in outputs.items():
            lines.append(f"  logic [{w - 1}:0] {side}_{flat(n)};")
        conns = [".i_clk(i_clk)"]
        conns += [f".{ident(n)}(in_{flat(n)})" for n in inputs if n != "i_clk"]
        conns += [f".{ident(n)}({side}_{flat(n)})" for n in outputs]
        lines.append(f"  {side} u_{side} (\n    " + ",\n    ".join(conns) + "\n  );")
    compared = [n for n in outputs if n not in row["free"]]
    lines.append("  logic same;")
    lines.append("  assign same = " + " && ".join(
        f"(gold_{flat(n)} == gate_{flat(n)})" for n in compared) + ";")
    lines.append("  always @* begin")
    lines.append("    assert (same);")

    # Only register bits that no reset sets may start equal by assumption. Assuming the whole
    # start state equal would hide a wrong reset value or a difference in the first clock.
    for n in compared:
        bits = gold_unset[n] & gate_unset.get(n, set())
        if bits:
            mask = "".join("1" if i in bits else "0" for i in reversed(range(outputs[n])))
            lines.append(f"    if ($initstate) assume (((gold_{flat(n)} ^ gate_{flat(n)})"
                         f" & {outputs[n]}'b{mask}) == '0);")
    for kind in ("assume", "assert", "invariant"):
        for expr in row[kind]:
            expr = re.sub(r"\b(gold|gate|in)\.([A-Za-z_][\w.]*)",
                          lambda m: f"{m.group(1)}_{flat(m.group(2))}", expr)
            if kind == "invariant":
                lines.append(f"    if ($initstate) assume ({expr});")
                lines.append(f"    else assert ({expr});")
            else:
                lines.append(f"    {kind} ({expr});")
    lines.append("  end")

    # RUN LENGTH
    lines.append("`ifdef SEC_COVER")
    lines.append("  logic [7:0] clocks_r = 8'd0;")
    lines.append("  always @(posedge i_clk) if (clocks_r != 8'd255) clocks_r <= clocks_r + 8'd1;")
    lines.append(f"  always @* cover (clocks_r == 8'd{int(row['depth'])});")
    lines.append("`endif")
    lines.append("endmodule")
    (work / "sec_top.sv").write_text("\n".join(lines) + "\n")

    def run(name, out, mode, depth, engine, define):
        (work / f"{name}.sby").write_text(f"""[options]
mode {mode}
depth {depth}

[engines]
{engine}

[script]
read_rtlil gold.il
read_rtlil gate.il
read_verilog -formal -sv {define} sec_top.sv
prep -top sec_top

[files]
{work}/gold.il
{work}/gate.il
{work}/sec_top.sv
""")
        rc = subprocess.call(["sby", "-f", "-d", str(work / out), str(work / f"{name}.sby")],
                             stdout=open(work / f"{out}.log", "w"), stderr=subprocess.STDOUT)
        result = work / out / "status"
        status = result.read_text().strip() if result.exists() else ""
        print(f"{name} {row_path}: {status or 'no status'} (sby rc={rc})")
        return rc == 0 and status.startswith("PASS")

    # A proof is only taken when the assumptions leave a run as long as the induction depth,
    # because contradicting assumptions pass any engine that has no check of its own.
    passed = run("sec", "sby", "prove", row["depth"], row["engine"], "")
    if passed:
        passed = run("cover", "cover", "cover", int(row["depth"]) + 1, "smtbmc bitwuzla",
                     "-DSEC_COVER")
    sys.exit(0 if passed else 1)


main()
