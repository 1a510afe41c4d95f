/* =============================================================================
 * chv_csr.h : Chimayo-VPU control and status registers
 * ============================================================================= */

#ifndef CHV_CSR_H
#define CHV_CSR_H

/* CSR addresses */
#define CHV_CSR_FFLAGS            0x001u
#define CHV_CSR_FRM               0x002u
#define CHV_CSR_FCSR              0x003u
#define CHV_CSR_VSTART            0x008u
#define CHV_CSR_VXSAT             0x009u
#define CHV_CSR_VXRM              0x00Au
#define CHV_CSR_VCSR              0x00Fu
#define CHV_CSR_VL                0xC20u
#define CHV_CSR_VTYPE             0xC21u
#define CHV_CSR_VLENB             0xC22u
#define CHV_CSR_VIMPL             0xFC0u

/* fflags and fcsr */
#define CHV_FFLAGS_NX             (1u << 0)
#define CHV_FFLAGS_UF             (1u << 1)
#define CHV_FFLAGS_OF             (1u << 2)
#define CHV_FFLAGS_DZ             (1u << 3)
#define CHV_FFLAGS_NV             (1u << 4)
#define CHV_FCSR_FFLAGS_MASK      0x1Fu
#define CHV_FCSR_FRM_SHIFT        5u
#define CHV_FCSR_FRM_MASK         (0x7u << CHV_FCSR_FRM_SHIFT)

/* frm */
#define CHV_FRM_RNE               0u
#define CHV_FRM_RTZ               1u
#define CHV_FRM_RDN               2u
#define CHV_FRM_RUP               3u
#define CHV_FRM_RMM               4u

/* vxrm and vcsr */
#define CHV_VXRM_RNU              0u
#define CHV_VXRM_RNE              1u
#define CHV_VXRM_RDN              2u
#define CHV_VXRM_ROD              3u
#define CHV_VCSR_VXSAT            (1u << 0)
#define CHV_VCSR_VXRM_SHIFT       1u
#define CHV_VCSR_VXRM_MASK        (0x3u << CHV_VCSR_VXRM_SHIFT)

/* vtype */
#define CHV_VTYPE_VLMUL_SHIFT     0u
#define CHV_VTYPE_VLMUL_MASK      (0x7u << CHV_VTYPE_VLMUL_SHIFT)
#define CHV_VTYPE_VSEW_SHIFT      3u
#define CHV_VTYPE_VSEW_MASK       (0x7u << CHV_VTYPE_VSEW_SHIFT)
#define CHV_VTYPE_VTA             (1u << 6)
#define CHV_VTYPE_VMA             (1u << 7)
#define CHV_VTYPE_VILL            (1u << 31)

/* vimpl, read only */
#define CHV_VIMPL_HART_ID_SHIFT   0u
#define CHV_VIMPL_HART_ID_MASK    (0xFFu << CHV_VIMPL_HART_ID_SHIFT)
#define CHV_VIMPL_VLENB_SHIFT     8u
#define CHV_VIMPL_VLENB_MASK      (0xFFu << CHV_VIMPL_VLENB_SHIFT)
#define CHV_VIMPL_ZVE32X          (1u << 16)
#define CHV_VIMPL_ZVFH            (1u << 17)
#define CHV_VIMPL_HALF_WIDTH      (1u << 24)

/* Geometry */
#define CHV_VLEN                  128u
#define CHV_ELEN                  32u
#define CHV_VLENB                 16u

#endif
