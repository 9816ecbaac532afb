#ifndef MFH_REGS_H
#define MFH_REGS_H

/* Mevagissey-FH register map. Byte addresses from the APB base of the block. */

#include <stdint.h>

/* Control and status */
#define MFH_ID                     0x000u
#define MFH_CTRL                   0x004u
#define MFH_STATUS                 0x008u
#define MFH_APPLIED_SLOT           0x00Cu
#define MFH_IRQ_STATUS             0x010u
#define MFH_IRQ_ENABLE             0x014u
#define MFH_CHECK_CODE             0x018u
#define MFH_MAX_PKT_PRBS           0x01Cu

#define MFH_ID_VALUE               0x4D464801u

#define MFH_CTRL_ENABLE            (1u << 0)
#define MFH_CTRL_COMMIT            (1u << 1)

#define MFH_STATUS_RUNNING         (1u << 0)
#define MFH_STATUS_BUSY            (1u << 1)
#define MFH_STATUS_READY           (1u << 2)

#define MFH_IRQ_APPLIED            (1u << 0)
#define MFH_IRQ_REFUSED            (1u << 1)
#define MFH_IRQ_TIME_STEP          (1u << 2)
#define MFH_IRQ_UL_LATE            (1u << 3)
#define MFH_IRQ_UL_OVERRUN         (1u << 4)
#define MFH_IRQ_UL_INCOMPLETE      (1u << 5)

/* Configuration set, written to the shadow copy */
#define MFH_SHADOW_BASE            0x100u
#define MFH_ACTIVE_BASE            0x200u
#define MFH_ACTIVE(shadow_addr)    ((shadow_addr) - MFH_SHADOW_BASE + MFH_ACTIVE_BASE)

#define MFH_CARRIER                0x100u
#define MFH_SLOT_PERIOD            0x104u
#define MFH_PLAYOUT_ADVANCE        0x108u
#define MFH_RX_EARLY               0x10Cu
#define MFH_RX_LATE                0x110u
#define MFH_PREFETCH_LEAD          0x114u
#define MFH_MTU                    0x118u
#define MFH_ETHERTYPE              0x11Cu
#define MFH_MAC_DA_LO              0x120u
#define MFH_MAC_DA_HI              0x124u
#define MFH_MAC_SA_LO              0x128u
#define MFH_MAC_SA_HI              0x12Cu
#define MFH_UL_TX_OPEN             0x130u
#define MFH_PACER_RATE             0x134u
#define MFH_PACER_OVERHEAD         0x138u
#define MFH_SYM_OFFSET(i)          (0x140u + 4u * (uint32_t)(i)) /* i = 0 to 13 */
#define MFH_UL_DEADLINE(s)         (0x180u + 4u * (uint32_t)(s)) /* s = 0 to 15 */

#define MFH_SYMBOLS_PER_SLOT       14u
#define MFH_LAYERS                 16u

/* Fields */
#define MFH_CARRIER_PRBS_SHIFT     0u
#define MFH_CARRIER_PRBS_MASK      0x000001FFu
#define MFH_CARRIER_LAYERS_SHIFT   16u
#define MFH_CARRIER_LAYERS_MASK    0x001F0000u
#define MFH_CARRIER_VALUE(layers, prbs) \
  ((((uint32_t)(layers) << MFH_CARRIER_LAYERS_SHIFT) & MFH_CARRIER_LAYERS_MASK) | \
   (((uint32_t)(prbs) << MFH_CARRIER_PRBS_SHIFT) & MFH_CARRIER_PRBS_MASK))
#define MFH_MTU_MASK               0x00003FFFu
#define MFH_ETHERTYPE_MASK         0x0000FFFFu
#define MFH_MAC_HI_MASK            0x0000FFFFu
#define MFH_PACER_RATE_MASK        0x0000FFFFu
#define MFH_PACER_OVERHEAD_MASK    0x000000FFu

/* Reset values. The PRBS field of CARRIER resets to the build's MAX_PRB_P, 275 in
   the full build given here and 64 in the layout build (0x00100040). */
#define MFH_CARRIER_RESET          0x00100113u
#define MFH_SLOT_PERIOD_RESET      500000u
#define MFH_PLAYOUT_ADVANCE_RESET  15000u
#define MFH_RX_EARLY_RESET         60000u
#define MFH_RX_LATE_RESET          2000u
#define MFH_PREFETCH_LEAD_RESET    50u
#define MFH_MTU_RESET              9000u
#define MFH_ETHERTYPE_RESET        0x88B5u
#define MFH_MAC_RESET              0u
#define MFH_UL_TX_OPEN_RESET       0u
#define MFH_PACER_RATE_RESET       625u
#define MFH_PACER_OVERHEAD_RESET   24u
#define MFH_UL_DEADLINE_RESET      50000u
#define MFH_MAX_PKT_PRBS_RESET     187u

/* 30 kHz normal cyclic prefix, whole ns from the slot start */
#define MFH_SYM_OFFSET_RESET_LIST \
  0u, 36198u, 71875u, 107552u, 143229u, 178906u, 214583u, \
  250260u, 285937u, 321614u, 357291u, 392968u, 428645u, 464322u

/* Counters: 32 bits, saturating, cleared by any write */
#define MFH_COUNTER(c)             (0x300u + 4u * (uint32_t)(c))

enum mfh_counter {
  MFH_CNT_RX_FRAMES     = 0,
  MFH_CNT_RX_ACCEPT_U   = 1,
  MFH_CNT_RX_ACCEPT_C   = 2,
  MFH_CNT_RX_MALFORMED  = 3,
  MFH_CNT_RX_EARLY      = 4,
  MFH_CNT_RX_LATE       = 5,
  MFH_CNT_RX_DUPLICATE  = 6,
  MFH_CNT_RX_OUT_OF_SEQ = 7,
  MFH_CNT_RX_UNMATCHED  = 8,
  MFH_CNT_RX_CONFLICT   = 9,
  MFH_CNT_DL_MISSING    = 10,
  MFH_CNT_DL_UNDERRUN   = 11,
  MFH_CNT_ABANDONED     = 12,
  MFH_CNT_DL_PLAYED     = 13,
  MFH_CNT_TIME_STEPS    = 14,
  MFH_CNT_UL_INCOMPLETE = 15,
  MFH_CNT_UL_LATE       = 16,
  MFH_CNT_UL_OVERRUN    = 17,
  MFH_CNT_UL_PACKETS    = 18,
  MFH_CNT_UL_BYTES      = 19,
  MFH_CNT_UL_KILLED     = 20,
  MFH_COUNTERS          = 21
};

/* CHECK_CODE: the first rule that refused the last refused set */
enum mfh_check_code {
  MFH_CHECK_NONE        = 0,
  MFH_CHECK_LAYERS      = 1,  /* LAYERS outside 1 to 16 */
  MFH_CHECK_PRBS        = 2,  /* PRBS outside 1 to MAX_PRB_P (275, 64 in layout) */
  MFH_CHECK_MTU         = 3,  /* MTU outside 66 to 9,000 */
  MFH_CHECK_OFFSETS     = 4,  /* offsets not increasing, or past SLOT_PERIOD */
  MFH_CHECK_LEAD        = 5,  /* PREFETCH_LEAD outside 40 to 1,000 */
  MFH_CHECK_RX_LATE     = 6,  /* RX_LATE shorter than one largest frame */
  MFH_CHECK_RX_EARLY    = 7,  /* RX_EARLY at or below RX_LATE */
  MFH_CHECK_DL_SLOTS    = 8,  /* window opens before a DL slot is cleared */
  MFH_CHECK_UL_CONTEXTS = 9,  /* more than four UL contexts, 10 ns margin */
  MFH_CHECK_UL_DRAIN    = 10, /* full UL symbol drains slower than a symbol */
  MFH_CHECK_PLAYOUT     = 11, /* play-out plus prefetch longer than a symbol */
  MFH_CHECK_PACER_RATE  = 12, /* PACER_RATE outside 1 to 625, checked before 4 */
  MFH_CHECK_UL_TX_OPEN  = 13, /* largest packet cannot start before a deadline */
  MFH_CHECK_CHANGEOVER  = 14  /* rule 9 fails between the active and the new set */
};

#endif
