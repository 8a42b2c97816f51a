/* cm_drbg register map: byte offsets on the register port. */
#ifndef CM_DRBG_REGS_H
#define CM_DRBG_REGS_H

/* Control and status */
#define CM_DRBG_CTRL                0x000u
#define CM_DRBG_CTRL_KAT_RUN        0x1u
#define CM_DRBG_STATUS              0x004u
#define CM_DRBG_STATUS_SELFTEST_BUSY 0x1u
#define CM_DRBG_STATUS_SELFTEST_FAIL 0x2u
#define CM_DRBG_STATUS_IDLE         0x4u

/* Settings */
#define CM_DRBG_RESEED_INTERVAL_LO  0x008u /* reset 0x00010000 */
#define CM_DRBG_RESEED_INTERVAL_HI  0x00Cu /* [15:0], reset 0 */
#define CM_DRBG_RESEED_INTERVAL_HI_MASK 0xFFFFu
#define CM_DRBG_SEED_TIMEOUT        0x010u /* [15:0] cycles, reset 4096 */
#define CM_DRBG_SEED_TIMEOUT_MASK   0xFFFFu

/* Statistics, wrapping 32-bit counts */
#define CM_DRBG_CMDS                0x040u
#define CM_DRBG_RSP_OK              0x044u
#define CM_DRBG_RSP_BUSY            0x048u
#define CM_DRBG_RSP_NOT_INST        0x04Cu
#define CM_DRBG_RSP_NO_ENTROPY      0x050u
#define CM_DRBG_RSP_ABORTED         0x054u
#define CM_DRBG_RSP_FAILED          0x058u
#define CM_DRBG_RSP_BAD             0x05Cu
#define CM_DRBG_BLOCKS              0x060u
#define CM_DRBG_SEEDS_USED          0x064u
#define CM_DRBG_SEED_FAILS          0x068u
#define CM_DRBG_SEED_LATE           0x06Cu
#define CM_DRBG_ECC_SINGLE          0x070u
#define CM_DRBG_ECC_DOUBLE          0x074u
#define CM_DRBG_DROPPED_BEATS       0x078u
#define CM_DRBG_FLRS                0x07Cu

/* Instance status, instances 0 to 32 */
#define CM_DRBG_INST_STATUS(i)      (0x100u + 4u * (i))
#define CM_DRBG_INST_STATE(v)       ((v) & 0x3u)
#define CM_DRBG_INST_HELD(v)        (((v) >> 2) & 0x3u)
#define CM_DRBG_INST_UNINST         0u
#define CM_DRBG_INST_READY          1u
#define CM_DRBG_INST_FAILED         2u

/* Command first beat */
#define CM_DRBG_OP_INSTANTIATE      1u
#define CM_DRBG_OP_RESEED           2u
#define CM_DRBG_OP_GENERATE         3u
#define CM_DRBG_OP_UNINSTANTIATE    4u
#define CM_DRBG_CMD_INST_SHIFT      8
#define CM_DRBG_CMD_TAG_SHIFT       16
#define CM_DRBG_CMD_COUNT_SHIFT     32
#define CM_DRBG_CMD_PR_BIT          48
#define CM_DRBG_CMD_STR_BIT         49
#define CM_DRBG_MAX_BLOCKS          256u

/* Response status */
#define CM_DRBG_ST_OK               0u
#define CM_DRBG_ST_BUSY             1u
#define CM_DRBG_ST_NOT_INST         2u
#define CM_DRBG_ST_NO_ENTROPY       3u
#define CM_DRBG_ST_ABORTED          4u
#define CM_DRBG_ST_FAILED           5u
#define CM_DRBG_ST_BAD_COMMAND      6u

#endif
