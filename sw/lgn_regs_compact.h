/* Lourdes-GNSS compact build: the register map of lgn_regs.h with the record FIFO */
#ifndef LGN_REGS_COMPACT_H
#define LGN_REGS_COMPACT_H

#include "lgn_regs.h"

/*
 * The compact build has 24 channels, the L1 band only, no notch filters, no
 * aiding and no DMA. LGN_REGION_INPUT_COND_L5, LGN_NOTCH_*, LGN_REGION_AID,
 * channels 24 to 63 and the DMA registers from LGN_DMA_CTRL to
 * LGN_RING_DROP_COUNT answer with an APB error.
 */
#define LGN_COMPACT_CHANNELS           24u
#define LGN_COMPACT_BUILD_WORD         0x00080118u

/* Record FIFO, offsets from LGN_REGION_MEAS_DMA */
#define LGN_FIFO_CTRL                  0x080u
#define LGN_FIFO_CTRL_EN               (1u << 0)
#define LGN_FIFO_STATUS                0x084u
#define LGN_FIFO_STATUS_COUNT_MASK     0x0000007Fu
#define LGN_FIFO_STATUS_COUNT_SHIFT    0
#define LGN_FIFO_STATUS_WORD_MASK      0x00001F00u
#define LGN_FIFO_STATUS_WORD_SHIFT     8
#define LGN_FIFO_STATUS_OVERRUN        (1u << 16)
#define LGN_FIFO_DATA                  0x088u
#define LGN_FIFO_DROP_COUNT            0x08Cu
#define LGN_FIFO_DROP_COUNT_MASK       0x0000FFFFu
#define LGN_FIFO_RECORDS               64u
#define LGN_FIFO_WORDS_PER_RECORD      32u

#endif
