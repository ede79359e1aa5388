from ..model.hart import CAUSE_FETCH_FAULT, CAUSE_FETCH_MISALIGNED, Hart, LISTED_CSRS
from ..model.isa import FINISH_PASS, MAX_INSTRUCTIONS, IdealMemory, IsaResult, Store, load_program, timing_ranges
from .axi_ram import IO_BASE, IO_SIZE, IoDevice


class DeviceMemory(IdealMemory):
    """The ideal memory with the testbench's I/O device mapped at its place."""

    def __init__(self, memory, device):
        super().__init__(memory)
        self.device = device

    def read_word(self, addr):
        if IO_BASE <= addr & ~3 < IO_BASE + IO_SIZE:
            return self.device.read(addr - IO_BASE)
        return super().read_word(addr)

    def write_word(self, addr, be, data):
        if IO_BASE <= addr & ~3 < IO_BASE + IO_SIZE:
            self.device.write(addr - IO_BASE, data, be)
            return
        super().write_word(addr, be, data)


def step(hart, ideal, stores, errors):
    """The core model's instruction-set step, with bus errors on the word addresses in errors:
    a fetch or load there traps, and a store is reported but leaves memory unchanged."""
    cause = hart.pending_interrupt()
    if cause is not None:
        return hart.take_trap(hart.pc, 0, cause, 0)
    if hart.pc & 3:
        return hart.take_trap(hart.pc, 0, CAUSE_FETCH_MISALIGNED, hart.pc)
    if hart.pc in errors:
        return hart.take_trap(hart.pc, 0, CAUSE_FETCH_FAULT, hart.pc)
    current = hart.begin(hart.pc, ideal.read_word(hart.pc))
    access = current.access
    data, err = 0, False
    if access is not None:
        if access.we:
            stores.append(Store(access.word_addr, access.be, access.lane_data))
            if access.word_addr not in errors:
                ideal.write_word(access.word_addr, access.be, access.lane_data)
        elif access.word_addr in errors:
            err = True
        else:
            data = ideal.read_word(access.word_addr)
    return hart.finish(current, data, err)


def run_reference(path, boot_addr, device=None, lines=None, errors=(), max_instructions=MAX_INSTRUCTIONS):
    """The program on the instruction-set model alone, as the core model's run_program, with the
    I/O device in its memory: the device's interrupt drives the external line at once.
    lines(n) adds (external, timer, software) levels before record n."""
    memory, image = load_program(path)
    device = device or IoDevice()
    ideal = DeviceMemory(memory, device)
    hart = Hart(boot_addr)
    result = IsaResult(x=hart.x, csr=hart.csr, pc=hart.pc, memory=memory, symbols=image.symbols,
                       timing_ranges=timing_ranges(image.symbols))
    for count in range(max_instructions):
        ideal.time = count
        hart.mcycle = count
        external, timer, software = lines(count) if lines else (False, False, False)
        hart.set_lines(external or device.irq, timer, software or ideal.msip)
        record = step(hart, ideal, result.stores, set(errors))
        result.records.append(record)
        if ideal.finish is not None:
            result.finished = True
            result.exit_code = 0 if ideal.finish & 0xFFFF == FINISH_PASS else ideal.finish >> 16
            break
    result.x = list(hart.x)
    result.csr = {address: hart.csr[address] for address in LISTED_CSRS}
    result.pc = hart.pc
    result.device = device
    return result
