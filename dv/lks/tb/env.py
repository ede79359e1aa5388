import os
import random
from collections import deque
from dataclasses import fields, replace

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge, Timer

from ..model import CoreInputs, CoreModel
from ..model import lks_model as ref
from ..model.isa import load_program
from . import access
from .apb import ApbDriver
from .axi_ram import ID_DATA, ID_FETCH, AxiMonitor, AxiRam, DirectRam
from .reference import run_reference

CLOCK_PERIOD_NS = 2.5
DELAY = ref.DELAY
BOOT_ADDR = 0x80000000
FINISHER = 0x00100000
FINISH_PASS = 0x5555
CLINT_MSIP = 0x02000000

INPUT_PORTS = {   # CoreInputs field -> port name after the core prefix
    "ireq_ready": "ireq_ready_o", "irsp_valid": "irsp_valid_o", "irsp_data": "irsp_data_o",
    "irsp_err": "irsp_err_o", "dreq_ready": "dreq_ready_o", "drsp_valid": "drsp_valid_o",
    "drsp_data": "drsp_data_o", "drsp_err": "drsp_err_o", "irq_external": "irq_external_o",
    "irq_timer": "irq_timer_o", "irq_software": "irq_software_o", "rs_restart": "rs_restart_o",
    "rs_wr_valid": "rs_wr_valid_o", "rs_wr_csr": "rs_wr_csr_o", "rs_wr_addr": "rs_wr_addr_o",
    "rs_wr_data": "rs_wr_data_o", "rs_resume": "rs_resume_o", "rs_pc": "rs_pc_o",
}
OUTPUT_FIELDS = tuple(field.name for field in fields(ref.CoreOutputs))


class LksFailure(AssertionError):
    pass


class WatchdogError(AssertionError):
    pass


def seed_from_environment(default=1):
    text = os.environ.get("SEED", "")
    return int(text) if text.strip() else default


def to_reference(outputs):
    return ref.CoreOutputs(**{name: int(getattr(outputs, name)) for name in OUTPUT_FIELDS})


class Side:
    """One core of the pair: the model instance and what it drives."""

    def __init__(self, env, prefix):
        self.env = env
        self.prefix = prefix
        self.core = None
        self.start = None              # env cycle of the core's cycle 0
        self.driven = None             # CoreOutputs driven in the current cycle
        self.next = None
        self.inputs = None
        self.handles = {}

    def port(self, name):
        handle = self.handles.get(name)
        if handle is None:
            handle = self.handles[name] = getattr(self.env.dut, f"{self.prefix}_{name}")
        return handle

    def sample_inputs(self, cycle):
        values = {}
        for field, port in INPUT_PORTS.items():
            value = self.port(port).value
            if not value.is_resolvable:
                self.env.fail(f"cycle {cycle}: {self.prefix}_{port} is not resolvable: {value}")
            values[field] = int(value)
        self.inputs = CoreInputs(**{name: (bool(value) if name not in ("irsp_data", "drsp_data", "rs_wr_addr",
                                                                      "rs_wr_data", "rs_pc") else value)
                                    for name, value in values.items()})
        return values

    def io_window(self):
        """(enabled, base, mask) on this core's I/O window ports."""
        values = [self.port(name).value for name in ("io_en_o", "io_base_o", "io_mask_o")]
        if not all(value.is_resolvable for value in values):
            self.env.fail(f"{self.prefix} core I/O window ports not resolvable: {values}")
        enabled, base, mask = (int(value) for value in values)
        return bool(enabled), base, mask

    def drive(self, outputs):
        self.driven = outputs
        for name in OUTPUT_FIELDS:
            self.port(f"{name}_i").value = int(getattr(outputs, name))

    def core_cycle(self, env_cycle):
        return env_cycle - self.start


class LksEnv:
    """Clock, reset, both core models, the AXI RAM, the APB driver and the reference model of
    rgv_lks_top, with the checks made in every cycle."""

    def __init__(self, dut, seed=1, program=None, boot_addr=BOOT_ADDR, timing=None, latency=(0, 0),
                 write_latency=None, pause_rate=0.0, max_cycles=200_000, stall_cycles=3_000, core_factory=None,
                 direct_ram=False):
        self.dut = dut
        self.seed = seed
        self.rng = random.Random(f"env-{seed}")
        self.program = program
        self.boot_addr = boot_addr
        self.timing = timing
        self.max_cycles = max_cycles
        self.stall_cycles = stall_cycles
        self.core_factory = core_factory
        self.model = ref.LockstepModel(boot_addr)
        self.model.observer = self._retired
        ram = DirectRam if direct_ram else AxiRam
        self.ram = ram(dut, seed, latency, write_latency, pause_rate)
        self.monitor = AxiMonitor(dut, self.ram.window, self.fail)
        self.monitor.on_io_read = self._io_read
        self.monitor.on_bus_error = self._bus_error
        self.apb = ApbDriver(dut, self.fail)
        self.apb.on_complete = self._apb_complete
        self.main = Side(self, "main")
        self.shadow = Side(self, "shadow")

        self.cycle = 0
        self.in_reset = True
        self.reset_edges = 0
        self.errors = []
        self.history = deque(maxlen=DELAY + 1)   # main core's inputs of the last cycles
        self.irq_lines = deque([(0, 0, 0)] * 2, maxlen=2)
        self.irq_pins = [0, 0, 0]
        self.io_read_now = False
        self.last_progress = 0
        self.restore_seen = []
        self.restart_started = None
        self.restarts = []              # (cycle restart rose, cycle of resume)
        self.resumes = []
        self.expect_restart_at = None
        self.allowed_fatal = set()      # fatal causes the test provokes inside the controller
        self.fatal_seen = None
        self.finished = None            # cycle the finisher store reached AXI
        self.finish_golden = None       # golden state at the finisher store's retirement event
        self.image = None
        self.previous = []              # (reference model, AXI stores) of each run cut by a reset
        self.check_golden_at = None     # cycle in which the design's golden words are compared
        self.golden_every_cycle = False
        self.booting = True
        self.reset_apb = []             # APB accesses that start in the first cycle after reset release
        self.corruptions = []
        self.latent_upsets = False      # a core register was upset, so only the golden state is judged
        self.edge_hooks = []            # called with the cycle after the checks of its edge
        self.drive_hooks = []           # called with the cycle before the next cycle is driven
        self._loop = None

    def fail(self, message):
        raise LksFailure(f"seed {self.seed}: {message}")

    # START AND RESET

    async def start(self, reset_cycles=5):
        dut = self.dut
        dut.rst_ni.value = 0
        dut.boot_addr_i.value = self.boot_addr
        for name in ("irq_external_i", "irq_timer_i", "irq_software_i"):
            getattr(dut, name).value = 0
        for side in (self.main, self.shadow):
            side.drive(ref.CoreOutputs())
        Clock(dut.clk_i, CLOCK_PERIOD_NS, unit="ns").start()
        self.ram.attach()
        self.ram.io.irq_line = lambda level: self.set_irq(0, level)
        self.ram.msip_line = lambda level: self.set_irq(2, level)
        self._loop = cocotb.start_soon(self._clocked())
        await self.reset(reset_cycles)

    async def reset(self, cycles=5):
        """Asserts rst_ni away from the clock edge and releases it just after an edge."""
        await RisingEdge(self.dut.clk_i)
        await Timer(CLOCK_PERIOD_NS * 0.3, unit="ns")
        self.dut.rst_ni.value = 0
        self.in_reset = True
        access.release_all()
        for _ in range(cycles):
            await RisingEdge(self.dut.clk_i)
        await Timer(1, unit="ps")
        self.dut.rst_ni.value = 1
        self.release_cycle = self.cycle + 1
        if self.reset_apb:
            self.apb.queue.extend(self.reset_apb)
            self.reset_apb = []
            self.apb.drive(self.cycle)

    def _enter_reset(self):
        if self.model.flags or self.model.retired or self.monitor.stores:
            self.previous.append((self.model, list(self.monitor.stores)))
        self.model = ref.LockstepModel(self.boot_addr, retry_limit=ref.RETRY_LIMIT_RESET)
        self.model.observer = self._retired
        self.main.core = self.shadow.core = None
        self.main.start = self.shadow.start = None
        self.monitor.reset()
        self.apb.abandon()
        self.history.clear()
        self.restore_seen = []
        self.restart_started = None
        self.expect_restart_at = None
        self.booting = True
        self.ram.window.enabled = False
        for side in (self.main, self.shadow):
            side.drive(ref.CoreOutputs())
            side.next = None

    def set_irq(self, line, level):
        self.irq_pins[line] = int(level)
        name = ("irq_external_i", "irq_timer_i", "irq_software_i")[line]
        getattr(self.dut, name).value = int(level)

    # CLOCKED LOOP

    async def _clocked(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk_i)
            self.cycle += 1
            cycle = self.cycle
            if cycle > self.max_cycles:
                self.fail(f"cycle watchdog: the test ran past {self.max_cycles} cycles")
            try:
                rst = dut.rst_ni.value
                if not rst.is_resolvable or not int(rst):
                    if not self.in_reset or self.main.core is not None:
                        self._enter_reset()
                    self.in_reset = True
                    # the first edge after rst_ni falls may still show the outputs from before
                    self.reset_edges += 1
                    if self.reset_edges > 1:
                        self._check_reset(cycle)
                    continue
                self.in_reset = False
                self.reset_edges = 0
                self._edge(cycle)
            except AssertionError as error:
                self.errors.append(error)
                raise
            await ReadOnly()
            restart = {side.prefix: int(side.port("rs_restart_o").value) for side in (self.main, self.shadow)}
            await Timer(1, unit="ps")
            for side in (self.main, self.shadow):
                outputs = side.next if side.next is not None else ref.CoreOutputs()
                if side.core is not None and hasattr(outputs, "gated"):
                    outputs = outputs.gated(restart[side.prefix])
                side.drive(self._corrupted(side, cycle + 1, outputs, restart[side.prefix]))
            self.apb.drive(cycle)
            for hook in list(self.drive_hooks):
                hook(cycle)

    def _check_reset(self, cycle):
        for name in ("main_rst_no", "shadow_rst_no", "irq_o", "fatal_o", "s_apb_pready",
                     "main_ireq_ready_o", "main_dreq_ready_o", "shadow_ireq_ready_o", "shadow_dreq_ready_o"):
            value = getattr(self.dut, name).value
            if not value.is_resolvable or int(value):
                self.fail(f"cycle {cycle}: {name} is {value} while rst_ni is low")
        self.monitor.sample(cycle, in_reset=True)

    def _edge(self, cycle):
        dut = self.dut
        main, shadow = self.main, self.shadow

        # CORE RESETS
        main_rst = int(dut.main_rst_no.value)
        shadow_rst = int(dut.shadow_rst_no.value)
        if main_rst and main.core is None:
            main.core = self._new_core()
            main.start = cycle
        if shadow_rst and shadow.core is None:
            shadow.core = self._new_core()
            shadow.start = cycle
            if main.start is None or shadow.start - main.start != DELAY:
                self.fail(f"cycle {cycle}: shadow core out of reset {shadow.start - (main.start or 0)} "
                          f"cycles after the main core, expected {DELAY}")

        # SHADOW SEES THE MAIN CORE'S INPUTS D CYCLES LATER
        main_values = main.sample_inputs(cycle)
        shadow_values = shadow.sample_inputs(cycle)
        if len(self.history) == DELAY + 1 or len(self.history) >= DELAY:
            older = self.history[-DELAY] if len(self.history) >= DELAY else None
            if older is not None and older != shadow_values:
                differ = [name for name in shadow_values if older[name] != shadow_values[name]]
                self.fail(f"cycle {cycle}: shadow core inputs differ from the main core's of cycle "
                          f"{cycle - DELAY} in {differ}")
        self.history.append(main_values)

        # INTERRUPT OUTPUTS
        if self.model.running and self.model.run_from is not None and cycle >= self.model.run_from:
            expected = self.irq_lines[-1]
        else:
            expected = (0, 0, 0)
        seen = (main_values["irq_external"], main_values["irq_timer"], main_values["irq_software"])
        if seen != expected and self.model.fatal is None:
            self.fail(f"cycle {cycle}: main core interrupt outputs {seen}, expected {expected}")
        self.irq_lines.append(tuple(int(getattr(dut, name).value)
                                    for name in ("irq_external_i", "irq_timer_i", "irq_software_i")))

        # PORTS ACCEPT ONLY WHILE RUNNING
        running = self.model.running and self.model.run_from is not None and cycle >= self.model.run_from
        if not running and (main_values["ireq_ready"] or main_values["dreq_ready"]):
            self.fail(f"cycle {cycle}: a main core port is ready while the controller is not running")

        # A FATAL CAUSE FOUND INSIDE THE CONTROLLER
        fatal = self.dut.fatal_o.value
        if fatal.is_resolvable and int(fatal) and self.model.fatal is None and self.allowed_fatal:
            self.model.raise_fatal(min(self.allowed_fatal), cycle - 1)
            if not self.model.flags or self.expect_restart_at is None or self.expect_restart_at < cycle:
                self.expect_restart_at = cycle

        # RESTART, RESTORE AND RESUME
        self._check_restore(cycle, main_values)

        # READS TAKEN WITH THE WINDOW OF THEIR CYCLE
        window = self.ram.window
        window.enabled, window.base, window.mask = main.io_window()
        main_out = main.driven
        if main_out is not None and main_out.ireq_valid and main_values["ireq_ready"]:
            self.monitor.accepted(ID_FETCH, main_out.ireq_addr, window)
        if main_out is not None and main_out.dreq_valid and not main_out.dreq_we and main_values["dreq_ready"]:
            self.monitor.accepted(ID_DATA, main_out.dreq_addr, window)

        # APB, AXI AND THE REFERENCE MODEL
        self.io_read_now = False
        irq_expected = self.model.irq()     # registers of this cycle show the events and writes up to the last
        access = self.apb.sample(cycle)
        self.monitor.sample(cycle, in_reset=False)
        if self.check_golden_at == cycle or (self.golden_every_cycle and self.resumes):
            self._compare_golden(cycle)
        shadow_out = shadow.driven
        flags = len(self.model.flags)
        fatal = self.model.fatal
        self.model.step(cycle, to_reference(main_out), to_reference(shadow_out),
                        fetch_accepted=main_out.ireq_valid and main_values["ireq_ready"],
                        data_accepted=main_out.dreq_valid and main_values["dreq_ready"],
                        io_read=self.io_read_now)
        if len(self.model.flags) > flags or (fatal is None and self.model.fatal is not None):
            self.expect_restart_at = cycle + 1
        if access is not None:
            self.apb.finish(access)
        self._check_events(cycle, irq_expected)
        if self.finished is None and any(store.addr == FINISHER for store in self.monitor.stores):
            self.finished = cycle

        # CORES
        for side in (main, shadow):
            if side.core is None:
                side.next = None
                continue
            set_window = getattr(side.core, "set_io_window", None)
            if set_window is not None:
                enabled, base, mask = side.io_window()
                set_window(base, mask, enabled)
            side.next = side.core.cycle(side.inputs)

        if main_out.rt_valid or self.model.fatal is not None:
            self.last_progress = cycle
        elif cycle - self.last_progress > self.stall_cycles:
            raise WatchdogError(f"seed {self.seed}: cycle watchdog: no retirement for {self.stall_cycles} cycles "
                                f"at cycle {cycle}")
        for hook in list(self.edge_hooks):
            hook(cycle)

    def _new_core(self):
        if self.core_factory is not None:
            return self.core_factory()
        return CoreModel(seed=self.seed, timing=self.timing)

    def _check_restore(self, cycle, values):
        restart = values["rs_restart"]
        if restart and self.restart_started is None:
            boot = self.booting and not self.model.flags
            if not boot and self.expect_restart_at != cycle:
                self.fail(f"cycle {cycle}: rs_restart_o rose with no rollback source flagged in the "
                          f"reference model in cycle {cycle - 1}")
            self.restart_started = cycle
            self.restore_seen = []
        if self.expect_restart_at == cycle:
            if not restart:
                flag = self.model.flags[-1] if self.model.flags else None
                self.fail(f"cycle {cycle}: rs_restart_o low, but the reference model flagged "
                          f"{'source ' + str(flag.code) if flag else 'the fatal error'} in cycle {cycle - 1}")
            self.restore_seen = []
            if self.model.fatal is not None:
                self.fatal_seen = self.fatal_seen or cycle
        if not restart:
            if values["rs_wr_valid"] or values["rs_resume"]:
                self.fail(f"cycle {cycle}: restore write or resume without restart")
            return
        if self.model.fatal is not None:
            if values["rs_wr_valid"] or values["rs_resume"]:
                self.fail(f"cycle {cycle}: restore write or resume after the fatal error")
            return
        expected_writes, expected_pc = self.model.expected_restore()
        if values["rs_wr_valid"]:
            write = (values["rs_wr_csr"], values["rs_wr_addr"] if values["rs_wr_csr"] else values["rs_wr_addr"] & 31,
                     values["rs_wr_data"])
            index = len(self.restore_seen)
            if index >= len(expected_writes) or expected_writes[index] != write:
                want = expected_writes[index] if index < len(expected_writes) else "none"
                self.fail(f"cycle {cycle}: restore write {index} is {write}, expected {want}")
            self.restore_seen.append(write)
        if values["rs_resume"]:
            if len(self.restore_seen) != len(expected_writes):
                self.fail(f"cycle {cycle}: resume after {len(self.restore_seen)} restore writes, expected "
                          f"{len(expected_writes)}")
            if values["rs_pc"] != expected_pc:
                self.fail(f"cycle {cycle}: resume pc {values['rs_pc']:#010x}, expected the golden next pc "
                          f"{expected_pc:#010x}")
            self.restarts.append((self.restart_started, cycle))
            self.resumes.append(cycle)
            self.booting = False
            self.restart_started = None
            self.model.resumed(cycle)

    def _check_events(self, cycle, irq_expected):
        fatal = self.dut.fatal_o.value
        if not fatal.is_resolvable:
            self.fail(f"cycle {cycle}: fatal_o is not resolvable")
        if int(fatal) and self.fatal_seen is None:
            self.fatal_seen = cycle
        if int(fatal) and self.model.fatal is None:
            if not self.allowed_fatal:
                self.fail(f"cycle {cycle}: fatal_o raised with no fatal cause in the reference model")
            self.model.raise_fatal(min(self.allowed_fatal), cycle - 1)
        if not int(fatal) and self.model.fatal is not None and cycle > self.model.fatal_cycle + 1:
            self.fail(f"cycle {cycle}: fatal_o low, the fatal error was raised in cycle {self.model.fatal_cycle}")
        irq = int(self.dut.irq_o.value)
        if irq != irq_expected:
            self.fail(f"cycle {cycle}: irq_o {irq}, expected {irq_expected} from IRQ_STATUS and IRQ_ENABLE")

    # PORT TRACKING

    def track_data_port(self):
        return self._track("dreq", "drsp")

    def track_fetch_port(self):
        return self._track("ireq", "irsp")

    def _track(self, request, response):
        tracker = PortTracker(self, request, response)
        self.edge_hooks.append(tracker.sample)
        return tracker

    # OUTPUT CORRUPTION

    def corrupt(self, side, name, mask, when):
        """XORs mask into one output of the main or shadow core in the first driven cycle for
        which when(cycle, outputs, restart) holds; a valid is inverted. Payloads only while the
        core runs, since the core model keeps its own handshakes. Returns the record, whose
        cycle is set when it is applied."""
        record = {"side": side, "name": name, "mask": mask, "when": when, "cycle": None, "before": None}
        self.corruptions.append(record)
        return record

    def _corrupted(self, side, cycle, outputs, restart):
        for record in self.corruptions:
            if record["cycle"] is not None or record["side"] != side.prefix:
                continue
            if not record["when"](cycle, outputs, restart):
                continue
            outputs = replace(outputs)
            value = getattr(outputs, record["name"])
            record["before"] = value
            if isinstance(value, bool):
                setattr(outputs, record["name"], not value)
            else:
                setattr(outputs, record["name"], value ^ record["mask"])
            record["cycle"] = cycle
        return outputs

    # HOOKS FROM THE AXI MONITOR AND THE APB DRIVER

    def _io_read(self, cycle, read):
        self.io_read_now = True

    def _bus_error(self, cycle, store):
        self.model.bus_error(store.addr, store.resp)

    def _apb_complete(self, access):
        if access.write:
            error = self.model.apb_write(access.end, access.addr, access.data, access.strobe)
            if access.slverr != error:
                self.fail(f"cycle {access.end}: PSLVERR {int(access.slverr)} on a write of {access.addr:#05x}, "
                          f"expected {int(error)}")
        else:
            known = access.addr in ref.REGISTER_MAP
            if access.slverr != (not known):
                self.fail(f"cycle {access.end}: PSLVERR {int(access.slverr)} on a read of {access.addr:#05x}")
            access.expected = self.model.register(access.addr) if known else None

    def _retired(self, cycle, record, golden):
        if record.rt_store and self.model.committed and self.model.committed[-1].addr == FINISHER \
                and self.finish_golden is None:
            self.finish_golden = golden.copy()

    def _compare_golden(self, cycle):
        seen = access.golden_values(self.dut)
        expected = self.model.golden.words()
        for word, ((value, status), want) in enumerate(zip(seen, expected)):
            if status != "ok" or value != want:
                retired = [(c, hex(r.rt_pc), r.rt_trap) for c, r in self.model.retired[-4:]]
                self.fail(f"cycle {cycle}: golden word {word} holds {value:#010x} ({status}), the reference "
                          f"model has {want:#010x} after the equal retirement events {retired}")
        self.golden_compared = cycle

    # TEST HELPERS

    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk_i)

    async def until(self, condition, limit, what):
        for _ in range(limit):
            await RisingEdge(self.dut.clk_i)
            if self.errors:
                raise self.errors[0]
            if condition():
                return self.cycle
        self.fail(f"cycle {self.cycle}: {what} not reached within {limit} cycles")

    async def running(self, limit=200):
        return await self.until(lambda: self.model.running and self.main.core is not None, limit,
                                "first resume")

    async def write(self, addr, data, strobe=0xF):
        return await self.apb.write(addr, data, strobe)

    def force_access(self):
        """A write of CTRL.FORCE that keeps IO_EN as it is."""
        return self.apb_access(True, ref.REG_CTRL, 1 | (self.model.registers.values[ref.REG_CTRL] & 2))

    async def force(self):
        access = self.force_access()
        self.apb.queue.append(access)
        await access.done.wait()
        return access

    def apb_access(self, write, addr, data=0, strobe=0xF):
        """An access to append to the APB queue from a hook, without waiting for it."""
        from .apb import ApbAccess
        return ApbAccess(write, addr, data & 0xFFFFFFFF, strobe)

    async def read(self, addr):
        return await self.apb.read(addr)

    async def read_checked(self, addr):
        access = await self.apb.read(addr)
        if access.slverr:
            self.fail(f"cycle {access.end}: PSLVERR on a read of {addr:#05x}")
        if addr != ref.REG_STATUS and access.rdata != access.expected:
            name = ref.REGISTER_MAP[addr][0]
            self.fail(f"cycle {access.end}: {name} reads {access.rdata:#010x}, expected {access.expected:#010x}")
        return access.rdata

    async def set_io_window(self, base, mask):
        await self.write(ref.REG_IO_BASE, base)
        await self.write(ref.REG_IO_MASK, mask)
        await self.write(ref.REG_CTRL, 2)

    # PROGRAMS

    def load(self, path):
        """Loads a program image into the RAM; call before start()."""
        memory, self.image = load_program(path)
        self.program = path
        self.ram.memory.pages = {page: bytearray(data) for page, data in memory.pages.items()}
        self.initial = self.ram.memory.copy()

    def quiet(self):
        monitor = self.monitor
        writes_idle = not (monitor.unanswered or monitor.aw_queue or monitor.w_queue)
        return not self.model.entries and writes_idle and self.model.running and self.restart_started is None

    async def run_to_finish(self, limit=100_000):
        try:
            await self.until(lambda: self.finished is not None, limit, "the finisher store")
        except LksFailure as error:
            self.fail(f"{error}: {self.summary()}, last equal retirement "
                      f"{self.model.retired[-1][1].rt_pc if self.model.retired else None:#x}")
        try:
            await self.until(self.quiet, 500, "an empty store buffer and idle AXI after the finisher store")
        except LksFailure as error:
            model = self.model
            entries = [(hex(e.addr), e.accepted, e.confirmed) for e in list(model.entries)[:4]]
            self.fail(f"{error}: reference model running {model.running}, uncommitted entries {entries}, "
                      f"AXI {self.monitor.describe()}, restart from {self.restart_started}, "
                      f"flags {[(f.cycle, f.code) for f in model.flags]}")
        # the comparison is made two cycles clear of any retirement event (see Known issues)
        await self.until(lambda: not self.model.retired or self.model.retired[-1][0] < self.cycle - 2, 200,
                         "a cycle two clear of retirement events")
        self.check_golden_at = self.cycle + 1
        await self.until(lambda: getattr(self, "golden_compared", None) is not None, 10,
                         "the golden word comparison")

    def isa_reference(self):
        """The program on the instruction-set model alone, with a fresh I/O device."""
        return run_reference(self.program, self.boot_addr, errors=self.ram.slverr | self.ram.decerr)

    def check_program(self, reference=None, stores_from=None):
        """Final registers, golden state, memory and AXI store list against the instruction-set run."""
        reference = reference or self.isa_reference()
        if not reference.finished:
            self.fail(f"the instruction-set run of {self.program} did not reach the finisher")
        problems = []

        # stores on AXI; data that depends on timing is compared by address and strobe alone
        timed = set()
        for start, end in reference.timing_ranges:
            timed.update(range(start & ~3, end, 4))

        def key(store):
            mask = sum(0xFF << (8 * lane) for lane in range(4) if store.be >> lane & 1)
            return (store.addr, store.be, None if store.addr in timed else store.data & mask)
        expected = [key(store) for store in reference.stores]
        seen = self.monitor.store_keys() if stores_from is None else stores_from
        seen = [(addr, strobe, None if addr in timed else data) for addr, strobe, data in seen]
        if seen != expected:
            problems.append(_list_difference("AXI store list", seen, expected))
        committed = self.model.committed_stores()
        if committed != self.monitor.store_keys():
            problems.append(_list_difference("reference model's committed stores against AXI",
                                             committed, self.monitor.store_keys()))

        # golden state at the finisher store, and the main core now
        golden = self.finish_golden
        if golden is None:
            problems.append("the finisher store never retired as an equal retirement event")
        else:
            for index in range(1, 32):
                if golden.gprs[index] != reference.x[index]:
                    problems.append(f"golden x{index} {golden.gprs[index]:#010x}, instruction-set model "
                                    f"{reference.x[index]:#010x}")
            for csr, value in reference.csr.items():
                # a program with timing-dependent results may also retire a timing-dependent count
                if reference.timing_ranges and csr in (ref.CSR_MINSTRET, ref.CSR_MINSTRETH):
                    continue
                if golden.csrs[csr] != value:
                    problems.append(f"golden CSR {csr:#05x} {golden.csrs[csr]:#010x}, instruction-set model "
                                    f"{value:#010x}")
            if golden.npc != reference.pc:
                problems.append(f"golden next pc {golden.npc:#010x}, instruction-set model {reference.pc:#010x}")
        state = self.main.core.arch_state()
        for index in range(1, 32 if not self.latent_upsets else 1):
            if state.x[index] != reference.x[index]:
                problems.append(f"main core x{index} {state.x[index]:#010x}, instruction-set model "
                                f"{reference.x[index]:#010x}")

        # memory; a store answered with an error wrote nothing in either
        skip = {FINISHER} | timed
        theirs = reference.memory
        mine = self.ram.memory
        other = type(mine)()
        other.pages = {page: bytearray(data) for page, data in theirs.pages.items()}
        for addr, seen_word, want in mine.differences(other, skip=skip):
            problems.append(f"memory {addr:#010x} holds {seen_word:#010x}, instruction-set model {want:#010x}")
        if problems:
            self.fail(f"{self.program} at cycle {self.cycle}:\n  " + "\n  ".join(problems[:20]))
        self.dut._log.info(self.summary())

    def summary(self):
        model = self.model
        return (f"seed {self.seed}: {self.cycle} cycles, {len(model.retired)} equal retirements, "
                f"{len(self.monitor.stores)} stores and {len(self.monitor.reads)} reads on AXI, "
                f"{len(model.rollbacks())} rollbacks, fatal {model.fatal}, sources "
                f"{[(flag.cycle, flag.code, hex(flag.addr)) for flag in model.flags[:8]]}, resumes {self.resumes[:8]}")

    def check_store_prefix(self, reference=None):
        """After a fatal error: the stores on AXI are the committed ones in order, and a prefix
        of the program's stores."""
        reference = reference or self.isa_reference()
        seen = self.monitor.store_keys()
        committed = self.model.committed_stores()
        program = []
        for store in reference.stores:
            mask = sum(0xFF << (8 * lane) for lane in range(4) if store.be >> lane & 1)
            program.append((store.addr, store.be, store.data & mask))
        if seen != committed[:len(seen)]:
            self.fail(_list_difference("AXI stores against the committed stores", seen, committed))
        if seen != program[:len(seen)]:
            self.fail(_list_difference("AXI stores against the program's stores", seen, program))

    async def check_registers(self, skip=()):
        """Reads every register and compares it with the reference model."""
        for addr in sorted(ref.REGISTER_MAP):
            if addr in skip:
                continue
            value = await self.read_checked(addr)
            if addr == ref.REG_STATUS:
                freed = sum(1 for store in self.monitor.stores if store.b_cycle is not None)
                expected = self.model.status(len(self.model.committed) - freed)
                if value != expected:
                    self.fail(f"cycle {self.cycle}: STATUS reads {value:#x}, expected {expected:#x}")


def _list_difference(what, seen, expected):
    for index, (mine, theirs) in enumerate(zip(seen, expected)):
        if mine != theirs:
            return (f"{what}: entry {index} is {_store_text(mine)}, expected {_store_text(theirs)} "
                    f"({len(seen)} seen, {len(expected)} expected)")
    return f"{what}: {len(seen)} seen, {len(expected)} expected"


def _store_text(key):
    addr, strobe, data = key
    return f"{addr:#010x}/{strobe:#x}/" + ("timed" if data is None else f"{data:#010x}")


class Access:
    def __init__(self, accepted, addr, store):
        self.accepted = accepted
        self.addr = addr
        self.store = store
        self.response = None


class PortTracker:
    """Acceptance and response cycles of the main core's requests on one port."""

    def __init__(self, env, request, response):
        self.env = env
        self.request = request
        self.response = response
        self.outstanding = deque()
        self.accesses = []

    @property
    def loads(self):
        return [access for access in self.accesses if not access.store and access.response is not None]

    def sample(self, cycle):
        main = self.env.main
        inputs, outputs = main.inputs, main.driven
        if inputs is None or outputs is None:
            return
        if inputs.rs_restart:
            self.outstanding.clear()
            return
        if getattr(inputs, f"{self.response}_valid") and self.outstanding:
            self.outstanding.popleft().response = cycle
        if getattr(outputs, f"{self.request}_valid") and getattr(inputs, f"{self.request}_ready"):
            access = Access(cycle, getattr(outputs, f"{self.request}_addr"),
                            bool(getattr(outputs, "dreq_we", False)) if self.request == "dreq" else False)
            self.outstanding.append(access)
            self.accesses.append(access)
