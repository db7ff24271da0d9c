// =============================================================================
// inv_fce_regs.h : Inverness-FCE register map for host software
// =============================================================================

#ifndef INV_FCE_REGS_H
#define INV_FCE_REGS_H

#define INV_FCE_ID_VALUE              0x494E5610u
#define INV_FCE_VERSION_MAJOR         1u
#define INV_FCE_VERSION_MINOR         0u

// =============================================================================
// Register offsets
// =============================================================================

// global
#define INV_FCE_REG_ID                0x000u
#define INV_FCE_REG_CONFIG            0x004u
#define INV_FCE_REG_STATUS            0x008u
#define INV_FCE_REG_IRQ_STATUS        0x00Cu
#define INV_FCE_REG_IRQ_ENABLE        0x010u
#define INV_FCE_REG_ERROR             0x014u
#define INV_FCE_REG_DB_REFUSED        0x018u
#define INV_FCE_REG_AGE_TICK          0x01Cu
#define INV_FCE_REG_RESERVE           0x020u
#define INV_FCE_REG_MISS_CFG          0x024u
#define INV_FCE_REG_TOKEN_CFG0        0x028u
#define INV_FCE_REG_TOKEN_CFG1        0x02Cu
#define INV_FCE_REG_TOKEN_CFG(port)   (0x028u + 4u * (port))
#define INV_FCE_REG_EVT_DROPS         0x030u

// command staging
#define INV_FCE_REG_CMD_CTRL          0x040u
#define INV_FCE_REG_CMD_RULE          0x044u
#define INV_FCE_REG_CMD_PRIO          0x048u
#define INV_FCE_REG_CMD_SLOT          0x04Cu
#define INV_FCE_REG_CMD_PROF          0x050u
#define INV_FCE_REG_CMD_SEED          0x054u
#define INV_FCE_REG_DOORBELL          0x058u
#define INV_FCE_REG_CMD_ACT0          0x0A0u
#define INV_FCE_REG_CMD_KEY0          0x200u
#define INV_FCE_REG_CMD_MASK0         0x240u
#define INV_FCE_REG_CMD_ACT(word)     (0x0A0u + 4u * (word))
#define INV_FCE_REG_CMD_KEY(word)     (0x200u + 4u * (word))
#define INV_FCE_REG_CMD_MASK(word)    (0x240u + 4u * (word))
#define INV_FCE_KEY_WORDS             16u
#define INV_FCE_ACT_WORDS             8u

// completion queue
#define INV_FCE_REG_CPL_HEAD          0x0C0u
#define INV_FCE_REG_CPL_DATA0_L       0x0C4u
#define INV_FCE_REG_CPL_DATA0_H       0x0C8u
#define INV_FCE_REG_CPL_DATA1_L       0x0CCu
#define INV_FCE_REG_CPL_DATA1_H       0x0D0u
#define INV_FCE_REG_CPL_POP           0x0D4u

// event queue
#define INV_FCE_REG_EVT_HEAD          0x0E0u
#define INV_FCE_REG_EVT_RULE          0x0E4u
#define INV_FCE_REG_EVT_INFO          0x0E8u
#define INV_FCE_REG_EVT_POP           0x0ECu

// per-port counters, 32-bit, wrapping
#define INV_FCE_REG_CNT_BASE          0x100u
#define INV_FCE_REG_CNT_STRIDE        0x040u
#define INV_FCE_REG_CNT(port, counter) \
  (INV_FCE_REG_CNT_BASE + INV_FCE_REG_CNT_STRIDE * (port) + (counter))

#define INV_FCE_CNT_FRAMES_IN         0x000u
#define INV_FCE_CNT_BYTES_IN          0x004u
#define INV_FCE_CNT_HITS              0x008u
#define INV_FCE_CNT_MISSES            0x00Cu
#define INV_FCE_CNT_DROP_RUNT         0x010u
#define INV_FCE_CNT_DROP_MAC_ERR      0x014u
#define INV_FCE_CNT_DROP_OVERSIZE     0x018u
#define INV_FCE_CNT_DROP_NOT_READY    0x01Cu
#define INV_FCE_CNT_DROP_LATE         0x020u
#define INV_FCE_CNT_DROP_OUT_FULL     0x024u
#define INV_FCE_CNT_DROP_ACTION       0x028u
#define INV_FCE_CNT_DROP_TTL          0x02Cu
#define INV_FCE_CNT_DROP_MISS         0x030u
#define INV_FCE_CNT_EXC_SENT          0x034u
#define INV_FCE_CNT_EXC_REFUSED       0x038u
#define INV_FCE_CNT_EDIT_HOST         0x03Cu

// parse graph, nic only
#define INV_FCE_REG_GRAPH_CTRL        0x280u
#define INV_FCE_REG_GRAPH_STATUS      0x284u
#define INV_FCE_REG_TPID0             0x290u
#define INV_FCE_REG_TPID1             0x294u
#define INV_FCE_REG_TPID2             0x298u
#define INV_FCE_REG_TPID3             0x29Cu
#define INV_FCE_REG_TPID(n)           (0x290u + 4u * (n))
#define INV_FCE_REG_STATE_A(n)        (0x400u + 8u * (n))
#define INV_FCE_REG_STATE_B(n)        (0x404u + 8u * (n))
#define INV_FCE_REG_TRANS_VALUE(n)    (0x800u + 16u * (n))
#define INV_FCE_REG_TRANS_MASK(n)     (0x804u + 16u * (n))
#define INV_FCE_REG_TRANS_STATE(n)    (0x808u + 16u * (n))
#define INV_FCE_REG_TRANS_ACTION(n)   (0x80Cu + 16u * (n))
#define INV_FCE_GRAPH_TPIDS           4u
#define INV_FCE_GRAPH_STATES          32u
#define INV_FCE_GRAPH_TRANSITIONS     64u

// queue depths
#define INV_FCE_CMD_FIFO_DEPTH        8u
#define INV_FCE_CPL_QUEUE_DEPTH       16u
#define INV_FCE_EVT_QUEUE_DEPTH       16u

// =============================================================================
// Register fields
// =============================================================================

// ID
#define INV_FCE_ID_BLOCK_SHIFT                8u
#define INV_FCE_ID_BLOCK_MASK                 0xFFFFFF00u
#define INV_FCE_ID_MAJOR_SHIFT                4u
#define INV_FCE_ID_MAJOR_MASK                 0x000000F0u
#define INV_FCE_ID_MINOR_SHIFT                0u
#define INV_FCE_ID_MINOR_MASK                 0x0000000Fu

// CONFIG
#define INV_FCE_CONFIG_NUM_BANKS_SHIFT        0u
#define INV_FCE_CONFIG_NUM_BANKS_MASK         0x0000000Fu
#define INV_FCE_CONFIG_BANK_ENTRIES_LG_SHIFT  4u
#define INV_FCE_CONFIG_BANK_ENTRIES_LG_MASK   0x000000F0u
#define INV_FCE_CONFIG_TCAM_ENTRIES_LG_SHIFT  8u
#define INV_FCE_CONFIG_TCAM_ENTRIES_LG_MASK   0x00000F00u
#define INV_FCE_CONFIG_TCAM_SLICE_BITS_SHIFT  12u
#define INV_FCE_CONFIG_TCAM_SLICE_BITS_MASK   0x0000F000u
#define INV_FCE_CONFIG_LOOKUP_VARIANT         (1u << 16)

// STATUS
#define INV_FCE_STATUS_READY                  (1u << 0)
#define INV_FCE_STATUS_CMD_FULL               (1u << 1)
#define INV_FCE_STATUS_CMD_BUSY               (1u << 2)
#define INV_FCE_STATUS_CPL_LEVEL_SHIFT        8u
#define INV_FCE_STATUS_CPL_LEVEL_MASK         0x00001F00u
#define INV_FCE_STATUS_EVT_LEVEL_SHIFT        16u
#define INV_FCE_STATUS_EVT_LEVEL_MASK         0x001F0000u

// IRQ_STATUS and IRQ_ENABLE
#define INV_FCE_IRQ_CPL                       (1u << 0)
#define INV_FCE_IRQ_EVT                       (1u << 1)
#define INV_FCE_IRQ_ERROR                     (1u << 2)
#define INV_FCE_IRQ_GRAPH                     (1u << 3)

// ERROR, write one to clear
#define INV_FCE_ERROR_DOORBELL_FULL           (1u << 0)
#define INV_FCE_ERROR_EVT_OVERFLOW            (1u << 1)

// RESERVE
#define INV_FCE_RESERVE_MASK                  0x0000000Fu
#define INV_FCE_RESERVE_DEFAULT               3u

// MISS_CFG
#define INV_FCE_MISS_CFG_QUEUE_SHIFT(port)    (16u * (port))
#define INV_FCE_MISS_CFG_QUEUE_MASK(port)     (0x000000FFu << (16u * (port)))
#define INV_FCE_MISS_CFG_TO_QUEUE(port)       (1u << (16u * (port) + 8u))
#define INV_FCE_MISS_CFG_DEFAULT              0x01000100u

// TOKEN_CFG0 and TOKEN_CFG1
#define INV_FCE_TOKEN_PERIOD_SHIFT            0u
#define INV_FCE_TOKEN_PERIOD_MASK             0x0000FFFFu
#define INV_FCE_TOKEN_BURST_SHIFT             16u
#define INV_FCE_TOKEN_BURST_MASK              0x000F0000u
#define INV_FCE_TOKEN_BURST_MAX               8u
#define INV_FCE_TOKEN_CFG_DEFAULT             0x00080010u

// CMD_CTRL
#define INV_FCE_CMD_CTRL_OPCODE_SHIFT         0u
#define INV_FCE_CMD_CTRL_OPCODE_MASK          0x0000000Fu
#define INV_FCE_CMD_CTRL_BANK_SHIFT           4u
#define INV_FCE_CMD_CTRL_BANK_MASK            0x00000070u
#define INV_FCE_CMD_CTRL_CLEAR                (1u << 7)
#define INV_FCE_CMD_CTRL_TAG_SHIFT            16u
#define INV_FCE_CMD_CTRL_TAG_MASK             0xFFFF0000u

// CMD_RULE
#define INV_FCE_CMD_RULE_MASK                 0x0003FFFFu

// CMD_PRIO
#define INV_FCE_CMD_PRIO_PRIO_SHIFT           0u
#define INV_FCE_CMD_PRIO_PRIO_MASK            0x0000FFFFu
#define INV_FCE_CMD_PRIO_TIMEOUT_SHIFT        16u
#define INV_FCE_CMD_PRIO_TIMEOUT_MASK         0xFFFF0000u

// CMD_SLOT
#define INV_FCE_CMD_SLOT_SLOT_SHIFT           0u
#define INV_FCE_CMD_SLOT_SLOT_MASK            0x000007FFu
#define INV_FCE_CMD_SLOT_RETIRE_SLOT_SHIFT    16u
#define INV_FCE_CMD_SLOT_RETIRE_SLOT_MASK     0x07FF0000u
#define INV_FCE_CMD_SLOT_RETIRE_EN            (1u << 31)

// CMD_PROF, field-enable bit n is field number n
#define INV_FCE_CMD_PROF_FIELD_EN_SHIFT       0u
#define INV_FCE_CMD_PROF_FIELD_EN_MASK        0x00007FFFu
#define INV_FCE_CMD_PROF_SRC_PREFIX_SHIFT     16u
#define INV_FCE_CMD_PROF_SRC_PREFIX_MASK      0x00FF0000u
#define INV_FCE_CMD_PROF_DST_PREFIX_SHIFT     24u
#define INV_FCE_CMD_PROF_DST_PREFIX_MASK      0xFF000000u
#define INV_FCE_CMD_PROF_PREFIX_MAX           128u

// CPL_HEAD
#define INV_FCE_CPL_HEAD_VALID                (1u << 0)
#define INV_FCE_CPL_HEAD_OPCODE_SHIFT         4u
#define INV_FCE_CPL_HEAD_OPCODE_MASK          0x000000F0u
#define INV_FCE_CPL_HEAD_STATUS_SHIFT         8u
#define INV_FCE_CPL_HEAD_STATUS_MASK          0x00000F00u
#define INV_FCE_CPL_HEAD_TAG_SHIFT            16u
#define INV_FCE_CPL_HEAD_TAG_MASK             0xFFFF0000u

// EVT_HEAD and EVT_RULE
#define INV_FCE_EVT_HEAD_VALID                (1u << 0)
#define INV_FCE_EVT_HEAD_KIND_SHIFT           4u
#define INV_FCE_EVT_HEAD_KIND_MASK            0x000000F0u
#define INV_FCE_EVT_RULE_MASK                 0x0003FFFFu

// GRAPH_CTRL and GRAPH_STATUS
#define INV_FCE_GRAPH_CTRL_COMMIT             (1u << 0)
#define INV_FCE_GRAPH_STATUS_PENDING          (1u << 0)
#define INV_FCE_GRAPH_STATUS_DONE             (1u << 1)
#define INV_FCE_GRAPH_STATUS_COPY             (1u << 4)
#define INV_FCE_GRAPH_STATUS_DEFAULT          0u

// TPIDn
#define INV_FCE_TPID_VALUE_SHIFT              0u
#define INV_FCE_TPID_VALUE_MASK               0x0000FFFFu
#define INV_FCE_TPID_ENABLE                   (1u << 16)

// STATEn_A and STATEn_B, offsets and lengths in bytes
#define INV_FCE_STATE_A_KIND_SHIFT            0u
#define INV_FCE_STATE_A_KIND_MASK             0x00000007u
#define INV_FCE_STATE_A_LOOK_A_SHIFT          8u
#define INV_FCE_STATE_A_LOOK_A_MASK           0x00003F00u
#define INV_FCE_STATE_A_LOOK_B_SHIFT          16u
#define INV_FCE_STATE_A_LOOK_B_MASK           0x003F0000u
#define INV_FCE_STATE_A_LENGTH_AT_SHIFT       24u
#define INV_FCE_STATE_A_LENGTH_AT_MASK        0x0F000000u
#define INV_FCE_STATE_A_LENGTH_BY_8           (1u << 28)
#define INV_FCE_STATE_B_LENGTH_MASK_SHIFT     0u
#define INV_FCE_STATE_B_LENGTH_MASK_MASK      0x000000FFu
#define INV_FCE_STATE_B_LENGTH_BASE_SHIFT     8u
#define INV_FCE_STATE_B_LENGTH_BASE_MASK      0x0000FF00u

// header kinds of a state
#define INV_FCE_KIND_SKIP                     0u
#define INV_FCE_KIND_IPV4                     1u
#define INV_FCE_KIND_IPV6                     2u
#define INV_FCE_KIND_IPV6_FRAGMENT            3u
#define INV_FCE_KIND_PORTS                    4u
#define INV_FCE_KIND_ICMP_LIKE                5u
#define INV_FCE_KIND_TUNNEL                   6u
#define INV_FCE_KIND_L2                       7u

// TRANSn_VALUE, TRANSn_MASK, TRANSn_STATE and TRANSn_ACTION
#define INV_FCE_TRANS_VALUE_MASK              0xFFFFFFFFu
#define INV_FCE_TRANS_MASK_MASK               0xFFFFFFFFu
#define INV_FCE_TRANS_STATE_VALUE_SHIFT       0u
#define INV_FCE_TRANS_STATE_VALUE_MASK        0x0000001Fu
#define INV_FCE_TRANS_STATE_MASK_SHIFT        8u
#define INV_FCE_TRANS_STATE_MASK_MASK         0x00001F00u
#define INV_FCE_TRANS_STATE_VALID             (1u << 31)
#define INV_FCE_TRANS_ACTION_NEXT_STATE_SHIFT 0u
#define INV_FCE_TRANS_ACTION_NEXT_STATE_MASK  0x0000001Fu
#define INV_FCE_TRANS_ACTION_LAST             (1u << 8)
#define INV_FCE_TRANS_ACTION_MALFORMED        (1u << 9)
#define INV_FCE_TRANS_ACTION_USER_SHIFT       12u
#define INV_FCE_TRANS_ACTION_USER_MASK        0x00007000u

// =============================================================================
// Commands, statuses and events
// =============================================================================

#define INV_FCE_OP_NOP                0u
#define INV_FCE_OP_EXACT_INSERT       1u
#define INV_FCE_OP_EXACT_DELETE       2u
#define INV_FCE_OP_EXACT_MODIFY       3u
#define INV_FCE_OP_TCAM_WRITE         4u
#define INV_FCE_OP_TCAM_MODIFY        5u
#define INV_FCE_OP_TCAM_DELETE        6u
#define INV_FCE_OP_PROFILE_SET        7u
#define INV_FCE_OP_STATS_READ         8u

#define INV_FCE_ST_OK                 0u
#define INV_FCE_ST_EXISTS             1u
#define INV_FCE_ST_NOT_FOUND          2u
#define INV_FCE_ST_FULL               3u
#define INV_FCE_ST_BUSY               4u
#define INV_FCE_ST_BAD_ARG            5u

#define INV_FCE_EVT_NONE              0u
#define INV_FCE_EVT_EXPIRY            1u

// =============================================================================
// Key layout, least significant bit and width of each field
// =============================================================================

// field numbers of the profile field-enable map
#define INV_FCE_FLD_IN_PORT           0u
#define INV_FCE_FLD_ETH_SRC           1u
#define INV_FCE_FLD_ETH_DST           2u
#define INV_FCE_FLD_ETH_TYPE          3u
#define INV_FCE_FLD_VLAN_ID           4u
#define INV_FCE_FLD_VLAN_PCP          5u
#define INV_FCE_FLD_IP_SRC            6u
#define INV_FCE_FLD_IP_DST            7u
#define INV_FCE_FLD_IP_PROTO          8u
#define INV_FCE_FLD_IP_TOS            9u
#define INV_FCE_FLD_L4_SRC            10u
#define INV_FCE_FLD_L4_DST            11u
#define INV_FCE_FLD_FLAGS             12u
#define INV_FCE_FLD_TUN_VNI           13u
#define INV_FCE_FLD_IP_LABEL          14u
#define INV_FCE_NUM_FIELDS            15u

#define INV_FCE_KEY_BITS              512u

#define INV_FCE_KEY_IN_PORT_LSB       496u
#define INV_FCE_KEY_IN_PORT_WIDTH     16u
#define INV_FCE_KEY_TUN_VNI_LSB       472u
#define INV_FCE_KEY_TUN_VNI_WIDTH     24u
#define INV_FCE_KEY_ETH_SRC_LSB       424u
#define INV_FCE_KEY_ETH_SRC_WIDTH     48u
#define INV_FCE_KEY_ETH_DST_LSB       376u
#define INV_FCE_KEY_ETH_DST_WIDTH     48u
#define INV_FCE_KEY_ETH_TYPE_LSB      360u
#define INV_FCE_KEY_ETH_TYPE_WIDTH    16u
#define INV_FCE_KEY_VLAN_ID_LSB       348u
#define INV_FCE_KEY_VLAN_ID_WIDTH     12u
#define INV_FCE_KEY_VLAN_PCP_LSB      345u
#define INV_FCE_KEY_VLAN_PCP_WIDTH    3u
#define INV_FCE_KEY_IP_SRC_LSB        217u
#define INV_FCE_KEY_IP_SRC_WIDTH      128u
#define INV_FCE_KEY_IP_DST_LSB        89u
#define INV_FCE_KEY_IP_DST_WIDTH      128u
#define INV_FCE_KEY_IP_PROTO_LSB      81u
#define INV_FCE_KEY_IP_PROTO_WIDTH    8u
#define INV_FCE_KEY_IP_TOS_LSB        75u
#define INV_FCE_KEY_IP_TOS_WIDTH      6u
#define INV_FCE_KEY_IP_LABEL_LSB      55u
#define INV_FCE_KEY_IP_LABEL_WIDTH    20u
#define INV_FCE_KEY_L4_SRC_LSB        39u
#define INV_FCE_KEY_L4_SRC_WIDTH      16u
#define INV_FCE_KEY_L4_DST_LSB        23u
#define INV_FCE_KEY_L4_DST_WIDTH      16u
#define INV_FCE_KEY_FLAGS_LSB         15u
#define INV_FCE_KEY_FLAGS_WIDTH       8u
#define INV_FCE_KEY_RESERVED_LSB      0u
#define INV_FCE_KEY_RESERVED_WIDTH    15u

// flag bits, key bit numbers
#define INV_FCE_KEY_USER_LSB              20u
#define INV_FCE_KEY_USER_WIDTH            3u
#define INV_FCE_KEY_PARSE_INCOMPLETE_BIT  19u
#define INV_FCE_KEY_TUNNEL_BIT            18u
#define INV_FCE_KEY_VLAN_TAGGED_BIT       17u
#define INV_FCE_KEY_IP_FRAGMENT_BIT       16u
#define INV_FCE_KEY_MALFORMED_BIT         15u

// IPv4 address a.b.c.d in an address field: ::ffff:a.b.c.d
#define INV_FCE_KEY_IPV4_MAPPED_MARK      0xFFFFu
#define INV_FCE_KEY_IPV4_MAPPED_MARK_LSB  32u

// =============================================================================
// Action layout, least significant bit and width of each field
// =============================================================================

#define INV_FCE_ACTION_BITS           234u

#define INV_FCE_ACT_FORWARD           0u
#define INV_FCE_ACT_DROP              1u
#define INV_FCE_ACT_TO_HOST           2u

#define INV_FCE_VLAN_KEEP             0u
#define INV_FCE_VLAN_SET              1u
#define INV_FCE_VLAN_PUSH             2u
#define INV_FCE_VLAN_POP              3u

#define INV_FCE_ACTION_KIND_LSB        232u
#define INV_FCE_ACTION_KIND_WIDTH      2u
#define INV_FCE_ACTION_QUEUE_LSB       224u
#define INV_FCE_ACTION_QUEUE_WIDTH     8u
#define INV_FCE_ACTION_VLAN_OP_LSB     222u
#define INV_FCE_ACTION_VLAN_OP_WIDTH   2u
#define INV_FCE_ACTION_VLAN_TCI_LSB    206u
#define INV_FCE_ACTION_VLAN_TCI_WIDTH  16u
#define INV_FCE_ACTION_SET_ETH_SRC_BIT 205u
#define INV_FCE_ACTION_ETH_SRC_LSB     157u
#define INV_FCE_ACTION_ETH_SRC_WIDTH   48u
#define INV_FCE_ACTION_SET_ETH_DST_BIT 156u
#define INV_FCE_ACTION_ETH_DST_LSB     108u
#define INV_FCE_ACTION_ETH_DST_WIDTH   48u
#define INV_FCE_ACTION_SET_IP_SRC_BIT  107u
#define INV_FCE_ACTION_IP_SRC_LSB      75u
#define INV_FCE_ACTION_IP_SRC_WIDTH    32u
#define INV_FCE_ACTION_SET_IP_DST_BIT  74u
#define INV_FCE_ACTION_IP_DST_LSB      42u
#define INV_FCE_ACTION_IP_DST_WIDTH    32u
#define INV_FCE_ACTION_SET_DSCP_BIT    41u
#define INV_FCE_ACTION_DSCP_LSB        35u
#define INV_FCE_ACTION_DSCP_WIDTH      6u
#define INV_FCE_ACTION_SET_L4_SRC_BIT  34u
#define INV_FCE_ACTION_L4_SRC_LSB      18u
#define INV_FCE_ACTION_L4_SRC_WIDTH    16u
#define INV_FCE_ACTION_SET_L4_DST_BIT  17u
#define INV_FCE_ACTION_L4_DST_LSB      1u
#define INV_FCE_ACTION_L4_DST_WIDTH    16u
#define INV_FCE_ACTION_DEC_TTL_BIT     0u

// =============================================================================
// Exception record: key beat, metadata beat, then the frame beats
// =============================================================================

#define INV_FCE_EXC_MISS              1u
#define INV_FCE_EXC_TO_HOST           2u
#define INV_FCE_EXC_TTL               3u
#define INV_FCE_EXC_TUNNEL_EDIT       4u
#define INV_FCE_EXC_REACH             5u

#define INV_FCE_EXC_HDR_BEATS         2u
#define INV_FCE_EXC_MAX_BEATS         4u
#define INV_FCE_EXC_FRAME_BYTES       128u

// key beat, bits of tdata
#define INV_FCE_EXC_KEY_BEAT          0u
#define INV_FCE_EXC_KEY_LSB           0u
#define INV_FCE_EXC_KEY_WIDTH         512u

// metadata beat, bits of tdata, zeros above
#define INV_FCE_EXC_META_BEAT         1u
#define INV_FCE_EXC_META_BITS         45u
#define INV_FCE_EXC_LENGTH_LSB        0u
#define INV_FCE_EXC_LENGTH_WIDTH      14u
#define INV_FCE_EXC_RULE_ID_LSB       14u
#define INV_FCE_EXC_RULE_ID_WIDTH     18u
#define INV_FCE_EXC_HIT_BIT           32u
#define INV_FCE_EXC_SEQ_LSB           33u
#define INV_FCE_EXC_SEQ_WIDTH         8u
#define INV_FCE_EXC_PORT_BIT          41u
#define INV_FCE_EXC_REASON_LSB        42u
#define INV_FCE_EXC_REASON_WIDTH      3u

#endif
