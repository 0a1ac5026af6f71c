/* Ludlow-STP register map */
#ifndef LDW_REGS_H
#define LDW_REGS_H

#define LDW_ID_VALUE                0x4C445701u

#define LDW_ID                      0x0000u
#define LDW_CTRL                    0x0004u
#define LDW_STATUS                  0x0008u
#define LDW_EPOCH                   0x000Cu
#define LDW_INT_STATUS              0x0010u
#define LDW_INT_ENABLE              0x0014u
#define LDW_GENERATION              0x0018u
#define LDW_LAST_SEQ_LO             0x001Cu
#define LDW_LAST_SEQ_HI             0x0020u
#define LDW_REANCHOR_TARGET         0x0030u
#define LDW_REANCHOR_PRICE          0x0034u
#define LDW_REANCHOR_CTRL           0x0038u
#define LDW_ERRLOG_COUNT            0x0040u
#define LDW_ERRLOG_DATA0            0x0044u
#define LDW_ERRLOG_DATA1            0x0048u
#define LDW_ERRLOG_POP              0x004Cu
#define LDW_LOST_BUCKETS            0x0050u
#define LDW_LOST_ORDERS             0x0054u
#define LDW_LOST_OID_ENTRIES        0x0058u
#define LDW_LOST_LEVELS             0x005Cu
#define LDW_FAULT_HALT(k)           (0x0100u + 4u * (k))
#define LDW_CNT_MSG_ADD             0x0200u
#define LDW_CNT_MSG_CANCEL          0x0204u
#define LDW_CNT_MSG_MODIFY          0x0208u
#define LDW_CNT_MSG_MASS_CANCEL     0x020Cu
#define LDW_CNT_TRADES              0x0210u
#define LDW_CNT_SEQ_GAPS            0x0214u
#define LDW_CNT_FRAMING             0x0218u
#define LDW_CNT_MASS_REMOVED        0x021Cu
#define LDW_CNT_ACKS                0x0220u
#define LDW_CNT_REJECT(c)           (0x0280u + 4u * (c))
#define LDW_CNT_STP(p)              (0x0300u + 4u * (p))
#define LDW_CNT_ECC_CORRECTED(r)    (0x0380u + 4u * (r))
#define LDW_CNT_ECC_UNCORRECTABLE(r) (0x03C0u + 4u * (r))
#define LDW_INST_SHADOW(i)          (0x1000u + 4u * (i))
#define LDW_INST_ACTIVE(i)          (0x1400u + 4u * (i))
#define LDW_PART_SHADOW(p)          (0x2000u + 4u * (p))
#define LDW_PART_ACTIVE(p)          (0x3000u + 4u * (p))

/* CTRL */
#define LDW_CTRL_COMMIT             (1u << 0)
#define LDW_CTRL_COUNTER_CLEAR      (1u << 1)

/* STATUS */
#define LDW_STATUS_CLEAR_DONE       (1u << 0)
#define LDW_STATUS_COMMIT_PENDING   (1u << 1)
#define LDW_STATUS_OID_LOST         (1u << 2)
#define LDW_STATUS_ERRLOG_OVERFLOW  (1u << 3)
#define LDW_STATUS_SHARED_FAULT     (1u << 4)

/* INT_STATUS and INT_ENABLE */
#define LDW_INT_ECC_UNCORRECTABLE   (1u << 0)
#define LDW_INT_ECC_CORRECTED       (1u << 1)
#define LDW_INT_SEQ_GAP             (1u << 2)
#define LDW_INT_FRAMING             (1u << 3)
#define LDW_INT_ERRLOG_OVERFLOW     (1u << 4)
#define LDW_INT_OID_LOST            (1u << 5)
#define LDW_INT_SHARED_FAULT        (1u << 6)

/* REANCHOR_TARGET and REANCHOR_CTRL */
#define LDW_REANCHOR_SIDE_SHIFT     8u
#define LDW_REANCHOR_GO             (1u << 0)
#define LDW_REANCHOR_BUSY           (1u << 0)
#define LDW_REANCHOR_DONE           (1u << 1)
#define LDW_REANCHOR_RESULT_SHIFT   4u
#define LDW_REANCHOR_RESULT_MASK    (7u << 4)
#define LDW_REANCHOR_APPLIED        1u
#define LDW_REANCHOR_NOT_HALTED     2u
#define LDW_REANCHOR_OUT_OF_BAND    3u
#define LDW_REANCHOR_FAULT          4u

/* ERRLOG_DATA0 kinds */
#define LDW_ERR_ECC_CORRECTED       1u
#define LDW_ERR_ECC_UNCORRECTABLE   2u
#define LDW_ERR_SEQ_GAP             3u
#define LDW_ERR_FRAMING             4u
#define LDW_ERR_BACKGROUND_LOSS     5u

/* ERRLOG_DATA0 RAM IDs and CNT_ECC_* index */
#define LDW_RAM_OID_ENTRY           1u
#define LDW_RAM_OID_DELETE          2u
#define LDW_RAM_LEVEL_HASH          3u
#define LDW_RAM_LEVEL_POOL          4u
#define LDW_RAM_LEVEL_BITMAP        5u
#define LDW_RAM_LEVEL_FREE          6u
#define LDW_RAM_BUCKET_LINK         7u
#define LDW_RAM_BUCKET_ATTR         8u
#define LDW_RAM_BUCKET_STATUS       9u
#define LDW_RAM_LEVEL_SIDE          11u
#define LDW_RAM_DISPATCH_PAYLOAD    12u
#define LDW_RAM_LEVEL_IDENTITY      13u

/* INST_SHADOW fields */
#define LDW_INST_STATE_OPEN         0u
#define LDW_INST_STATE_HALTED       1u
#define LDW_INST_STATE_CLOSED       2u
#define LDW_INST_SCOPE_SHIFT        2u
#define LDW_SCOPE_PARTICIPANT       0u
#define LDW_SCOPE_FIRM              1u
#define LDW_SCOPE_STP_GROUP         2u

/* PART_SHADOW fields */
#define LDW_PART_VALID              (1u << 0)
#define LDW_PART_POLICY_SHIFT       1u
#define LDW_POLICY_CANCEL_NEWEST    1u
#define LDW_POLICY_CANCEL_OLDEST    2u
#define LDW_POLICY_CANCEL_BOTH      3u
#define LDW_POLICY_DECREMENT        4u
#define LDW_POLICY_SKIP             5u

#endif
