/* Lourdes-GNSS register map: byte offsets and in-place field masks */
#ifndef LGN_REGS_H
#define LGN_REGS_H

/* Regions */
#define LGN_REGION_GLOBAL          0x00000u
#define LGN_REGION_INPUT_COND_L1   0x01000u
#define LGN_REGION_INPUT_COND_L5   0x01800u
#define LGN_REGION_MEAS_DMA        0x02000u
#define LGN_REGION_ACQ             0x03000u
#define LGN_REGION_TRACK_GLOBAL    0x04000u
#define LGN_REGION_GAIN            0x05000u
#define LGN_REGION_LOCK            0x06000u
#define LGN_REGION_AID             0x07000u
#define LGN_REGION_CHANNEL         0x10000u
#define LGN_REGION_TRACK_CHANNEL   0x20000u
#define LGN_REGION_LOCK_CHANNEL    0x30000u
#define LGN_REGION_CODE_RAM        0x40000u
#define LGN_REGION_GAIN_CHANNEL    0x50000u

#define LGN_CHANNEL_STRIDE         0x100u
#define LGN_CH_BASE(c)             (LGN_REGION_CHANNEL + LGN_CHANNEL_STRIDE * (c))
#define LGN_TRK_CH_BASE(c)         (LGN_REGION_TRACK_CHANNEL + LGN_CHANNEL_STRIDE * (c))
#define LGN_CODE_RAM_WORD(i)       (LGN_REGION_CODE_RAM + 4u * (i))
#define LGN_CODE_RAM_WORDS         16384u

/* Global registers */
#define LGN_ID                     0x000u
#define LGN_ID_VALUE               0x4C474E53u
#define LGN_VERSION                0x004u
#define LGN_VERSION_MINOR_MASK     0x0000FFFFu
#define LGN_VERSION_MINOR_SHIFT    0
#define LGN_VERSION_MAJOR_MASK     0xFFFF0000u
#define LGN_VERSION_MAJOR_SHIFT    16
#define LGN_BUILD                  0x008u
#define LGN_BUILD_CHANNELS_MASK    0x000000FFu
#define LGN_BUILD_CHANNELS_SHIFT   0
#define LGN_BUILD_BANDS_MASK       0x00000F00u
#define LGN_BUILD_BANDS_SHIFT      8
#define LGN_BUILD_DMA              0x00010000u
#define LGN_BUILD_AIDING           0x00020000u
#define LGN_BUILD_NOTCH            0x00040000u
#define LGN_BUILD_ACQ              0x00080000u
#define LGN_IRQ_STATUS             0x010u
#define LGN_IRQ_ENABLE             0x014u
#define LGN_IRQ_RAW                0x018u
#define LGN_SAMPLE_INDEX_LO        0x020u
#define LGN_SAMPLE_INDEX_HI        0x024u
#define LGN_IF_L1_LO               0x030u
#define LGN_IF_L1_HI               0x034u
#define LGN_IF_L5_LO               0x038u
#define LGN_IF_L5_HI               0x03Cu
#define LGN_IF_HI_MASK             0x0000FFFFu
#define LGN_SAMPLE_TIMING_COUNT    0x040u
#define LGN_DUMP_OVERFLOW_COUNT    0x044u
#define LGN_UPDATE_LATE_COUNT      0x048u
#define LGN_STALE_UPDATE_COUNT     0x04Cu
#define LGN_STALE_DUMP_COUNT       0x050u
#define LGN_COUNT_MASK             0x0000FFFFu

/* Interrupt bits of IRQ_STATUS, IRQ_ENABLE and IRQ_RAW */
#define LGN_IRQ_SAMPLE_TIMING      (1u << 0)
#define LGN_IRQ_DUMP_OVERFLOW      (1u << 1)
#define LGN_IRQ_UPDATE_LATE        (1u << 2)
#define LGN_IRQ_START_LATE         (1u << 3)
#define LGN_IRQ_MEAS_RECORD        (1u << 4)
#define LGN_IRQ_RING_THRESHOLD     (1u << 5)
#define LGN_IRQ_DMA_ERROR          (1u << 6)
#define LGN_IRQ_RING_OVERRUN       (1u << 7)
#define LGN_IRQ_MEAS_OVERRUN       (1u << 8)
#define LGN_IRQ_DUMP_RECORD_DROP   (1u << 9)
#define LGN_IRQ_AID_DROP           (1u << 10)
#define LGN_IRQ_MODE_CHANGE        (1u << 11)
#define LGN_IRQ_HANDOVER_REFUSED   (1u << 12)
#define LGN_IRQ_ACQ_DONE           (1u << 13)
#define LGN_IRQ_GAIN_LIMIT         (1u << 14)
#define LGN_IRQ_LOCK_EVENT         (1u << 15)
#define LGN_IRQ_NOTCH              (1u << 16)
#define LGN_IRQ_RECORD_FIFO        (1u << 17)
#define LGN_IRQ_ALL                0x0003FFFFu

/* Input conditioning, offsets from LGN_REGION_INPUT_COND_L1 or _L5 */
#define LGN_IC_CTRL                0x00u
#define LGN_IC_CTRL_DC_EN          (1u << 0)
#define LGN_IC_CTRL_MAG_EN         (1u << 1)
#define LGN_IC_CTRL_POW_EN         (1u << 2)
#define LGN_IC_DC_SHIFT            0x04u
#define LGN_IC_DC_SHIFT_MASK       0x0000000Fu
#define LGN_IC_GAIN                0x08u
#define LGN_IC_GAIN_MASK           0x000000FFu
#define LGN_IC_BLANK_MAG           0x10u
#define LGN_IC_BLANK_MAG_MASK      0x000007FFu
#define LGN_IC_BLANK_POW           0x14u
#define LGN_IC_BLANK_POW_MASK      0x007FFFFFu
#define LGN_IC_BLANK_HOLD          0x18u
#define LGN_IC_BLANK_HOLD_MASK     0x0000FFFFu
#define LGN_IC_BLANK_COUNT         0x1Cu
#define LGN_IC_AGC_WINDOW          0x20u
#define LGN_IC_AGC_WINDOW_MASK     0x00FFFFFFu
#define LGN_IC_AGC_THRESH          0x24u
#define LGN_IC_AGC_THRESH_MASK     0x0000000Fu
#define LGN_IC_AGC_SEQ             0x28u
#define LGN_IC_AGC_ABOVE           0x2Cu
#define LGN_IC_AGC_COUNT_MASK      0x01FFFFFFu
#define LGN_IC_AGC_HIST(b)         (0x30u + 4u * (b))
#define LGN_IC_DC_EST_I            0x50u
#define LGN_IC_DC_EST_Q            0x54u

/* Notch filters (full build), offsets from the input-conditioning block */
#define LGN_NOTCH_BASE(k)          (0x100u + 0x20u * (k))
#define LGN_NOTCH_CTRL             0x00u
#define LGN_NOTCH_CTRL_EN          (1u << 0)
#define LGN_NOTCH_CTRL_POLE_SHIFT  4
#define LGN_NOTCH_CTRL_STEP_SHIFT  8
#define LGN_NOTCH_CTRL_AVG_SHIFT   12
#define LGN_NOTCH_CTRL_FIELD_MASK  0xFu
#define LGN_NOTCH_CTRL_RESET       0x00008880u
#define LGN_NOTCH_THRESH           0x04u
#define LGN_NOTCH_THRESH_MASK      0x003FFFFFu
#define LGN_NOTCH_STATUS           0x08u
#define LGN_NOTCH_STATUS_LOCK      (1u << 0)
#define LGN_NOTCH_STATUS_EVENT     (1u << 1)
#define LGN_NOTCH_FREQ             0x0Cu
#define LGN_NOTCH_FREQ_LSB_HZ(fs)  ((fs) / 1048576.0)
#define LGN_NOTCH_POWER            0x10u
#define LGN_NOTCH_ZERO             0x14u

/* Acquisition engine, offsets from LGN_REGION_ACQ */
#define LGN_ACQ_CTRL                   0x000u
#define LGN_ACQ_CTRL_CAPTURE           (1u << 0)
#define LGN_ACQ_CTRL_SEARCH            (1u << 1)
#define LGN_ACQ_CTRL_ABORT             (1u << 2)
#define LGN_ACQ_STATUS                 0x004u
#define LGN_ACQ_STATUS_STATE_MASK      0x00000003u
#define LGN_ACQ_STATUS_STATE_IDLE      0u
#define LGN_ACQ_STATUS_STATE_CAPTURE   1u
#define LGN_ACQ_STATUS_STATE_SEARCH    2u
#define LGN_ACQ_STATUS_DONE            (1u << 4)
#define LGN_ACQ_STATUS_PASS            (1u << 5)
#define LGN_ACQ_STATUS_SNAP_VALID      (1u << 6)
#define LGN_ACQ_STATUS_ABORTED         (1u << 7)
#define LGN_ACQ_CAP_LEN                0x008u
#define LGN_ACQ_CAP_LEN_MASK           0x00003FFFu
#define LGN_ACQ_CAP_LEN_MAX            10240u
#define LGN_ACQ_CAP_LEN_20MS           10230u
#define LGN_ACQ_RATE                   0x00Cu
#define LGN_ACQ_RATE_MIN               0x08000000u
#define LGN_ACQ_RATE_48MSPS            183072981u
#define LGN_ACQ_CAP_SHIFT              0x010u
#define LGN_ACQ_CAP_SHIFT_MASK         0x0000000Fu
#define LGN_ACQ_CAP_INDEX_LO           0x014u
#define LGN_ACQ_CAP_INDEX_HI           0x018u
#define LGN_ACQ_SNAP_ADDR              0x01Cu
#define LGN_ACQ_SNAP_ADDR_MASK         0x00003FFFu
#define LGN_ACQ_SNAP_DATA              0x020u
#define LGN_ACQ_CODE_LEN               0x030u
#define LGN_ACQ_CODE_LEN_MASK          0x00003FFFu
#define LGN_ACQ_CODE_CFG               0x034u
#define LGN_ACQ_CODE_CFG_SRC_MASK      0x00000003u
#define LGN_ACQ_CODE_CFG_SRC_LFSR      1u
#define LGN_ACQ_CODE_CFG_SRC_MEMORY    2u
#define LGN_ACQ_CODE_CFG_BOC           (1u << 4)
#define LGN_ACQ_CODE_CFG_STAGES_A_MASK 0x001F0000u
#define LGN_ACQ_CODE_CFG_STAGES_A_SHIFT 16
#define LGN_ACQ_CODE_CFG_STAGES_B_MASK 0x1F000000u
#define LGN_ACQ_CODE_CFG_STAGES_B_SHIFT 24
#define LGN_ACQ_CODE_TAPS              0x038u
#define LGN_ACQ_CODE_INIT              0x03Cu
#define LGN_ACQ_CODE_SHORT             0x040u
#define LGN_ACQ_CODE_SHORT_MASK        0x00003FFFu
#define LGN_ACQ_CODE_MEM               0x044u
#define LGN_ACQ_CODE_MEM_MASK          0x00003FFFu
#define LGN_ACQ_COH_LEN                0x050u
#define LGN_ACQ_COH_LEN_MASK           0x0000FFFFu
#define LGN_ACQ_NC_COUNT               0x054u
#define LGN_ACQ_NC_COUNT_MASK          0x000000FFu
#define LGN_ACQ_DOPP_START             0x058u
#define LGN_ACQ_DOPP_STEP              0x05Cu
#define LGN_ACQ_DOPP_COUNT             0x060u
#define LGN_ACQ_DOPP_COUNT_MASK        0x000000FFu
#define LGN_ACQ_SQ_SHIFT               0x064u
#define LGN_ACQ_SQ_SHIFT_MASK          0x0000000Fu
#define LGN_ACQ_RATIO                  0x068u
#define LGN_ACQ_RATIO_MASK             0x000000FFu
#define LGN_ACQ_PEAK                   0x080u
#define LGN_ACQ_PEAK_CELL              0x084u
#define LGN_ACQ_CELL_MASK              0x00007FFFu
#define LGN_ACQ_PEAK_BIN               0x088u
#define LGN_ACQ_PEAK_BIN_MASK          0x000000FFu
#define LGN_ACQ_PEAK_FREQ              0x08Cu
#define LGN_ACQ_SECOND                 0x090u
#define LGN_ACQ_SECOND_CELL            0x094u
#define LGN_ACQ_SEARCH_CYCLES          0x098u
#define LGN_ACQ_LANE_DATA              0x09Cu
#define LGN_ACQ_LANES                  512u

/* Aiding receiver, offsets from LGN_REGION_AID (full build only) */
#define LGN_AID_STATUS                 0x000u
#define LGN_AID_STATUS_LEVEL_MASK      0x0000000Fu
#define LGN_AID_STATUS_LEVEL_SHIFT     0
#define LGN_AID_STATUS_FULL            (1u << 8)
#define LGN_AID_ACCEPT_COUNT           0x004u
#define LGN_AID_IDLE_COUNT             0x008u
#define LGN_AID_MALFORMED_COUNT        0x00Cu

/* Aiding record, one 128-bit beat with tlast */
#define LGN_AID_REC_CHAN_MASK          0x3Full
#define LGN_AID_REC_ON                 (1ull << 6)
#define LGN_AID_REC_FREQ_SHIFT         8
#define LGN_AID_REC_FREQ_BITS          40
#define LGN_AID_REC_RATE_SHIFT         48
#define LGN_AID_REC_RATE_BITS          32
#define LGN_AID_REC_JERK_SHIFT         80
#define LGN_AID_REC_JERK_BITS          16

/* Channel registers, offsets from LGN_CH_BASE(c) */
#define LGN_CH_CFG                     0x00u
#define LGN_CH_CFG_BAND_MASK           0x00000003u
#define LGN_CH_CFG_BAND_SHIFT          0
#define LGN_CH_CFG_BAND_L1             0u
#define LGN_CH_CFG_BAND_L5             1u
#define LGN_CH_CFG_DUMP_RECORD_EN      (1u << 4)
#define LGN_CH_CFG_EARLY_MASK          0x00001F00u
#define LGN_CH_CFG_EARLY_SHIFT         8
#define LGN_CH_CFG_VERY_EARLY_MASK     0x001F0000u
#define LGN_CH_CFG_VERY_EARLY_SHIFT    16
#define LGN_CH_CODE_LEN                0x04u
#define LGN_CH_CODE_LEN_MASK           0x00003FFFu
#define LGN_CH_CODE_RATIO              0x08u
#define LGN_CH_CODE_RATIO_MASK         0x00FFFFFFu

/* Component blocks: data at 0x20, pilot at 0x40 */
#define LGN_CH_COMP_DATA               0x20u
#define LGN_CH_COMP_PILOT              0x40u
#define LGN_CH_COMP_CFG(comp)          ((comp) + 0x00u)
#define LGN_CH_COMP_CFG_SRC_MASK       0x00000003u
#define LGN_CH_COMP_CFG_SRC_SHIFT      0
#define LGN_CH_COMP_CFG_SRC_OFF        0u
#define LGN_CH_COMP_CFG_SRC_LFSR       1u
#define LGN_CH_COMP_CFG_SRC_MEMORY     2u
#define LGN_CH_COMP_CFG_BOC            (1u << 4)
#define LGN_CH_COMP_CFG_STAGES_A_MASK  0x001F0000u
#define LGN_CH_COMP_CFG_STAGES_A_SHIFT 16
#define LGN_CH_COMP_CFG_STAGES_B_MASK  0x1F000000u
#define LGN_CH_COMP_CFG_STAGES_B_SHIFT 24
#define LGN_CH_COMP_TAPS(comp)         ((comp) + 0x04u)
#define LGN_CH_COMP_INIT(comp)         ((comp) + 0x08u)
#define LGN_CH_COMP_A_MASK             0x0000FFFFu
#define LGN_CH_COMP_A_SHIFT            0
#define LGN_CH_COMP_B_MASK             0xFFFF0000u
#define LGN_CH_COMP_B_SHIFT            16
#define LGN_CH_COMP_SHORT(comp)        ((comp) + 0x0Cu)
#define LGN_CH_COMP_SHORT_MASK         0x00003FFFu
#define LGN_CH_COMP_MEM(comp)          ((comp) + 0x10u)
#define LGN_CH_COMP_MEM_BASE_MASK      0x00003FFFu
#define LGN_CH_COMP_SEC(comp)          ((comp) + 0x14u)
#define LGN_CH_COMP_SEC_BASE_MASK      0x00003FFFu
#define LGN_CH_COMP_SEC_BASE_SHIFT     0
#define LGN_CH_COMP_SEC_LEN_MASK       0x07FF0000u
#define LGN_CH_COMP_SEC_LEN_SHIFT      16
#define LGN_CH_COMP_START(comp)        ((comp) + 0x18u)
#define LGN_CH_COMP_START2(comp)       ((comp) + 0x1Cu)
#define LGN_CH_COMP_START_COUNT_MASK   0x00003FFFu
#define LGN_CH_COMP_START_COUNT_SHIFT  0
#define LGN_CH_COMP_SEC_INDEX_MASK     0x03FF0000u
#define LGN_CH_COMP_SEC_INDEX_SHIFT    16

/* Start parameters */
#define LGN_CH_START_INDEX_LO          0x60u
#define LGN_CH_START_INDEX_HI          0x64u
#define LGN_CH_CARR_FREQ_LO            0x68u
#define LGN_CH_CARR_FREQ_HI            0x6Cu
#define LGN_CH_CARR_RATE               0x70u
#define LGN_CH_CODE_FREQ_LO            0x74u
#define LGN_CH_CODE_FREQ_HI            0x78u
#define LGN_CH_CODE_CHIP               0x7Cu
#define LGN_CH_CODE_CHIP_MASK          0x00003FFFu
#define LGN_CH_CODE_FRAC_LO            0x80u
#define LGN_CH_CODE_FRAC_HI            0x84u
#define LGN_CH_HI16_MASK               0x0000FFFFu

/* Commands and corrections */
/* START answers SLVERR until CFG and CODE_LEN have been written */
#define LGN_CH_COMMAND                 0x88u
#define LGN_CH_COMMAND_START           (1u << 0)
#define LGN_CH_COMMAND_STOP            (1u << 1)
#define LGN_CH_COMMAND_HANDOVER        (1u << 2)
#define LGN_CH_COMMAND_SEC_DATA        (1u << 8)
#define LGN_CH_COMMAND_SEC_PILOT       (1u << 9)
#define LGN_CH_SEC_CORRECT             0x8Cu
#define LGN_CH_SEC_CORRECT_DATA_MASK   0x000003FFu
#define LGN_CH_SEC_CORRECT_DATA_SHIFT  0
#define LGN_CH_SEC_CORRECT_PILOT_MASK  0x03FF0000u
#define LGN_CH_SEC_CORRECT_PILOT_SHIFT 16

/* Handover, written in the target (L5) channel's block */
#define LGN_CH_HANDOVER                0x90u
#define LGN_CH_HANDOVER_SOURCE_MASK    0x0000003Fu
#define LGN_CH_HANDOVER_SOURCE_SHIFT   0
#define LGN_CH_HANDOVER_EPOCH_LEN_MASK 0x00000F00u
#define LGN_CH_HANDOVER_EPOCH_LEN_SHIFT 8
#define LGN_CH_HANDOVER_SKIP_MASK      0x00FF0000u
#define LGN_CH_HANDOVER_SKIP_SHIFT     16
#define LGN_CH_HANDOVER_OFFSET         0x94u

/* Status and its snapshot */
#define LGN_CH_STATUS                  0xA0u
#define LGN_CH_STATUS_STATE_MASK       0x00000003u
#define LGN_CH_STATUS_STATE_SHIFT      0
#define LGN_CH_STATE_IDLE              0u
#define LGN_CH_STATE_ARMED             1u
#define LGN_CH_STATE_RUNNING           2u
#define LGN_CH_STATUS_GEN_MASK         0x000000F0u
#define LGN_CH_STATUS_GEN_SHIFT        4
#define LGN_CH_STATUS_START_LATE       (1u << 8)
#define LGN_CH_STATUS_HANDOVER_REFUSED (1u << 9)
#define LGN_CH_STATUS_AID_ON           (1u << 10)
#define LGN_CH_STATUS_HANDOVER_BUSY    (1u << 11)
#define LGN_CH_CODE_POS                0xA4u
#define LGN_CH_CODE_POS_EPOCH_MASK     0x0000FFFFu
#define LGN_CH_CODE_POS_EPOCH_SHIFT    0
#define LGN_CH_CODE_POS_CHIP_MASK      0x3FFF0000u
#define LGN_CH_CODE_POS_CHIP_SHIFT     16
#define LGN_CH_CODE_PHASE              0xA8u
#define LGN_CH_CARR_CYCLES             0xACu
#define LGN_CH_CARR_PHASE              0xB0u
#define LGN_CH_CARR_FREQ_NOW_LO        0xB4u
#define LGN_CH_CARR_FREQ_NOW_HI        0xB8u
#define LGN_CH_SEC_POS                 0xBCu
#define LGN_CH_SEC_POS_DATA_MASK       0x000003FFu
#define LGN_CH_SEC_POS_DATA_SHIFT      0
#define LGN_CH_SEC_POS_PILOT_MASK      0x03FF0000u
#define LGN_CH_SEC_POS_PILOT_SHIFT     16

/* Tracking, global block, offsets from LGN_REGION_TRACK_GLOBAL */
#define LGN_TRK_GAIN_CFG               0x000u
#define LGN_TRK_GAIN_CFG_T_MASK        0x000000FFu
#define LGN_TRK_GAIN_CFG_T_SHIFT       0
#define LGN_TRK_GAIN_CFG_MODE_MASK     0x00000300u
#define LGN_TRK_GAIN_CFG_MODE_SHIFT    8
#define LGN_TRK_MODE_FLL_ONLY          0u
#define LGN_TRK_MODE_FLL_PLL           1u
#define LGN_TRK_GAIN_CFG_PLL_STATES_MASK  0x00003000u
#define LGN_TRK_GAIN_CFG_PLL_STATES_SHIFT 12
#define LGN_TRK_GAIN_CFG_FLL_STATES_MASK  0x00030000u
#define LGN_TRK_GAIN_CFG_FLL_STATES_SHIFT 16
#define LGN_TRK_GAIN_CFG_LOOP_EN       (1u << 24)
#define LGN_TRK_GAIN_PLL_PHASE         0x004u
#define LGN_TRK_GAIN_PLL_FREQ          0x008u
#define LGN_TRK_GAIN_PLL_RATE          0x00Cu
#define LGN_TRK_GAIN_FLL_FREQ          0x010u
#define LGN_TRK_GAIN_FLL_RATE          0x014u
#define LGN_TRK_GAIN_DLL_PROP          0x018u
#define LGN_TRK_GAIN_DLL_INT           0x01Cu
#define LGN_TRK_GAIN_MANT_MASK         0x0000FFFFu
#define LGN_TRK_GAIN_MANT_SHIFT        0
#define LGN_TRK_GAIN_EXP_MASK          0x003F0000u
#define LGN_TRK_GAIN_EXP_SHIFT         16
#define LGN_TRK_GAIN_TAKE_COUNT        0x020u
#define LGN_TRK_GAIN_DROP_COUNT        0x024u

/* Tracking, channel block, offsets from LGN_TRK_CH_BASE(c) */
#define LGN_TRK_CH_TRACK_CFG           0x00u
#define LGN_TRK_CH_TRACK_CFG_PILOT     (1u << 0)
#define LGN_TRK_CH_TRACK_CFG_MODE_MASK 0x00000030u
#define LGN_TRK_CH_TRACK_CFG_MODE_SHIFT 4
#define LGN_TRK_CH_TRACK_CFG_BIT_SYNC  (1u << 8)
#define LGN_TRK_CH_TRACK_CFG_ADAPTIVE  (1u << 12)
#define LGN_TRK_CH_TRACK_CFG_PERIOD_MASK  0x001F0000u
#define LGN_TRK_CH_TRACK_CFG_PERIOD_SHIFT 16
#define LGN_TRK_CH_TRACK_CFG_PHASE_MASK   0x1F000000u
#define LGN_TRK_CH_TRACK_CFG_PHASE_SHIFT  24
#define LGN_TRK_CH_GAIN_LOAD           0x04u
#define LGN_TRK_CH_GAIN_LOAD_GEN_MASK  0x0000000Fu
#define LGN_TRK_CH_TRACK_STATUS        0x08u
#define LGN_TRK_CH_TRACK_STATUS_T_MASK        0x000000FFu
#define LGN_TRK_CH_TRACK_STATUS_T_SHIFT       0
#define LGN_TRK_CH_TRACK_STATUS_MODE_MASK     0x00000300u
#define LGN_TRK_CH_TRACK_STATUS_MODE_SHIFT    8
#define LGN_TRK_CH_TRACK_STATUS_LOOP_EN       (1u << 12)
#define LGN_TRK_CH_TRACK_STATUS_PENDING       (1u << 16)
#define LGN_TRK_CH_TRACK_STATUS_GEN_MASK      0x00F00000u
#define LGN_TRK_CH_TRACK_STATUS_GEN_SHIFT     20
#define LGN_TRK_CH_TRACK_STATUS_RUNNING       (1u << 24)
#define LGN_TRK_CH_TRACK_STATUS_START_PENDING (1u << 25)
#define LGN_TRK_CH_TRACK_STATUS_BAND_MASK     0x0C000000u
#define LGN_TRK_CH_TRACK_STATUS_BAND_SHIFT    26
#define LGN_TRK_CH_GAIN_EVENTS         0x0Cu
#define LGN_TRK_CH_GAIN_EVENTS_TAKEN       (1u << 0)
#define LGN_TRK_CH_GAIN_EVENTS_DROP_GEN    (1u << 1)
#define LGN_TRK_CH_GAIN_EVENTS_DROP_MODE   (1u << 2)
#define LGN_TRK_CH_GAIN_EVENTS_DROP_T      (1u << 3)
#define LGN_TRK_CH_GAIN_EVENTS_RESULT_DROP (1u << 4)
#define LGN_TRK_CH_LOCK_STATUS         0x10u
#define LGN_LOCK_LOOP_EN               (1u << 0)
#define LGN_LOCK_PHASE_LOCK            (1u << 1)
#define LGN_LOCK_FALSE_LOCK            (1u << 2)
#define LGN_LOCK_BIT_SYNC              (1u << 3)
#define LGN_LOCK_SEC_SYNC              (1u << 4)
#define LGN_LOCK_MODE_MASK             0x00000060u
#define LGN_LOCK_MODE_SHIFT            5
#define LGN_LOCK_PILOT                 (1u << 7)
#define LGN_LOCK_T_MASK                0x0000FF00u
#define LGN_LOCK_T_SHIFT               8
#define LGN_LOCK_CHAN_MODE_MASK        0x00070000u
#define LGN_LOCK_CHAN_MODE_SHIFT       16
#define LGN_LOCK_GAIN_LIMIT            (1u << 19)
#define LGN_LOCK_CN0_MASK              0xFF000000u
#define LGN_LOCK_CN0_SHIFT             24

/* Measurements and DMA, offsets from LGN_REGION_MEAS_DMA */
#define LGN_TB_CTRL                    0x000u
#define LGN_TB_CTRL_ENABLE             (1u << 0)
#define LGN_TB_PERIOD                  0x004u
#define LGN_TB_PERIOD_MIN              48000u
#define LGN_TB_FIRST_LO                0x008u
#define LGN_TB_FIRST_HI                0x00Cu
#define LGN_DMA_CTRL                   0x020u
#define LGN_DMA_CTRL_ENABLE            (1u << 0)
#define LGN_DMA_STATUS                 0x024u
#define LGN_DMA_STATUS_STATE_MASK      0x00000003u
#define LGN_DMA_STATUS_STATE_SHIFT     0
#define LGN_DMA_STATE_IDLE             0u
#define LGN_DMA_STATE_RUNNING          1u
#define LGN_DMA_STATE_STOPPING         2u
#define LGN_DMA_STATUS_ERROR           (1u << 2)
#define LGN_DMA_STATUS_ERROR_RESP_MASK  0x00000030u
#define LGN_DMA_STATUS_ERROR_RESP_SHIFT 4
#define LGN_DMA_STATUS_OUTSTANDING_MASK  0x00000F00u
#define LGN_DMA_STATUS_OUTSTANDING_SHIFT 8
#define LGN_DMA_STATUS_BUFFERED_MASK   0x007F0000u
#define LGN_DMA_STATUS_BUFFERED_SHIFT  16
#define LGN_RING_BASE_LO               0x028u
#define LGN_RING_BASE_LO_MASK          0xFFFFF000u
#define LGN_RING_BASE_HI               0x02Cu
#define LGN_RING_BASE_HI_MASK          0x000000FFu
#define LGN_RING_SIZE                  0x030u
#define LGN_RING_SIZE_UNIT             4096u
#define LGN_WRITE_PTR                  0x034u
#define LGN_READ_PTR                   0x038u
#define LGN_RING_THRESHOLD             0x03Cu
#define LGN_RING_DROP_COUNT            0x040u
#define LGN_MEAS_OVERRUN_COUNT         0x044u
#define LGN_DUMP_DROP_COUNT            0x048u

/* Records in the ring: sixteen 64-bit little-endian words */
#define LGN_RECORD_BYTES               128u
#define LGN_RECORD_WORDS               16u
#define LGN_REC_KIND_MASK              0x00000000000000FFull
#define LGN_REC_KIND_MEAS              0x01u
#define LGN_REC_KIND_DUMP              0x02u
#define LGN_REC_CHAN_MASK              0x0000000000003F00ull
#define LGN_REC_CHAN_SHIFT             8
#define LGN_REC_GEN_MASK               0x00000000000F0000ull
#define LGN_REC_GEN_SHIFT              16

/* Measurement record */
#define LGN_MEAS_W0_SPACING_MASK       0x000000001F000000ull
#define LGN_MEAS_W0_SPACING_SHIFT      24
#define LGN_MEAS_W0_LOCK_MASK          0xFFFFFFFF00000000ull
#define LGN_MEAS_W0_LOCK_SHIFT         32
#define LGN_MEAS_W_INDEX               1u
#define LGN_MEAS_W_CODE                2u
#define LGN_MEAS_W2_EPOCH_MASK         0x000000000000FFFFull
#define LGN_MEAS_W2_EPOCH_SHIFT        0
#define LGN_MEAS_W2_CHIP_MASK          0x000000003FFF0000ull
#define LGN_MEAS_W2_CHIP_SHIFT         16
#define LGN_MEAS_W2_PHI_MASK           0xFFFFFFFF00000000ull
#define LGN_MEAS_W2_PHI_SHIFT          32
#define LGN_MEAS_W_THETA               3u
#define LGN_MEAS_W3_THETA_MASK         0x0000FFFFFFFFFFFFull
#define LGN_MEAS_W_CYCLES              4u
#define LGN_MEAS_W_FREQ                5u

/* Dump record */
#define LGN_DUMP_W0_PARTIAL            (1ull << 24)
#define LGN_DUMP_W0_AID_ON             (1ull << 25)
#define LGN_DUMP_W0_EPOCH_MASK         0x0000FFFF00000000ull
#define LGN_DUMP_W0_EPOCH_SHIFT        32
#define LGN_DUMP_W_INDEX               1u
#define LGN_DUMP_W_SEC                 2u
#define LGN_DUMP_W2_DATA_INDEX_MASK    0x00000000000003FFull
#define LGN_DUMP_W2_DATA_INDEX_SHIFT   0
#define LGN_DUMP_W2_DATA_BIT           (1ull << 12)
#define LGN_DUMP_W2_DATA_SYNC          (1ull << 13)
#define LGN_DUMP_W2_PILOT_INDEX_MASK   0x0000000003FF0000ull
#define LGN_DUMP_W2_PILOT_INDEX_SHIFT  16
#define LGN_DUMP_W2_PILOT_BIT          (1ull << 28)
#define LGN_DUMP_W2_PILOT_SYNC         (1ull << 29)
#define LGN_DUMP_W2_AID_RATE_MASK      0xFFFFFFFF00000000ull
#define LGN_DUMP_W2_AID_RATE_SHIFT     32
#define LGN_DUMP_W_ACC(k)              (3u + (k))
#define LGN_DUMP_W_AID_FREQ            15u
#define LGN_DUMP_ACC_I_MASK            0x00000000FFFFFFFFull
#define LGN_DUMP_ACC_Q_MASK            0xFFFFFFFF00000000ull
#define LGN_DUMP_ACC_Q_SHIFT           32

/* Accumulator order in a dump */
#define LGN_TAP_DATA_VE                0u
#define LGN_TAP_DATA_E                 1u
#define LGN_TAP_DATA_P                 2u
#define LGN_TAP_DATA_L                 3u
#define LGN_TAP_DATA_VL                4u
#define LGN_TAP_PILOT_VE               5u
#define LGN_TAP_PILOT_E                6u
#define LGN_TAP_PILOT_P                7u
#define LGN_TAP_PILOT_L                8u
#define LGN_TAP_PILOT_VL               9u
#define LGN_TAP_DATA_HALF              10u
#define LGN_TAP_PILOT_HALF             11u

/* Gain unit, global block, offsets from LGN_REGION_GAIN */
#define LGN_GAIN_CTRL                  0x000u
#define LGN_GAIN_CTRL_ENABLE           (1u << 0)
#define LGN_GAIN_CTRL_OSC_HIGH         (1u << 1)
#define LGN_GAIN_CTRL_PLL_STATES_MASK  0x00000030u
#define LGN_GAIN_CTRL_PLL_STATES_SHIFT 4
#define LGN_GAIN_CTRL_START_FLL_MASK   0x00000300u
#define LGN_GAIN_CTRL_START_FLL_SHIFT  8
#define LGN_GAIN_CTRL_FALLBACK_FLL_MASK  0x00003000u
#define LGN_GAIN_CTRL_FALLBACK_FLL_SHIFT 12
#define LGN_GAIN_CTRL_ADAPTIVE_FLL_MASK  0x00030000u
#define LGN_GAIN_CTRL_ADAPTIVE_FLL_SHIFT 16
#define LGN_GAIN_CTRL_PULLIN_FLL_MASK  0x00300000u
#define LGN_GAIN_CTRL_PULLIN_FLL_SHIFT 20
#define LGN_GAIN_CTRL_START_PLL_MASK   0x03000000u
#define LGN_GAIN_CTRL_START_PLL_SHIFT  24
#define LGN_GAIN_CTRL_START_KALMAN     (1u << 28)
#define LGN_GAIN_CTRL_ENTRY_FLL_MASK   0xC0000000u
#define LGN_GAIN_CTRL_ENTRY_FLL_SHIFT  30
#define LGN_GAIN_CTRL_RESET            0x82002000u
#define LGN_GAIN_CN0_STEP              0x004u
#define LGN_GAIN_K                     0x008u
#define LGN_GAIN_JERK                  0x00Cu
#define LGN_GAIN_QA_FLOOR              0x010u
#define LGN_GAIN_ROW_HYST              0x014u
#define LGN_GAIN_KF_TOL                0x018u
#define LGN_GAIN_KF_LIMIT              0x01Cu
#define LGN_GAIN_PULLIN_BW             0x020u
#define LGN_GAIN_START_BN              0x024u
#define LGN_GAIN_DLL_PROP              0x028u
#define LGN_GAIN_DLL_INT               0x02Cu
#define LGN_GAIN_HOLD                  0x030u
#define LGN_GAIN_HOLD_RESET            0x00202028u
#define LGN_GAIN_FLL_TEST              0x034u
#define LGN_GAIN_FLL_TEST_RESET        0x0008F04Du
#define LGN_GAIN_ASSIST_TEST           0x038u
#define LGN_GAIN_ASSIST_TEST_FL_ASSIST (1u << 16)
#define LGN_GAIN_ASSIST_TEST_RESET     0x50102026u
#define LGN_GAIN_FALLBACK_MIN          0x03Cu
#define LGN_GAIN_FALLBACK_MIN_RESET    0x00004002u
#define LGN_GAIN_ROW_BOUND(i)          (0x040u + 4u * ((i) - 1u))
#define LGN_GAIN_BUSY_CYCLES           0x060u
#define LGN_GAIN_SOLVE_COUNT           0x064u
#define LGN_GAIN_DROP_COUNT            0x068u
#define LGN_GAIN_LIMIT_COUNT           0x06Cu
#define LGN_GAIN_PULLIN_TABLE(k)       (0x070u + 4u * ((k) - 1u))
#define LGN_GAIN_START_CN0             0x08Cu
#define LGN_GAIN_FALLBACK_HALF         0x090u
#define LGN_GAIN_ENTRY_QA              0x094u
#define LGN_GAIN_OSC_H0(o)             (0x098u + 8u * (o))
#define LGN_GAIN_OSC_HM2(o)            (0x09Cu + 8u * (o))
#define LGN_GAIN_COEF(r, w)            (0x100u + 0x20u * (r) + 4u * (w))
#define LGN_GAIN_COEF_B1_PIF           0u
#define LGN_GAIN_COEF_MU1_PIF          1u
#define LGN_GAIN_COEF_B1_KF            2u
#define LGN_GAIN_COEF_MU1_KF           3u
#define LGN_GAIN_COEF_B2               4u
#define LGN_GAIN_COEF_E2               5u
#define LGN_GAIN_COEF_B3               6u
#define LGN_GAIN_COEF_E3               7u
#define LGN_GAIN_REAL(m, e)            ((((unsigned)(e) & 0xFFu) << 16) | ((unsigned)(m) & 0xFFFFu))

/* Gain unit, channel block, offsets from LGN_GAIN_CH_BASE(c) */
#define LGN_GAIN_CH_BASE(c)            (LGN_REGION_GAIN_CHANNEL + LGN_CHANNEL_STRIDE * (c))
#define LGN_GAIN_CH_CFG                0x00u
#define LGN_GAIN_CH_CFG_HOST           (1u << 0)
#define LGN_GAIN_CH_CFG_KALMAN         (1u << 1)
#define LGN_GAIN_CH_CFG_EPOCH_MS_MASK  0x00000F00u
#define LGN_GAIN_CH_CFG_EPOCH_MS_SHIFT 8
#define LGN_GAIN_CH_STATUS             0x04u
#define LGN_GAIN_CH_STATUS_T_MASK      0x000000FFu
#define LGN_GAIN_CH_STATUS_MODE_MASK   0x00000700u
#define LGN_GAIN_CH_STATUS_MODE_SHIFT  8
#define LGN_GAIN_CH_STATUS_LEVEL_MASK  0x00007000u
#define LGN_GAIN_CH_STATUS_LEVEL_SHIFT 12
#define LGN_GAIN_CH_STATUS_REQUEST     (1u << 16)
#define LGN_GAIN_CH_STATUS_IN_FLIGHT   (1u << 17)
#define LGN_GAIN_CH_STATUS_JERK_HELD   (1u << 19)
#define LGN_GAIN_CH_STATUS_ACTIVE      (1u << 20)
#define LGN_GAIN_CH_STATUS_HOLD        (1u << 21)
#define LGN_GAIN_CH_STATUS_GEN_MASK    0x0F000000u
#define LGN_GAIN_CH_STATUS_GEN_SHIFT   24
#define LGN_GAIN_CH_BN                 0x08u
#define LGN_GAIN_CH_FLAGS              0x0Cu
#define LGN_GAIN_CH_FLAGS_LIMIT        (1u << 0)
#define LGN_GAIN_CH_FLAGS_DROPPED      (1u << 1)
#define LGN_GAIN_CH_ITER               0x10u
#define LGN_GAIN_CH_QA                 0x14u
#define LGN_GAIN_CH_SYNC               0x18u
#define LGN_GAIN_CH_SYNC_PERIOD_MASK   0x000007FFu
#define LGN_GAIN_CH_SYNC_SYNCED        (1u << 16)

/* Lock unit, global block, offsets from LGN_REGION_LOCK */
#define LGN_LOCK_IRQ_EN                0x00u
#define LGN_LOCK_CN0_CFG               0x04u
#define LGN_LOCK_PLD_ON                0x08u
#define LGN_LOCK_PLD_OFF               0x0Cu
#define LGN_LOCK_PLD_CFG               0x10u
#define LGN_LOCK_FALSE_LOCK_CFG        0x14u
#define LGN_LOCK_SLIP_THR              0x18u
#define LGN_LOCK_BIT_SYNC_CFG          0x1Cu
#define LGN_LOCK_SEC_SYNC_CFG          0x20u
#define LGN_LOCK_MODE_CN0              0x24u
#define LGN_LOCK_MODE_CN0_RESET        0x01400140u
#define LGN_LOCK_LOST_CN0              0x28u
#define LGN_LOCK_PULLIN_TIME           0x2Cu
#define LGN_LOCK_TIMEOUT               0x30u
#define LGN_LOCK_LOST_TIME             0x34u
#define LGN_LOCK_SEC_CN0               0x38u
#define LGN_LOCK_START_HOLD            0x3Cu
#define LGN_LOCK_START_TIMEOUT         0x40u
#define LGN_LOCK_SETTLE_SCALE          0x44u
#define LGN_LOCK_REENTRY_FAILS         0x48u
#define LGN_LOCK_PLD_SIGMA             0x4Cu
#define LGN_LOCK_PRESENCE_CFG          0x50u
#define LGN_LOCK_PRESENCE_TIME         0x54u
#define LGN_LOCK_SYNC_WATCH            0x60u

/* Lock unit, channel block, offsets from LGN_LOCK_CH_BASE(c) */
#define LGN_LOCK_CH_BASE(c)            (LGN_REGION_LOCK_CHANNEL + LGN_CHANNEL_STRIDE * (c))
#define LGN_LOCK_CH_CFG                0x00u
#define LGN_LOCK_CH_CFG_EPOCH_MASK     0x00000003u
#define LGN_LOCK_CH_CFG_ONE            (1u << 4)
#define LGN_LOCK_CH_STATE              0x04u
#define LGN_LOCK_CH_STATE_CN0_MASK     0x000003FFu
#define LGN_LOCK_CH_STATE_CN0_VALID    (1u << 10)
#define LGN_LOCK_CH_STATE_HOLD_MASK    0x00001800u
#define LGN_LOCK_CH_STATE_HOLD_SHIFT   11
#define LGN_LOCK_CH_STATE_PHASE_LOCK   (1u << 16)
#define LGN_LOCK_CH_STATE_FALSE_LOCK   (1u << 17)
#define LGN_LOCK_CH_STATE_BIT_SYNC     (1u << 18)
#define LGN_LOCK_CH_STATE_SEC_SYNC     (1u << 19)
#define LGN_LOCK_CH_STATE_MODE_MASK    0x00700000u
#define LGN_LOCK_CH_STATE_MODE_SHIFT   20
#define LGN_LOCK_CH_STATE_RUNNING      (1u << 31)
#define LGN_LOCK_CH_STATE_ABSENT       (1u << 29)
#define LGN_LOCK_CH_TIME               0x08u
#define LGN_LOCK_CH_EVENTS             0x0Cu

/* Mode-machine states of LOCK_STATE and the lock status word */
#define LGN_MODE_IDLE                  0u
#define LGN_MODE_PULLIN                1u
#define LGN_MODE_PLL_START             2u
#define LGN_MODE_ADAPTIVE              3u
#define LGN_MODE_FALLBACK              4u
#define LGN_MODE_LOST                  5u
#define LGN_MODE_REENTRY               6u

#endif
