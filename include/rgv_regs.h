#ifndef RGV_REGS_H
#define RGV_REGS_H

/* Geometry */
#define RGV_VLEN 512u
#define RGV_VLENB 64u
#define RGV_ELEN 32u

/* Vector CSR numbers */
#define RGV_CSR_VSTART 0x008u
#define RGV_CSR_VXSAT 0x009u
#define RGV_CSR_VXRM 0x00Au
#define RGV_CSR_VCSR 0x00Fu
#define RGV_CSR_VL 0xC20u
#define RGV_CSR_VTYPE 0xC21u
#define RGV_CSR_VLENB 0xC22u

/* Writable CSR fields */
#define RGV_VSTART_MASK 0x1FFu
#define RGV_VXSAT_MASK 0x1u
#define RGV_VXRM_MASK 0x3u
#define RGV_VCSR_VXSAT_SHIFT 0
#define RGV_VCSR_VXRM_SHIFT 1
#define RGV_VCSR_MASK 0x7u

/* vtype fields */
#define RGV_VTYPE_VLMUL_SHIFT 0
#define RGV_VTYPE_VLMUL_MASK 0x7u
#define RGV_VTYPE_VSEW_SHIFT 3
#define RGV_VTYPE_VSEW_MASK 0x7u
#define RGV_VTYPE_VTA (1u << 6)
#define RGV_VTYPE_VMA (1u << 7)
#define RGV_VTYPE_VILL (1u << 31)
#define RGV_VTYPE_RESET RGV_VTYPE_VILL

/* Fixed-point rounding modes */
#define RGV_VXRM_RNU 0u
#define RGV_VXRM_RNE 1u
#define RGV_VXRM_RDN 2u
#define RGV_VXRM_ROD 3u

/* Trap causes in a response */
#define RGV_CAUSE_ILLEGAL_INSN 2u
#define RGV_CAUSE_LOAD_MISALIGNED 4u
#define RGV_CAUSE_LOAD_ACCESS 5u
#define RGV_CAUSE_STORE_MISALIGNED 6u
#define RGV_CAUSE_STORE_ACCESS 7u
#define RGV_CAUSE_VRF_UNCORRECTABLE 24u
#define RGV_CAUSE_CTRL_UNCORRECTABLE 25u

/* tval of cause 24: register-file word */
#define RGV_TVAL_EGA_SHIFT 5
#define RGV_TVAL_EGA_MASK 0x7Fu
#define RGV_TVAL_LANE_SHIFT 0
#define RGV_TVAL_LANE_MASK 0x3u
#define RGV_TVAL_REG(tval) ((((tval) >> RGV_TVAL_EGA_SHIFT) & RGV_TVAL_EGA_MASK) >> 2)
#define RGV_TVAL_EG(tval) (((tval) >> RGV_TVAL_EGA_SHIFT) & 0x3u)
#define RGV_TVAL_LANE(tval) (((tval) >> RGV_TVAL_LANE_SHIFT) & RGV_TVAL_LANE_MASK)

/* Response fields */
#define RGV_RESP_TAG_BITS 3
#define RGV_RESP_CAUSE_BITS 5
#define RGV_RESP_VSTART_BITS 9

#endif
