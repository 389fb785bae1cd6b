/* Alphard-PHY register map */

#ifndef ALP_REGS_H
#define ALP_REGS_H

/*
 * Every register is 32 bits wide at a 12-bit byte offset. A field's MASK is
 * in place. RW_MASK holds the bits that read back what was written, W1C_MASK
 * the write-one-to-clear bits, W1P_MASK the bits that pulse on a write of one
 * and read 0, and WC_MASK the counter bits that any write clears. Registers
 * that show core values read the core's reset values while the core is in
 * reset, and RESET gives those values.
 */

/* Identification */
#define ALP_REG_ID                      0x000u
#define ALP_ID_RESET                    0x414C5048u

#define ALP_REG_BUILD                   0x004u
#define ALP_BUILD_RESET_G               0x00000400u
#define ALP_BUILD_RESET_T               0x00000401u
#define ALP_BUILD_BUILD_T_SHIFT         0
#define ALP_BUILD_BUILD_T_MASK          0x00000001u
#define ALP_BUILD_MAP_VERSION_SHIFT     8
#define ALP_BUILD_MAP_VERSION_MASK      0x00000F00u

/* Control; MODE_100TX is writable in build T only */
#define ALP_REG_CTRL                    0x010u
#define ALP_CTRL_RESET                  0x00000040u
#define ALP_CTRL_RW_MASK                0x000001CFu
#define ALP_CTRL_RW_MASK_T              0x000001EFu
#define ALP_CTRL_W1P_MASK               0x00000010u
#define ALP_CTRL_LINK_EN_SHIFT          0
#define ALP_CTRL_LINK_EN_MASK           0x00000001u
#define ALP_CTRL_ROLE_MASTER_SHIFT      1
#define ALP_CTRL_ROLE_MASTER_MASK       0x00000002u
#define ALP_CTRL_RETRAIN_HELD_SHIFT     2
#define ALP_CTRL_RETRAIN_HELD_MASK      0x00000004u
#define ALP_CTRL_USE_LOADED_SHIFT       3
#define ALP_CTRL_USE_LOADED_MASK        0x00000008u
#define ALP_CTRL_RESTART_SHIFT          4
#define ALP_CTRL_RESTART_MASK           0x00000010u
#define ALP_CTRL_MODE_100TX_SHIFT       5
#define ALP_CTRL_MODE_100TX_MASK        0x00000020u
#define ALP_CTRL_RX_PAIR_SHIFT          6
#define ALP_CTRL_RX_PAIR_MASK           0x000000C0u
#define ALP_CTRL_LOOPBACK_SHIFT         8
#define ALP_CTRL_LOOPBACK_MASK          0x00000100u

/* Transmit */
#define ALP_REG_TX_CTRL                 0x014u
#define ALP_TX_CTRL_RESET               0x00000E00u
#define ALP_TX_CTRL_RW_MASK             0x00031FF3u
#define ALP_TX_CTRL_PATTERN_SEL_SHIFT   0
#define ALP_TX_CTRL_PATTERN_SEL_MASK    0x00000003u
#define ALP_TX_CTRL_SILENCE_SHIFT       4
#define ALP_TX_CTRL_SILENCE_MASK        0x000000F0u
#define ALP_TX_CTRL_BULK_DELAY_SHIFT    8
#define ALP_TX_CTRL_BULK_DELAY_MASK     0x00000F00u
#define ALP_TX_CTRL_DIAG_EXT_EN_SHIFT   12
#define ALP_TX_CTRL_DIAG_EXT_EN_MASK    0x00001000u
#define ALP_TX_CTRL_DIAG_EXT_PAIR_SHIFT 16
#define ALP_TX_CTRL_DIAG_EXT_PAIR_MASK  0x00030000u

#define ALP_REG_TX_PATTERN              0x018u
#define ALP_TX_PATTERN_RESET            0x00000000u
#define ALP_TX_PATTERN_RW_MASK          0x00FFFFFFu
#define ALP_TX_PATTERN_FIXED_SHIFT      0
#define ALP_TX_PATTERN_FIXED_MASK       0x00FFFFFFu

#define ALP_REG_TX_SHAPE                0x01Cu
#define ALP_TX_SHAPE_RESET              0x00001848u
#define ALP_TX_SHAPE_RW_MASK            0xFFFFFFFFu
#define ALP_TX_SHAPE_TAPS_SHIFT         0
#define ALP_TX_SHAPE_TAPS_MASK          0xFFFFFFFFu

/* Sequencer timers, in units of 16 clocks */
#define ALP_REG_T_QUIET                 0x040u
#define ALP_T_QUIET_RESET               0x00000400u
#define ALP_T_QUIET_RW_MASK             0x0000FFFFu

#define ALP_REG_T_W1                    0x044u
#define ALP_T_W1_RESET                  0x00001000u
#define ALP_T_W1_RW_MASK                0x0000FFFFu

#define ALP_REG_T_W2                    0x048u
#define ALP_T_W2_RESET                  0x00002000u
#define ALP_T_W2_RW_MASK                0x0000FFFFu

#define ALP_REG_T_W2SUB                 0x04Cu
#define ALP_T_W2SUB_RESET               0x00000080u
#define ALP_T_W2SUB_RW_MASK             0x0000FFFFu

#define ALP_REG_T_W3                    0x050u
#define ALP_T_W3_RESET                  0x00002000u
#define ALP_T_W3_RW_MASK                0x0000FFFFu

#define ALP_REG_T_W4                    0x054u
#define ALP_T_W4_RESET                  0x00001000u
#define ALP_T_W4_RW_MASK                0x0000FFFFu

#define ALP_REG_T_READY                 0x058u
#define ALP_T_READY_RESET               0x00000400u
#define ALP_T_READY_RW_MASK             0x0000FFFFu

#define ALP_TIMER_SHIFT                 0
#define ALP_TIMER_MASK                  0x0000FFFFu

/* Sequencer thresholds */
#define ALP_REG_SEQ_THRESH              0x060u
#define ALP_SEQ_THRESH_RESET            0x00024242u
#define ALP_SEQ_THRESH_RW_MASK          0x0007FFFFu
#define ALP_SEQ_THRESH_FLAG_FILTER_SHIFT 0
#define ALP_SEQ_THRESH_FLAG_FILTER_MASK 0x0000000Fu
#define ALP_SEQ_THRESH_READY_K_SHIFT    4
#define ALP_SEQ_THRESH_READY_K_MASK     0x000000F0u
#define ALP_SEQ_THRESH_MSE_WINDOWS_SHIFT 8
#define ALP_SEQ_THRESH_MSE_WINDOWS_MASK 0x00000F00u
#define ALP_SEQ_THRESH_MARKER_QUIET_SHIFT 12
#define ALP_SEQ_THRESH_MARKER_QUIET_MASK 0x0000F000u
#define ALP_SEQ_THRESH_SHORT_SHIFT_SHIFT 16
#define ALP_SEQ_THRESH_SHORT_SHIFT_MASK 0x00070000u

/* MSE threshold, in 1/8 slicer unit squared as MSE_AB and MSE_CD */
#define ALP_REG_MSE_THRESH              0x064u
#define ALP_MSE_THRESH_RESET            0x00002000u
#define ALP_MSE_THRESH_RW_MASK          0x0000FFFFu

#define ALP_REG_ENERGY_THRESH           0x068u
#define ALP_ENERGY_THRESH_RESET         0x0010000Cu
#define ALP_ENERGY_THRESH_RW_MASK       0xFFFFFFFFu
#define ALP_ENERGY_THRESH_ED_LO_SHIFT   0
#define ALP_ENERGY_THRESH_ED_LO_MASK    0x0000FFFFu
#define ALP_ENERGY_THRESH_ED_HI_SHIFT   16
#define ALP_ENERGY_THRESH_ED_HI_MASK    0xFFFF0000u

#define ALP_REG_SNR_REQ                 0x06Cu
#define ALP_SNR_REQ_RESET               0x00000050u
#define ALP_SNR_REQ_RW_MASK             0x000000FFu

#define ALP_REG_AGC                     0x070u
#define ALP_AGC_RESET                   0x00102000u
#define ALP_AGC_RW_MASK                 0x011FFFFFu
#define ALP_AGC_TARGET_SHIFT            0
#define ALP_AGC_TARGET_MASK             0x0000FFFFu
#define ALP_AGC_PGA_MANUAL_SHIFT        16
#define ALP_AGC_PGA_MANUAL_MASK         0x001F0000u
#define ALP_AGC_PGA_MANUAL_EN_SHIFT     24
#define ALP_AGC_PGA_MANUAL_EN_MASK      0x01000000u

#define ALP_REG_FFE_INIT                0x074u
#define ALP_FFE_INIT_RESET              0x00021200u
#define ALP_FFE_INIT_RW_MASK            0x000F3FFFu
#define ALP_FFE_INIT_INIT_SHIFT         0
#define ALP_FFE_INIT_INIT_MASK          0x00003FFFu
#define ALP_FFE_INIT_CURSOR_SHIFT       16
#define ALP_FFE_INIT_CURSOR_MASK        0x000F0000u

#define ALP_REG_CANC                    0x078u
#define ALP_CANC_RESET                  0x00001246u
#define ALP_CANC_RW_MASK                0x0000FFFFu
#define ALP_CANC_ERR_SHIFT0_SHIFT       0
#define ALP_CANC_ERR_SHIFT0_MASK        0x0000000Fu
#define ALP_CANC_ERR_SHIFT1_SHIFT       4
#define ALP_CANC_ERR_SHIFT1_MASK        0x000000F0u
#define ALP_CANC_ERR_SHIFT2_SHIFT       8
#define ALP_CANC_ERR_SHIFT2_MASK        0x00000F00u
#define ALP_CANC_ERR_SHIFT3_SHIFT       12
#define ALP_CANC_ERR_SHIFT3_MASK        0x0000F000u

/* Fine gain at the start of W1, 1024 / r_max */
#define ALP_REG_FINE_INIT               0x07Cu
#define ALP_FINE_INIT_RESET             0x00000366u
#define ALP_FINE_INIT_RW_MASK           0x00000FFFu
#define ALP_FINE_INIT_FINE_INIT_SHIFT   0
#define ALP_FINE_INIT_FINE_INIT_MASK    0x00000FFFu

/* Gears: step exponents of one gear per word */
#define ALP_REG_GEAR0                   0x080u
#define ALP_GEAR0_RESET                 0x156741DDu
#define ALP_GEAR0_RW_MASK               0xFFFFFFFFu

#define ALP_REG_GEAR1                   0x084u
#define ALP_GEAR1_RESET                 0x267942BBu
#define ALP_GEAR1_RW_MASK               0xFFFFFFFFu

#define ALP_REG_GEAR2                   0x088u
#define ALP_GEAR2_RESET                 0x378A6499u
#define ALP_GEAR2_RW_MASK               0xFFFFFFFFu

#define ALP_REG_GEAR3                   0x08Cu
#define ALP_GEAR3_RESET                 0x58AA8755u
#define ALP_GEAR3_RW_MASK               0xFFFFFFFFu

#define ALP_GEAR_EC_SHIFT               0
#define ALP_GEAR_EC_MASK                0x0000000Fu
#define ALP_GEAR_NEXT_SHIFT             4
#define ALP_GEAR_NEXT_MASK              0x000000F0u
#define ALP_GEAR_FFE_SHIFT              8
#define ALP_GEAR_FFE_MASK               0x00000F00u
#define ALP_GEAR_DFE_SHIFT              12
#define ALP_GEAR_DFE_MASK               0x0000F000u
#define ALP_GEAR_AGC_SHIFT              16
#define ALP_GEAR_AGC_MASK               0x000F0000u
#define ALP_GEAR_BLW_SHIFT              20
#define ALP_GEAR_BLW_MASK               0x00F00000u
#define ALP_GEAR_KP_SHIFT               24
#define ALP_GEAR_KP_MASK                0x0F000000u
#define ALP_GEAR_KI_SHIFT               28
#define ALP_GEAR_KI_MASK                0xF0000000u

#define ALP_REG_GEAR_T0                 0x090u
#define ALP_GEAR_T0_RESET               0x00000200u
#define ALP_GEAR_T0_RW_MASK             0x0000FFFFu

#define ALP_REG_GEAR_T1                 0x094u
#define ALP_GEAR_T1_RESET               0x00000400u
#define ALP_GEAR_T1_RW_MASK             0x0000FFFFu

#define ALP_REG_GEAR_T2                 0x098u
#define ALP_GEAR_T2_RESET               0x00000400u
#define ALP_GEAR_T2_RW_MASK             0x0000FFFFu

#define ALP_REG_GEAR_CTRL               0x09Cu
#define ALP_GEAR_CTRL_RESET             0x00000000u
#define ALP_GEAR_CTRL_RW_MASK           0x00000031u
#define ALP_GEAR_CTRL_MANUAL_SHIFT      0
#define ALP_GEAR_CTRL_MANUAL_MASK       0x00000001u
#define ALP_GEAR_CTRL_GEAR_SHIFT        4
#define ALP_GEAR_CTRL_GEAR_MASK         0x00000030u

#define ALP_REG_FORCE                   0x0A0u
#define ALP_FORCE_RESET                 0x00000000u
#define ALP_FORCE_RW_MASK               0x00000071u
#define ALP_FORCE_FORCE_EN_SHIFT        0
#define ALP_FORCE_FORCE_EN_MASK         0x00000001u
#define ALP_FORCE_WINDOW_SHIFT          4
#define ALP_FORCE_WINDOW_MASK           0x00000070u

/* ADC clips per MSE window above which the link is lost */
#define ALP_REG_CLIP_THRESH             0x0A4u
#define ALP_CLIP_THRESH_RESET           0x00000010u
#define ALP_CLIP_THRESH_RW_MASK         0x0000FFFFu
#define ALP_CLIP_THRESH_CLIP_THRESH_SHIFT 0
#define ALP_CLIP_THRESH_CLIP_THRESH_MASK 0x0000FFFFu

/* Equalizer acquisition: check, retries and the timing loops of the start */
#define ALP_REG_ACQ_CTRL                0x0A8u
#define ALP_ACQ_CTRL_RESET              0x005633A0u
#define ALP_ACQ_CTRL_RW_MASK            0x00FFFFF0u
#define ALP_ACQ_CTRL_WINDOW_SHIFT       4
#define ALP_ACQ_CTRL_WINDOW_MASK        0x000000F0u
#define ALP_ACQ_CTRL_ZERO_BAND_SHIFT    8
#define ALP_ACQ_CTRL_ZERO_BAND_MASK     0x00000F00u
#define ALP_ACQ_CTRL_RETRIES_SHIFT      12
#define ALP_ACQ_CTRL_RETRIES_MASK       0x0000F000u
#define ALP_ACQ_CTRL_KA_SHIFT           16
#define ALP_ACQ_CTRL_KA_MASK            0x000F0000u
#define ALP_ACQ_CTRL_DD_WINDOWS_SHIFT   20
#define ALP_ACQ_CTRL_DD_WINDOWS_MASK    0x00F00000u

#define ALP_REG_ACQ_THRESH              0x0ACu
#define ALP_ACQ_THRESH_RESET            0x0000001Au
#define ALP_ACQ_THRESH_RW_MASK          0x000003FFu
#define ALP_ACQ_THRESH_CHECK_SHIFT      0
#define ALP_ACQ_THRESH_CHECK_MASK       0x000003FFu

#define ALP_REG_T_ACQ                   0x0B0u
#define ALP_T_ACQ_RESET                 0x01000E00u
#define ALP_T_ACQ_RW_MASK               0xFFFFFFFFu
#define ALP_T_ACQ_T_ACQ_SHIFT           0
#define ALP_T_ACQ_T_ACQ_MASK            0x0000FFFFu
#define ALP_T_ACQ_T_W2WAIT_SHIFT        16
#define ALP_T_ACQ_T_W2WAIT_MASK         0xFFFF0000u

#define ALP_REG_GEAR_KO                 0x0B4u
#define ALP_GEAR_KO_RESET               0x00009876u
#define ALP_GEAR_KO_RW_MASK             0x0000FFFFu
#define ALP_GEAR_KO_KO0_SHIFT           0
#define ALP_GEAR_KO_KO0_MASK            0x0000000Fu
#define ALP_GEAR_KO_KO1_SHIFT           4
#define ALP_GEAR_KO_KO1_MASK            0x000000F0u
#define ALP_GEAR_KO_KO2_SHIFT           8
#define ALP_GEAR_KO_KO2_MASK            0x00000F00u
#define ALP_GEAR_KO_KO3_SHIFT           12
#define ALP_GEAR_KO_KO3_MASK            0x0000F000u

#define ALP_REG_FFE_PRESET              0x0B8u
#define ALP_FFE_PRESET_RESET            0x01CD1933u
#define ALP_FFE_PRESET_RW_MASK          0x03FF3FFFu
#define ALP_FFE_PRESET_FAR_SHIFT        0
#define ALP_FFE_PRESET_FAR_MASK         0x00003FFFu
#define ALP_FFE_PRESET_LEVEL_SHIFT      16
#define ALP_FFE_PRESET_LEVEL_MASK       0x03FF0000u

/* Live values from the core, read only */
#define ALP_REG_LIVE_PGA                0x0C0u
#define ALP_LIVE_PGA_RESET              0x10101010u

#define ALP_REG_LIVE_PHASE              0x0C4u
#define ALP_LIVE_PHASE_RESET            0x00000000u

#define ALP_REG_LIVE_FINE_AB            0x0C8u
#define ALP_LIVE_FINE_AB_RESET          0x04000400u

#define ALP_REG_LIVE_FINE_CD            0x0CCu
#define ALP_LIVE_FINE_CD_RESET          0x04000400u

#define ALP_REG_LIVE_FREQ               0x0D0u
#define ALP_LIVE_FREQ_RESET             0x00000000u

#define ALP_REG_LIVE_FAR_AB             0x0D4u
#define ALP_LIVE_FAR_AB_RESET           0x00000000u
#define ALP_LIVE_FAR_AB_A_SHIFT         0
#define ALP_LIVE_FAR_AB_A_MASK          0x000003FFu
#define ALP_LIVE_FAR_AB_B_SHIFT         16
#define ALP_LIVE_FAR_AB_B_MASK          0x03FF0000u

#define ALP_REG_LIVE_FAR_CD             0x0D8u
#define ALP_LIVE_FAR_CD_RESET           0x00000000u
#define ALP_LIVE_FAR_CD_C_SHIFT         0
#define ALP_LIVE_FAR_CD_C_MASK          0x000003FFu
#define ALP_LIVE_FAR_CD_D_SHIFT         16
#define ALP_LIVE_FAR_CD_D_MASK          0x03FF0000u

/* Held values, loaded into the core at a training with USE_LOADED */
#define ALP_REG_HELD_PGA                0x0E0u
#define ALP_HELD_PGA_RESET              0x10101010u
#define ALP_HELD_PGA_RW_MASK            0x1F1F1F1Fu

#define ALP_REG_HELD_PHASE              0x0E4u
#define ALP_HELD_PHASE_RESET            0x00000000u
#define ALP_HELD_PHASE_RW_MASK          0x7F7F7F7Fu

#define ALP_REG_HELD_FINE_AB            0x0E8u
#define ALP_HELD_FINE_AB_RESET          0x04000400u
#define ALP_HELD_FINE_AB_RW_MASK        0x0FFF0FFFu

#define ALP_REG_HELD_FINE_CD            0x0ECu
#define ALP_HELD_FINE_CD_RESET          0x04000400u
#define ALP_HELD_FINE_CD_RW_MASK        0x0FFF0FFFu

#define ALP_REG_HELD_FREQ               0x0F0u
#define ALP_HELD_FREQ_RESET             0x00000000u
#define ALP_HELD_FREQ_RW_MASK           0x0000FFFFu

#define ALP_REG_HELD_VALID              0x0F4u
#define ALP_HELD_VALID_RESET            0x00000000u
#define ALP_HELD_VALID_RW_MASK          0x00000001u

/* Per-pair fields of the PGA, phase and fine gain registers */
#define ALP_PAIR_PGA_SHIFT(p)           (8 * (p))
#define ALP_PAIR_PGA_MASK(p)            (0x1Fu << (8 * (p)))
#define ALP_PAIR_PHASE_SHIFT(p)         (8 * (p))
#define ALP_PAIR_PHASE_MASK(p)          (0x7Fu << (8 * (p)))
#define ALP_PAIR_FINE_SHIFT(p)          (16 * ((p) & 1))
#define ALP_PAIR_FINE_MASK(p)           (0xFFFu << (16 * ((p) & 1)))

/* Status */
#define ALP_REG_STATUS                  0x100u
#define ALP_STATUS_RESET                0x00000000u
#define ALP_STATUS_STATE_SHIFT          0
#define ALP_STATUS_STATE_MASK           0x0000001Fu
#define ALP_STATUS_GEAR_SHIFT           8
#define ALP_STATUS_GEAR_MASK            0x00000300u
#define ALP_STATUS_REASON_SHIFT         12
#define ALP_STATUS_REASON_MASK          0x0000F000u
#define ALP_STATUS_LINK_UP_SHIFT        16
#define ALP_STATUS_LINK_UP_MASK         0x00010000u
#define ALP_STATUS_DIAG_BUSY_SHIFT      17
#define ALP_STATUS_DIAG_BUSY_MASK       0x00020000u
#define ALP_STATUS_REASON_NONE          0u
#define ALP_STATUS_REASON_ENERGY        1u
#define ALP_STATUS_REASON_W1_TIMEOUT    2u
#define ALP_STATUS_REASON_W2_TIMEOUT    3u
#define ALP_STATUS_REASON_READY_TIMEOUT 6u
#define ALP_STATUS_REASON_SKEW          7u
#define ALP_STATUS_REASON_MARKER        8u
#define ALP_STATUS_REASON_MSE           9u
#define ALP_STATUS_REASON_LINK_MARKER   10u
#define ALP_STATUS_REASON_SOFTWARE      11u
#define ALP_STATUS_REASON_MARKER_STUCK  12u
#define ALP_STATUS_REASON_CLIP          13u
#define ALP_STATUS_REASON_ACQ           14u

#define ALP_REG_PAIR_STATUS             0x104u
#define ALP_PAIR_STATUS_RESET           0x00000000u
#define ALP_PAIR_STATUS_ENERGY_SHIFT    0
#define ALP_PAIR_STATUS_ENERGY_MASK     0x0000000Fu
#define ALP_PAIR_STATUS_PATTERN_OK_SHIFT 4
#define ALP_PAIR_STATUS_PATTERN_OK_MASK 0x000000F0u
#define ALP_PAIR_STATUS_INVERTED_SHIFT  8
#define ALP_PAIR_STATUS_INVERTED_MASK   0x00000F00u
#define ALP_PAIR_STATUS_OFFSET_SHIFT(p) (16 + 4 * (p))
#define ALP_PAIR_STATUS_OFFSET_MASK(p)  (0xFu << (16 + 4 * (p)))

/* MSE of each pair in 1/8 slicer unit squared, SNR and margin in quarter dB */
#define ALP_MSE_FRACTION_BITS           3
#define ALP_MSE_SHIFT(p)                (16 * ((p) & 1))
#define ALP_MSE_MASK(p)                 (0xFFFFu << (16 * ((p) & 1)))

#define ALP_REG_MSE_AB                  0x108u
#define ALP_MSE_AB_RESET                0x00000000u

#define ALP_REG_MSE_CD                  0x10Cu
#define ALP_MSE_CD_RESET                0x00000000u

#define ALP_REG_SNR                     0x110u
#define ALP_SNR_RESET                   0x00000000u

#define ALP_REG_SNR_MARGIN              0x114u
#define ALP_SNR_MARGIN_RESET            0x00000000u

#define ALP_REG_ACQ_STATUS              0x118u
#define ALP_ACQ_STATUS_RESET            0x00000000u
#define ALP_ACQ_STATUS_PASSED_SHIFT     0
#define ALP_ACQ_STATUS_PASSED_MASK      0x0000000Fu
#define ALP_ACQ_STATUS_ACTIVE_SHIFT     4
#define ALP_ACQ_STATUS_ACTIVE_MASK      0x000000F0u
#define ALP_ACQ_STATUS_RETRIES_SHIFT    8
#define ALP_ACQ_STATUS_RETRIES_MASK     0x00000F00u
#define ALP_ACQ_STATUS_DONE_SHIFT       12
#define ALP_ACQ_STATUS_DONE_MASK        0x00001000u
#define ALP_ACQ_STATUS_FAILED_SHIFT     13
#define ALP_ACQ_STATUS_FAILED_MASK      0x00002000u
#define ALP_ACQ_STATUS_PRESET_SHIFT     16
#define ALP_ACQ_STATUS_PRESET_MASK      0x000F0000u

/* Counters, cleared by any write */
#define ALP_REG_CLIP_A                  0x120u
#define ALP_CLIP_A_RESET                0x00000000u
#define ALP_CLIP_A_WC_MASK              0x0000FFFFu

#define ALP_REG_CLIP_B                  0x124u
#define ALP_CLIP_B_RESET                0x00000000u
#define ALP_CLIP_B_WC_MASK              0x0000FFFFu

#define ALP_REG_CLIP_C                  0x128u
#define ALP_CLIP_C_RESET                0x00000000u
#define ALP_CLIP_C_WC_MASK              0x0000FFFFu

#define ALP_REG_CLIP_D                  0x12Cu
#define ALP_CLIP_D_RESET                0x00000000u
#define ALP_CLIP_D_WC_MASK              0x0000FFFFu

#define ALP_REG_ILLEGAL                 0x130u
#define ALP_ILLEGAL_RESET               0x00000000u
#define ALP_ILLEGAL_WC_MASK             0x0000FFFFu

#define ALP_COUNT_MAX                   0x0000FFFFu

#define ALP_REG_SAT_STATUS              0x134u
#define ALP_SAT_STATUS_RESET            0x00000000u
#define ALP_SAT_STATUS_W1C_MASK         0x0000003Fu
#define ALP_SAT_EC_MASK                 0x00000001u
#define ALP_SAT_NEXT_MASK               0x00000002u
#define ALP_SAT_FFE_MASK                0x00000004u
#define ALP_SAT_DFE_MASK                0x00000008u
#define ALP_SAT_AFE_MASK                0x00000010u
#define ALP_SAT_TIMING_MASK             0x00000020u

/* Interrupts */
#define ALP_REG_IRQ_STATUS              0x140u
#define ALP_IRQ_STATUS_RESET            0x00000000u
#define ALP_IRQ_STATUS_W1C_MASK         0x000000FFu

#define ALP_REG_IRQ_ENABLE              0x144u
#define ALP_IRQ_ENABLE_RESET            0x00000000u
#define ALP_IRQ_ENABLE_RW_MASK          0x000000FFu

#define ALP_IRQ_LINK_UP_MASK            0x00000001u
#define ALP_IRQ_LINK_DOWN_MASK          0x00000002u
#define ALP_IRQ_RESTART_MASK            0x00000004u
#define ALP_IRQ_COEF_DONE_MASK          0x00000008u
#define ALP_IRQ_COEF_ERROR_MASK         0x00000010u
#define ALP_IRQ_DIAG_DONE_MASK          0x00000020u
#define ALP_IRQ_SATURATION_MASK         0x00000040u
#define ALP_IRQ_CLIP_MASK               0x00000080u

/* Coefficient window; writing COEF_CMD and accessing COEF_ADDR or COEF_DATA needs the core */
#define ALP_REG_COEF_CMD                0x180u
#define ALP_COEF_CMD_RESET              0x00000000u
#define ALP_COEF_CMD_RW_MASK            0x0000031Fu
#define ALP_COEF_CMD_W1P_MASK           0x80000000u
#define ALP_COEF_CMD_FILTER_SHIFT       0
#define ALP_COEF_CMD_FILTER_MASK        0x0000001Fu
#define ALP_COEF_CMD_OP_SHIFT           8
#define ALP_COEF_CMD_OP_MASK            0x00000300u
#define ALP_COEF_CMD_START_SHIFT        31
#define ALP_COEF_CMD_START_MASK         0x80000000u
#define ALP_COEF_OP_SNAPSHOT            1u
#define ALP_COEF_OP_PRELOAD             2u

#define ALP_REG_COEF_STATUS             0x184u
#define ALP_COEF_STATUS_RESET           0x00000000u
#define ALP_COEF_STATUS_BUSY_SHIFT      0
#define ALP_COEF_STATUS_BUSY_MASK       0x00000001u
#define ALP_COEF_STATUS_DONE_SHIFT      1
#define ALP_COEF_STATUS_DONE_MASK       0x00000002u
#define ALP_COEF_STATUS_ERROR_SHIFT     2
#define ALP_COEF_STATUS_ERROR_MASK      0x00000004u
#define ALP_COEF_STATUS_ABORTED_SHIFT   3
#define ALP_COEF_STATUS_ABORTED_MASK    0x00000008u

#define ALP_REG_COEF_ADDR               0x188u
#define ALP_COEF_ADDR_RESET             0x00000000u
#define ALP_COEF_ADDR_RW_MASK           0x0000007Fu
#define ALP_COEF_ADDR_LAST              95u

#define ALP_REG_COEF_DATA               0x18Cu
#define ALP_COEF_DATA_DATA_SHIFT        0
#define ALP_COEF_DATA_DATA_MASK         0x0000FFFFu

#define ALP_REG_BANK_VALID              0x190u
#define ALP_BANK_VALID_RESET            0x00000000u
#define ALP_BANK_VALID_VALID_MASK       0x00FFFFFFu

/* Filter index of COEF_CMD and BANK_VALID */
#define ALP_FILTER_EC(p)                (0u + (p))
#define ALP_FILTER_NEXT(p, k)           (4u + 3u * (p) + (k))
#define ALP_FILTER_FFE(p)               (16u + (p))
#define ALP_FILTER_DFE(p)               (20u + (p))
#define ALP_FILTER_COUNT                24u
#define ALP_SHADOW_WORDS                96u

/* Cable diagnostic */
#define ALP_REG_DIAG_CTRL               0x1C0u
#define ALP_DIAG_CTRL_RESET             0x00000800u
#define ALP_DIAG_CTRL_RW_MASK           0x001F7F30u
#define ALP_DIAG_CTRL_W1P_MASK          0x00000001u
#define ALP_DIAG_CTRL_START_SHIFT       0
#define ALP_DIAG_CTRL_START_MASK        0x00000001u
#define ALP_DIAG_CTRL_PAIR_SHIFT        4
#define ALP_DIAG_CTRL_PAIR_MASK         0x00000030u
#define ALP_DIAG_CTRL_START_TAP_SHIFT   8
#define ALP_DIAG_CTRL_START_TAP_MASK    0x00007F00u
#define ALP_DIAG_CTRL_PGA_SHIFT         16
#define ALP_DIAG_CTRL_PGA_MASK          0x001F0000u

#define ALP_REG_DIAG_THRESH             0x1C4u
#define ALP_DIAG_THRESH_RESET           0x0000000Cu
#define ALP_DIAG_THRESH_RW_MASK         0x0000FFFFu

#define ALP_REG_DIAG_RESULT             0x1C8u
#define ALP_DIAG_RESULT_RESET           0x00000000u
#define ALP_DIAG_RESULT_FOUND_SHIFT     0
#define ALP_DIAG_RESULT_FOUND_MASK      0x00000001u
#define ALP_DIAG_RESULT_SHORT_SHIFT     1
#define ALP_DIAG_RESULT_SHORT_MASK      0x00000002u
#define ALP_DIAG_RESULT_TAP_SHIFT       8
#define ALP_DIAG_RESULT_TAP_MASK        0x0000FF00u
#define ALP_DIAG_RESULT_AMPLITUDE_SHIFT 16
#define ALP_DIAG_RESULT_AMPLITUDE_MASK  0xFFFF0000u

#endif
