/* ============================================================================
 * jf_pifo_regs.h : Jarafuel-PIFO register map for software
 * ============================================================================
 *
 * Hand-written from the interface specification, section 10. Offsets are byte
 * offsets from the base of the AXI4-Lite window, and every register is 32 bits.
 */

#ifndef JF_PIFO_REGS_H
#define JF_PIFO_REGS_H

/* ----------------------------------------------------------------------------
 * Global registers
 * ------------------------------------------------------------------------- */
#define JF_PIFO_REG_ID                  0x000u
#define JF_PIFO_REG_STATUS              0x004u
#define JF_PIFO_REG_CONTROL             0x008u
#define JF_PIFO_REG_POLICY              0x00Cu
#define JF_PIFO_REG_QUEUE_COUNT         0x010u
#define JF_PIFO_REG_CREDIT_LIMIT        0x014u
#define JF_PIFO_REG_CREDIT_BAL          0x018u
#define JF_PIFO_REG_WFQ_SHIFT           0x01Cu
#define JF_PIFO_REG_WINDOW_BASE         0x020u
#define JF_PIFO_REG_ERROR               0x024u
#define JF_PIFO_REG_FREE_COUNT          0x028u
#define JF_PIFO_REG_TREE_COUNT          0x02Cu

/* Global counters, 32 bits, wrapping */
#define JF_PIFO_REG_CNT_ACCEPTED        0x040u
#define JF_PIFO_REG_CNT_QFULL           0x044u
#define JF_PIFO_REG_CNT_SFULL           0x048u
#define JF_PIFO_REG_CNT_BADQ            0x04Cu
#define JF_PIFO_REG_CNT_DISABLED        0x050u
#define JF_PIFO_REG_CNT_POPS            0x054u
#define JF_PIFO_REG_CNT_STALE           0x058u
#define JF_PIFO_REG_CNT_CLAMPS          0x05Cu
#define JF_PIFO_REG_CNT_FLUSHED         0x060u

/* ----------------------------------------------------------------------------
 * Per-queue registers, acting on the queue held in QSEL
 * ------------------------------------------------------------------------- */
#define JF_PIFO_REG_QSEL                0x080u
#define JF_PIFO_REG_QCTRL               0x084u
#define JF_PIFO_REG_QCOST               0x088u
#define JF_PIFO_REG_QBUDGET             0x08Cu
#define JF_PIFO_REG_QCAP                0x090u
#define JF_PIFO_REG_QDEPTH              0x094u
#define JF_PIFO_REG_QDROPS              0x098u
#define JF_PIFO_REG_QPOPS               0x09Cu

/* ----------------------------------------------------------------------------
 * Fields
 * ------------------------------------------------------------------------- */
/* ID block code and version */
#define JF_PIFO_ID_CODE_MASK            0xFFFF0000u
#define JF_PIFO_ID_CODE_SHIFT           16
#define JF_PIFO_ID_VERSION_MASK         0x0000FFFFu
#define JF_PIFO_ID_VERSION_SHIFT        0
#define JF_PIFO_ID_MAJOR_MASK           0x0000FF00u
#define JF_PIFO_ID_MAJOR_SHIFT          8
#define JF_PIFO_ID_MINOR_MASK           0x000000FFu
#define JF_PIFO_ID_MINOR_SHIFT          0

#define JF_PIFO_STATUS_INIT_DONE        0x00000001u
#define JF_PIFO_STATUS_DRAINED          0x00000002u
#define JF_PIFO_STATUS_DRAIN_REQ        0x00000004u

#define JF_PIFO_CONTROL_DRAIN           0x00000001u

#define JF_PIFO_POLICY_MASK             0x00000007u
#define JF_PIFO_POLICY_SHIFT            0

#define JF_PIFO_QUEUE_COUNT_MASK        0x00007FFFu
#define JF_PIFO_QUEUE_COUNT_SHIFT       0

#define JF_PIFO_CREDIT_MASK             0x000FFFFFu
#define JF_PIFO_CREDIT_SHIFT            0
#define JF_PIFO_CREDIT_SIGN             0x00080000u

#define JF_PIFO_WFQ_SHIFT_MASK          0x0000000Fu
#define JF_PIFO_WFQ_SHIFT_SHIFT         0

#define JF_PIFO_WINDOW_KEY_MASK         0x0000FFFFu
#define JF_PIFO_WINDOW_KEY_SHIFT        0
#define JF_PIFO_WINDOW_VALID            0x00010000u

#define JF_PIFO_FREE_COUNT_MASK         0x0000FFFFu
#define JF_PIFO_TREE_COUNT_MASK         0x0000FFFFu

/* ERROR bits are cleared by writing one */
#define JF_PIFO_ERROR_POLICY            0x00000001u
#define JF_PIFO_ERROR_ENABLE            0x00000002u

/* QSEL above the last queue makes every per-queue access answer SLVERR */
#define JF_PIFO_QSEL_QUEUE_MASK         0x00003FFFu
#define JF_PIFO_QSEL_QUEUE_SHIFT        0

#define JF_PIFO_QCTRL_ENABLE            0x00000001u
#define JF_PIFO_QCTRL_PENDING           0x00000002u
#define JF_PIFO_QCTRL_FLUSHING          0x00000004u
#define JF_PIFO_QCTRL_STALE_MASK        0x00000030u
#define JF_PIFO_QCTRL_STALE_SHIFT       4
#define JF_PIFO_QCTRL_CLASS_MASK        0x00000700u
#define JF_PIFO_QCTRL_CLASS_SHIFT       8

#define JF_PIFO_QCOST_MASK              0x0000FFFFu
#define JF_PIFO_QBUDGET_MASK            0x0000FFFFu
#define JF_PIFO_QCAP_MASK               0x0000FFFFu
#define JF_PIFO_QDEPTH_MASK             0x0000FFFFu

/* ----------------------------------------------------------------------------
 * Reset values
 * ------------------------------------------------------------------------- */
#define JF_PIFO_ID_VALUE                0x4A460101u
#define JF_PIFO_ID_CODE                 0x4A46u
#define JF_PIFO_VERSION_MAJOR           1u
#define JF_PIFO_VERSION_MINOR           1u
#define JF_PIFO_RESET_STATUS            0x00000000u
#define JF_PIFO_RESET_CONTROL           0x00000000u
#define JF_PIFO_RESET_POLICY            0x00000000u
#define JF_PIFO_RESET_QUEUE_COUNT       16384u
#define JF_PIFO_RESET_CREDIT_LIMIT      1024u
#define JF_PIFO_RESET_CREDIT_BAL        1024u
#define JF_PIFO_RESET_WFQ_SHIFT         0u
#define JF_PIFO_RESET_WINDOW_BASE       0x00000000u
#define JF_PIFO_RESET_ERROR             0x00000000u
#define JF_PIFO_RESET_FREE_COUNT        32768u
#define JF_PIFO_RESET_TREE_COUNT        0u
#define JF_PIFO_RESET_QSEL              0u

/* Loaded into every queue by the initialization sweep */
#define JF_PIFO_RESET_QCTRL             0x00000001u
#define JF_PIFO_RESET_QCOST             1u
#define JF_PIFO_RESET_QBUDGET           0u
#define JF_PIFO_RESET_QCAP              0x0000FFFFu
#define JF_PIFO_RESET_QDEPTH            0u
#define JF_PIFO_RESET_QDROPS            0u
#define JF_PIFO_RESET_QPOPS             0u

/* ----------------------------------------------------------------------------
 * Codes
 * ------------------------------------------------------------------------- */

/* POLICY values */
#define JF_PIFO_POLICY_HOST             0u
#define JF_PIFO_POLICY_SP               1u
#define JF_PIFO_POLICY_WFQ              2u
#define JF_PIFO_POLICY_EDF              3u
#define JF_PIFO_POLICY_SRPT             4u

/* Enqueue response status, bits 32:30 of the response beat */
#define JF_PIFO_RSP_STATUS_SHIFT        30
#define JF_PIFO_RSP_STATUS_MASK         0x7u
#define JF_PIFO_ST_ACCEPT               0u
#define JF_PIFO_ST_QUEUE_FULL           1u
#define JF_PIFO_ST_STORE_FULL           2u
#define JF_PIFO_ST_BAD_QUEUE            3u
#define JF_PIFO_ST_DISABLED             4u

/* AXI4-Lite responses */
#define JF_PIFO_RESP_OKAY               0u
#define JF_PIFO_RESP_SLVERR             2u

/* Block sizes */
#define JF_PIFO_QUEUES                  16384u
#define JF_PIFO_DESCRIPTORS             32768u

#endif /* JF_PIFO_REGS_H */
