/* ===========================================================================
 * frp_regs.h : root port register offsets, fields and resets
 * =========================================================================== */

#ifndef FRP_REGS_H
#define FRP_REGS_H

/* ===========================================================================
 * Identification and control
 * =========================================================================== */

#define FRP_ID                         0x000u
#define FRP_ID_RESET                   0x00465250u

#define FRP_VERSION                    0x004u
#define FRP_VERSION_RESET              0x00010001u
#define FRP_VERSION_MINOR_SHIFT        0u
#define FRP_VERSION_MINOR_MASK         0x0000FFFFu
#define FRP_VERSION_MAJOR_SHIFT        16u
#define FRP_VERSION_MAJOR_MASK         0xFFFF0000u

#define FRP_CTRL                       0x010u
#define FRP_CTRL_RESET                 0x0000221Fu
#define FRP_CTRL_TAG10_EN              (1u << 0)
#define FRP_CTRL_RO_EN                 (1u << 1)
#define FRP_CTRL_IDO_EN                (1u << 2)
#define FRP_CTRL_CFG_UR_ONES           (1u << 3)
#define FRP_CTRL_AUTO_RESTART          (1u << 4)
#define FRP_CTRL_FATAL_MSG_CONTAIN     (1u << 5)
#define FRP_CTRL_MRRS_SHIFT            8u
#define FRP_CTRL_MRRS_MASK             0x00000700u
#define FRP_CTRL_MPS_SHIFT             12u
#define FRP_CTRL_MPS_MASK              0x00007000u
#define FRP_CTRL_RELEASE               (1u << 16)
#define FRP_CTRL_RETRAIN               (1u << 17)

#define FRP_MRRS_128                   0u
#define FRP_MRRS_256                   1u
#define FRP_MRRS_512                   2u
#define FRP_MRRS_1024                  3u
#define FRP_MRRS_2048                  4u
#define FRP_MRRS_4096                  5u

#define FRP_MPS_128                    0u
#define FRP_MPS_256                    1u
#define FRP_MPS_512                    2u

#define FRP_ROOT_ID                    0x014u
#define FRP_ROOT_ID_RESET              0x00000000u
#define FRP_ROOT_ID_MASK               0x0000FFFFu

/* ===========================================================================
 * Link and containment status
 * =========================================================================== */

#define FRP_LINK_STATUS                0x018u
#define FRP_LINK_STATUS_RESET          0x00000000u
#define FRP_LINK_STATUS_DL_STATE_SHIFT 0u
#define FRP_LINK_STATUS_DL_STATE_MASK  0x00000003u
#define FRP_LINK_STATUS_DL_UP          (1u << 2)
#define FRP_LINK_STATUS_LINK_IDLE      (1u << 3)
#define FRP_LINK_STATUS_CTM_ACTIVE     (1u << 4)
#define FRP_LINK_STATUS_CTM_WAIT       (1u << 5)

#define FRP_DL_INACTIVE                0u
#define FRP_DL_INIT1                   1u
#define FRP_DL_INIT2                   2u
#define FRP_DL_ACTIVE                  3u

#define FRP_CTM_COUNT                  0x01Cu
#define FRP_CTM_COUNT_RESET            0x00000000u
#define FRP_CTM_COUNT_ENTERED_SHIFT    0u
#define FRP_CTM_COUNT_ENTERED_MASK     0x0000FFFFu
#define FRP_CTM_COUNT_RETRIG_SHIFT     16u
#define FRP_CTM_COUNT_RETRIG_MASK      0xFFFF0000u

/* ===========================================================================
 * Timers
 * =========================================================================== */

#define FRP_ACK_LATENCY                0x020u
#define FRP_ACK_LATENCY_RESET          0x00000080u
#define FRP_ACK_LATENCY_MASK           0x0000FFFFu

#define FRP_REPLAY_TIMEOUT             0x024u
#define FRP_REPLAY_TIMEOUT_RESET       0x00000400u
#define FRP_REPLAY_TIMEOUT_MASK        0x0000FFFFu

#define FRP_FC_RESEND                  0x028u
#define FRP_FC_RESEND_RESET            0x00000100u
#define FRP_FC_RESEND_MASK             0x0000FFFFu

#define FRP_INIT_TIMEOUT               0x02Cu
#define FRP_INIT_TIMEOUT_RESET         0x00010000u
#define FRP_INIT_TIMEOUT_MASK          0x00FFFFFFu

#define FRP_UPDFC_INTERVAL             0x030u
#define FRP_UPDFC_INTERVAL_RESET       0x00001000u
#define FRP_UPDFC_INTERVAL_MASK        0x0000FFFFu

#define FRP_CPL_TIMEOUT                0x034u
#define FRP_CPL_TIMEOUT_RESET          0x00000400u
#define FRP_CPL_TIMEOUT_MASK           0x0000FFFFu

#define FRP_QUARANTINE                 0x038u
#define FRP_QUARANTINE_RESET           0x00000004u
#define FRP_QUARANTINE_MASK            0x0000FFFFu

#define FRP_STARVE_LIMIT               0x03Cu
#define FRP_STARVE_LIMIT_RESET         0x00000000u
#define FRP_STARVE_LIMIT_MASK          0x00FFFFFFu

#define FRP_TICK_CYCLES                1024u

/* ===========================================================================
 * Address windows
 * =========================================================================== */

#define FRP_MEM_BASE_LO                0x040u
#define FRP_MEM_BASE_HI                0x044u
#define FRP_MEM_LIMIT_LO               0x048u
#define FRP_MEM_LIMIT_HI               0x04Cu
#define FRP_MEM_OFFSET_LO              0x050u
#define FRP_MEM_OFFSET_HI              0x054u
#define FRP_IO_BASE_LO                 0x058u
#define FRP_IO_BASE_HI                 0x05Cu
#define FRP_IO_LIMIT_LO                0x060u
#define FRP_IO_LIMIT_HI                0x064u
#define FRP_ECAM_BASE_LO               0x068u
#define FRP_ECAM_BASE_HI               0x06Cu
#define FRP_ECAM_BUS                   0x070u
#define FRP_MSI_BASE_LO                0x078u
#define FRP_MSI_BASE_HI                0x07Cu
#define FRP_MSI_LIMIT_LO               0x080u
#define FRP_MSI_LIMIT_HI               0x084u

#define FRP_MEM_BASE_LO_RESET          0x00000000u
#define FRP_MEM_BASE_HI_RESET          0x00000000u
#define FRP_MEM_LIMIT_LO_RESET         0xFFFFFFFFu
#define FRP_MEM_LIMIT_HI_RESET         0x000000FFu
#define FRP_MEM_OFFSET_LO_RESET        0x00000000u
#define FRP_MEM_OFFSET_HI_RESET        0x00000000u
#define FRP_IO_BASE_LO_RESET           0x00000000u
#define FRP_IO_BASE_HI_RESET           0x00000200u
#define FRP_IO_LIMIT_LO_RESET          0x0000FFFFu
#define FRP_IO_LIMIT_HI_RESET          0x00000200u
#define FRP_ECAM_BASE_LO_RESET         0x00000000u
#define FRP_ECAM_BASE_HI_RESET         0x00000100u
#define FRP_ECAM_BUS_RESET             0x00000110u
#define FRP_MSI_BASE_LO_RESET          0xFEE00000u
#define FRP_MSI_BASE_HI_RESET          0x00000000u
#define FRP_MSI_LIMIT_LO_RESET         0xFEEFFFFFu
#define FRP_MSI_LIMIT_HI_RESET         0x00000000u

#define FRP_DISCARD_COUNT              0x088u
#define FRP_DISCARD_COUNT_RESET        0x00000000u
#define FRP_DISCARD_COUNT_OUT_SHIFT    0u
#define FRP_DISCARD_COUNT_OUT_MASK     0x0000FFFFu
#define FRP_DISCARD_COUNT_IN_SHIFT     16u
#define FRP_DISCARD_COUNT_IN_MASK      0xFFFF0000u

#define FRP_ECAM_BUS_BUSES_SHIFT       0u
#define FRP_ECAM_BUS_BUSES_MASK        0x000000FFu
#define FRP_ECAM_BUS_SECONDARY_SHIFT   8u
#define FRP_ECAM_BUS_SECONDARY_MASK    0x0000FF00u

/* ===========================================================================
 * Virtual channels
 * =========================================================================== */

#define FRP_VC_CTRL                    0x090u
#define FRP_VC_CTRL_RESET              0x00000100u
#define FRP_VC_CTRL_VC1_EN             (1u << 0)
#define FRP_VC_CTRL_TC_MAP_VC0_SHIFT   8u
#define FRP_VC_CTRL_TC_MAP_VC0_MASK    0x0000FF00u
#define FRP_VC_CTRL_TC_MAP_VC1_SHIFT   16u
#define FRP_VC_CTRL_TC_MAP_VC1_MASK    0x00FF0000u
#define FRP_VC_CTRL_WRITABLE           0x00FEFE01u

#define FRP_VC_ARB                     0x094u
#define FRP_VC_ARB_RESET               0x00000000u
#define FRP_VC_ARB_VC0_WEIGHT_SHIFT    0u
#define FRP_VC_ARB_VC0_WEIGHT_MASK     0x0000003Fu
#define FRP_VC_ARB_VC1_WEIGHT_SHIFT    16u
#define FRP_VC_ARB_VC1_WEIGHT_MASK     0x003F0000u

#define FRP_VC1_SHARE                  0x098u
#define FRP_VC1_SHARE_RESET            0x00400020u
#define FRP_VC1_SHARE_ENTRIES_SHIFT    0u
#define FRP_VC1_SHARE_ENTRIES_MASK     0x000001FFu
#define FRP_VC1_SHARE_BEATS_SHIFT      16u
#define FRP_VC1_SHARE_BEATS_MASK       0x01FF0000u
#define FRP_VC1_SHARE_ENTRIES_MAX      256u
#define FRP_VC1_SHARE_BEATS_MAX        448u

#define FRP_VC_STATUS                  0x09Cu
#define FRP_VC_STATUS_RESET            0x00000010u
#define FRP_VC_STATUS_VC1_READY        (1u << 0)
#define FRP_VC_STATUS_VC1_PENDING      (1u << 1)
#define FRP_VC_STATUS_VC1_STATE_SHIFT  2u
#define FRP_VC_STATUS_VC1_STATE_MASK   0x0000000Cu
#define FRP_VC_STATUS_VC1_IDLE         (1u << 4)

#define FRP_VC_OFF                     0u
#define FRP_VC_INIT1                   1u
#define FRP_VC_INIT2                   2u
#define FRP_VC_READY                   3u

#define FRP_VC_DISCARD                 0x0A0u
#define FRP_VC_DISCARD_RESET           0x00000000u
#define FRP_VC_DISCARD_COUNT_MASK      0x0000FFFFu

/* ===========================================================================
 * Errors
 * =========================================================================== */

#define FRP_ERR_STATUS                 0x100u
#define FRP_ERR_MASK                   0x104u
#define FRP_ERR_SEVERITY               0x108u
#define FRP_ROOT_STATUS                0x10Cu
#define FRP_HDR_LOG_CTRL               0x110u
#define FRP_PME_STATUS                 0x114u
#define FRP_INTX_STATUS                0x118u
#define FRP_HDR_LOG_DW(k)              (0x120u + 4u * (unsigned)(k))
#define FRP_ERR_COUNT(e)               (0x180u + 4u * (unsigned)(e))

#define FRP_ERR_STATUS_RESET           0x00000000u
#define FRP_ERR_MASK_RESET             0x00000000u
#define FRP_ERR_SEVERITY_RESET         0x01040760u
#define FRP_ERR_SEVERITY_WRITABLE      0x0186FF60u
#define FRP_ERR_ALL                    0x01FFFFFFu
#define FRP_ERR_COUNT_MASK             0x0000FFFFu
#define FRP_ERRS                       25u

/* Error numbers: bit in status, mask and severity, index of the counter */
#define FRP_ERR_BAD_TLP                0u
#define FRP_ERR_BAD_DLLP               1u
#define FRP_ERR_REPLAY_TO              2u
#define FRP_ERR_REPLAY_ROLL            3u
#define FRP_ERR_DUP_TLP                4u
#define FRP_ERR_DLPE                   5u
#define FRP_ERR_SURPRISE               6u
#define FRP_ERR_INIT_TO                7u
#define FRP_ERR_RX_OVERFLOW            8u
#define FRP_ERR_FCPE                   9u
#define FRP_ERR_MALFORMED              10u
#define FRP_ERR_ECRC                   11u
#define FRP_ERR_POISONED               12u
#define FRP_ERR_UR                     13u
#define FRP_ERR_UNEXP_CPL              14u
#define FRP_ERR_CPL_TIMEOUT            15u
#define FRP_ERR_CPL_UR_CA              16u
#define FRP_ERR_AXI_M                  17u
#define FRP_ERR_STARVE                 18u
#define FRP_ERR_MSG_COR                19u
#define FRP_ERR_MSG_NONFATAL           20u
#define FRP_ERR_MSG_FATAL              21u
#define FRP_ERR_NULLIFIED              22u
#define FRP_ERR_VC_UNMAPPED            23u
#define FRP_ERR_VC_DISABLE             24u

/* Fixed classes, as bit masks over the error numbers */
#define FRP_ERR_CLASS_COR              0x0000000Fu
#define FRP_ERR_CLASS_UNCOR            0x0186FF60u
#define FRP_ERR_CLASS_COUNTED          0x00410090u
#define FRP_ERR_CLASS_MSG              0x00380000u

#define FRP_ROOT_STATUS_COR_RCVD       (1u << 0)
#define FRP_ROOT_STATUS_NONFATAL_RCVD  (1u << 1)
#define FRP_ROOT_STATUS_FATAL_RCVD     (1u << 2)

#define FRP_HDR_LOG_CTRL_VALID         (1u << 0)
#define FRP_HDR_LOG_CTRL_ERR_SHIFT     8u
#define FRP_HDR_LOG_CTRL_ERR_MASK      0x00001F00u

#define FRP_PME_STATUS_PME             (1u << 0)
#define FRP_INTX_STATUS_MASK           0x0000000Fu

/* ===========================================================================
 * Inbound firewall
 * =========================================================================== */

#define FRP_FW_WINDOWS                 16u
#define FRP_FW_STRIDE                  0x20u
#define FRP_FW_BASE_LO(n)              (0x200u + FRP_FW_STRIDE * (unsigned)(n))
#define FRP_FW_BASE_HI(n)              (0x204u + FRP_FW_STRIDE * (unsigned)(n))
#define FRP_FW_LIMIT_LO(n)             (0x208u + FRP_FW_STRIDE * (unsigned)(n))
#define FRP_FW_LIMIT_HI(n)             (0x20Cu + FRP_FW_STRIDE * (unsigned)(n))
#define FRP_FW_CTRL(n)                 (0x210u + FRP_FW_STRIDE * (unsigned)(n))

#define FRP_FW_PAGE_MASK               0xFFFFF000u
#define FRP_FW_CTRL_ENABLE             (1u << 0)
#define FRP_FW_CTRL_READ_EN            (1u << 1)
#define FRP_FW_CTRL_WRITE_EN           (1u << 2)

#define FRP_FW0_BASE_LO_RESET          0x00000000u
#define FRP_FW0_BASE_HI_RESET          0x00000000u
#define FRP_FW0_LIMIT_LO_RESET         0xFFFFFFFFu
#define FRP_FW0_LIMIT_HI_RESET         0xFFFFFFFFu
#define FRP_FW0_CTRL_RESET             0x00000007u
#define FRP_FWN_BASE_LO_RESET          0x00000000u
#define FRP_FWN_BASE_HI_RESET          0x00000000u
#define FRP_FWN_LIMIT_LO_RESET         0x00000FFFu
#define FRP_FWN_LIMIT_HI_RESET         0x00000000u
#define FRP_FWN_CTRL_RESET             0x00000000u

#endif /* FRP_REGS_H */
