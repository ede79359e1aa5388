import random

import pytest

from .lks_model import (COMPARE_LATENCY, CSR_MCAUSE, CSR_MEPC, CSR_MINSTRET, CSR_MSTATUS, CSR_MTVAL, DELAY,
                       FATAL_IO_LOST, FATAL_RETRY, MSTATUS_RESET, REG_CNT_DATA, REG_CNT_FETCH, REG_CNT_RETIRE,
                       REG_CNT_ROLLBACK, REG_CTRL, REG_IRQ_STATUS, REG_MISMATCH_ADDR, REG_MISMATCH_INFO,
                       REG_RETRY_LIMIT, SRC_DATA, SRC_FETCH, SRC_FORCED, SRC_RETIRE, SRC_STORE_ORDER,
                       CoreOutputs, LockstepModel, secded_decode, secded_encode)

BOOT = 0x80000000


# A CORE PAIR THAT ONLY PLAYS BACK A TRACE

def retirement(pc, rd=0, value=0, store=False, **fields):
    return CoreOutputs(rt_valid=1, rt_pc=pc, rt_insn=0x13, rt_npc=pc + 4, rt_rd_we=int(bool(rd)), rt_rd_idx=rd,
                       rt_rd_val=value, rt_store=int(store), **fields)


def store_request(addr, data, be=0xF):
    return CoreOutputs(dreq_valid=1, dreq_addr=addr, dreq_we=1, dreq_be=be, dreq_wdata=data)


def merge(*parts):
    merged = CoreOutputs()
    for part in parts:
        for name, value in vars(part).items():
            if value:
                setattr(merged, name, value)
    return merged


class Pair:
    """Steps the model with a main trace and the shadow's copy of it, D cycles later."""

    def __init__(self, model=None):
        self.model = model or LockstepModel(BOOT)
        self.main = []
        self.cycle = 0
        self.model.resumed(-1)

    def run(self, trace, corrupt=None, main_corrupt=None, cycles_after=COMPARE_LATENCY + 2):
        trace = list(trace) + [CoreOutputs()] * cycles_after
        for index in range(len(trace) + DELAY):
            main = trace[index] if index < len(trace) else CoreOutputs()
            if main_corrupt and index in main_corrupt:
                main = merge(main, main_corrupt[index])
            self.main.append(main)
            shadow = self.main[-1 - DELAY] if len(self.main) > DELAY else CoreOutputs()
            if corrupt and index in corrupt:
                shadow = corrupt[index](shadow)
            self.model.step(self.cycle, main, shadow, fetch_accepted=main.ireq_valid,
                            data_accepted=main.dreq_valid)
            self.cycle += 1
        return self.model


def shadow_change(**fields):
    def change(outputs):
        changed = CoreOutputs(**vars(outputs))
        for name, value in fields.items():
            setattr(changed, name, value)
        return changed
    return change


# GOLDEN STATE

def test_reset_checkpoint():
    model = LockstepModel(BOOT)
    writes, npc = model.expected_restore()
    assert npc == BOOT
    assert len(writes) == 40
    assert writes[0] == (0, 1, 0) and writes[30] == (0, 31, 0)
    assert writes[31] == (1, CSR_MSTATUS, MSTATUS_RESET)
    assert [address for _, address, _ in writes[31:]] == [0x300, 0x304, 0x305, 0x340, 0x341, 0x342, 0x343,
                                                          0xB02, 0xB82]


def test_equal_retirements_update_golden_state():
    pair = Pair()
    trace = [retirement(BOOT, rd=5, value=0x1234), retirement(BOOT + 4, rd=6, value=7),
             retirement(BOOT + 8, rt_csr_we=1, rt_csr_addr=0x340, rt_csr_val=0xABCD),
             retirement(BOOT + 12, rt_csr_we=1, rt_csr_addr=0xB00, rt_csr_val=99)]
    model = pair.run(trace)
    assert model.golden.gprs[5] == 0x1234 and model.golden.gprs[6] == 7
    assert model.golden.csrs[0x340] == 0xABCD
    assert model.golden.npc == BOOT + 16
    assert model.golden.csrs[CSR_MINSTRET] == 4
    assert not model.flags


def test_golden_state_lags_by_compare_latency():
    pair = Pair()
    pair.run([retirement(BOOT, rd=1, value=3)], cycles_after=0)
    assert pair.model.golden.gprs[1] == 0
    pair.run([], cycles_after=COMPARE_LATENCY)
    assert pair.model.golden.gprs[1] == 3
    assert pair.model.retired[0][0] == COMPARE_LATENCY


def test_trap_record_and_minstret_write():
    pair = Pair()
    trap = CoreOutputs(rt_valid=1, rt_pc=BOOT + 8, rt_npc=0x100, rt_trap=1, rt_cause=0x8000000B, rt_tval=0,
                       rt_csr_we=1, rt_csr_addr=CSR_MSTATUS, rt_csr_val=0x1880)
    write = retirement(0x100, rt_csr_we=1, rt_csr_addr=CSR_MINSTRET, rt_csr_val=0xFFFFFFFF)
    model = pair.run([retirement(BOOT), trap, write, retirement(0x104)])
    csrs = model.golden.csrs
    assert csrs[CSR_MEPC] == BOOT + 8 and csrs[CSR_MCAUSE] == 0x8000000B and csrs[CSR_MTVAL] == 0
    assert csrs[CSR_MSTATUS] == 0x1880
    # the minstret write is not counted, the next retirement carries into minstreth
    assert csrs[CSR_MINSTRET] == 0 and csrs[0xB82] == 1
    assert model.golden.npc == 0x108


# STORES

def test_store_confirmed_then_committed():
    pair = Pair()
    trace = [store_request(0x1000, 0xAABBCCDD, be=0x3), retirement(BOOT, store=True),
             store_request(0x1004, 5), CoreOutputs(), retirement(BOOT + 4, store=True)]
    model = pair.run(trace)
    assert model.committed_stores() == [(0x1000, 0x3, 0xCCDD), (0x1004, 0xF, 5)]
    assert not model.flags


def test_store_retiring_with_its_request():
    pair = Pair()
    model = pair.run([merge(store_request(0x2000, 1), retirement(BOOT, store=True))])
    assert model.committed_stores() == [(0x2000, 0xF, 1)]
    assert not model.flags


def test_store_retirement_without_entry_is_store_order():
    pair = Pair()
    model = pair.run([retirement(BOOT, store=True)])
    assert [(flag.code, flag.addr) for flag in model.flags] == [(SRC_STORE_ORDER, BOOT)]
    assert model.golden.npc == BOOT
    assert model.registers.values[REG_CNT_RETIRE] == 1


def test_store_address_mismatch_loses_no_store():
    # the store's retirement compares equal after its data mismatch, but belongs to the old epoch
    pair = Pair()
    trace = [retirement(BOOT, rd=10, value=0x1000), store_request(0x1000, 9), retirement(BOOT + 4, store=True),
             retirement(BOOT + 8)]
    model = pair.run(trace, corrupt={1 + DELAY: shadow_change(dreq_addr=0x2000)})
    assert [flag.code for flag in model.flags] == [SRC_DATA]
    assert model.flags[0].cycle == 1 + COMPARE_LATENCY
    assert model.committed_stores() == []
    assert model.golden.npc == BOOT + 4
    assert model.registers.values[REG_CNT_DATA] == 1
    assert model.registers.values[REG_MISMATCH_ADDR] == 0x1000


def test_wrong_rd_then_equal_retirement_keeps_golden_pc():
    pair = Pair()
    trace = [retirement(BOOT, rd=3, value=1), retirement(BOOT + 4), retirement(BOOT + 8)]
    model = pair.run(trace, corrupt={DELAY: shadow_change(rt_rd_val=2)})
    assert [flag.code for flag in model.flags] == [SRC_RETIRE]
    assert model.golden.npc == BOOT and model.golden.gprs[3] == 0
    assert model.registers.values[REG_CNT_ROLLBACK] == 1
    assert model.registers.values[REG_IRQ_STATUS] & 1


def test_fetch_payload_compared_only_when_valid():
    pair = Pair()
    model = pair.run([CoreOutputs(ireq_valid=0, ireq_addr=4)], corrupt={DELAY: shadow_change(ireq_addr=8)})
    assert not model.flags
    pair.run([CoreOutputs(ireq_valid=1, ireq_addr=4)], corrupt={DELAY: shadow_change(ireq_addr=8)})
    assert [(flag.code, flag.addr) for flag in model.flags] == [(SRC_FETCH, 4)]


def test_lowest_code_recorded_when_groups_differ_together():
    pair = Pair()
    trace = [merge(CoreOutputs(ireq_valid=1, ireq_addr=0x40), retirement(BOOT))]
    model = pair.run(trace, corrupt={DELAY: shadow_change(ireq_addr=0x44, rt_npc=0)})
    assert model.flags[0].code == SRC_FETCH and model.flags[0].sources == (SRC_FETCH, SRC_RETIRE)
    assert model.registers.values[REG_CNT_FETCH] == 1 and model.registers.values[REG_CNT_RETIRE] == 0
    assert model.registers.values[REG_MISMATCH_INFO] == SRC_FETCH


def test_rollback_discards_uncommitted_keeps_committed():
    pair = Pair()
    trace = [merge(store_request(0x10, 1), retirement(BOOT, store=True)), CoreOutputs(),
             store_request(0x14, 2), CoreOutputs(), CoreOutputs(), CoreOutputs(), retirement(BOOT + 4, store=True)]
    model = pair.run(trace, corrupt={6 + DELAY: shadow_change(rt_valid=0)})
    assert model.committed_stores() == [(0x10, 0xF, 1)]
    assert not model.entries


# RETRY LIMIT AND FATAL

def test_retry_limit_is_fatal_on_fourth_source():
    model = LockstepModel(BOOT)
    pair = Pair(model)
    for attempt in range(4):
        pair.run([retirement(BOOT)], corrupt={DELAY: shadow_change(rt_pc=0)})
        if model.fatal is None:
            model.resumed(pair.cycle)
    assert len(model.rollbacks()) == 3
    assert model.fatal == FATAL_RETRY
    assert model.registers.values[REG_CNT_ROLLBACK] == 3
    assert model.registers.values[REG_CNT_RETIRE] == 4
    assert model.status() & 3 == 2


def test_equal_retirement_resets_retry_count():
    model = LockstepModel(BOOT)
    pair = Pair(model)
    for attempt in range(6):
        pair.run([retirement(BOOT)], corrupt={DELAY: shadow_change(rt_pc=0)})
        model.resumed(pair.cycle)
        pair.run([retirement(BOOT, rd=1, value=attempt)])
    assert model.fatal is None and model.retry == 0
    assert len(model.rollbacks()) == 6


def test_retry_limit_register():
    model = LockstepModel(BOOT)
    pair = Pair(model)
    model.apb_write(0, REG_RETRY_LIMIT, 0)
    pair.run([retirement(BOOT)], corrupt={DELAY: shadow_change(rt_pc=0)})
    assert model.fatal == FATAL_RETRY and not model.rollbacks()


def test_retry_limit_lowered_below_count():
    model = LockstepModel(BOOT)
    pair = Pair(model)
    for attempt in range(2):
        pair.run([retirement(BOOT)], corrupt={DELAY: shadow_change(rt_pc=0)})
        model.resumed(pair.cycle)
    assert model.retry == 2 and model.fatal is None
    model.apb_write(pair.cycle, REG_RETRY_LIMIT, 1)
    pair.run([retirement(BOOT)], corrupt={DELAY: shadow_change(rt_pc=0)})
    assert model.fatal == FATAL_RETRY
    assert len(model.rollbacks()) == 2
    assert model.registers.values[REG_CNT_ROLLBACK] == 2


def test_mismatch_with_io_read_open_is_fatal():
    model = LockstepModel(BOOT)
    pair = Pair(model)
    model.step(0, CoreOutputs(), CoreOutputs(), io_read=True)
    pair.cycle = 1
    pair.run([retirement(BOOT)], corrupt={DELAY: shadow_change(rt_rd_we=1, rt_rd_idx=4)})
    assert model.fatal == FATAL_IO_LOST


def test_io_read_closed_by_equal_retirement():
    model = LockstepModel(BOOT)
    pair = Pair(model)
    pair.run([CoreOutputs()], cycles_after=0)
    model.step(pair.cycle, CoreOutputs(), CoreOutputs(), io_read=True)
    pair.cycle += 1
    pair.run([retirement(BOOT), retirement(BOOT + 4)], corrupt={1 + DELAY: shadow_change(rt_pc=0)})
    assert model.fatal is None and len(model.rollbacks()) == 1


# FORCED MISMATCH

def test_forced_mismatch_in_cycle_after_write():
    model = LockstepModel(BOOT)
    pair = Pair(model)
    pair.run([retirement(BOOT)])
    written = pair.cycle
    model.apb_write(written, REG_CTRL, 1)
    pair.run([CoreOutputs()])
    assert [(flag.cycle, flag.code, flag.addr) for flag in model.flags] == [(written + 1, SRC_FORCED, BOOT + 4)]
    assert model.registers.values[REG_CTRL] == 0


def test_forced_mismatch_ignored_while_not_running():
    model = LockstepModel(BOOT)
    model.running = False
    model.apb_write(0, REG_CTRL, 3)
    model.step(0, CoreOutputs(), CoreOutputs())
    model.step(1, CoreOutputs(), CoreOutputs())
    assert not model.flags and model.io_enabled


def test_register_writes():
    model = LockstepModel(BOOT)
    assert model.apb_write(0, 0x04C, 1) is True
    assert model.apb_write(0, REG_CTRL, 2, strobe=0x7) is True
    assert model.io_enabled is False
    model.registers.values[REG_CNT_ROLLBACK] = 0xFFFFFFFF
    model.registers.count(REG_CNT_ROLLBACK)
    assert model.registers.values[REG_CNT_ROLLBACK] == 0xFFFFFFFF
    model.apb_write(0, REG_CNT_ROLLBACK, 0x55)
    assert model.registers.values[REG_CNT_ROLLBACK] == 0


# SECDED

@pytest.mark.parametrize("width", (32, 34))
def test_secded_single_and_double(width):
    rng = random.Random(width)
    for _ in range(200):
        data = rng.getrandbits(width)
        word = secded_encode(data, width)
        assert secded_decode(word, width) == (data, "ok")
        bit = rng.randrange(width + 7)
        assert secded_decode(word ^ (1 << bit), width) == (data, "corrected")
        other = rng.choice([b for b in range(width + 7) if b != bit])
        assert secded_decode(word ^ (1 << bit) ^ (1 << other), width)[1] == "uncorrectable"


def test_secded_check_bits_from_positions():
    # d0 sits at position 3, so it feeds c0 and c1; d1 at position 5 feeds c0 and c2
    assert secded_encode(1, 32) >> 32 & 0x3F == 0b000011
    assert secded_encode(2, 32) >> 32 & 0x3F == 0b000101
    assert secded_encode(1, 32) >> 38 == 1
