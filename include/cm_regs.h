/* Chamomile-EP register map: byte offsets inside a function's BAR0. */
#ifndef CM_REGS_H
#define CM_REGS_H

/* BAR regions */
#define CM_REGION_REGS      0x0000u
#define CM_REGION_WINDOW    0x1000u
#define CM_REGION_MSIX      0x2000u
#define CM_REGION_PBA       0x3000u
#define CM_REGION_GLOBAL    0x4000u /* PF only */
#define CM_WINDOW_MAX_DW    16u

/* Function page, every function */
#define CM_FN_ID            0x0000u /* [5:0] function, [31:16] requester ID */
#define CM_FN_LEVEL         0x0004u /* [9:0] words in the pool */
#define CM_FN_DED           0x0008u /* double-error words dropped */
#define CM_FN_WORDS         0x000Cu /* words granted from the pool */
#define CM_FN_HEALTH        0x0010u /* [7:0] source states, 2 bits each */
#define CM_FN_READS         0x0014u /* window reads completed */
#define CM_FN_BUSY          0x0018u /* busy window completions */
#define CM_FN_HELD          0x001Cu /* [3:0] held reads waiting */
#define CM_FN_MSGS          0x0020u /* MSI-X messages sent */
#define CM_FN_SEEDS         0x0028u /* seed answers with status OK */
#define CM_FN_ID_FUNC(v)    ((v) & 0x3Fu)
#define CM_FN_ID_RID(v)     (((v) >> 16) & 0xFFFFu)
#define CM_FN_LEVEL_MASK    0x3FFu
#define CM_FN_HELD_MASK     0xFu

/* Ring, VFs */
#define CM_RING_BASE_LO     0x0100u
#define CM_RING_BASE_HI     0x0104u
#define CM_RING_SIZE        0x0108u
#define CM_RING_CTRL        0x010Cu
#define CM_RING_CONS        0x0110u
#define CM_RING_PROD        0x0114u
#define CM_RING_WB_LO       0x0118u
#define CM_RING_WB_HI       0x011Cu
#define CM_RING_THRESH      0x0120u
#define CM_RING_STATUS      0x0124u
#define CM_RING_FAULT_LO    0x0128u
#define CM_RING_FAULT_HI    0x012Cu
#define CM_RING_ENTRIES     0x0130u
#define CM_RING_WBS         0x0134u
#define CM_RING_MSGS        0x0138u
#define CM_RING_DISCARDS    0x013Cu
#define CM_RING_SHUTDOWNS   0x0140u
#define CM_RING_ENTRY_BYTES 64u
#define CM_RING_BASE_LO_MASK 0xFFFFFFC0u
#define CM_RING_WB_LO_MASK  0xFFFFFFF8u
#define CM_RING_SIZE_MASK   0xFu
#define CM_RING_SIZE_RESET  6u
#define CM_RING_INDEX_MASK  0x3FFFu           /* RING_CONS, RING_PROD */
#define CM_RING_THRESH_MASK 0x7FFFu
#define CM_RING_WB_PROD_DW  0u                /* write-back payload */
#define CM_RING_WB_STATUS_DW 1u
#define CM_RING_ENABLE      (1u << 0)         /* RING_CTRL */
#define CM_RING_RUNNING     (1u << 0)         /* RING_STATUS */
#define CM_RING_CAUSE(v)    (((v) >> 1) & 7u)
#define CM_RING_XLAT_WAIT   (1u << 4)
#define CM_CAUSE_NONE       0u
#define CM_CAUSE_DOORBELL   1u
#define CM_CAUSE_BASE       2u
#define CM_CAUSE_SIZE       3u
#define CM_CAUSE_XLAT_W     4u
#define CM_CAUSE_XLAT_UR    5u
#define CM_CAUSE_XLAT_CA    6u
#define CM_CAUSE_XLAT_TIMEOUT 7u /* also two faults of different kinds */
#define CM_RING_K_MIN       6u
#define CM_RING_K_MAX       14u

/* MSI-X, every function: two vectors */
#define CM_MSIX_ADDR_LO(v)  (0x2000u + 16u * (v))
#define CM_MSIX_ADDR_HI(v)  (0x2004u + 16u * (v))
#define CM_MSIX_DATA(v)     (0x2008u + 16u * (v))
#define CM_MSIX_CTRL(v)     (0x200Cu + 16u * (v))
#define CM_MSIX_MASK        (1u << 0)
#define CM_MSIX_ADDR_LO_MASK 0xFFFFFFFCu
#define CM_MSIX_VECTORS     2u
#define CM_PBA_LO           0x3000u
#define CM_PBA_HI           0x3004u
#define CM_VEC_HEALTH       0u /* PF */
#define CM_VEC_ERROR        1u /* PF */
#define CM_VEC_THRESH       0u /* VF */
#define CM_VEC_RING_ERR     1u /* VF */

/* PF global: function control */
#define CM_GLB_ID           0x4000u
#define CM_GLB_ID_VALUE     0x434D4550u
#define CM_GLB_ERR_SENT     0x4004u
#define CM_GLB_ERR_OVF      0x4008u
#define CM_GLB_VF           0x400Cu
#define CM_GLB_VF_NUM(v)    ((v) & 0x3Fu)
#define CM_GLB_VF_ENABLE    (1u << 8)
#define CM_GLB_VF_FLR_BUSY  (1u << 9)

/* PF global: sources */
#define CM_SRC_CTRL         0x4400u /* bit s: recover source s */
#define CM_SRC_STATE        0x4404u
#define CM_SRC_EVENT        0x4408u /* write 1 to clear */
#define CM_SRC_SAMPLES(s)   (0x4410u + 16u * (s))
#define CM_SRC_FAILS(s)     (0x4414u + 16u * (s))
#define CM_SRC_DROPS(s)     (0x4418u + 16u * (s))
#define CM_SRC_QUARS(s)     (0x441Cu + 16u * (s))
#define CM_SRC_STARTUP      0u
#define CM_SRC_HEALTHY      1u
#define CM_SRC_DEGRADED     2u
#define CM_SRC_FAILED       3u
#define CM_SRC_STATE_OF(v, s) (((v) >> (2u * (s))) & 3u)

/* PF global: conditioner */
#define CM_CND_CTRL         0x4500u
#define CM_CND_KAT_RUN      (1u << 0)
#define CM_CND_STATUS       0x4504u
#define CM_CND_KAT_BUSY     (1u << 0)
#define CM_CND_KAT_PASS     (1u << 1)
#define CM_CND_KAT_FAIL     (1u << 2)
#define CM_CND_ENABLED      (1u << 3)
#define CM_CND_STATUS_RESET CM_CND_KAT_BUSY
#define CM_CND_DIGESTS      0x4508u
#define CM_CND_QDROPS       0x450Cu

/* PF global: pools */
#define CM_POOL_ZERO        0x4600u
#define CM_POOL_ZERO_FUNC(f) ((f) & 0x3Fu)
#define CM_POOL_ZERO_ALL    (1u << 8)
#define CM_POOL_ZERO_GO     (1u << 9)
#define CM_POOL_ZERO_BUSY   (1u << 16)
#define CM_POOL_SEC         0x4604u
#define CM_POOL_DED         0x4608u
#define CM_POOL_CFG(f)      (0x4700u + 4u * (f))
#define CM_POOL_CFG_WEIGHT(w) ((w) & 0xFu)       /* 1 to 8 */
#define CM_POOL_CFG_CAP(c)  (((c) & 0x7Fu) << 8)  /* blocks, 2 to 64 */
#define CM_POOL_CFG_WEIGHT_OF(v) ((v) & 0xFu)
#define CM_POOL_CFG_CAP_OF(v) (((v) >> 8) & 0x7Fu)
#define CM_POOL_CFG_RESET   0x4008u
#define CM_POOL_WEIGHT_MIN  1u
#define CM_POOL_WEIGHT_MAX  8u
#define CM_POOL_CAP_MIN     2u
#define CM_POOL_CAP_MIN_RING 4u /* used with an enabled ring */
#define CM_POOL_CAP_MAX     64u
#define CM_POOL_BLOCK_WORDS 8u
#define CM_POOL_WORDS       512u

/* PF global: held reads */
#define CM_HRT_CFG(f)       (0x4800u + 4u * (f)) /* [3:0] limit, 1 to 8 */
#define CM_HRT_LIMIT_MIN    1u
#define CM_HRT_LIMIT_MAX    8u
#define CM_HRT_CFG_RESET    2u
#define CM_HRT_BUSY         0x4900u
#define CM_HRT_EXPIRED      0x4904u

/* PF global: translation cache */
#define CM_ATC_TIMEOUT      0x4A00u /* [19:0] cycles, 1,024 at least */
#define CM_ATC_TIMEOUT_MASK 0xFFFFFu
#define CM_ATC_TIMEOUT_MIN  1024u
#define CM_ATC_TIMEOUT_RESET 0x8000u
#define CM_ATC_REQS         0x4A04u
#define CM_ATC_MISSES       0x4A08u
#define CM_ATC_FAULTS       0x4A0Cu
#define CM_ATC_INVALS       0x4A10u
#define CM_ATC_UNEXP        0x4A14u
#define CM_ATC_SWEEPS       0x4A18u

/* Held-read completion header, DW0 of the payload */
#define CM_EH_BYTES(h)      ((h) & 0xFFu)
#define CM_EH_STATE(h)      (((h) >> 8) & 0xFFu)
#define CM_EH_BUSY          (1u << 16)
#define CM_EH_EXPIRED       (1u << 17)
#define CM_EH_RESET         (1u << 18)
#define CM_EH_CND_OK        (1u << 19)

#endif
