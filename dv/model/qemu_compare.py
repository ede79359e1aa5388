import argparse
import re
import subprocess
import sys
from collections import Counter
from pathlib import Path

from .build_cases import DEFAULT_BUILD, BuildError, build_case, case_sources
from .elf import load_elf
from .memory import SparseMemory
from .rv32_iss import Rv32Iss, VectorTrap
from .rvv_model import RvvModel, classify

QEMU = "qemu-riscv32"
QEMU_CPU = "rv32,v=false,zve32x=true,vlen=512,elen=32,rvv_ta_all_1s=false,rvv_ma_all_1s=false"
QEMU_TIMEOUT = 300
MAX_STEPS = 100000

SCALAR_LINE = re.compile(r"x(\d+)/\w+\s+([0-9a-f]+)")
NAMED_FIELDS = ("pc", "vstart", "vxsat", "vxrm", "vcsr", "vl", "vtype", "vlenb")
COMPARED_CSRS = ("vstart", "vxsat", "vxrm", "vcsr", "vl", "vtype", "vlenb")


class CompareError(Exception):
    pass


def qemu_command(elf, log):
    return [QEMU, "-cpu", QEMU_CPU, "-one-insn-per-tb", "-d", "cpu,vpu,nochain", "-D", str(log),
            str(elf)]


def parse_log(path):
    """Yields the state QEMU logs before each instruction as a dict of integers."""
    record = None
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            tokens = line.split()
            if not tokens:
                continue
            if tokens[0] == "pc":
                if record is not None:
                    yield record
                record = {}
            if record is None:
                raise CompareError(f"{path}:{number}: state line before the first pc: {line!r}")
            if tokens[0].startswith("x") and "/" in tokens[0]:
                pairs = SCALAR_LINE.findall(line)
                if len(pairs) * 2 != len(tokens):
                    raise CompareError(f"{path}:{number}: unparsed line {line!r}")
                for index, value in pairs:
                    record[f"x{int(index)}"] = int(value, 16)
            elif len(tokens) == 2 and (tokens[0] in NAMED_FIELDS or re.fullmatch(r"v\d+", tokens[0])):
                record[tokens[0]] = int(tokens[1], 16)
            else:
                raise CompareError(f"{path}:{number}: unparsed line {line!r}")
    if record is not None:
        yield record


def model_state(iss, model):
    state = {"pc": iss.pc}
    for index in range(32):
        state[f"x{index}"] = iss.x[index]
        state[f"v{index}"] = int.from_bytes(model.vregs[index], "little")
    for name in COMPARED_CSRS:
        state[name] = model.read_csr({"vstart": 0x008, "vxsat": 0x009, "vxrm": 0x00A, "vcsr": 0x00F,
                                      "vl": 0xC20, "vtype": 0xC21, "vlenb": 0xC22}[name])
    return state


def differences(expected, actual):
    lines = []
    for key, value in actual.items():
        if key not in expected:
            lines.append(f"  {key}: missing from the QEMU log")
        elif expected[key] != value:
            width = 128 if key.startswith("v") and key[1:].isdigit() else 8
            lines.append(f"  {key}: qemu {expected[key]:0{width}x}\n  {' ' * len(key)}  model {value:0{width}x}")
    return lines


def _first_difference(expected, actual):
    if len(expected) != len(actual):
        return f"qemu wrote {len(expected)} bytes, model {len(actual)}"
    offset = next(index for index in range(len(expected)) if expected[index] != actual[index])
    return f"first at offset 0x{offset:x} of the data image: qemu {expected[offset]:02x}, model {actual[offset]:02x}"


class CaseResult:
    def __init__(self, name):
        self.name = name
        self.passed = False
        self.message = ""
        self.instructions = 0
        self.groups = Counter()


def compare_case(elf, build_dir, max_steps=MAX_STEPS):
    elf = Path(elf)
    result = CaseResult(elf.stem)
    log = Path(build_dir) / f"{elf.stem}.qemu.log"
    try:
        completed = subprocess.run(qemu_command(elf, log), check=False, capture_output=True,
                                   timeout=QEMU_TIMEOUT)
    except (OSError, subprocess.TimeoutExpired) as error:
        result.message = f"QEMU did not run: {error}"
        return result

    memory = SparseMemory()
    image = load_elf(elf, memory)
    model = RvvModel(memory)
    records = parse_log(log)
    iss = None
    last = "reset"
    try:
        for record in records:
            if iss is None:
                iss = Rv32Iss(memory, image.entry, sp=record.get("x2"))
            elif iss.halted:
                raise CompareError(f"QEMU ran on after the model exited, at pc 0x{record['pc']:08x}")
            mismatch = differences(record, model_state(iss, model))
            if mismatch:
                raise CompareError(f"state after {last} (instruction {iss.retired}) differs:\n"
                                   + "\n".join(mismatch))
            if iss.retired >= max_steps:
                raise CompareError(f"no exit within {max_steps} instructions")
            pc = iss.pc
            request = iss.step()
            if request is not None:
                result.groups[classify(request.insn)] += 1
                response = model.execute(request.insn, request.rs1_value, request.rs2_value)
                iss.complete(request, response)
                last = f"vector 0x{request.insn:08x} at pc 0x{pc:08x}"
            else:
                last = f"scalar 0x{int.from_bytes(memory.read(pc, 4), 'little'):08x} at pc 0x{pc:08x}"
        if iss is None:
            raise CompareError("QEMU logged no state")
        if not iss.halted:
            raise CompareError(f"QEMU log ends before the model exits, after {last}")
        if completed.returncode != (iss.exit_code & 0xFF):
            raise CompareError(f"exit code: qemu {completed.returncode}, model {iss.exit_code}"
                               f"\n{completed.stderr.decode(errors='replace').strip()}")
        if completed.stdout != bytes(iss.output):
            raise CompareError(f"memory image differs: {_first_difference(completed.stdout, iss.output)}")
    except (CompareError, VectorTrap) as error:
        result.message = str(error)
        return result
    except Exception as error:  # noqa: BLE001
        # a crash of the scalar core or the model fails this program, not the whole run
        result.message = f"{type(error).__name__}: {error}"
        return result
    result.instructions = iss.retired
    result.passed = True
    return result


def main():
    parser = argparse.ArgumentParser(description="Compare the vector model with QEMU on every test program.")
    parser.add_argument("--build", default=str(DEFAULT_BUILD))
    parser.add_argument("--keep-logs", action="store_true")
    parser.add_argument("cases", nargs="*", help="program names (default: all)")
    args = parser.parse_args()
    build_dir = Path(args.build)

    sources = [source for source in case_sources() if not args.cases or source.stem in args.cases]
    unknown = set(args.cases) - {source.stem for source in sources}
    if unknown or not sources:
        print(f"no such program: {', '.join(sorted(unknown)) or '(none found)'}")
        return 1

    passed = failed = 0
    for source in sources:
        try:
            elf = build_case(source, build_dir)
        except BuildError as error:
            print(f"FAIL {source.stem}: build failed\n{error}")
            failed += 1
            continue
        result = compare_case(elf, build_dir)
        if result.passed:
            passed += 1
            groups = ", ".join(f"{group} {count}" for group, count in sorted(result.groups.items()))
            print(f"PASS {result.name}: {result.instructions} instructions ({groups})")
            if not args.keep_logs:
                (build_dir / f"{source.stem}.qemu.log").unlink(missing_ok=True)
        else:
            failed += 1
            print(f"FAIL {result.name}: {result.message}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed or not passed else 0


if __name__ == "__main__":
    sys.exit(main())
