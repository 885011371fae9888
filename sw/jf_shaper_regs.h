/* ============================================================================
 * jf_shaper_regs.h : Jarafuel-PIEO shaper register map for software
 * ============================================================================
 *
 * Hand-written from the shaper interface specification, section 8. Offsets
 * are byte offsets from the base of the AXI4-Lite window, and every register
 * is 32 bits.
 */

#ifndef JF_SHAPER_REGS_H
#define JF_SHAPER_REGS_H

/* ----------------------------------------------------------------------------
 * Global registers
 * ------------------------------------------------------------------------- */
#define JF_SHP_REG_ID                   0x000u
#define JF_SHP_REG_STATUS               0x004u
#define JF_SHP_REG_CONTROL              0x008u
#define JF_SHP_REG_QUEUE_COUNT          0x00Cu
#define JF_SHP_REG_LIST_COUNT           0x010u
#define JF_SHP_REG_FREE_COUNT           0x014u
#define JF_SHP_REG_FLUSH_STATUS         0x018u

/* Global counters, 32 bits, wrapping */
#define JF_SHP_REG_CNT_ACCEPTED         0x040u
#define JF_SHP_REG_CNT_QFULL            0x044u
#define JF_SHP_REG_CNT_SFULL            0x048u
#define JF_SHP_REG_CNT_BADQ             0x04Cu
#define JF_SHP_REG_CNT_DISABLED         0x050u
#define JF_SHP_REG_CNT_SENT             0x054u
#define JF_SHP_REG_CNT_STALE            0x058u
#define JF_SHP_REG_CNT_SCRUBBED         0x05Cu
#define JF_SHP_REG_CNT_FLUSHED          0x060u

/* ----------------------------------------------------------------------------
 * Per-queue registers, acting on the queue held in QSEL
 * ------------------------------------------------------------------------- */
#define JF_SHP_REG_QSEL                 0x080u
#define JF_SHP_REG_QCTRL                0x084u
#define JF_SHP_REG_QGAP                 0x088u
#define JF_SHP_REG_QTAU                 0x08Cu
#define JF_SHP_REG_QCAP                 0x090u
#define JF_SHP_REG_QDEPTH               0x094u
#define JF_SHP_REG_QSENT                0x098u
#define JF_SHP_REG_QDROPPED             0x09Cu

/* ----------------------------------------------------------------------------
 * Fields
 * ------------------------------------------------------------------------- */
#define JF_SHP_ID_VALUE                 0x4A530001u
#define JF_SHP_VERSION_MAJOR            0u
#define JF_SHP_VERSION_MINOR            1u

#define JF_SHP_STATUS_INIT_DONE         (1u << 0)
#define JF_SHP_STATUS_FLUSHING          (1u << 1)
#define JF_SHP_STATUS_FLUSH_FULL        (1u << 2)
#define JF_SHP_CONTROL_PAUSE            (1u << 0)
#define JF_SHP_QCTRL_ENABLE             (1u << 0)
#define JF_SHP_QCTRL_PENDING            (1u << 1)
#define JF_SHP_QCTRL_FLUSHING           (1u << 2)

#define JF_SHP_QUEUES                   4096u
#define JF_SHP_DESCS                    16384u
#define JF_SHP_GAP_FRAC_BITS            12u

/* Response status codes, m_rsp_tdata bits 32:30 */
#define JF_SHP_ST_ACCEPT                0u
#define JF_SHP_ST_QUEUE_FULL            1u
#define JF_SHP_ST_STORE_FULL            2u
#define JF_SHP_ST_BAD_QUEUE             3u
#define JF_SHP_ST_DISABLED              4u

#endif /* JF_SHAPER_REGS_H */
