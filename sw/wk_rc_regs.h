#ifndef WK_RC_REGS_H
#define WK_RC_REGS_H

/* address map */
#define WK_ECAM_BASE 0xE0000000ull
#define WK_ECAM_SIZE 0x10000000ull
#define WK_REG_BASE  0xDFFF0000ull
#define WK_REG_SIZE  0x00010000ull

#define WK_ECAM_ADDR(bus, dev, fn, off)                                   \
  (WK_ECAM_BASE + ((unsigned long long)((bus) & 0xFFu) << 20) +           \
   ((unsigned long long)((dev) & 0x1Fu) << 15) +                          \
   ((unsigned long long)((fn) & 0x7u) << 12) + ((off) & 0xFFFu))

/* bus 0 functions */
#define WK_NUM_ROOT_PORTS          8u
#define WK_HOST_BRIDGE_DEV         0u
#define WK_ROOT_PORT_DEV(port)     ((port) + 1u)
#define WK_ROOT_PORT_ID(port)      (WK_ROOT_PORT_DEV(port) << 3)
#define WK_HOST_BRIDGE_ID          0x0000u
#define WK_VENDOR_ID               0x1234u
#define WK_DEVICE_ID_HOST_BRIDGE   0x5740u
#define WK_DEVICE_ID_ROOT_PORT     0x5741u
#define WK_CLASS_HOST_BRIDGE       0x060000u
#define WK_CLASS_ROOT_PORT         0x060400u
#define WK_REVISION_ID             0x01u

/* type 1 header */
#define WK_CFG_VENDOR_ID           0x000u
#define WK_CFG_DEVICE_ID           0x002u
#define WK_CFG_COMMAND             0x004u
#define WK_CFG_STATUS              0x006u
#define WK_CFG_REVISION_ID         0x008u
#define WK_CFG_CLASS_CODE          0x009u
#define WK_CFG_CACHE_LINE_SIZE     0x00Cu
#define WK_CFG_HEADER_TYPE         0x00Eu
#define WK_CFG_BAR0                0x010u
#define WK_CFG_BAR1                0x014u
#define WK_CFG_PRIMARY_BUS         0x018u
#define WK_CFG_SECONDARY_BUS       0x019u
#define WK_CFG_SUBORDINATE_BUS     0x01Au
#define WK_CFG_IO_BASE             0x01Cu
#define WK_CFG_IO_LIMIT            0x01Du
#define WK_CFG_SECONDARY_STATUS    0x01Eu
#define WK_CFG_MEM_BASE            0x020u
#define WK_CFG_MEM_LIMIT           0x022u
#define WK_CFG_PREF_BASE           0x024u
#define WK_CFG_PREF_LIMIT          0x026u
#define WK_CFG_PREF_BASE_UPPER     0x028u
#define WK_CFG_PREF_LIMIT_UPPER    0x02Cu
#define WK_CFG_IO_UPPER            0x030u
#define WK_CFG_CAP_PTR             0x034u
#define WK_CFG_EXP_ROM             0x038u
#define WK_CFG_INT_LINE            0x03Cu
#define WK_CFG_INT_PIN             0x03Du
#define WK_CFG_BRIDGE_CONTROL      0x03Eu

#define WK_CMD_MEM_ENABLE          (1u << 1)
#define WK_CMD_BUS_MASTER          (1u << 2)
#define WK_CMD_PARITY_RESPONSE     (1u << 6)
#define WK_CMD_SERR_ENABLE         (1u << 8)
#define WK_CMD_INT_DISABLE         (1u << 10)
#define WK_STATUS_CAP_LIST         (1u << 4)
#define WK_HEADER_TYPE_BRIDGE      0x01u
#define WK_CAP_PTR_VALUE           0x40u

/* memory and prefetchable windows hold address bits 31:20 in bits 15:4 */
#define WK_WINDOW_ADDR_SHIFT       16
#define WK_WINDOW_ADDR_MASK        0xFFF0u
#define WK_PREF_64BIT              0x1u

#define WK_BRIDGE_PARITY_RESPONSE  (1u << 0)
#define WK_BRIDGE_SERR_ENABLE      (1u << 1)
#define WK_BRIDGE_SEC_BUS_RESET    (1u << 6)

/* power management capability */
#define WK_PM_CAP                  0x040u
#define WK_PM_CAP_ID               0x01u
#define WK_PM_PMC                  0x042u
#define WK_PM_PMCSR                0x044u
#define WK_PMCSR_STATE_SHIFT       0
#define WK_PMCSR_STATE_MASK        0x3u
#define WK_PMCSR_STATE_D0          0x0u
#define WK_PMCSR_STATE_D3HOT       0x3u
#define WK_PMCSR_NO_SOFT_RESET     (1u << 3)

/* msi capability */
#define WK_MSI_CAP                 0x048u
#define WK_MSI_CAP_ID              0x05u
#define WK_MSI_CONTROL             0x04Au
#define WK_MSI_ADDR_LO             0x04Cu
#define WK_MSI_ADDR_HI             0x050u
#define WK_MSI_DATA                0x054u
#define WK_MSI_CONTROL_ENABLE      (1u << 0)
#define WK_MSI_CONTROL_MMC_SHIFT   1
#define WK_MSI_CONTROL_MMC_MASK    (0x7u << 1)
#define WK_MSI_CONTROL_MME_SHIFT   4
#define WK_MSI_CONTROL_MME_MASK    (0x7u << 4)
#define WK_MSI_CONTROL_64BIT       (1u << 7)

/* pci express capability */
#define WK_PCIE_CAP                0x060u
#define WK_PCIE_CAP_ID             0x10u
#define WK_PCIE_CAPS               0x062u
#define WK_PCIE_DEVCAP             0x064u
#define WK_PCIE_DEVCTL             0x068u
#define WK_PCIE_DEVSTA             0x06Au
#define WK_PCIE_LNKCAP             0x06Cu
#define WK_PCIE_LNKCTL             0x070u
#define WK_PCIE_LNKSTA             0x072u
#define WK_PCIE_SLTCAP             0x074u
#define WK_PCIE_SLTCTL             0x078u
#define WK_PCIE_SLTSTA             0x07Au
#define WK_PCIE_RTCTL              0x07Cu
#define WK_PCIE_RTCAP              0x07Eu
#define WK_PCIE_RTSTA              0x080u
#define WK_PCIE_DEVCAP2            0x084u
#define WK_PCIE_DEVCTL2            0x088u
#define WK_PCIE_DEVSTA2            0x08Au
#define WK_PCIE_LNKCAP2            0x08Cu
#define WK_PCIE_LNKCTL2            0x090u
#define WK_PCIE_LNKSTA2            0x092u

#define WK_PCIE_CAPS_VALUE         0x0042u
#define WK_DEVCAP_MPS_SHIFT        0
#define WK_DEVCAP_MPS_MASK         0x7u
#define WK_DEVCAP_EXT_TAG          (1u << 5)
#define WK_DEVCAP_ROLE_BASED_ERR   (1u << 15)
#define WK_DEVCAP_VALUE            0x00008022u

#define WK_DEVCTL_COR_REPORT       (1u << 0)
#define WK_DEVCTL_NONFATAL_REPORT  (1u << 1)
#define WK_DEVCTL_FATAL_REPORT     (1u << 2)
#define WK_DEVCTL_UR_REPORT        (1u << 3)
#define WK_DEVCTL_RELAXED_ORDER    (1u << 4)
#define WK_DEVCTL_MPS_SHIFT        5
#define WK_DEVCTL_MPS_MASK         (0x7u << 5)
#define WK_DEVCTL_EXT_TAG          (1u << 8)
#define WK_DEVCTL_NO_SNOOP         (1u << 11)
#define WK_DEVCTL_MRRS_SHIFT       12
#define WK_DEVCTL_MRRS_MASK        (0x7u << 12)
#define WK_DEVCTL_RESET            0x2910u
#define WK_MPS_128                 0x0u
#define WK_MPS_256                 0x1u
#define WK_MPS_512                 0x2u

#define WK_DEVSTA_COR              (1u << 0)
#define WK_DEVSTA_NONFATAL         (1u << 1)
#define WK_DEVSTA_FATAL            (1u << 2)
#define WK_DEVSTA_UR               (1u << 3)

#define WK_LNKCAP_SPEED_SHIFT      0
#define WK_LNKCAP_SPEED_MASK       0xFu
#define WK_LNKCAP_WIDTH_SHIFT      4
#define WK_LNKCAP_WIDTH_MASK       (0x3Fu << 4)
#define WK_LNKCAP_SURPRISE_DOWN    (1u << 19)
#define WK_LNKCAP_DLL_ACTIVE       (1u << 20)
#define WK_LNKCAP_PORT_SHIFT       24
#define WK_LNKCAP_PORT_MASK        (0xFFu << 24)
#define WK_LNKCAP_VALUE(port)      (((unsigned)(port) << 24) | 0x00180043u)

#define WK_LNKCTL_RCB_128          (1u << 3)
#define WK_LNKCTL_LINK_DISABLE     (1u << 4)
#define WK_LNKCTL_RETRAIN          (1u << 5)
#define WK_LNKCTL_COMMON_CLOCK     (1u << 6)
#define WK_LNKCTL_EXT_SYNCH        (1u << 7)

#define WK_LNKSTA_SPEED_SHIFT      0
#define WK_LNKSTA_SPEED_MASK       0xFu
#define WK_LNKSTA_WIDTH_SHIFT      4
#define WK_LNKSTA_WIDTH_MASK       (0x3Fu << 4)
#define WK_LNKSTA_TRAINING         (1u << 11)
#define WK_LNKSTA_DLL_ACTIVE       (1u << 13)
#define WK_LNKSTA_RESET            0x0001u

#define WK_RTCTL_SERR_COR          (1u << 0)
#define WK_RTCTL_SERR_NONFATAL     (1u << 1)
#define WK_RTCTL_SERR_FATAL        (1u << 2)
#define WK_RTCTL_PME_INT           (1u << 3)

#define WK_DEVCTL2_IDO_REQ         (1u << 8)
#define WK_DEVCTL2_IDO_CPL         (1u << 9)
#define WK_LNKCAP2_VALUE           0x0000000Eu
#define WK_LNKCTL2_TARGET_SHIFT    0
#define WK_LNKCTL2_TARGET_MASK     0xFu
#define WK_LNKCTL2_RESET           0x0003u

/* vendor-specific extended capability */
#define WK_VSEC_HEADER             0x100u
#define WK_VSEC_ID                 0x104u
#define WK_VSEC_ERR_STATUS         0x108u
#define WK_VSEC_ERR_MASK           0x10Cu
#define WK_VSEC_ERR_SEVERITY       0x110u
#define WK_VSEC_CONTAIN_ENABLE     0x114u
#define WK_VSEC_CONTAIN_CONTROL    0x118u
#define WK_VSEC_CONTAIN_STATUS     0x11Cu
#define WK_VSEC_HDR_LOG_STATUS     0x120u
#define WK_VSEC_HDR_LOG(dw)        (0x124u + 4u * (dw))
#define WK_VSEC_DISCARD_POSTED     0x134u
#define WK_VSEC_DISCARD_NONPOSTED  0x138u
#define WK_VSEC_DISCARD_COMPLETION 0x13Cu
#define WK_VSEC_DISCARD_REPLAY     0x140u
#define WK_VSEC_DISCARD_UNCORR     0x144u
#define WK_VSEC_MSG_DROPPED        0x148u

#define WK_VSEC_HEADER_VALUE       0x0001000Bu
#define WK_VSEC_ID_VALUE           0x04C10001u
#define WK_VSEC_LENGTH             0x04Cu

#define WK_CONTAIN_TRIGGER         (1u << 0)

#define WK_CONTAIN_CONTAINED       (1u << 0)
#define WK_CONTAIN_SEQ_ACTIVE      (1u << 1)
#define WK_CONTAIN_STEP_SHIFT      4
#define WK_CONTAIN_STEP_MASK       (0x7u << 4)
#define WK_CONTAIN_REASON_SHIFT    8
#define WK_CONTAIN_REASON_MASK     (0x1Fu << 8)
#define WK_CONTAIN_REASON_TRIGGER  0x1Fu
#define WK_CONTAIN_LINK_DISABLED   (1u << 16)
#define WK_CONTAIN_FORCED_SHIFT    20
#define WK_CONTAIN_FORCED_MASK     (0xFu << 20)
#define WK_CONTAIN_FORCED_FLUSH    (1u << 20)
#define WK_CONTAIN_FORCED_REASM    (1u << 21)
#define WK_CONTAIN_FORCED_TAGS     (1u << 22)
#define WK_CONTAIN_FORCED_ANSWER   (1u << 23)
#define WK_CONTAIN_INCOMPLETE      (1u << 24)

#define WK_CONTAIN_STEP_IDLE       0u
#define WK_CONTAIN_STEP_STOP       1u
#define WK_CONTAIN_STEP_FLUSH      2u
#define WK_CONTAIN_STEP_REASM      3u
#define WK_CONTAIN_STEP_TAGS       4u
#define WK_CONTAIN_STEP_LOG        5u
#define WK_CONTAIN_STEP_HELD       6u
#define WK_CONTAIN_STEP_ANSWER     7u

#define WK_HDR_LOG_FIRST_SHIFT     0
#define WK_HDR_LOG_FIRST_MASK      0x1Fu
#define WK_HDR_LOG_HAS_HEADER      (1u << 8)
#define WK_HDR_LOG_VALID           (1u << 31)

/* error classes, bit positions in the error registers */
#define WK_ERR_BAD_TLP             0
#define WK_ERR_BAD_DLLP            1
#define WK_ERR_REPLAY_ROLLOVER     2
#define WK_ERR_REPLAY_TIMEOUT      3
#define WK_ERR_CORR_INTERNAL       4
#define WK_ERR_MSG_COR             5
#define WK_ERR_DL_PROTOCOL         8
#define WK_ERR_SURPRISE_DOWN       9
#define WK_ERR_POISONED            10
#define WK_ERR_FC_PROTOCOL         11
#define WK_ERR_CPL_TIMEOUT         12
#define WK_ERR_COMPLETER_ABORT     13
#define WK_ERR_UNEXPECTED_CPL      14
#define WK_ERR_RCV_OVERFLOW        15
#define WK_ERR_MALFORMED           16
#define WK_ERR_UNSUPPORTED         17
#define WK_ERR_UNCORR_INTERNAL     18
#define WK_ERR_CREDIT_STALL        19
#define WK_ERR_MSG_NONFATAL        20
#define WK_ERR_MSG_FATAL           21

#define WK_ERR_CORRECTABLE_MASK    0x0000003Fu
#define WK_ERR_VALID_MASK          0x003FFF3Fu
#define WK_ERR_SEVERITY_RESET      0x002D8B00u
#define WK_ERR_CONTAIN_RESET       0x002D8900u

/* block registers, offsets from WK_REG_BASE */
#define WK_REG_BLK_ID              0x000u
#define WK_REG_CPL_PRESCALE        0x010u
#define WK_REG_CPL_TIMEOUT         0x014u
#define WK_REG_CLAIM_WAIT          0x018u
#define WK_REG_STALL_LIMIT         0x01Cu
#define WK_REG_SCRUB_CONTROL       0x020u
#define WK_REG_SCRUB_PASSES        0x024u
#define WK_REG_ECC_CORRECTED       0x028u
#define WK_REG_ECC_UNCORRECTABLE   0x02Cu
#define WK_REG_ECC_LAST            0x030u
#define WK_REG_UPSET_STATUS        0x040u
#define WK_REG_UPSET_COUNT         0x044u
#define WK_REG_UPSET_LAST          0x048u
#define WK_REG_SCHED_TIMESLOTS     0x060u
#define WK_REG_SCHED_GRANTS        0x064u
#define WK_REG_SCHED_WEIGHT_SUM    0x068u
#define WK_REG_SCHED_REVOKED       0x06Cu
#define WK_REG_SCHED_CLAIMS        0x070u
#define WK_REG_INT_STATUS          0x080u
#define WK_REG_INT_ENABLE          0x084u
#define WK_REG_HOST_DISCARDS       0x090u
#define WK_REG_HOST_TIMEOUTS       0x094u
#define WK_REG_HOST_WRITE_ERRORS   0x098u
#define WK_REG_HOST_UNCORR         0x09Cu
#define WK_REG_PEER_AGE_LIMIT      0x0A0u
#define WK_REG_PEER_AGED           0x0A4u
#define WK_REG_PEER_AGED_LAST      0x0A8u
#define WK_REG_HOST_STALE          0x0B0u

#define WK_BLK_ID_VALUE            0x574B0001u
#define WK_CPL_PRESCALE_MASK       0x0000FFFFu
#define WK_CPL_PRESCALE_RESET      0x0000017Fu
#define WK_CPL_TIMEOUT_MASK        0x00FFFFFFu
#define WK_CPL_TIMEOUT_RESET       0x0000C350u
#define WK_CLAIM_WAIT_MASK         0x0000FFFFu
#define WK_CLAIM_WAIT_RESET        0x00000040u
#define WK_STALL_LIMIT_MASK        0x0000FFFFu
#define WK_STALL_LIMIT_RESET       0x0000FFFFu
#define WK_SCRUB_ENABLE            (1u << 0)
#define WK_PEER_AGE_LIMIT_MASK     0x00FFFFFFu
#define WK_PEER_AGE_LIMIT_RESET    0x000186A0u

#define WK_PEER_AGED_TAG_SHIFT     0
#define WK_PEER_AGED_TAG_MASK      0xFFu
#define WK_PEER_AGED_REQ_SHIFT     8
#define WK_PEER_AGED_REQ_MASK      (0xFFFFu << 8)
#define WK_PEER_AGED_PORT_SHIFT    24
#define WK_PEER_AGED_PORT_MASK     (0x7u << 24)
#define WK_PEER_AGED_VALID         (1u << 31)

#define WK_ECC_LAST_ADDR_SHIFT     0
#define WK_ECC_LAST_ADDR_MASK      0x1FFu
#define WK_ECC_LAST_MEM_SHIFT      12
#define WK_ECC_LAST_MEM_MASK       (0xFu << 12)
#define WK_ECC_LAST_PORT_SHIFT     16
#define WK_ECC_LAST_PORT_MASK      (0xFu << 16)
#define WK_ECC_LAST_UNCORR         (1u << 20)
#define WK_ECC_LAST_SCRUB          (1u << 21)
#define WK_ECC_LAST_VALID          (1u << 31)

#define WK_MEM_REPLAY              0u
#define WK_MEM_VOQ_BANK0           1u
#define WK_MEM_VOQ_BANK1           2u
#define WK_MEM_VOQ_FREE            3u
#define WK_MEM_VOQ_LINK            4u
#define WK_MEM_VOQ_DESC            5u
#define WK_MEM_POOL_BANK0          6u
#define WK_MEM_POOL_BANK1          7u
#define WK_MEM_RDBUF               8u
#define WK_MEM_DMABUF              9u

#define WK_UPSET_LAST_GROUP_SHIFT  0
#define WK_UPSET_LAST_GROUP_MASK   0x7u
#define WK_UPSET_LAST_PORT_SHIFT   8
#define WK_UPSET_LAST_PORT_MASK    (0xFu << 8)
#define WK_UPSET_LAST_VALID        (1u << 31)

#define WK_UPSET_NEXT_TRANSMIT_SEQ 0u
#define WK_UPSET_ACKD_SEQ          1u
#define WK_UPSET_NEXT_RCV_SEQ      2u
#define WK_UPSET_CONTAIN           3u
#define WK_UPSET_PRESCALER         4u
#define WK_UPSET_TIME_BASE         5u
#define WK_UPSET_EXPIRY_STAMP      6u
#define WK_UPSET_TAG_STATE         7u

#define WK_INT_PORT_ERROR(port)     (1u << (port))
#define WK_INT_PORT_CONTAINED(port) (1u << (8u + (port)))
#define WK_INT_HOST_ERROR           (1u << 16)
#define WK_INT_SCRUB_UNCORR         (1u << 17)
#define WK_INT_UPSET                (1u << 18)
#define WK_INT_HOST_WRITE_ERROR     (1u << 19)

#endif
