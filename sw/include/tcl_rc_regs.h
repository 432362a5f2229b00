/* Tincal-RC register map */

#ifndef TCL_RC_REGS_H
#define TCL_RC_REGS_H

/* Global block */
#define TCL_RC_ID                        0x0000u
#define TCL_RC_ID_VALUE                  0x54435243u
#define TCL_RC_BUILD0                    0x0004u
#define TCL_RC_BUILD0_PORTS_SHIFT        0u
#define TCL_RC_BUILD0_PORTS_MASK         0x000000FFu
#define TCL_RC_BUILD0_DATA_BITS_SHIFT    16u
#define TCL_RC_BUILD0_DATA_BITS_MASK     0xFFFF0000u
#define TCL_RC_BUILD1                    0x0008u
#define TCL_RC_BUILD1_TAGS_SHIFT         0u
#define TCL_RC_BUILD1_TAGS_MASK          0x0000FFFFu
#define TCL_RC_BUILD1_BUFFER_KIB_SHIFT   16u
#define TCL_RC_BUILD1_BUFFER_KIB_MASK    0xFFFF0000u
#define TCL_RC_BUILD2                    0x000Cu
#define TCL_RC_BUILD2_AXI_ID_BITS_SHIFT  0u
#define TCL_RC_BUILD2_AXI_ID_BITS_MASK   0x000000FFu
#define TCL_RC_BUILD2_DMA_SLOTS_SHIFT    8u
#define TCL_RC_BUILD2_DMA_SLOTS_MASK     0x0000FF00u
#define TCL_RC_ECAM_CTRL                 0x0010u
#define TCL_RC_ECAM_CTRL_ENABLE          0x00000001u
#define TCL_RC_ECAM_BASE_LO              0x0014u
#define TCL_RC_ECAM_BASE_LO_MASK         0xF0000000u
#define TCL_RC_ECAM_BASE_HI              0x0018u
#define TCL_RC_DECODE_ERRORS             0x0020u

/* Inbound DMA and MSI windows, 4 KiB grid; limits are inclusive */
#define TCL_RC_DMA_CTRL                  0x0040u
#define TCL_RC_DMA_CTRL_DMA_ENABLE       0x00000001u
#define TCL_RC_DMA_CTRL_MSI_ENABLE       0x00000002u
#define TCL_RC_DMA_CTRL_WRITE_ORDER      0x00000004u
#define TCL_RC_DMA_CTRL_GRANULE_SHIFT    8u
#define TCL_RC_DMA_CTRL_GRANULE_MASK     0x00000F00u
#define TCL_RC_DMA_CTRL_RESET            0x00000401u
#define TCL_RC_DMA_BASE_LO               0x0044u
#define TCL_RC_DMA_BASE_HI               0x0048u
#define TCL_RC_DMA_LIMIT_LO              0x004Cu
#define TCL_RC_DMA_LIMIT_HI              0x0050u
#define TCL_RC_MSI_BASE_LO               0x0054u
#define TCL_RC_MSI_BASE_HI               0x0058u
#define TCL_RC_MSI_LIMIT_LO              0x005Cu
#define TCL_RC_MSI_LIMIT_HI              0x0060u
#define TCL_RC_WINDOW_LO_MASK            0xFFFFF000u
#define TCL_RC_DMA_LIMIT_LO_RESET        0xFFFFFFFFu
#define TCL_RC_DMA_LIMIT_HI_RESET        0xFFFFFFFFu
#define TCL_RC_MSI_LIMIT_LO_RESET        0x00000FFFu

/* Port blocks */
#define TCL_RC_PORT_BASE                 0x1000u
#define TCL_RC_PORT_STRIDE               0x0100u
#define TCL_RC_PORT(port, offset)        (TCL_RC_PORT_BASE + TCL_RC_PORT_STRIDE * (port) + (offset))

/* Memory windows, 4 KiB grid; limits are inclusive */
#define TCL_RC_WIN0_BASE_LO              0x00u
#define TCL_RC_WIN0_BASE_HI              0x04u
#define TCL_RC_WIN0_LIMIT_LO             0x08u
#define TCL_RC_WIN0_LIMIT_HI             0x0Cu
#define TCL_RC_WIN1_BASE_LO              0x10u
#define TCL_RC_WIN1_BASE_HI              0x14u
#define TCL_RC_WIN1_LIMIT_LO             0x18u
#define TCL_RC_WIN1_LIMIT_HI             0x1Cu
#define TCL_RC_WIN_LO_MASK               0xFFFFF000u
#define TCL_RC_WIN_LIMIT_LO_RESET        0x00000FFFu

#define TCL_RC_CTRL                      0x20u
#define TCL_RC_CTRL_WIN0_EN              0x00000001u
#define TCL_RC_CTRL_WIN1_EN              0x00000002u
#define TCL_RC_CTRL_RCB_128              0x00000004u
#define TCL_RC_CTRL_TEN_BIT_TAGS         0x00000008u
#define TCL_RC_CTRL_ERROR_ALL_ONES       0x00000010u
#define TCL_RC_CTRL_CRS_VISIBLE          0x00000020u
#define TCL_RC_CTRL_MRRS_SHIFT           8u
#define TCL_RC_CTRL_MRRS_MASK            0x00000700u
#define TCL_RC_CTRL_MPS_SHIFT            12u
#define TCL_RC_CTRL_MPS_MASK             0x00007000u
#define TCL_RC_CTRL_RESET                0x00000200u

#define TCL_RC_REQUESTER_ID              0x24u
#define TCL_RC_REQUESTER_ID_MASK         0x0000FFFFu
#define TCL_RC_REQUESTER_ID_RESET(port)  ((port) << 3)

#define TCL_RC_BUS                       0x28u
#define TCL_RC_BUS_SECONDARY_SHIFT       0u
#define TCL_RC_BUS_SECONDARY_MASK        0x000000FFu
#define TCL_RC_BUS_SUBORDINATE_SHIFT     8u
#define TCL_RC_BUS_SUBORDINATE_MASK      0x0000FF00u

#define TCL_RC_TAG_LIMIT                 0x2Cu
#define TCL_RC_TAG_LIMIT_MASK            0x000007FFu

#define TCL_RC_TIMEOUT                   0x30u
#define TCL_RC_TIMEOUT_TICKS_MASK        0x0000FFFFu
#define TCL_RC_TIMEOUT_RESET             5000u

#define TCL_RC_PRESCALER                 0x34u
#define TCL_RC_PRESCALER_MASK            0x00FFFFFFu
#define TCL_RC_PRESCALER_RESET           5330u

#define TCL_RC_CRS_RETRY                 0x38u
#define TCL_RC_CRS_RETRY_DELAY_SHIFT     0u
#define TCL_RC_CRS_RETRY_DELAY_MASK      0x0000FFFFu
#define TCL_RC_CRS_RETRY_LIMIT_SHIFT     16u
#define TCL_RC_CRS_RETRY_LIMIT_MASK      0x00FF0000u
#define TCL_RC_CRS_RETRY_RESET           0x00080064u

/* Gauges */
#define TCL_RC_STATUS                    0x40u
#define TCL_RC_STATUS_LINK_UP            0x00000001u
#define TCL_RC_STATUS_CONTAINED          0x00000002u
#define TCL_RC_CELLS                     0x44u
#define TCL_RC_CELLS_FREE_SHIFT          0u
#define TCL_RC_CELLS_FREE_MASK           0x00001FFFu
#define TCL_RC_CELLS_RESERVED_SHIFT      16u
#define TCL_RC_CELLS_RESERVED_MASK       0x1FFF0000u
#define TCL_RC_TAGS_OUT                  0x48u
#define TCL_RC_TAGS_OUT_MASK             0x000007FFu

/* Egress weights of the ordering queues, TLPs per round; 0 acts as 1 */
#define TCL_RC_ORDER_WEIGHT              0x50u
#define TCL_RC_ORDER_WEIGHT_HOST_SHIFT   0u
#define TCL_RC_ORDER_WEIGHT_HOST_MASK    0x0000000Fu
#define TCL_RC_ORDER_WEIGHT_PEER_SHIFT   8u
#define TCL_RC_ORDER_WEIGHT_PEER_MASK    0x00000F00u
#define TCL_RC_ORDER_WEIGHT_RESET        0x00000101u

/* DMA master weight of the port */
#define TCL_RC_DMA_WEIGHT                0x60u
#define TCL_RC_DMA_WEIGHT_MASK           0x0000000Fu
#define TCL_RC_DMA_WEIGHT_RESET          1u

/* Event counters; any write clears one */
#define TCL_RC_CNT_TIMEOUT               0x80u
#define TCL_RC_CNT_UNEXPECTED_CPL        0x84u
#define TCL_RC_CNT_MALFORMED_CPL         0x88u
#define TCL_RC_CNT_BYTE_COUNT_ERROR      0x8Cu
#define TCL_RC_CNT_LOWER_ADDR_ERROR      0x90u
#define TCL_RC_CNT_RCB_ERROR             0x94u
#define TCL_RC_CNT_PAYLOAD_ERROR         0x98u
#define TCL_RC_CNT_POISONED_CPL          0x9Cu
#define TCL_RC_CNT_UR_CPL                0xA0u
#define TCL_RC_CNT_CA_CPL                0xA4u
#define TCL_RC_CNT_CRS_CPL               0xA8u
#define TCL_RC_CNT_RX_OVERFLOW           0xACu
#define TCL_RC_CNT_DECODE_ERROR          0xB0u

/* Traffic counters; bytes are payload bytes, and any write clears one */
#define TCL_RC_STAT_TX_POSTED_TLPS       0xC0u
#define TCL_RC_STAT_TX_NONPOSTED_TLPS    0xC4u
#define TCL_RC_STAT_TX_COMPLETION_TLPS   0xC8u
#define TCL_RC_STAT_RX_POSTED_TLPS       0xCCu
#define TCL_RC_STAT_RX_NONPOSTED_TLPS    0xD0u
#define TCL_RC_STAT_RX_COMPLETION_TLPS   0xD4u
#define TCL_RC_STAT_TX_POSTED_BYTES      0xD8u
#define TCL_RC_STAT_TX_NONPOSTED_BYTES   0xDCu
#define TCL_RC_STAT_TX_COMPLETION_BYTES  0xE0u
#define TCL_RC_STAT_RX_POSTED_BYTES      0xE4u
#define TCL_RC_STAT_RX_NONPOSTED_BYTES   0xE8u
#define TCL_RC_STAT_RX_COMPLETION_BYTES  0xECu
#define TCL_RC_STAT_WRITE_BURSTS         0xF0u
#define TCL_RC_STAT_WRITE_RESPONSES      0xF4u

/* Peer-to-peer block */
#define TCL_RC_PEER_BASE                 0x2000u
#define TCL_RC_PEER_ENABLE(source)       (TCL_RC_PEER_BASE + 0x00u + 4u * (source))
#define TCL_RC_PEER_WEIGHT(egress)       (TCL_RC_PEER_BASE + 0x20u + 4u * (egress))
#define TCL_RC_PEER_WEIGHT_SHIFT(source) (4u * (source))
#define TCL_RC_PEER_WEIGHT_MASK(source)  (0xFu << TCL_RC_PEER_WEIGHT_SHIFT(source))
#define TCL_RC_PEER_WEIGHT_FIELD_RESET   1u

/* Port error and containment blocks */
#define TCL_RC_ERR_BASE                  0x3000u
#define TCL_RC_ERR_STRIDE                0x0100u
#define TCL_RC_ERR(port, offset)         (TCL_RC_ERR_BASE + TCL_RC_ERR_STRIDE * (port) + (offset))

/* Error kinds, as bit numbers of the status, mask and enable registers */
#define TCL_RC_KIND_MALFORMED_TLP        0u
#define TCL_RC_KIND_UNEXPECTED_CPL       1u
#define TCL_RC_KIND_POISONED_CPL         2u
#define TCL_RC_KIND_POISONED_REQ         3u
#define TCL_RC_KIND_UR_CPL               4u
#define TCL_RC_KIND_CA_CPL               5u
#define TCL_RC_KIND_CRS_CPL              6u
#define TCL_RC_KIND_TIMEOUT              7u
#define TCL_RC_KIND_CPL_MISMATCH         8u
#define TCL_RC_KIND_RX_OVERFLOW          9u
#define TCL_RC_KIND_CREDIT_STALL         10u
#define TCL_RC_KIND_DMA_AXI_ERROR        11u
#define TCL_RC_KIND_LINK_DOWN            12u
#define TCL_RC_KIND_UNSUPPORTED_REQ      13u
#define TCL_RC_KIND_MSG_ERR_COR          14u
#define TCL_RC_KIND_MSG_ERR_NONFATAL     15u
#define TCL_RC_KIND_MSG_ERR_FATAL        16u
#define TCL_RC_KINDS                     17u
#define TCL_RC_KINDS_MASK                0x0001FFFFu

#define TCL_RC_ERR_STATUS                0x00u
#define TCL_RC_ERR_MASK                  0x04u
#define TCL_RC_ERR_SEVERITY0             0x08u
#define TCL_RC_ERR_SEVERITY1             0x0Cu
#define TCL_RC_ERR_SEVERITY_SHIFT(kind)  (2u * ((kind) % 16u))
#define TCL_RC_ERR_SEVERITY_MASK(kind)   (3u << TCL_RC_ERR_SEVERITY_SHIFT(kind))
#define TCL_RC_ERR_SEVERITY0_RESET       0x46695555u
#define TCL_RC_ERR_SEVERITY1_RESET       0x00000002u
#define TCL_RC_ERR_SEVERITY_CORRECTABLE  0u
#define TCL_RC_ERR_SEVERITY_NONFATAL     1u
#define TCL_RC_ERR_SEVERITY_FATAL        2u
#define TCL_RC_ERR_FIRST                 0x10u
#define TCL_RC_ERR_FIRST_KIND_MASK       0x0000001Fu
#define TCL_RC_ERR_FIRST_VALID           0x80000000u
#define TCL_RC_ERR_HEADER(dw)            (0x14u + 4u * (dw))
#define TCL_RC_ERR_IRQ_ENABLE            0x24u
#define TCL_RC_CONTAIN_CTRL              0x30u
#define TCL_RC_CONTAIN_CTRL_TRIGGER      0x00000001u
#define TCL_RC_CONTAIN_CTRL_RELEASE      0x00000002u
#define TCL_RC_CONTAIN_CTRL_FATAL_MSG    0x00000004u
#define TCL_RC_CONTAIN_CTRL_NONFATAL_MSG 0x00000008u
#define TCL_RC_CONTAIN_CTRL_STATE_IRQ    0x00000010u
#define TCL_RC_CONTAIN_CTRL_RESET        0x00000004u
#define TCL_RC_CONTAIN_STATUS            0x34u
#define TCL_RC_CONTAIN_STATE_MASK        0x00000003u
#define TCL_RC_CONTAIN_RUNNING           0u
#define TCL_RC_CONTAIN_FLUSHING          1u
#define TCL_RC_CONTAIN_CONTAINED         2u
#define TCL_RC_CREDIT_STALL              0x38u
#define TCL_RC_CREDIT_STALL_MASK         0x00FFFFFFu
#define TCL_RC_CREDIT_STALL_RESET        0x00100000u
#define TCL_RC_CONTAIN_COUNT             0x3Cu
#define TCL_RC_LATE_DROPPED              0x40u
#define TCL_RC_ERR_COUNT(kind)           (0x80u + 4u * (kind))

/* Interrupt record data */
#define TCL_RC_IRQ_INTX_PIN_MASK         0x00000003u
#define TCL_RC_IRQ_INTX_LEVEL            0x00000100u
#define TCL_RC_IRQ_EVENT_KIND_MASK       0x0000001Fu
#define TCL_RC_IRQ_EVENT_SEVERITY_SHIFT  8u
#define TCL_RC_IRQ_EVENT_SEVERITY_MASK   0x00000300u
#define TCL_RC_IRQ_EVENT_CONTAIN         0x00010000u
#define TCL_RC_IRQ_EVENT_STATE_MASK      0x00000003u

#endif
