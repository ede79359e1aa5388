import argparse
import os
import re
import shutil
import socket
import subprocess
import sys
import tempfile
import time
from pathlib import Path

from .build_cases import DEFAULT_BUILD, BuildError, build_case, case_sources
from .hart import MCYCLE, MCYCLEH, MINSTRET, MINSTRETH, MASK32, Hart
from .isa import CLINT_MTIME, IdealMemory, load_program, step

QEMU = "qemu-system-riscv32"
# machine mode only, RV32IM with Zicsr, Zifencei and the counters; every extension that the
# simulator enables by default and the core lacks is turned off
QEMU_CPU = ("rv32,c=false,f=false,d=false,a=false,v=false,h=false,s=false,u=false,zawrs=false,"
            "zaamo=false,zalrsc=false,zca=false,zcf=false,zcd=false,zfa=false,zfh=false,zfhmin=false,"
            "zve32f=false,zve32x=false,zve64f=false,zve64d=false,sscofpmf=false,svadu=false,smstateen=false")
QEMU_TIMEOUT = 120
MAX_STEPS = 200000
MAX_LOG_BYTES = 128 << 20

# programs that the simulator cannot judge
TESTBENCH_DEVICE = "uses the testbench's I/O device, which the simulator's machine lacks"
NOT_COMPARED = {
    "misaligned": "the simulator performs misaligned loads and stores, which the core contract makes trap",
    "io_traffic": TESTBENCH_DEVICE,
    "irq_loop": TESTBENCH_DEVICE,
}

COMPARED_CSRS = {"mstatus": 0x300, "mie": 0x304, "mtvec": 0x305, "mscratch": 0x340, "mepc": 0x341,
                 "mcause": 0x342, "mtval": 0x343}
LOGGED_ONLY = ("mhartid", "mstatush", "mip")
# reads whose value depends on timing: the destination takes the simulator's value
TIMED_CSRS = (MCYCLE, MCYCLEH, MINSTRET, MINSTRETH, 0xC00, 0xC02, 0xC80, 0xC82)
TIMED_LOADS = (CLINT_MTIME, CLINT_MTIME + 4)

GPR_PAIR = re.compile(r"x(\d+)/\w+\s+([0-9a-f]{8})")


class CompareError(Exception):
    pass


def qemu_command(elf, log, gdb_socket):
    return [QEMU, "-machine", "virt", "-cpu", QEMU_CPU, "-bios", "none", "-kernel", str(elf),
            "-nographic", "-monitor", "none", "-serial", "none", "-accel", "tcg,one-insn-per-tb=on",
            "-d", "cpu,nochain,int", "-D", str(log), "-S",
            "-chardev", f"socket,id=gdb0,path={gdb_socket},server=on,wait=off", "-gdb", "chardev:gdb0"]


def parse_log(path):
    """Yields the state logged before each instruction as a dict of integers."""
    record = None
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            tokens = line.split()
            if not tokens or tokens[0].startswith("riscv_cpu_do_interrupt:"):
                continue
            if tokens[0] == "pc":
                if record is not None:
                    yield record
                record = {}
            if record is None:
                raise CompareError(f"{path}:{number}: state line before the first pc: {line!r}")
            if "/" in tokens[0]:
                pairs = GPR_PAIR.findall(line)
                if len(pairs) * 2 != len(tokens):
                    raise CompareError(f"{path}:{number}: unparsed line {line!r}")
                for index, value in pairs:
                    record[f"x{int(index)}"] = int(value, 16)
            elif len(tokens) == 2 and (tokens[0] in COMPARED_CSRS or tokens[0] in LOGGED_ONLY
                                       or tokens[0] == "pc"):
                record[tokens[0]] = int(tokens[1], 16)
            else:
                raise CompareError(f"{path}:{number}: unparsed line {line!r}")
    if record is not None:
        yield record


class GdbClient:
    """Just enough of the remote protocol to stop at a breakpoint and read memory."""

    def __init__(self, path, timeout):
        deadline = time.monotonic() + timeout
        while True:
            try:
                self.socket = socket.socket(socket.AF_UNIX, socket.SOCK_STREAM)
                self.socket.connect(str(path))
                break
            except OSError:
                self.socket.close()
                if time.monotonic() > deadline:
                    raise CompareError("could not connect to the simulator's debug socket")
                time.sleep(0.05)
        self.socket.settimeout(1)
        self.buffer = b""
        self.watch = None  # called every second while a reply is awaited

    def _read_byte(self):
        while not self.buffer:
            try:
                chunk = self.socket.recv(65536)
            except socket.timeout:
                if self.watch is not None:
                    self.watch()
                    continue
                raise
            if not chunk:
                raise CompareError("the simulator closed the debug connection")
            self.buffer += chunk
        byte, self.buffer = self.buffer[:1], self.buffer[1:]
        return byte

    def command(self, text):
        packet = text.encode()
        self.socket.sendall(b"$" + packet + b"#" + f"{sum(packet) % 256:02x}".encode())
        while True:
            byte = self._read_byte()
            if byte == b"$":
                break
            if byte not in b"+-":
                raise CompareError(f"unexpected byte {byte!r} from the debug stub")
        body = b""
        while (byte := self._read_byte()) != b"#":
            body += byte
        self._read_byte()
        self._read_byte()
        self.socket.sendall(b"+")
        return body.decode()

    def read_memory(self, address, length):
        data = bytearray()
        while length:
            count = min(length, 1024)
            reply = self.command(f"m{address:x},{count:x}")
            if reply.startswith("E") or len(reply) != 2 * count:
                raise CompareError(f"memory read at 0x{address:08x} failed: {reply!r}")
            data += bytes.fromhex(reply)
            address += count
            length -= count
        return bytes(data)

    def kill(self):
        packet = b"k"
        self.socket.sendall(b"$" + packet + b"#" + f"{sum(packet) % 256:02x}".encode())

    def close(self):
        self.socket.close()


def run_qemu(elf, build_dir, symbols, image_range):
    """Runs the program to its finish store. Returns the log path, the memory image and the GPRs
    and pc at the finish store."""
    log = Path(build_dir) / f"{Path(elf).stem}.qemu.log"
    log.unlink(missing_ok=True)
    if shutil.which(QEMU) is None:
        raise CompareError(f"{QEMU} is not installed")
    with tempfile.TemporaryDirectory() as folder:
        gdb_socket = Path(folder) / "gdb"
        process = subprocess.Popen(qemu_command(elf, log, gdb_socket), stdout=subprocess.DEVNULL,
                                   stderr=subprocess.PIPE)
        try:
            client = GdbClient(gdb_socket, QEMU_TIMEOUT)
            try:
                if client.command(f"Z0,{symbols['finish']:x},4") != "OK":
                    raise CompareError("the simulator refused the breakpoint")
                deadline = time.monotonic() + QEMU_TIMEOUT

                # one-instruction logging grows fast, so a run that never finishes is cut short
                def watch():
                    if time.monotonic() > deadline:
                        raise CompareError(f"no finish within {QEMU_TIMEOUT} s")
                    if log.exists() and log.stat().st_size > MAX_LOG_BYTES:
                        raise CompareError(f"no finish within {MAX_LOG_BYTES >> 20} MiB of log")

                client.watch = watch
                reply = client.command("c")
                client.watch = None
                if not reply.startswith(("T05", "S05")):
                    raise CompareError(f"the program did not reach its finish store ({reply!r})")
                image = client.read_memory(image_range[0], image_range[1] - image_range[0])
                registers = client.command("g")
                # a clean exit writes out the rest of the log
                client.kill()
                process.wait(timeout=QEMU_TIMEOUT)
            finally:
                client.close()
        except (CompareError, OSError, subprocess.TimeoutExpired) as error:
            process.kill()
            _, output = process.communicate(timeout=30)
            raise CompareError(f"{error} {output.decode(errors='replace').strip()}".strip()) from None
        process.communicate(timeout=30)
    words = [int.from_bytes(bytes.fromhex(registers[8 * index:8 * index + 8]), "little") for index in range(33)]
    final = {f"x{index}": words[index] for index in range(32)}
    final["pc"] = words[32]
    return log, image, final


def _differences(expected, hart):
    lines = []
    actual = {"pc": hart.pc}
    actual.update({f"x{index}": hart.x[index] for index in range(32)})
    actual.update({name: hart.csr[address] for name, address in COMPARED_CSRS.items()})
    for key, value in actual.items():
        if key not in expected:
            lines.append(f"  {key}: missing from the simulator's log")
        elif expected[key] != value:
            lines.append(f"  {key}: simulator {expected[key]:08x}, model {value:08x}")
    return lines


def _timed(record):
    """Whether the record's destination holds a value that depends on timing."""
    insn = record.insn
    if record.trap or not record.rd_we:
        return False
    if insn & 0x7F == 0x73 and (insn >> 12) & 3 and insn >> 20 in TIMED_CSRS:
        return True
    return False


class CaseResult:
    def __init__(self, name):
        self.name = name
        self.passed = False
        self.message = ""
        self.instructions = 0
        self.traps = 0
        self.adopted = 0
        self.compared_bytes = 0


def compare_case(elf, build_dir, max_steps=MAX_STEPS):
    elf = Path(elf)
    result = CaseResult(elf.stem)
    memory, image = load_program(elf)
    symbols = image.symbols
    try:
        for name in ("finish", "__timing_start", "__timing_end"):
            if name not in symbols:
                raise CompareError(f"symbol {name} missing")
        image_range = (min(address for address, _ in image.segments), symbols["__timing_start"])
        log, qemu_image, final = run_qemu(elf, build_dir, symbols, image_range)

        ideal = IdealMemory(memory)
        hart = None
        last = "entry"
        previous = None
        for record in parse_log(log):
            # the simulator logs the state again when an interrupt request ends a block early
            if record == previous:
                continue
            previous = record
            if hart is None:
                if record["pc"] != image.entry:
                    continue
                # boot code before the entry leaves values that crt0 clears
                hart = Hart(image.entry)
                hart.x = [record[f"x{index}"] for index in range(32)]
                for name, address in COMPARED_CSRS.items():
                    hart.csr[address] = record[name]
            else:
                if hart.pc == symbols["finish"]:
                    break
                if result.instructions >= max_steps:
                    raise CompareError(f"no finish within {max_steps} instructions")
                pc = hart.pc
                ideal.time = result.instructions
                loads_timer = _loads_timer(hart, ideal)
                retired = step(hart, ideal)
                result.instructions += 1
                result.traps += retired.trap
                last = (f"trap {retired.cause:08x} at pc {pc:08x}" if retired.trap
                        else f"0x{retired.insn:08x} at pc {pc:08x}")
                if _timed(retired) or (loads_timer and retired.rd_we):
                    hart.x[retired.rd_idx] = record[f"x{retired.rd_idx}"]
                    result.adopted += 1
                # The simulator takes a pending interrupt at a boundary of its own choosing, so
                # the model takes it where the next logged state shows it taken.
                hart.set_lines(False, False, ideal.msip)
                cause = hart.pending_interrupt()
                if cause is not None and record["mcause"] == cause and record["mepc"] == hart.pc \
                        and record["pc"] != hart.pc:
                    hart.take_trap(hart.pc, 0, cause, 0)
                    result.traps += 1
                    last += f" and interrupt {cause:08x}"
            mismatch = _differences(record, hart)
            if mismatch:
                raise CompareError(f"state after {last} (step {result.instructions}) differs:\n"
                                   + "\n".join(mismatch))
        if hart is None:
            raise CompareError("the simulator's log never reaches the entry")

        # the simulator stops at the finish store without logging the state before it
        if hart.pc != symbols["finish"]:
            retired = step(hart, ideal)
            result.instructions += 1
            last = f"0x{retired.insn:08x} at pc {retired.pc:08x}"
        mismatch = [line for line in _differences(final, hart) if "missing" not in line]
        if mismatch:
            raise CompareError(f"state at the finish store after {last} differs:\n" + "\n".join(mismatch))
        if final["x5"] & 0xFFFF != 0x5555:
            raise CompareError(f"the program reports failure 0x{final['x5']:08x}")

        # final memory image, without the results that depend on timing
        model_image = memory.read(image_range[0], image_range[1] - image_range[0])
        if model_image != qemu_image:
            offset = next(index for index in range(len(model_image)) if model_image[index] != qemu_image[index])
            raise CompareError(f"memory differs first at 0x{image_range[0] + offset:08x}: simulator "
                               f"{qemu_image[offset]:02x}, model {model_image[offset]:02x}")
        result.compared_bytes = len(model_image)
    except CompareError as error:
        result.message = str(error)
        return result
    except Exception as error:  # noqa: BLE001
        # a crash fails this program, not the whole run
        result.message = f"{type(error).__name__}: {error}"
        return result
    result.passed = True
    return result


def _loads_timer(hart, ideal):
    word = ideal.read_word(hart.pc)
    if word & 0x7F != 0x03:
        return False
    address = (hart.x[(word >> 15) & 31] + ((word >> 20) ^ 0x800) - 0x800) & MASK32
    return address & ~3 in TIMED_LOADS


def main():
    parser = argparse.ArgumentParser(description="Compare the core model with the reference simulator.")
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

    passed = failed = skipped = 0
    for source in sources:
        try:
            elf = build_case(source, build_dir)
        except BuildError as error:
            print(f"FAIL {source.stem}: build failed\n{error}")
            failed += 1
            continue
        if source.stem in NOT_COMPARED:
            print(f"NOT COMPARED {source.stem}: {NOT_COMPARED[source.stem]}")
            skipped += 1
            continue
        result = compare_case(elf, build_dir)
        if result.passed:
            passed += 1
            print(f"PASS {result.name}: {result.instructions} steps ({result.traps} traps, "
                  f"{result.adopted} timed reads taken from the simulator), {result.compared_bytes} bytes of memory")
            if not args.keep_logs:
                (build_dir / f"{source.stem}.qemu.log").unlink(missing_ok=True)
        else:
            failed += 1
            print(f"FAIL {result.name}: {result.message}")
    print(f"{passed} passed, {failed} failed, {skipped} skipped")
    return 1 if failed or not passed else 0


if __name__ == "__main__":
    os.environ.setdefault("QEMU_AUDIO_DRV", "none")
    sys.exit(main())
