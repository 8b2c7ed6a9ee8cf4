/* ============================================================================
 * atq_regs.h : Antequera-SF register map for software
 * ============================================================================
 */
#ifndef ATQ_REGS_H
#define ATQ_REGS_H

#include <stdint.h>

/* ----------------------------------------------------------------------------
 * Global registers
 * ----------------------------------------------------------------------------
 */
#define ATQ_REG_ID              0x0000u
#define ATQ_REG_CONFIG          0x0004u
#define ATQ_REG_CTRL            0x0008u
#define ATQ_REG_TAU             0x000Cu
#define ATQ_REG_DEPTH           0x0010u
#define ATQ_REG_CLASS_WT        0x0014u
#define ATQ_REG_PLANE_CTRL      0x0018u
#define ATQ_REG_PLANE_STAT      0x001Cu
#define ATQ_REG_AGING           0x0020u
#define ATQ_REG_LAG             0x0024u
#define ATQ_REG_GAP_AGE         0x0028u
#define ATQ_REG_INJ_CTRL        0x002Cu
#define ATQ_REG_INJ_BIT         0x0030u
#define ATQ_REG_IRQ_STATUS      0x0034u
#define ATQ_REG_IRQ_ENABLE      0x0038u
#define ATQ_REG_IN_DISABLE      0x0040u
#define ATQ_REG_OUT_DISABLE     0x0044u
#define ATQ_REG_IN_FLUSH        0x0048u
#define ATQ_REG_OUT_FLUSH       0x004Cu
#define ATQ_REG_PMON_WINDOW     0x0050u
#define ATQ_REG_PMON_THRESH     0x0054u
#define ATQ_REG_SB_COR          0x0058u
#define ATQ_REG_SB_UNC          0x005Cu
#define ATQ_REG_UNID_STAT       0x0060u

/* ----------------------------------------------------------------------------
 * Per-port registers
 * ----------------------------------------------------------------------------
 */
#define ATQ_PORT_BASE           0x1000u
#define ATQ_PORT_STRIDE         0x0100u
#define ATQ_P_VOQ_THRESH        0x00u
#define ATQ_P_CLASS_THRESH      0x04u
#define ATQ_P_PROT_BUCKET       0x14u
#define ATQ_P_SHAPER            0x18u
#define ATQ_P_CLASS_QUANTUM     0x1Cu
#define ATQ_P_IN_WEIGHT_LO      0x20u
#define ATQ_P_IN_WEIGHT_HI      0x24u
#define ATQ_P_QUOTA             0x40u

#define ATQ_PORT_REG(port, offset)   (ATQ_PORT_BASE + (port) * ATQ_PORT_STRIDE + (offset))
#define ATQ_CLASS_THRESH(port, cls)  ATQ_PORT_REG(port, ATQ_P_CLASS_THRESH + 4u * (cls))
#define ATQ_QUOTA(egress, ingress)   ATQ_PORT_REG(egress, ATQ_P_QUOTA + 4u * (ingress))

/* ----------------------------------------------------------------------------
 * Counter block
 * ----------------------------------------------------------------------------
 */
/* Read the low word first, it latches the high word for the next read. */
#define ATQ_CNT_BASE            0x8000u
#define ATQ_CNT_STRIDE          0x0200u
#define ATQ_CNT_LO(port, index) (ATQ_CNT_BASE + (port) * ATQ_CNT_STRIDE + 8u * (index))
#define ATQ_CNT_HI(port, index) (ATQ_CNT_LO(port, index) + 4u)

#define ATQ_EV_ADMIT_C0         0u
#define ATQ_EV_ADMIT(cls)       (ATQ_EV_ADMIT_C0 + (cls))
#define ATQ_EV_DROP_BASE        4u
#define ATQ_EV_DROP(reason)     (ATQ_EV_DROP_BASE + (reason))
#define ATQ_EV_ING_ECC_COR      13u
#define ATQ_EV_ING_ECC_UNC      14u
#define ATQ_EV_TWIN_WAIT        15u
#define ATQ_EV_TX_PKT_C0        16u
#define ATQ_EV_TX_PKT(cls)      (ATQ_EV_TX_PKT_C0 + (cls))
#define ATQ_EV_TX_CELLS         20u
#define ATQ_EV_RSQ_FAILED       21u
#define ATQ_EV_RSQ_LATE         22u
#define ATQ_EV_RSQ_GAP          23u
#define ATQ_EV_RSQ_ELIM         24u
#define ATQ_EV_RASM_DISC        25u
#define ATQ_EV_RASM_CRC         26u
#define ATQ_EV_EGR_ECC_COR      27u
#define ATQ_EV_EGR_ECC_UNC      28u
#define ATQ_EV_OUT_ERR_P0       29u
#define ATQ_EV_OUT_ERR_P1       30u
#define ATQ_EV_RX_PKT           31u
#define ATQ_EV_LAG_DROP         32u
#define ATQ_EV_TWIN_CANCEL      33u
#define ATQ_EV_ING_FLUSH        34u
#define ATQ_EV_DC_FLUSH         35u
#define ATQ_EV_RSQ_FLUSH        36u
#define ATQ_EV_RASM_FLUSH       37u
#define ATQ_EV_COUNT            40u

/* Drop reasons, added to ATQ_EV_DROP_BASE */
#define ATQ_DROP_VOQ            0u
#define ATQ_DROP_CLASS          1u
#define ATQ_DROP_FULL           2u
#define ATQ_DROP_OVERSIZE       3u
#define ATQ_DROP_TKEEP          4u
#define ATQ_DROP_DEST           5u
#define ATQ_DROP_IN_DIS         6u
#define ATQ_DROP_OUT_DIS        7u
#define ATQ_DROP_FLUSH          8u

/* ----------------------------------------------------------------------------
 * Fields
 * ----------------------------------------------------------------------------
 */
#define ATQ_CONFIG_PORTS_SHIFT       0u
#define ATQ_CONFIG_PORTS_MASK        0x0000001Fu
#define ATQ_CONFIG_VERSION_SHIFT     8u
#define ATQ_CONFIG_VERSION_MASK      0x0000FF00u

#define ATQ_CTRL_SCHED_EN            0x00000001u
#define ATQ_CTRL_SCHED_IDLE          0x00000002u

#define ATQ_TAU_MASK                 0x0000000Fu
#define ATQ_DEPTH_MASK               0x0000001Fu

#define ATQ_CLASS_WT_SHIFT(cls)      (4u * (cls))
#define ATQ_CLASS_WT_MASK(cls)       (0xFu << ATQ_CLASS_WT_SHIFT(cls))

#define ATQ_PLANE_CTRL_ENABLE_MASK   0x00000003u
#define ATQ_PLANE_STAT_SERVICE_SHIFT 0u
#define ATQ_PLANE_STAT_SERVICE_MASK  0x00000003u
#define ATQ_PLANE_STAT_EMPTY_SHIFT   4u
#define ATQ_PLANE_STAT_EMPTY_MASK    0x00000030u
#define ATQ_PLANE_STAT_QUAR_SHIFT    8u
#define ATQ_PLANE_STAT_QUAR_MASK     0x00000300u

#define ATQ_AGING_MASK               0x000000FFu
#define ATQ_AGING_MAX                20u
#define ATQ_LAG_MASK                 0x00000007u
#define ATQ_GAP_AGE_MASK             0x0000FFFFu

#define ATQ_INJ_CTRL_ENABLE          0x00000001u
#define ATQ_INJ_CTRL_PLANE           0x00000002u
#define ATQ_INJ_CTRL_INGRESS_SHIFT   4u
#define ATQ_INJ_CTRL_INGRESS_MASK    0x000000F0u
#define ATQ_INJ_CTRL_ALL             0x00000100u
#define ATQ_INJ_CTRL_COUNT_SHIFT     16u
#define ATQ_INJ_CTRL_COUNT_MASK      0xFFFF0000u
#define ATQ_INJ_BIT_MASK             0x000001FFu

#define ATQ_IRQ_PLANE0_ERR           (1u << 0)
#define ATQ_IRQ_PLANE1_ERR           (1u << 1)
#define ATQ_IRQ_PLANE0_DRN           (1u << 2)
#define ATQ_IRQ_PLANE1_DRN           (1u << 3)
#define ATQ_IRQ_ING_ECC              (1u << 4)
#define ATQ_IRQ_EGR_ECC              (1u << 5)
#define ATQ_IRQ_GAP                  (1u << 6)
#define ATQ_IRQ_READ_CRC             (1u << 7)
#define ATQ_IRQ_FLUSH_DONE           (1u << 8)
#define ATQ_IRQ_UNID                 (1u << 9)
#define ATQ_IRQ_ALL                  0x000003FFu

#define ATQ_PMON_WINDOW_MASK         0x0000FFFFu
#define ATQ_PMON_THRESH_MASK         0x000000FFu

#define ATQ_THRESH_MASK              0x000007FFu

#define ATQ_BUCKET_RATE_SHIFT        0u
#define ATQ_BUCKET_RATE_MASK         0x00000FFFu
#define ATQ_BUCKET_BURST_SHIFT       16u
#define ATQ_BUCKET_BURST_MASK        0xFFFF0000u

#define ATQ_QUANTUM_SHIFT(cls)       (8u * ((cls) - 1u))
#define ATQ_QUANTUM_MASK(cls)        (0xFFu << ATQ_QUANTUM_SHIFT(cls))

#define ATQ_IN_WEIGHT_SHIFT(ingress) (4u * ((ingress) % 8u))
#define ATQ_IN_WEIGHT_MASK(ingress)  (0xFu << ATQ_IN_WEIGHT_SHIFT(ingress))
#define ATQ_IN_WEIGHT_REG(ingress)   ((ingress) < 8u ? ATQ_P_IN_WEIGHT_LO : ATQ_P_IN_WEIGHT_HI)

#define ATQ_QUOTA_PROT_SHIFT         0u
#define ATQ_QUOTA_PROT_MASK          0x000007FFu
#define ATQ_QUOTA_OTHER_SHIFT        16u
#define ATQ_QUOTA_OTHER_MASK         0x07FF0000u
#define ATQ_QUOTA_VALUE(prot, other) \
  ((((uint32_t)(other) << ATQ_QUOTA_OTHER_SHIFT) & ATQ_QUOTA_OTHER_MASK) | \
   (((uint32_t)(prot) << ATQ_QUOTA_PROT_SHIFT) & ATQ_QUOTA_PROT_MASK))

/* ----------------------------------------------------------------------------
 * Limits of accepted values
 * ----------------------------------------------------------------------------
 */
#define ATQ_CELL_DEPTH               1024u
#define ATQ_SEQ_WINDOW(ports)        (ATQ_CELL_DEPTH / (ports))
#define ATQ_QUOTA_PROT_MIN           25u
#define ATQ_QUOTA_OTHER_MIN          24u
#define ATQ_QUOTA_SUM_MAX            ATQ_CELL_DEPTH

/* ----------------------------------------------------------------------------
 * Reset values
 * ----------------------------------------------------------------------------
 */
#define ATQ_ID_VALUE                 0x41545153u
#define ATQ_VERSION                  0x01u
#define ATQ_RST_CONFIG(ports)        ((uint32_t)(ports) | (ATQ_VERSION << ATQ_CONFIG_VERSION_SHIFT))
#define ATQ_RST_CTRL                 0x00000001u
#define ATQ_RST_TAU                  2u
#define ATQ_RST_DEPTH                4u
#define ATQ_RST_CLASS_WT             0x00002248u
#define ATQ_RST_PLANE_CTRL           0x00000003u
#define ATQ_RST_PLANE_STAT           0x00000033u
#define ATQ_RST_AGING                16u
#define ATQ_RST_LAG                  2u
#define ATQ_RST_GAP_AGE              256u
#define ATQ_RST_PMON_WINDOW          4096u
#define ATQ_RST_PMON_THRESH          4u
#define ATQ_RST_VOQ_THRESH           64u
#define ATQ_RST_CLASS_THRESH         256u
#define ATQ_RST_PROT_BUCKET          0x0C000280u
#define ATQ_RST_SHAPER               0x0C000500u
#define ATQ_RST_CLASS_QUANTUM        0x00181818u
#define ATQ_RST_IN_WEIGHT            0x11111111u

/* Quota reset values of the 16- and 8-port builds */
#define ATQ_RST_QUOTA_PROT_16        28u
#define ATQ_RST_QUOTA_OTHER_16       36u
#define ATQ_RST_QUOTA_PROT_8         48u
#define ATQ_RST_QUOTA_OTHER_8        80u

#endif
