import os
import random
from collections import deque
from dataclasses import dataclass, field
from pathlib import Path

from cocotb.triggers import Event

from model.elf import load_elf
from model.memory import SparseMemory
from model.rv32_iss import Rv32Iss
from model.rvv_model import CAUSE_ILLEGAL, Response, RvvModel
from tb.axi_mem import AxiMemory
from tb.env import Env
from tb.streams import CSR_NAMES, VECTOR_CSRS, csr_read
from tb.vrf_access import REGS, VLENB, VrfAccess, diff_regs

# Instruction groups that the design executes. Programs that need any other group are skipped.
EXECUTED_GROUPS = frozenset({"alu", "mul", "rdp", "lsu", "cfg"})

CSR_RESET_VALUES = {0x008: 0, 0x009: 0, 0x00A: 0, 0x00F: 0, 0xC20: 0, 0xC21: 0x80000000, 0xC22: 64}


def seed_from_environment(default=1):
    return int(os.environ.get("SEED", default))


class MismatchError(AssertionError):
    pass


@dataclass
class Pending:
    number: int
    insn: int
    rs1: int
    rs2: int
    text: str
    tag: int
    expected: object
    done: Event = field(default_factory=Event)
    seen: object = None
    item: object = None


class Harness:
    """Drives rgv_top and the reference model side by side and checks every response in order."""

    def __init__(self, dut, seed=1, resp_ready_rate=0.7, model=None, executed=EXECUTED_GROUPS, **env_args):
        self.dut = dut
        self.seed = seed
        self.rng = random.Random(seed ^ 0x5A5A)
        self.env = Env(dut, seed=seed, resp_ready_rate=resp_ready_rate, **env_args)
        self.env.on_response = self._on_response
        self.env.check_axi_idle = "lsu" not in executed
        self.vrf = VrfAccess(dut)
        self.model = model if model is not None else RvvModel()
        self.executed = frozenset(executed)
        self.axi = None
        if "lsu" in self.executed:
            if self.model.mem is None:
                self.model.mem = SparseMemory()
            self.axi = AxiMemory(dut, self.env, self.model, seed=seed,
                                 head=lambda: self.expected[0] if self.expected else None)
        self.expected = deque()
        self.next_tag = 0
        self.issued = 0
        self.trap_count = 0
        self.log = dut._log

    # START

    async def start(self, randomize=True):
        self.env.start()
        if self.axi is not None:
            self.axi.attach()
        await self.env.reset()
        self.model.reset()
        if randomize:
            self.randomize_vrf()

    async def reset(self, wait_ready=True):
        """Resets block and model together; every queued or accepted instruction is dropped."""
        # rst_ni falls only after the next edge, and the block still runs at that edge, so the
        # instructions in flight are dropped once the reset has been applied
        await self.env.reset(wait_ready=False)
        for pending in self.expected:
            pending.done.set()
        self.expected.clear()
        if self.axi is not None:
            self.axi.after_reset()
        if wait_ready:
            await self.env.wait_ready()
        self.model.reset()

    def first_high(self, port):
        """A list that takes the first cycle, from now on, in which the port is high. The watch
        leaves the edge hooks once it has seen that cycle."""
        cycles = []

        def watch(cycle):
            if int(getattr(self.dut, port).value):
                cycles.append(cycle)
                self.env.edge_hooks.remove(watch)
        self.env.edge_hooks.append(watch)
        return cycles

    def randomize_vrf(self):
        """Fills the register file and the model with the same random contents; the block must be idle."""
        contents = [bytearray(self.rng.getrandbits(8) for _ in range(VLENB)) for _ in range(REGS)]
        for reg in range(REGS):
            self.model.vregs[reg][:] = contents[reg]
        self.vrf.poke_all(contents)

    # ISSUE AND CHECK

    def issue(self, insn, rs1=0, rs2=0, text=""):
        """Executes the instruction on the model and queues it on the issue port."""
        plan = self.axi.plan(insn, rs1, rs2, text) if self.axi is not None else None
        expected = self.model.execute(insn, rs1, rs2)
        pending = self._queue(insn, rs1, rs2, text, expected)
        if plan is not None and not (expected.trap and expected.cause == CAUSE_ILLEGAL):
            self.axi.announce(plan, pending)
        return pending

    def issue_op(self, op):
        return self.issue(op.insn, op.rs1, op.rs2, op.text)

    def issue_unmodelled(self, insn, rs1, rs2, text, expected):
        """Queues an instruction whose response is given here rather than by the model."""
        return self._queue(insn, rs1, rs2, text, expected)

    def _queue(self, insn, rs1, rs2, text, expected):
        pending = Pending(self.issued, insn & 0xFFFFFFFF, rs1 & 0xFFFFFFFF, rs2 & 0xFFFFFFFF,
                          text or f"insn {insn & 0xFFFFFFFF:#010x}", self.next_tag, expected)
        self.issued += 1
        self.next_tag = (self.next_tag + 1) & 7
        pending.item = self.env.submit(insn, rs1, rs2, pending.tag)
        self.expected.append(pending)
        return pending

    async def run_op(self, op):
        """Issues one stream operation; a predicted trap is waited for, since it discards younger ones."""
        pending = self.issue_op(op)
        if pending.expected.trap:
            await pending.done.wait()
        return pending

    async def run_ops(self, ops):
        # RGV_STEP_CHECK=1 drains and compares the register file after every instruction, to find
        # the first one that differs; it removes all overlap, so a hazard fault may hide under it
        step_check = os.environ.get("RGV_STEP_CHECK") == "1"
        for op in ops:
            await self.run_op(op)
            if step_check:
                await self.drain()
                self.check_vrf(f"after {op.text}")

    def _on_response(self, response):
        if not self.expected:
            raise MismatchError(f"cycle {response.cycle}: response {response} with no instruction "
                                f"outstanding in the testbench")
        pending = self.expected.popleft()
        pending.seen = response
        want = pending.expected
        problems = []
        if response.tag != pending.tag:
            problems.append(f"tag {response.tag}, expected {pending.tag}")
        if response.trap != bool(want.trap):
            problems.append(f"trap {int(response.trap)}, expected {int(bool(want.trap))}")
        if (response.data & 0xFFFFFFFF) != (want.data & 0xFFFFFFFF):
            problems.append(f"data {response.data:#010x}, expected {want.data & 0xFFFFFFFF:#010x}")
        want_cause = want.cause if want.trap else 0
        want_vstart = want.vstart if want.trap else 0
        if response.cause != want_cause:
            problems.append(f"cause {response.cause}, expected {want_cause}")
        if response.vstart != want_vstart:
            problems.append(f"vstart {response.vstart}, expected {want_vstart}")
        if problems:
            raise MismatchError(f"seed {self.seed} cycle {response.cycle}: instruction #{pending.number} "
                                f"{pending.text} ({pending.insn:#010x}), accepted in cycle "
                                f"{pending.item.accept_cycle}: " + "; ".join(problems))
        if response.trap:
            self.trap_count += 1
            # younger ones are discarded by the block and were never run on the model
            for younger in self.expected:
                younger.done.set()
            self.expected.clear()
        pending.done.set()

    async def drain(self):
        await self.env.wait_idle()
        if self.expected:
            raise MismatchError(f"block idle with {len(self.expected)} responses missing, first "
                                f"{self.expected[0].text}")

    # END-OF-TEST CHECKS

    def check_vrf(self, where="end of test"):
        seen = self.vrf.peek_all()
        differences = diff_regs(self.model.vregs, seen)
        if differences:
            raise MismatchError(f"seed {self.seed} cycle {self.env.cycle}: register file differs from "
                                f"the model at {where}:\n  " + "\n  ".join(differences))

    async def check_csrs(self):
        """Reads every vector CSR on the issue port; the responses are checked against the model."""
        state = {0x008: self.model.vstart, 0x009: self.model.vxsat, 0x00A: self.model.vxrm,
                 0x00F: (self.model.vxrm << 1) | self.model.vxsat, 0xC20: self.model.vl,
                 0xC21: self.model.vtype, 0xC22: VLENB}
        reads = [(csr, self.issue(csr_read(csr).insn, text=csr_read(csr).text)) for csr in VECTOR_CSRS]
        await self.drain()
        for csr, pending in reads:
            if pending.seen.data != state[csr] & 0xFFFFFFFF:
                raise MismatchError(f"{CSR_NAMES[csr]} reads {pending.seen.data:#x}, model state "
                                    f"holds {state[csr]:#x}")

    async def finish(self):
        await self.drain()
        self.check_vrf()
        if self.axi is not None:
            self.axi.check()
        await self.check_csrs()
        self.check_vrf("after the CSR reads")
        self.log.info(f"seed {self.seed}: {self.issued} instructions, {self.env.cycle} cycles, "
                      f"{self.env.response_count} responses")


# PROGRAMS

REPOSITORY = Path(__file__).resolve().parents[2]


def cases_folder():
    return Path(os.environ.get("CASES_BUILD", REPOSITORY / "build" / "cases"))


def program_groups(path):
    """Groups of the vector instructions in a program's loaded words, read on 4-byte alignment."""
    memory = SparseMemory()
    image = load_elf(path, memory)
    groups = set()
    for address, size in image.segments:
        data = memory.read(address, size)
        for offset in range(0, size - 3, 4):
            word = int.from_bytes(data[offset:offset + 4], "little")
            if word & 0x7F in (0x57, 0x07, 0x27) and RvvModel.classify(word) != "illegal":
                groups.add(RvvModel.classify(word))
    return groups


def unsupported_groups(path, executed=EXECUTED_GROUPS):
    return sorted(program_groups(path) - set(executed))


async def run_program(dut, path, seed=1, resp_ready_rate=0.7, max_steps=2_000_000,
                      executed=EXECUTED_GROUPS):
    """Runs one program: the scalar-core model steps it and every vector instruction goes to the block.

    The scalar core goes on with the model's response when it does not need rd; otherwise it waits
    for the block's response, which has been checked against the model by then.
    """
    memory = SparseMemory()
    image = load_elf(path, memory)
    harness = Harness(dut, seed=seed, resp_ready_rate=resp_ready_rate,
                      model=RvvModel(mem=memory), executed=executed)
    await harness.start(randomize=False)
    core = Rv32Iss(memory if harness.axi is None else harness.axi.scalar_port(), image.entry)

    steps = 0
    while not core.halted:
        steps += 1
        if steps > max_steps:
            raise MismatchError(f"{Path(path).name}: no exit after {max_steps} scalar steps")
        request = core.step()
        if harness.axi is not None and harness.axi.scalar_writes:
            # the block finishes older vector accesses before the RAM sees the scalar store
            await harness.drain()
            harness.axi.flush_scalar_writes()
        if request is None:
            continue
        group = harness.model.classify(request.insn)
        if group not in harness.executed and group != "illegal":
            raise MismatchError(f"{Path(path).name}: instruction {request.insn:#010x} of group {group} "
                                f"is not executed by the design and was missed by the program scan")
        pending = harness.issue(request.insn, request.rs1_value, request.rs2_value)
        if pending.expected.trap or harness.model.writes_rd(request.insn):
            await pending.done.wait()
            seen = pending.seen
            core.complete(request, Response(trap=seen.trap, data=seen.data, cause=seen.cause,
                                            vstart=seen.vstart))
        else:
            core.complete(request, pending.expected)

    await harness.finish()
    return harness, core
