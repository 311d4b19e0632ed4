/* Monterosso-MIMO register map. */
#ifndef MTR_REGS_H
#define MTR_REGS_H

#include <stdint.h>

/* PAGES */
#define MTR_HOST_PAGE            0x0000u
#define MTR_TENANT_PAGE(t)       (0x1000u * ((t) + 1u))

/* HOST PAGE */
#define MTR_ID                   0x000u
#define MTR_ID_VALUE             0x4D545201u
#define MTR_PARAMS               0x004u
#define MTR_PARAMS_ANT_SHIFT     0
#define MTR_PARAMS_LAY_SHIFT     8
#define MTR_PARAMS_TEN_SHIFT     16
#define MTR_TEN_EN               0x008u
#define MTR_TEN_RST              0x00Cu
#define MTR_SYM_CYCLES           0x010u
#define MTR_SYM_CYCLES_RESET     11400u
#define MTR_HOST_IRQ_STATUS      0x014u
#define MTR_HOST_IRQ_ENABLE      0x018u
#define MTR_HOST_IRQ_LOCKSTEP    (1u << 0)
#define MTR_HOST_IRQ_CONFIG      (1u << 1)
#define MTR_LOCKSTEP_COUNT       0x01Cu
#define MTR_HOST_ERR_LOG         0x020u
#define MTR_HOST_ERR_COUNT       0x024u
#define MTR_TEN_STATUS           0x02Cu
#define MTR_TEN_STATUS_COUNTED(t) (1u << (t))
#define MTR_TEN_STATUS_BUSY(t)   (1u << (8u + (t)))

/* host block of tenant t */
#define MTR_HOST_TENANT(t)       (0x040u + 0x40u * (t))
#define MTR_CMEM_BASE(t)         (MTR_HOST_TENANT(t) + 0x00u)
#define MTR_CMEM_LIMIT(t)        (MTR_HOST_TENANT(t) + 0x04u)
#define MTR_AING_BASE(t)         (MTR_HOST_TENANT(t) + 0x08u)
#define MTR_AING_SIZE(t)         (MTR_HOST_TENANT(t) + 0x0Cu)
#define MTR_LING_BASE(t)         (MTR_HOST_TENANT(t) + 0x10u)
#define MTR_LING_SIZE(t)         (MTR_HOST_TENANT(t) + 0x14u)
#define MTR_EGR_BASE(t)          (MTR_HOST_TENANT(t) + 0x18u)
#define MTR_EGR_SIZE(t)          (MTR_HOST_TENANT(t) + 0x1Cu)
#define MTR_RSV(t)               (MTR_HOST_TENANT(t) + 0x20u)
#define MTR_FBUD(t)              (MTR_HOST_TENANT(t) + 0x24u)
#define MTR_RATE(t)              (MTR_HOST_TENANT(t) + 0x28u)

/* ingress memories, in vectors */
#define MTR_AING_DEPTH           2048u
#define MTR_LING_DEPTH           2048u

/* TENANT PAGE, offsets inside MTR_TENANT_PAGE(t) */
#define MTR_CFG_NPRB             0x000u
#define MTR_CFG_NPRB_RESET       273u
#define MTR_CFG_BUNDLE           0x004u
#define MTR_CFG_BUNDLE_RESET     1u
#define MTR_CFG_KINDS            0x008u
#define MTR_CFG_KINDS_RESET      0x1u
#define MTR_CFG_RHO              0x00Cu
#define MTR_CFG_FLOOR            0x010u
#define MTR_CFG_LLR_SCALE        0x014u
#define MTR_CFG_LLR_SCALE_RESET  0x0100u
#define MTR_CFG_UL_DEADLINE      0x018u
#define MTR_CFG_UL_DEADLINE_RESET 11400u
#define MTR_CFG_DL_LEAD          0x01Cu
#define MTR_CFG_ADMM_BUDGET      0x020u
#define MTR_CFG_AUTO_THR         0x024u
#define MTR_CFG_ZF_SIGMA2        0x028u
#define MTR_CFG_ZF_POWER         0x02Cu
#define MTR_COMMIT               0x03Cu
#define MTR_DESC0                0x040u
#define MTR_DESC1                0x044u
#define MTR_DESC2                0x048u
#define MTR_CQ_HEAD              0x050u
#define MTR_CQ_COUNT             0x054u
#define MTR_STATUS               0x058u
#define MTR_ERR_LOG              0x060u
#define MTR_ERR_COUNT            0x064u
#define MTR_CNT_ADMIT            0x080u
#define MTR_CNT_DONE             0x084u
#define MTR_CNT_REFUSED          0x088u
#define MTR_CNT_DROP             0x08Cu
#define MTR_CNT_EST_DROP         0x090u
#define MTR_CNT_PIVOT            0x094u
#define MTR_CNT_CMEM_FAULT       0x098u
#define MTR_CNT_ADMM_ITER        0x09Cu
#define MTR_CNT_ABORT(s)         (0x0A0u + 4u * (s))
#define MTR_IRQ_STATUS           0x0C0u
#define MTR_IRQ_ENABLE           0x0C4u
#define MTR_IRQ_COMPLETION       (1u << 0)
#define MTR_IRQ_ERROR            (1u << 1)
#define MTR_IRQ_PIVOT            (1u << 2)
#define MTR_IRQ_DL_REPORT        (1u << 3)
#define MTR_IRQ_DL_CLIP          (1u << 4)
#define MTR_CNT_AUTO_MMSE(b)     (0x0E0u + 8u * (b))
#define MTR_CNT_AUTO_ADMM(b)     (0x0E4u + 8u * (b))
#define MTR_RANK0                0x100u
#define MTR_RANK1                0x104u
#define MTR_DL_REPORT            0x110u
#define MTR_DL_REPORT_JID(r)     ((r) & 0xFu)
#define MTR_DL_REPORT_SEQ(r)     (((r) >> 16) & 0xFFFFu)

/* DOWNLINK, per antenna a */
#define MTR_DL_GAIN(a)           (0x400u + 4u * (a))
#define MTR_DL_GAIN_RESET        0x00004000u
#define MTR_DL_GAIN_FRAC         14
#define MTR_DL_GAIN_VALUE(i, q)  ((((uint32_t)(uint16_t)(q)) << 16) | (uint16_t)(i))
#define MTR_DL_CLIP(a)           (0x600u + 4u * (a))
#define MTR_DL_CLIP_MAX          0xFFFFu
#define MTR_DL_POWER(a)          (0x800u + 4u * (a))
#define MTR_DL_POWER_SHIFT       12

/* DESCRIPTOR FIELDS */
#define MTR_D0_TYPE_SHIFT        0
#define MTR_D0_TAG_SHIFT         8
#define MTR_D0_SLOT_SHIFT        16
#define MTR_D0_SYM_SHIFT         24
#define MTR_D1_PRB0_SHIFT        0
#define MTR_D1_NPRB_SHIFT        16
#define MTR_D2_MASK_SHIFT        0
#define MTR_D2_LAY_SHIFT         8
#define MTR_D2_KIND_SHIFT        16
#define MTR_D2_MOD_SHIFT         20
#define MTR_D2_ITER_SHIFT        24

#define MTR_JOB_EST              0u
#define MTR_JOB_UL               1u
#define MTR_JOB_DL               2u
#define MTR_KIND_MMSE            0u
#define MTR_KIND_ADMM            1u
#define MTR_KIND_AUTO            2u
#define MTR_KIND_ZF              3u
#define MTR_MOD_QPSK             0u
#define MTR_MOD_QAM16            1u
#define MTR_MOD_QAM64            2u
#define MTR_MOD_QAM256           3u

/* COMPLETION AND ERROR-LOG ENTRIES */
#define MTR_CQ_TAG(e)            ((e) & 0xFFu)
#define MTR_CQ_STATUS(e)         (((e) >> 8) & 0xFu)
#define MTR_CQ_TYPE(e)           (((e) >> 12) & 0x3u)
#define MTR_CQ_INFO(e)           (((e) >> 16) & 0x7FFFu)
#define MTR_CQ_VALID             (1u << 31)
#define MTR_EL_CODE(e)           ((e) & 0xFu)
#define MTR_EL_SRC(e)            (((e) >> 4) & 0xFu)
#define MTR_EL_TAG(e)            (((e) >> 8) & 0xFFu)
#define MTR_EL_INFO(e)           (((e) >> 16) & 0x7FFFu)
#define MTR_EL_VALID             (1u << 31)

/* job status */
#define MTR_ST_OK                0u
#define MTR_ST_MALFORMED         1u
#define MTR_ST_DEADLINE          2u
#define MTR_ST_OVERFLOW          3u
#define MTR_ST_LENGTH            4u
#define MTR_ST_PARTITION         5u
#define MTR_ST_RESET             6u
#define MTR_ST_NOT_READY         7u

/* push validation errors */
#define MTR_VE_NONE              0u
#define MTR_VE_TYPE              1u
#define MTR_VE_PRB               2u
#define MTR_VE_LAYERS            3u
#define MTR_VE_MODE              4u
#define MTR_VE_MOD               5u
#define MTR_VE_ITER              6u
#define MTR_VE_WINDOW            7u
#define MTR_VE_CMEM              8u
#define MTR_VE_ADMIT             9u
#define MTR_VE_FBUDGET           10u
#define MTR_VE_QFULL             11u
#define MTR_VE_CQ_ROOM           12u
#define MTR_VE_DISABLED          13u
#define MTR_VE_BUNDLE            14u

/* error-log sources */
#define MTR_EL_PUSH              0u
#define MTR_EL_JOB               1u
#define MTR_EL_PIVOT             2u
#define MTR_EL_CMEM              3u
#define MTR_EL_DROP              4u
#define MTR_EL_LOCKSTEP          5u
#define MTR_EL_CONFIG            6u

#endif
