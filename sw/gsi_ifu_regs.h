/* Greipstad-IFU register map (APB4, 32-bit registers, byte offsets from the block base) */
#ifndef GSI_IFU_REGS_H
#define GSI_IFU_REGS_H

#include <stdint.h>

#define GSI_IFU_REG(base, offset) (*(volatile uint32_t *)((uintptr_t)(base) + (offset)))

/* identification and build */
#define GSI_IFU_ID_OFFSET                 0x000u
#define GSI_IFU_ID_VALUE                  0x47534901u

#define GSI_IFU_BUILD_OFFSET              0x004u
#define GSI_IFU_BUILD_KEYSTREAM_EN        (1u << 0)
#define GSI_IFU_BUILD_DECOMP_EN           (1u << 1)
#define GSI_IFU_BUILD_XIP_EN              (1u << 2)
#define GSI_IFU_BUILD_TCM_BANK_KIB_SHIFT  16u
#define GSI_IFU_BUILD_TCM_BANK_KIB_MASK   0xFFFF0000u

/* control and status */
#define GSI_IFU_CTRL_OFFSET               0x008u
#define GSI_IFU_CTRL_RESET                0x00000006u
#define GSI_IFU_CTRL_STATIC_ALL           (1u << 0)
#define GSI_IFU_CTRL_PREFETCH_EN          (1u << 1)
#define GSI_IFU_CTRL_LBUF_EN              (1u << 2)

#define GSI_IFU_STATUS_OFFSET             0x00Cu
#define GSI_IFU_STATUS_RESET              0x00000003u
#define GSI_IFU_STATUS_HELD               (1u << 0)
#define GSI_IFU_STATUS_QSTOPPED           (1u << 1)
#define GSI_IFU_STATUS_PARKED             (1u << 2)

/* fault record */
#define GSI_IFU_FAULT_ADDR_OFFSET         0x010u
#define GSI_IFU_FAULT_ADDR_RESET          0x00000000u

#define GSI_IFU_FAULT_INFO_OFFSET         0x014u
#define GSI_IFU_FAULT_INFO_RESET          0x00000000u
#define GSI_IFU_FAULT_INFO_CODE_SHIFT     0u
#define GSI_IFU_FAULT_INFO_CODE_MASK      0x00000007u
#define GSI_IFU_FAULT_INFO_VALID          (1u << 31) /* write 1 to clear */

#define GSI_IFU_FAULT_NONE                0u
#define GSI_IFU_FAULT_BUS                 1u
#define GSI_IFU_FAULT_KEY                 2u
#define GSI_IFU_FAULT_REGION              3u
#define GSI_IFU_FAULT_LOOP                4u
#define GSI_IFU_FAULT_ILLEGAL             5u
#define GSI_IFU_FAULT_ECC                 6u

/* code regions, n = 0..3, all reset to 0; written only while STATUS shows QSTOPPED and HELD */
#define GSI_IFU_REGIONS                   4u
#define GSI_IFU_REGION_BASE_OFFSET(n)     (0x020u + 0x10u * (n))
#define GSI_IFU_REGION_LIMIT_OFFSET(n)    (0x024u + 0x10u * (n))
#define GSI_IFU_REGION_ATTR_OFFSET(n)     (0x028u + 0x10u * (n))
#define GSI_IFU_REGION_NONCE_OFFSET(n)    (0x02Cu + 0x10u * (n))
#define GSI_IFU_REGION_PAGE_SHIFT         12u
#define GSI_IFU_REGION_PAGE_MASK          0xFFFFF000u
#define GSI_IFU_REGION_ATTR_EN            (1u << 0)
#define GSI_IFU_REGION_ATTR_STATIC        (1u << 1)
#define GSI_IFU_REGION_ATTR_ENC           (1u << 2)
#define GSI_IFU_REGION_ATTR_KEY_SLOT      (1u << 3)

/* instruction cache */
#define GSI_IFU_CACHE_LOCK_OFFSET         0x060u
#define GSI_IFU_CACHE_LOCK_WAY0           (1u << 0)
#define GSI_IFU_CACHE_LOCK_WAY1           (1u << 1)

#define GSI_IFU_CACHE_INV_OFFSET          0x064u
#define GSI_IFU_CACHE_INV_LINE            (1u << 0)
#define GSI_IFU_CACHE_INV_ALL             (1u << 1)
#define GSI_IFU_CACHE_INV_ADDR_MASK       0xFFFFFFE0u
#define GSI_IFU_CACHE_INV_LINE_SHIFT      5u

#define GSI_IFU_CACHE_STATUS_OFFSET       0x068u
#define GSI_IFU_CACHE_STATUS_INV_BUSY     (1u << 0)

/* key slots, s = 0..1, w = 0..3; a slot refuses its words once loaded or zeroized */
#define GSI_IFU_KEY_STATUS_OFFSET         0x070u
#define GSI_IFU_KEY_STATUS_LOADED(s)      (1u << (s))
#define GSI_IFU_KEY_STATUS_ZEROIZED(s)    (1u << (4u + (s)))
#define GSI_IFU_KEY_STATUS_LOADED_MASK    0x00000003u
#define GSI_IFU_KEY_STATUS_ZEROIZED_MASK  0x00000030u

#define GSI_IFU_KEY_ZEROIZE_OFFSET        0x074u
#define GSI_IFU_KEY_ZEROIZE_SLOT(s)       (1u << (s))

/* set a slot's bit before its first key word; a change after that gets an error */
#define GSI_IFU_KEY_SIZE_OFFSET           0x078u
#define GSI_IFU_KEY_SIZE_RESET            0x00000000u
#define GSI_IFU_KEY_SIZE_128(s)           (1u << (s))

#define GSI_IFU_KEY_SLOTS                 2u
#define GSI_IFU_KEY_WORDS                 3u /* 80-bit key */
#define GSI_IFU_KEY128_WORDS              4u
#define GSI_IFU_KEY_WORD_OFFSET(s, w)     (0x080u + 0x10u * (s) + 4u * (w))
#define GSI_IFU_KEY0_W0_OFFSET            0x080u
#define GSI_IFU_KEY0_W1_OFFSET            0x084u
#define GSI_IFU_KEY0_W2_OFFSET            0x088u
#define GSI_IFU_KEY0_W3_OFFSET            0x08Cu
#define GSI_IFU_KEY1_W0_OFFSET            0x090u
#define GSI_IFU_KEY1_W1_OFFSET            0x094u
#define GSI_IFU_KEY1_W2_OFFSET            0x098u
#define GSI_IFU_KEY1_W3_OFFSET            0x09Cu
#define GSI_IFU_KEY_W2_MASK               0x0000FFFFu /* k79..k64 of an 80-bit key */

/* ECC of the TCM and the cache data array */
#define GSI_IFU_ECC_CTRL_OFFSET           0x0B0u
#define GSI_IFU_ECC_CTRL_RESET            0x00000903u
#define GSI_IFU_ECC_CTRL_CHECK            (1u << 0)
#define GSI_IFU_ECC_CTRL_SCRUB            (1u << 1)
#define GSI_IFU_ECC_CTRL_INIT             (1u << 2) /* write 1 to start, reads 0 */
#define GSI_IFU_ECC_CTRL_INTERVAL_SHIFT   8u
#define GSI_IFU_ECC_CTRL_INTERVAL_MASK    0x00000F00u /* a row every 2^(n+1) cycles */

#define GSI_IFU_ECC_STATUS_OFFSET         0x0B4u
#define GSI_IFU_ECC_STATUS_RESET          0x00000100u /* while the TCM is initialized */
#define GSI_IFU_ECC_STATUS_TCM_CE         (1u << 0) /* bits 4:0 write 1 to clear */
#define GSI_IFU_ECC_STATUS_TCM_UE         (1u << 1)
#define GSI_IFU_ECC_STATUS_CACHE_CE       (1u << 2)
#define GSI_IFU_ECC_STATUS_CACHE_UE       (1u << 3)
#define GSI_IFU_ECC_STATUS_SCRUB_PASS     (1u << 4)
#define GSI_IFU_ECC_STATUS_EVENTS_MASK    0x0000001Fu
#define GSI_IFU_ECC_STATUS_INIT_BUSY      (1u << 8)
#define GSI_IFU_ECC_STATUS_PASSES_SHIFT   16u
#define GSI_IFU_ECC_STATUS_PASSES_MASK    0xFFFF0000u

#define GSI_IFU_ECC_CE_COUNT_OFFSET       0x0B8u /* any write clears */
#define GSI_IFU_ECC_CE_COUNT_RESET        0x00000000u

#define GSI_IFU_ECC_UE_ADDR_OFFSET        0x0BCu
#define GSI_IFU_ECC_UE_ADDR_RESET         0x00000000u
#define GSI_IFU_ECC_UE_ADDR_CACHE         (1u << 0)
#define GSI_IFU_ECC_UE_ADDR_SCRUB         (1u << 1)
#define GSI_IFU_ECC_UE_ADDR_WORD_MASK     0xFFFFFFF8u

#define GSI_IFU_ECC_INJECT_OFFSET         0x0C0u /* one-shot, reads 0 once used */
#define GSI_IFU_ECC_INJECT_RESET          0x00000000u
#define GSI_IFU_ECC_INJECT_LOW_MASK       0x000000FFu /* check bits of bytes 7:0 of the row */
#define GSI_IFU_ECC_INJECT_HIGH_MASK      0x0000FF00u /* check bits of bytes 15:8 */

/* interrupt enables, one for each of ECC_STATUS bits 4:0 */
#define GSI_IFU_IRQ_ENABLE_OFFSET         0x0C4u
#define GSI_IFU_IRQ_ENABLE_RESET          0x00000000u
#define GSI_IFU_IRQ_ENABLE_TCM_CE         (1u << 0)
#define GSI_IFU_IRQ_ENABLE_TCM_UE         (1u << 1)
#define GSI_IFU_IRQ_ENABLE_CACHE_CE       (1u << 2)
#define GSI_IFU_IRQ_ENABLE_CACHE_UE       (1u << 3)
#define GSI_IFU_IRQ_ENABLE_SCRUB_PASS     (1u << 4)

/* dictionary swap: arm with SWAP, poll PENDING until set, then execute a redirecting bundle */
#define GSI_IFU_DICT_CTRL_OFFSET          0x0C8u
#define GSI_IFU_DICT_CTRL_SWAP            (1u << 0) /* write 1 to arm, reads 0 */

#define GSI_IFU_DICT_STATUS_OFFSET        0x0CCu
#define GSI_IFU_DICT_STATUS_RESET         0x00000000u
#define GSI_IFU_DICT_STATUS_PENDING       (1u << 0)

/* active dictionary bank, i = 0..255; not reset, written only while STATUS shows QSTOPPED and HELD
   and no swap is pending */
#define GSI_IFU_DICT_ENTRIES              256u
#define GSI_IFU_DICT_OFFSET(i)            (0x400u + 4u * (i))

/* alternate dictionary bank, i = 0..255; not reset, written in any state while no swap is pending */
#define GSI_IFU_DICT_ALT_OFFSET(i)        (0x800u + 4u * (i))

#endif /* GSI_IFU_REGS_H */
