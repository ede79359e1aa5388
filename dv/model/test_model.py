import subprocess

import pytest

from .build_cases import COMPILER, DEFAULT_BUILD, FLAGS, build_case, case_sources
from .elf import load_elf
from .memory import SparseMemory
from .qemu_compare import CompareError, compare_case, parse_log
from .rv32_iss import Rv32Iss, ScalarError, VectorTrap
from .rvv_model import RvvModel, classify, writes_rd

# ENCODERS

OPIVV, OPMVV, OPIVI, OPIVX, OPMVX = 0, 2, 3, 4, 6
FUNCT6 = {
    "vadd": 0x00, "vsub": 0x02, "vand": 0x09, "vslideup": 0x0E, "vslidedown": 0x0F,
    "vmerge": 0x17, "vmseq": 0x18, "vmsne": 0x19, "vmsltu": 0x1A, "vmsle": 0x1D, "vmsgt": 0x1F,
    "vsaddu": 0x20, "vsadd": 0x21, "vsmul": 0x27, "vssrl": 0x2A, "vnsrl": 0x2C,
    "vnclipu": 0x2E, "vnclip": 0x2F, "vwredsumu": 0x30,
    "vredsum": 0x00, "vredmax": 0x07, "vaaddu": 0x08, "vasubu": 0x0A, "vwxunary0": 0x10,
    "vdivu": 0x20, "vmulhu": 0x24, "vmul": 0x25, "vmulhsu": 0x26, "vmulh": 0x27,
    "vmacc": 0x2D, "vnmsac": 0x2F, "vwaddu": 0x30, "vwadd": 0x31, "vwaddu.w": 0x34,
}
EEW_WIDTH = {8: 0, 16: 5, 32: 6, 64: 7}


def opv(name, funct3, vd, vs2, vs1, vm=1):
    return (FUNCT6[name] << 26) | (vm << 25) | (vs2 << 20) | ((vs1 & 31) << 15) | (funct3 << 12) | (vd << 7) | 0x57


def vtype(sew, lmul_code=0, ta=0, ma=0):
    return (ma << 7) | (ta << 6) | ({8: 0, 16: 1, 32: 2, 64: 3}[sew] << 3) | lmul_code


def vsetvli(rd, rs1, value):
    return (value << 20) | (rs1 << 15) | (7 << 12) | (rd << 7) | 0x57


def vsetivli(rd, uimm, value):
    return (3 << 30) | (value << 20) | (uimm << 15) | (7 << 12) | (rd << 7) | 0x57


def vsetvl(rd, rs1, rs2):
    return (0x40 << 25) | (rs2 << 20) | (rs1 << 15) | (7 << 12) | (rd << 7) | 0x57


def vmem(store, vd, rs1, eew, mop=0, vm=1, rs2=0, nf=0):
    opcode = 0x27 if store else 0x07
    return ((nf << 29) | (mop << 26) | (vm << 25) | (rs2 << 20) | (rs1 << 15)
            | (EEW_WIDTH[eew] << 12) | (vd << 7) | opcode)


def csr(funct3, rd, rs1, number):
    return (number << 20) | (rs1 << 15) | (funct3 << 12) | (rd << 7) | 0x73


CSRRW, CSRRS, CSRRC, CSRRWI, CSRRSI, CSRRCI = 1, 2, 3, 5, 6, 7
VSTART, VXSAT, VXRM, VCSR, VL, VTYPE, VLENB = 0x008, 0x009, 0x00A, 0x00F, 0xC20, 0xC21, 0xC22

# HELPERS


@pytest.fixture
def model():
    return RvvModel(SparseMemory())


def configure(model, sew, lmul_code, vl, ta=0, ma=0):
    response = model.execute(vsetvli(5, 10, vtype(sew, lmul_code, ta, ma)), vl, 0)
    assert not response.trap
    return response.data


def fill(model, register, sew, values):
    for index, value in enumerate(values):
        model.set_element(register, index, sew, value)


def read(model, register, sew, count, signed=False):
    values = [model.element(register, index, sew) for index in range(count)]
    if signed:
        values = [value - (1 << sew) if value >> (sew - 1) else value for value in values]
    return values


def assert_illegal(model, insn, rs1=0, rs2=0):
    response = model.execute(insn, rs1, rs2)
    assert response.trap and response.cause == 2 and response.data == insn
    return response


def assert_ok(model, insn, rs1=0, rs2=0):
    response = model.execute(insn, rs1, rs2)
    assert not response.trap, response
    return response


# ENCODER CROSS-CHECK


def test_encoders_match_assembler(tmp_path):
    source = tmp_path / "words.S"
    source.write_text(
        "vnclip.wi v1, v2, 2\nvsmul.vv v3, v4, v5, v0.t\nvwaddu.wv v6, v8, v9\n"
        "vsetvli t0, a0, e16, m2, ta, mu\nvsetivli x0, 31, e8, m8, tu, mu\nvsetvl t1, a1, a2\n"
        "vlse16.v v8, (a0), a1, v0.t\nvsuxei32.v v4, (a1), v12\ncsrrwi x0, vxrm, 3\n"
        "vmv.x.s a0, v7\nvredsum.vs v1, v2, v3\n")
    elf = tmp_path / "words.o"
    subprocess.run([COMPILER, *FLAGS, "-c", str(source), "-o", str(elf)], check=True)
    subprocess.run(["riscv64-unknown-elf-objcopy", "-O", "binary", "-j", ".text", str(elf),
                    str(tmp_path / "words.bin")], check=True)
    image = (tmp_path / "words.bin").read_bytes()
    words = [int.from_bytes(image[position:position + 4], "little") for position in range(0, len(image), 4)]
    assert words == [
        opv("vnclip", OPIVI, 1, 2, 2),
        opv("vsmul", OPIVV, 3, 4, 5, vm=0),
        opv("vwaddu.w", OPMVV, 6, 8, 9),
        vsetvli(5, 10, vtype(16, 1, ta=1)),
        vsetivli(0, 31, vtype(8, 3)),
        vsetvl(6, 11, 12),
        vmem(False, 8, 10, 16, mop=2, vm=0, rs2=11),
        vmem(True, 4, 11, 32, mop=1, rs2=12),
        csr(CSRRWI, 0, 3, VXRM),
        opv("vwxunary0", OPMVV, 10, 7, 0),
        opv("vredsum", OPMVV, 1, 2, 3),
    ]


# FIXED POINT


NCLIP_VALUES = [2, 6, 3, -2, -6, 0x7FFF, -32768]
NCLIP_EXPECTED = {
    0: [1, 2, 1, 0, -1, 127, -128],
    1: [0, 2, 1, 0, -2, 127, -128],
    2: [0, 1, 0, -1, -2, 127, -128],
    3: [1, 1, 1, -1, -1, 127, -128],
}


@pytest.mark.parametrize("vxrm", range(4))
def test_vnclip_rounding(model, vxrm):
    configure(model, 8, 0, len(NCLIP_VALUES))
    fill(model, 2, 16, NCLIP_VALUES)
    assert_ok(model, csr(CSRRWI, 0, vxrm, VXRM))
    assert_ok(model, opv("vnclip", OPIVI, 1, 2, 2))
    assert read(model, 1, 8, len(NCLIP_VALUES), signed=True) == NCLIP_EXPECTED[vxrm]
    assert model.vxsat == 1


@pytest.mark.parametrize("vxrm, expected", [(0, [128, 255, 1]), (1, [128, 255, 0]),
                                            (2, [127, 255, 0]), (3, [127, 255, 1])])
def test_vnclipu_rounding_and_saturation(model, vxrm, expected):
    configure(model, 8, 0, 3)
    fill(model, 2, 16, [0x00FF, 0x01FF, 0x0001])
    model.vxrm = vxrm
    assert_ok(model, opv("vnclipu", OPIVX, 1, 2, 11), rs1=0x21)  # only the low 4 bits count at SEW 8
    assert read(model, 1, 8, 3) == expected
    assert model.vxsat == (1 if vxrm < 2 else 0)


def test_vnclip_without_saturation_keeps_vxsat_clear(model):
    configure(model, 16, 0, 4)
    fill(model, 4, 32, [0x00012345, 0xFFFF0000, 0x7FFF0000, 0x80000000])
    assert_ok(model, opv("vnclip", OPIVI, 1, 4, 16))
    assert read(model, 1, 16, 4) == [0x0001, 0xFFFF, 0x7FFF, 0x8000]
    assert model.vxsat == 0


@pytest.mark.parametrize("vxrm, expected", [(0, [0x7FFF, 0x2000, 0, 1, 0]),
                                            (2, [0x7FFF, 0x2000, 0, 0, 0xFFFF])])
def test_vsmul(model, vxrm, expected):
    configure(model, 16, 0, 5)
    fill(model, 2, 16, [0x8000, 0x4000, 0x0001, 0x4000, 0xFFFF])
    fill(model, 3, 16, [0x8000, 0x4000, 0x0001, 0x0001, 0x0001])
    model.vxrm = vxrm
    assert_ok(model, opv("vsmul", OPIVV, 1, 2, 3))
    assert read(model, 1, 16, 5) == expected
    assert model.vxsat == 1


def test_vsmul_saturation_only_counts_active_elements(model):
    configure(model, 16, 0, 2)
    fill(model, 2, 16, [0x8000, 0x8000])
    fill(model, 3, 16, [0x8000, 0x8000])
    model.vregs[0][0] = 0b10
    assert_ok(model, opv("vsmul", OPIVV, 1, 2, 3, vm=0))
    assert model.vxsat == 1
    model.vxsat = 0
    model.vregs[0][0] = 0b00
    assert_ok(model, opv("vsmul", OPIVV, 1, 2, 3, vm=0))
    assert model.vxsat == 0


@pytest.mark.parametrize("vxrm, aaddu, asubu", [(0, 255, 0), (1, 254, 0), (2, 254, 0xFF), (3, 255, 0xFF)])
def test_averaging(model, vxrm, aaddu, asubu):
    configure(model, 8, 0, 1)
    fill(model, 2, 8, [255])
    fill(model, 3, 8, [254])
    fill(model, 4, 8, [0])
    fill(model, 5, 8, [1])
    model.vxrm = vxrm
    assert_ok(model, opv("vaaddu", OPMVV, 1, 2, 3))
    assert_ok(model, opv("vasubu", OPMVV, 6, 4, 5))
    assert read(model, 1, 8, 1) == [aaddu]
    assert read(model, 6, 8, 1) == [asubu]


def test_saturating_add_immediate_is_sign_extended(model):
    configure(model, 8, 0, 2)
    fill(model, 2, 8, [0x10, 0xF0])
    assert_ok(model, opv("vsaddu", OPIVI, 1, 2, -1 & 31))  # 0xFF as an unsigned operand
    assert read(model, 1, 8, 2) == [0xFF, 0xFF]
    assert model.vxsat == 1
    model.vxsat = 0
    assert_ok(model, opv("vsadd", OPIVI, 3, 2, 15))
    assert read(model, 3, 8, 2) == [0x1F, 0xFF]
    assert model.vxsat == 0


# COMPARES AND MASKING


def test_compare_writes_body_bits_only(model):
    configure(model, 8, 0, 10)
    model.vregs[1][:] = b"\xff" * 64
    fill(model, 2, 8, [0, 1, 0, 2, 0, 3, 0, 4, 0, 5, 0, 0])
    assert_ok(model, opv("vmseq", OPIVI, 1, 2, 0))
    assert model.vregs[1][0] == 0b01010101
    assert model.vregs[1][1] == 0b11111101  # bits 8, 9 from the body, 10 to 15 tail
    assert model.vregs[1][2:] == b"\xff" * 62


def test_masked_compare_leaves_inactive_bits(model):
    configure(model, 8, 0, 8)
    model.vregs[0][0] = 0b00001111
    model.vregs[1][0] = 0b10100000
    fill(model, 2, 8, [5, 0x90, 7, 1, 5, 0x90, 7, 1])
    assert_ok(model, opv("vmsgt", OPIVX, 1, 2, 11, vm=0), rs1=4)
    assert model.vregs[1][0] == 0b10100101


def test_masked_compare_may_write_v0(model):
    configure(model, 8, 0, 4)
    model.vregs[0][0] = 0b0011
    fill(model, 2, 8, [1, 2, 1, 2])
    assert_ok(model, opv("vmseq", OPIVI, 0, 2, 2, vm=0))
    assert model.vregs[0][0] == 0b0010


def test_compare_at_lmul_two_may_overwrite_its_first_source_register(model):
    configure(model, 16, 1, 40)
    fill(model, 2, 16, list(range(40)))
    assert_ok(model, opv("vmsltu", OPIVX, 2, 2, 11), rs1=20)
    assert int.from_bytes(model.vregs[2][:5], "little") == (1 << 20) - 1
    assert_illegal(model, opv("vmsltu", OPIVX, 3, 2, 11))


def test_tail_and_inactive_elements_undisturbed_under_agnostic_policy(model):
    configure(model, 16, 0, 4, ta=1, ma=1)
    model.vregs[1][:] = b"\x55" * 64
    model.vregs[0][0] = 0b0101
    fill(model, 2, 16, [1, 2, 3, 4])
    assert_ok(model, opv("vadd", OPIVI, 1, 2, 1, vm=0))
    assert read(model, 1, 16, 6) == [2, 0x5555, 4, 0x5555, 0x5555, 0x5555]


def test_vmerge_selects_by_mask(model):
    configure(model, 32, 0, 3)
    model.vregs[0][0] = 0b101
    fill(model, 2, 32, [10, 20, 30])
    assert_ok(model, opv("vmerge", OPIVX, 1, 2, 11, vm=0), rs1=0xFFFFFFFF)
    assert read(model, 1, 32, 3) == [0xFFFFFFFF, 20, 0xFFFFFFFF]
    assert_illegal(model, opv("vmerge", OPIVX, 0, 2, 11, vm=0))


# WIDENING, NARROWING, MULTIPLY


def test_widening_add(model):
    configure(model, 8, 0, 2)
    fill(model, 4, 8, [0xFF, 0x80])
    fill(model, 5, 8, [0x01, 0x80])
    assert_ok(model, opv("vwaddu", OPMVV, 2, 4, 5))
    assert read(model, 2, 16, 2) == [0x0100, 0x0100]
    assert_ok(model, opv("vwadd", OPMVV, 2, 4, 5))
    assert read(model, 2, 16, 2) == [0x0000, 0xFF00]
    assert_ok(model, opv("vwaddu.w", OPMVX, 2, 2, 11), rs1=0x1FF)
    assert read(model, 2, 16, 2) == [0x00FF, 0xFFFF]


def test_narrowing_shift_uses_double_width_shift_amount(model):
    configure(model, 8, 0, 1)
    fill(model, 2, 16, [0x8000])
    assert_ok(model, opv("vnsrl", OPIVI, 1, 2, 15))
    assert read(model, 1, 8, 1) == [1]


def test_multiply_high_forms(model):
    configure(model, 16, 0, 1)
    fill(model, 2, 16, [0xFFFF])
    fill(model, 3, 16, [0xFFFF])
    fill(model, 4, 16, [0x8000])
    assert_ok(model, opv("vmulhu", OPMVV, 5, 2, 3))
    assert_ok(model, opv("vmulhsu", OPMVV, 6, 2, 3))
    assert_ok(model, opv("vmulh", OPMVV, 7, 4, 4))
    assert_ok(model, opv("vmul", OPMVV, 8, 4, 4))
    assert read(model, 5, 16, 1) == [0xFFFE]
    assert read(model, 6, 16, 1) == [0xFFFF]
    assert read(model, 7, 16, 1) == [0x4000]
    assert read(model, 8, 16, 1) == [0]


def test_multiply_accumulate(model):
    configure(model, 32, 0, 2)
    fill(model, 1, 32, [100, 100])
    fill(model, 2, 32, [3, 0xFFFFFFFF])
    assert_ok(model, opv("vmacc", OPMVX, 1, 2, 11), rs1=7)
    assert read(model, 1, 32, 2) == [121, 93]
    assert_ok(model, opv("vnmsac", OPMVX, 1, 2, 11), rs1=7)
    assert read(model, 1, 32, 2) == [100, 100]


# REDUCTIONS, SLIDES, SCALAR MOVES


def test_reductions(model):
    configure(model, 8, 0, 64)
    fill(model, 2, 8, [0xFF] * 64)
    fill(model, 3, 16, [1])
    model.vregs[1][:] = b"\xaa" * 64
    assert_ok(model, opv("vwredsumu", OPIVV, 1, 2, 3))
    assert read(model, 1, 16, 2) == [64 * 255 + 1, 0xAAAA]
    fill(model, 3, 8, [0x80])
    assert_ok(model, opv("vredmax", OPMVV, 4, 2, 3))
    assert read(model, 4, 8, 1) == [0xFF]
    assert_ok(model, opv("vredsum", OPMVV, 5, 2, 3))
    assert read(model, 5, 8, 1) == [(0x80 + 64 * 0xFF) & 0xFF]


def test_masked_reduction_with_no_active_element_copies_vs1(model):
    configure(model, 16, 0, 8)
    fill(model, 2, 16, [7] * 8)
    fill(model, 3, 16, [1234])
    assert_ok(model, opv("vredsum", OPMVV, 0, 2, 3, vm=0))
    configure(model, 16, 3, 4)
    assert_ok(model, opv("vwredsumu", OPIVV, 1, 8, 3))   # LMUL 8 source, scalar result
    assert read(model, 0, 16, 1) == [1234]


def test_reduction_needs_vstart_zero(model):
    configure(model, 8, 0, 8)
    model.vstart = 2
    response = assert_illegal(model, opv("vredsum", OPMVV, 1, 2, 3))
    assert response.vstart == 2 and model.vstart == 2


def test_reduction_with_vl_zero_writes_nothing(model):
    configure(model, 8, 0, 0)
    fill(model, 3, 8, [9])
    assert_ok(model, opv("vredsum", OPMVV, 1, 2, 3))
    assert read(model, 1, 8, 1) == [0]


def test_vslidedown_reads_zero_above_vlmax(model):
    configure(model, 8, 0, 64)
    fill(model, 2, 8, list(range(1, 65)))
    model.vregs[3][:] = b"\x77" * 64
    assert_ok(model, opv("vslidedown", OPIVI, 1, 2, 30))
    assert read(model, 1, 8, 64) == list(range(31, 65)) + [0] * 30
    configure(model, 8, 0, 10)
    assert_ok(model, opv("vslidedown", OPIVX, 3, 2, 11), rs1=0xFFFFFFFF)
    assert read(model, 3, 8, 11) == [0] * 10 + [0x77]


def test_vslideup_keeps_elements_below_offset(model):
    configure(model, 16, 0, 6)
    fill(model, 1, 16, [9] * 6)
    fill(model, 2, 16, [1, 2, 3, 4, 5, 6])
    assert_ok(model, opv("vslideup", OPIVI, 1, 2, 2))
    assert read(model, 1, 16, 6) == [9, 9, 1, 2, 3, 4]
    assert_illegal(model, opv("vslideup", OPIVI, 2, 2, 2))


def test_vmv_x_s_sign_extends_even_with_vl_zero(model):
    fill(model, 2, 16, [0x8001])
    configure(model, 16, 0, 0)
    assert model.execute(opv("vwxunary0", OPMVV, 10, 2, 0), 0, 0).data == 0xFFFF8001
    configure(model, 8, 0, 5)
    assert model.execute(opv("vwxunary0", OPMVV, 10, 2, 0), 0, 0).data == 1
    assert writes_rd(opv("vwxunary0", OPMVV, 10, 2, 0))
    assert_illegal(model, opv("vwxunary0", OPMVV, 10, 2, 0, vm=0))


def test_vmv_s_x_writes_element_zero_only_when_vl_nonzero(model):
    configure(model, 32, 0, 0)
    assert_ok(model, opv("vwxunary0", OPMVX, 1, 0, 11), rs1=0x12345678)
    assert read(model, 1, 32, 1) == [0]
    configure(model, 32, 3, 100)
    assert_ok(model, opv("vwxunary0", OPMVX, 1, 0, 11), rs1=0x12345678)
    assert read(model, 1, 32, 2) == [0x12345678, 0]


# CONFIGURATION AND CSRS


def test_vset_rules(model):
    assert model.execute(vsetvli(5, 10, vtype(8, 0)), 100, 0).data == 64
    assert model.vl == 64 and model.vtype == vtype(8, 0)
    assert model.execute(vsetvli(5, 0, vtype(32, 3)), 5, 0).data == 128
    assert model.execute(vsetvli(0, 0, vtype(8, 1)), 0, 0).data == 128
    assert model.vtype == vtype(8, 1)
    assert model.execute(vsetvli(0, 0, vtype(8, 0)), 0, 0).data == 0
    assert model.vtype == 0x80000000 and model.vl == 0
    assert model.execute(vsetivli(5, 31, vtype(16, 2, ta=1, ma=1)), 0, 0).data == 31
    assert model.read_csr(VTYPE) == 0xCA
    assert model.execute(vsetivli(5, 0, vtype(16, 2)), 0, 0).data == 0


@pytest.mark.parametrize("value", [vtype(8, 5), vtype(16, 7), vtype(64, 0), 0x100, 0x20, 0x4,
                                   0x80000000 | vtype(8, 0)])
def test_vset_illegal_vtype_sets_vill(model, value):
    configure(model, 8, 0, 8)
    model.vstart = 3
    assert model.execute(vsetvl(5, 10, 12), 8, value).data == 0
    assert model.vtype == 0x80000000 and model.vl == 0 and model.vstart == 0
    assert_illegal(model, opv("vadd", OPIVV, 1, 2, 3))
    assert not model.execute(csr(CSRRS, 5, 0, VTYPE), 0, 0).trap


def test_vset_keeping_vl_while_vill_sets_vill(model):
    assert model.execute(vsetvli(0, 0, vtype(8, 0)), 0, 0).data == 0
    assert model.vtype == 0x80000000 and model.vl == 0


def test_csr_rules(model):
    assert model.read_csr(VTYPE) == 0x80000000 and model.read_csr(VLENB) == 64
    assert model.execute(csr(CSRRWI, 5, 5, VCSR), 0, 0).data == 0
    assert (model.vxrm, model.vxsat) == (2, 1)
    assert model.execute(csr(CSRRC, 5, 10, VXRM), 2, 0).data == 2
    assert model.vxrm == 0
    assert model.execute(csr(CSRRW, 5, 10, VSTART), 0xFFFF, 0).data == 0
    assert model.vstart == 0x1FF
    assert model.execute(csr(CSRRS, 5, 0, VSTART), 0, 0).data == 0x1FF
    assert model.vstart == 0x1FF
    assert not model.execute(csr(CSRRS, 5, 0, VL), 0, 0).trap
    assert not model.execute(csr(CSRRCI, 5, 0, VLENB), 0, 0).trap
    for word in (csr(CSRRW, 0, 0, VL), csr(CSRRS, 5, 1, VTYPE), csr(CSRRWI, 5, 0, VLENB),
                 csr(CSRRS, 5, 0, 0x300), csr(CSRRS, 5, 0, 0x003)):
        response = assert_illegal(model, word)
        assert response.vstart == 0x1FF
    assert model.vstart == 0x1FF


def test_instruction_resets_vstart_and_skips_prestart(model):
    configure(model, 8, 0, 8)
    fill(model, 1, 8, [0xEE] * 8)
    fill(model, 2, 8, list(range(8)))
    model.execute(csr(CSRRWI, 0, 3, VSTART), 0, 0)
    assert_ok(model, opv("vadd", OPIVI, 1, 2, 1))
    assert read(model, 1, 8, 8) == [0xEE, 0xEE, 0xEE, 4, 5, 6, 7, 8]
    assert model.vstart == 0
    model.vstart = 20
    assert_ok(model, opv("vadd", OPIVI, 1, 2, 0))
    assert read(model, 1, 8, 8) == [0xEE, 0xEE, 0xEE, 4, 5, 6, 7, 8]
    assert model.vstart == 0


# ILLEGAL ENCODINGS


@pytest.mark.parametrize("sew, lmul_code, insn", [
    (8, 1, opv("vadd", OPIVV, 1, 2, 4)),                      # misaligned vd
    (8, 2, opv("vadd", OPIVV, 4, 2, 4)),                      # misaligned vs2
    (32, 0, opv("vwadd", OPMVV, 2, 4, 5)),                    # widening at SEW 32
    (8, 3, opv("vwadd", OPMVV, 0, 8, 16)),                    # widening at LMUL 8
    (8, 0, opv("vwadd", OPMVV, 2, 2, 5)),                     # source in the low half of vd
    (8, 0, opv("vnsrl", OPIVI, 3, 2, 1)),                     # vd in the high half of vs2
    (8, 0, opv("vadd", OPIVV, 0, 2, 3, vm=0)),                # masked write of v0
    (8, 0, opv("vdivu", OPMVV, 1, 2, 3)),                     # outside the subset
    (8, 0, opv("vssrl", OPIVV, 1, 2, 3)),
    (8, 0, (0x17 << 26) | (1 << 25) | (3 << 20) | (1 << 7) | 0x57),  # vmv.v.v with vs2 set
    (8, 0, (1 << 12) | (1 << 7) | 0x57),                      # OPFVV
    (8, 0, vmem(False, 1, 10, 64)),                           # EEW 64
    (8, 0, vmem(False, 1, 10, 8, nf=1)),                      # segment load
    (8, 0, vmem(False, 1, 10, 8, mop=3, rs2=2)),              # ordered indexed
    (8, 0, vmem(False, 1, 10, 8, rs2=0x10)),                  # fault-only-first
    (8, 2, vmem(False, 4, 10, 32)),                           # EMUL 16
    (8, 0, vmem(False, 1, 10, 16)),                           # EMUL 2 misaligned
    (8, 0, vmem(False, 0, 10, 8, vm=0)),                      # masked load into v0
    (32, 0, opv("vwredsumu", OPIVV, 1, 2, 3)),                # widening reduction at SEW 32
    (16, 3, vmem(False, 8, 10, 32, mop=1, rs2=4)),            # index EMUL 16
    (16, 1, vmem(False, 8, 10, 32, mop=1, rs2=2)),            # index group misaligned
])
def test_illegal_encodings(model, sew, lmul_code, insn):
    configure(model, sew, lmul_code, 4)
    assert_illegal(model, insn)
    assert model.vstart == 0


def test_legal_overlaps(model):
    configure(model, 8, 0, 4)
    assert_ok(model, opv("vwadd", OPMVV, 2, 3, 5))   # source in the high half of vd
    assert_ok(model, opv("vnsrl", OPIVI, 2, 2, 1))   # vd in the low half of vs2
    assert_ok(model, opv("vredsum", OPMVV, 0, 2, 3, vm=0))
    configure(model, 16, 3, 4)
    assert_ok(model, opv("vwredsumu", OPIVV, 1, 8, 3))   # LMUL 8 source, scalar result


def test_classify_and_writes_rd():
    assert classify(opv("vadd", OPIVV, 1, 2, 3)) == "alu"
    assert classify(opv("vnclip", OPIVI, 1, 2, 3)) == "alu"
    assert classify(opv("vsmul", OPIVV, 1, 2, 3)) == "mul"
    assert classify(opv("vmacc", OPMVV, 1, 2, 3)) == "mul"
    assert classify(opv("vredsum", OPMVV, 1, 2, 3)) == "rdp"
    assert classify(opv("vslideup", OPIVX, 1, 2, 3)) == "rdp"
    assert classify(opv("vwxunary0", OPMVX, 1, 0, 3)) == "rdp"
    assert classify(vmem(True, 1, 10, 16, mop=2, rs2=11)) == "lsu"
    assert classify(vsetvli(5, 10, 0)) == "cfg"
    assert classify(csr(CSRRS, 5, 0, VL)) == "cfg"
    assert classify(opv("vdivu", OPMVV, 1, 2, 3)) == "illegal"
    assert classify(opv("vmsltu", OPIVI, 1, 2, 3)) == "illegal"
    assert writes_rd(vsetvl(5, 10, 11)) and writes_rd(csr(CSRRW, 0, 10, VXRM))
    assert not writes_rd(opv("vadd", OPIVV, 1, 2, 3))


# LOADS AND STORES


def test_masked_unit_stride_load(model):
    model.mem.write(0x1000, bytes(range(1, 17)))
    configure(model, 16, 0, 8)
    model.vregs[0][0] = 0b10010110
    fill(model, 1, 16, [0xAAAA] * 8)
    assert_ok(model, vmem(False, 1, 10, 16, vm=0), rs1=0x1000)
    assert read(model, 1, 16, 8) == [0xAAAA, 0x0403, 0x0605, 0xAAAA, 0x0A09, 0xAAAA, 0xAAAA, 0x100F]


def test_strided_and_indexed_accesses(model):
    model.mem.write(0x2000, bytes(range(64)))
    configure(model, 8, 0, 4)
    assert_ok(model, vmem(False, 1, 10, 8, mop=2, rs2=11), rs1=0x2010, rs2=(-3) & 0xFFFFFFFF)
    assert read(model, 1, 8, 4) == [0x10, 0x0D, 0x0A, 0x07]
    configure(model, 32, 0, 3)
    fill(model, 2, 32, [8, 0, 0xFFFFFFFC])
    assert_ok(model, vmem(False, 3, 10, 32, mop=1, rs2=2), rs1=0x2004)
    assert read(model, 3, 32, 3) == [0x0F0E0D0C, 0x07060504, 0x03020100]
    assert_ok(model, vmem(True, 3, 10, 32, mop=2, rs2=11), rs1=0x3000, rs2=8)
    assert model.mem.read(0x3000, 20) == bytes.fromhex("0c0d0e0f000000000405060700000000") + bytes(range(4))


def test_misaligned_element_traps_at_its_index(model):
    configure(model, 16, 0, 4)
    fill(model, 1, 16, [0xAAAA] * 4)
    response = model.execute(vmem(False, 1, 10, 16, mop=2, rs2=11), 0x1000, 3)
    assert (response.trap, response.cause, response.data, response.vstart) == (True, 4, 0x1003, 1)
    assert model.vstart == 1 and model.vl == 4
    assert read(model, 1, 16, 4) == [0, 0xAAAA, 0xAAAA, 0xAAAA]
    model.vregs[0][0] = 0b0001
    model.vstart = 0
    assert_ok(model, vmem(True, 1, 10, 16, mop=2, rs2=11, vm=0), rs1=0x1000, rs2=3)
    response = model.execute(vmem(True, 2, 10, 32, mop=2, rs2=4), 0x1002, 4)
    assert (response.cause, response.data, response.vstart) == (6, 0x1002, 0)
    # a unit-stride access at an unaligned base moves whole beats and does not trap
    fill(model, 2, 32, [0x11223344, 0x55667788, 0x99AABBCC, 0xDDEEFF00])
    assert_ok(model, vmem(True, 2, 10, 32), rs1=0x2002)
    assert model.mem.read(0x2002, 16) == bytes.fromhex("4433221188776655ccbbaa9900ffeedd")


def test_store_access_fault_is_precise_and_restartable(model):
    configure(model, 32, 0, 4)
    fill(model, 1, 32, [1, 2, 3, 4])
    model.fault_addresses = {0x4009}
    response = model.execute(vmem(True, 1, 10, 32), 0x4000, 0)
    assert (response.cause, response.data, response.vstart) == (7, 0x4008, 2)
    assert model.mem.read(0x4000, 16) == bytes.fromhex("01000000020000000000000000000000")
    model.fault_addresses = set()
    assert_ok(model, vmem(True, 1, 10, 32), rs1=0x4000)
    assert model.mem.read(0x4000, 16) == bytes.fromhex("01000000020000000300000004000000")
    assert model.vstart == 0


def test_load_access_fault(model):
    configure(model, 8, 0, 16)
    model.fault_addresses = {0x500F}
    response = model.execute(vmem(False, 1, 10, 8), 0x5000, 0)
    assert (response.cause, response.data, response.vstart) == (5, 0x500F, 15)


# SCALAR CORE


def _program(words):
    memory = SparseMemory()
    memory.write(0x100, b"".join(word.to_bytes(4, "little") for word in words))
    return memory


ADDI_A0_5 = 0x00500513
ADDI_A7_93 = 0x05D00893
ECALL = 0x00000073


def test_iss_hands_vector_instructions_to_the_model():
    words = [ADDI_A0_5, vsetvli(11, 10, vtype(8, 0)), csr(CSRRS, 12, 0, VLENB),
             ADDI_A7_93, 0x00B00533, ECALL]  # add a0, x0, a1
    memory = _program(words)
    iss, vector = Rv32Iss(memory, 0x100), RvvModel(memory)
    requests = []
    while not iss.halted:
        request = iss.step()
        if request is not None:
            requests.append(request)
            iss.complete(request, vector.execute(request.insn, request.rs1_value, request.rs2_value))
    assert [request.rd for request in requests] == [11, 12]
    assert requests[0].rs1_value == 5
    assert iss.x[11] == 5 and iss.x[12] == 64 and iss.exit_code == 5 and iss.retired == 6


def test_iss_raises_on_vector_trap_without_retiring():
    memory = _program([opv("vadd", OPIVV, 1, 2, 3)])
    iss, vector = Rv32Iss(memory, 0x100), RvvModel(memory)
    request = iss.step()
    with pytest.raises(VectorTrap) as trap:
        iss.complete(request, vector.execute(request.insn, 0, 0))
    assert trap.value.resp.cause == 2 and iss.pc == 0x100 and iss.retired == 0


def test_iss_rejects_unknown_instructions():
    iss = Rv32Iss(_program([0x00100073]), 0x100)  # ebreak
    with pytest.raises(ScalarError):
        iss.step()
    iss = Rv32Iss(_program([0x0000A007]), 0x100)  # flw
    with pytest.raises(ScalarError):
        iss.step()


# QEMU COMPARISON


def test_parse_log_rejects_unknown_lines(tmp_path):
    log = tmp_path / "bad.log"
    log.write_text(" pc       00010074\n mystery  00000001\n")
    with pytest.raises(CompareError):
        list(parse_log(log))


@pytest.mark.parametrize("source", case_sources(), ids=lambda path: path.stem)
def test_program_matches_qemu(source):
    elf = build_case(source, DEFAULT_BUILD)
    image = load_elf(elf, SparseMemory())
    assert "main" in image.symbols and image.entry == image.symbols["_start"]
    result = compare_case(elf, DEFAULT_BUILD)
    assert result.passed, result.message
    assert sum(result.groups.values()) > 0
