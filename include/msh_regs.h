/* Register map of the Mahasimha-OFDM receiver, default build (8K, ADC 12 bits, CE 12 bits) */

#ifndef MSH_REGS_H
#define MSH_REGS_H

/* Identity and build */
#define MSH_REG_ID                        0x000u
#define MSH_ID_VALUE                      0x4D534801u
#define MSH_REG_BUILD                     0x004u
#define MSH_BUILD_RESET                   0x1B000CCDu
#define MSH_BUILD_MAX_FFT_LOG2_SHIFT      0u
#define MSH_BUILD_MAX_FFT_LOG2_MASK       0x0000000Fu
#define MSH_BUILD_ADC_W_SHIFT             4u
#define MSH_BUILD_ADC_W_MASK              0x000000F0u
#define MSH_BUILD_CE_W_SHIFT              8u
#define MSH_BUILD_CE_W_MASK               0x00000F00u
#define MSH_BUILD_K_CAP_SHIFT             16u
#define MSH_BUILD_K_CAP_MASK              0xFFFF0000u
#define MSH_BUILD_TWO_BRANCH_SHIFT        12u
#define MSH_BUILD_TWO_BRANCH_MASK         0x00001000u

/* Control, acts at once */
#define MSH_REG_CTRL                      0x008u
#define MSH_CTRL_RESET                    0x00000000u
#define MSH_CTRL_RUN_SHIFT                0u
#define MSH_CTRL_RUN_MASK                 0x00000001u
#define MSH_CTRL_SOFT_RESET_SHIFT         1u
#define MSH_CTRL_SOFT_RESET_MASK          0x00000002u
#define MSH_CTRL_WIENER_SWAP_SHIFT        8u
#define MSH_CTRL_WIENER_SWAP_MASK         0x00000100u
#define MSH_CTRL_WIENER_BANK_SHIFT        9u
#define MSH_CTRL_WIENER_BANK_MASK         0x00000200u

/* Staged settings */
#define MSH_REG_MODE                      0x00Cu
#define MSH_MODE_RESET                    0x00001010u
#define MSH_MODE_BANDWIDTH_SHIFT          0u
#define MSH_MODE_BANDWIDTH_MASK           0x00000003u
#define MSH_MODE_MODE_AUTO_SHIFT          4u
#define MSH_MODE_MODE_AUTO_MASK           0x00000010u
#define MSH_MODE_MODE_SHIFT               8u
#define MSH_MODE_MODE_MASK                0x00000300u
#define MSH_MODE_GUARD_AUTO_SHIFT         12u
#define MSH_MODE_GUARD_AUTO_MASK          0x00001000u
#define MSH_MODE_GUARD_SHIFT              16u
#define MSH_MODE_GUARD_MASK               0x00030000u
#define MSH_BANDWIDTH_8MHZ                0u
#define MSH_BANDWIDTH_7MHZ                1u
#define MSH_BANDWIDTH_6MHZ                2u
#define MSH_BANDWIDTH_5MHZ                3u
#define MSH_MODE_2K                       0u
#define MSH_MODE_4K                       1u
#define MSH_MODE_8K                       2u
#define MSH_GUARD_1_32                    0u
#define MSH_GUARD_1_16                    1u
#define MSH_GUARD_1_8                     2u
#define MSH_GUARD_1_4                     3u

#define MSH_REG_CARRIERS_2K               0x010u
#define MSH_REG_CARRIERS_4K               0x014u
#define MSH_REG_CARRIERS_8K               0x018u
#define MSH_CARRIERS_2K_RESET             1705u
#define MSH_CARRIERS_4K_RESET             3409u
#define MSH_CARRIERS_8K_RESET             6817u
#define MSH_CARRIERS_COUNT_SHIFT          0u
#define MSH_CARRIERS_COUNT_MASK           0x0000FFFFu
/* Count range of a mode the build has; a mode above the build takes 0 to K_CAP */
#define MSH_CARRIERS_MIN                  1u
#define MSH_CARRIERS_2K_MAX               1728u
#define MSH_CARRIERS_4K_MAX               3456u
#define MSH_CARRIERS_8K_MAX               6912u

#define MSH_REG_CP_LIST_2K                0x020u
#define MSH_REG_CP_LIST_4K                0x024u
#define MSH_REG_CP_LIST_8K                0x028u
#define MSH_REG_TPS_LIST_2K               0x030u
#define MSH_REG_TPS_LIST_4K               0x034u
#define MSH_REG_TPS_LIST_8K               0x038u
#define MSH_LIST_RESET                    0x00000000u
#define MSH_LIST_BASE_SHIFT               0u
#define MSH_LIST_BASE_MASK                0x0000FFFFu
#define MSH_LIST_LENGTH_SHIFT             16u
#define MSH_LIST_LENGTH_MASK              0xFFFF0000u

#define MSH_REG_PRBS                      0x040u
#define MSH_PRBS_RESET                    0x07FF00A0u
#define MSH_PRBS_POLY_SHIFT               0u
#define MSH_PRBS_POLY_MASK                0x0000FFFFu
#define MSH_PRBS_SEED_SHIFT               16u
#define MSH_PRBS_SEED_MASK                0xFFFF0000u

#define MSH_REG_PILOT_BOOST               0x044u
#define MSH_PILOT_BOOST_RESET             0x00005555u
#define MSH_PILOT_BOOST_BOOST_SHIFT       0u
#define MSH_PILOT_BOOST_BOOST_MASK        0x0000FFFFu

#define MSH_REG_COND                      0x050u
#define MSH_COND_RESET                    0x02000017u
#define MSH_COND_DC_ENABLE_SHIFT          0u
#define MSH_COND_DC_ENABLE_MASK           0x00000001u
#define MSH_COND_IQ_ENABLE_SHIFT          1u
#define MSH_COND_IQ_ENABLE_MASK           0x00000002u
#define MSH_COND_AGC_ENABLE_SHIFT         2u
#define MSH_COND_AGC_ENABLE_MASK          0x00000004u
#define MSH_COND_AGC_SHIFT_SHIFT          4u
#define MSH_COND_AGC_SHIFT_MASK           0x000000F0u
#define MSH_COND_AGC_MANUAL_GAIN_SHIFT    16u
#define MSH_COND_AGC_MANUAL_GAIN_MASK     0x03FF0000u

#define MSH_REG_AGC_TARGET                0x054u
#define MSH_AGC_TARGET_RESET              0x0000028Fu
#define MSH_AGC_TARGET_TARGET_SHIFT       0u
#define MSH_AGC_TARGET_TARGET_MASK        0x0000FFFFu

#define MSH_REG_NCO_OFFSET                0x058u
#define MSH_NCO_OFFSET_RESET              0x00000000u
#define MSH_NCO_OFFSET_OFFSET_SHIFT       0u
#define MSH_NCO_OFFSET_OFFSET_MASK        0x00FFFFFFu

#define MSH_REG_RATE_NOMINAL              0x05Cu
#define MSH_RATE_NOMINAL_RESET            0x70000000u
#define MSH_RATE_NOMINAL_RATE_SHIFT       0u
#define MSH_RATE_NOMINAL_RATE_MASK        0xFFFFFFFFu

#define MSH_REG_ACQ                       0x060u
#define MSH_ACQ_RESET                     0x80008000u
#define MSH_ACQ_MODE_THRESHOLD_SHIFT      0u
#define MSH_ACQ_MODE_THRESHOLD_MASK       0x0000FFFFu
#define MSH_ACQ_GUARD_THRESHOLD_SHIFT     16u
#define MSH_ACQ_GUARD_THRESHOLD_MASK      0xFFFF0000u

#define MSH_REG_ACQ_TIMEOUT               0x064u
#define MSH_ACQ_TIMEOUT_RESET             0x00000010u
#define MSH_ACQ_TIMEOUT_TIMEOUT_SHIFT     0u
#define MSH_ACQ_TIMEOUT_TIMEOUT_MASK      0x000000FFu

#define MSH_REG_SEARCH                    0x068u
#define MSH_SEARCH_RESET                  0x0E033040u
#define MSH_SEARCH_SPAN_SHIFT             0u
#define MSH_SEARCH_SPAN_MASK              0x0000007Fu
#define MSH_SEARCH_RATIO_SHIFT            8u
#define MSH_SEARCH_RATIO_MASK             0x0000FF00u
#define MSH_SEARCH_RETRIES_SHIFT          16u
#define MSH_SEARCH_RETRIES_MASK           0x000F0000u
#define MSH_SEARCH_COHERENCE_SHIFT        20u
#define MSH_SEARCH_COHERENCE_MASK         0x0FF00000u
#define MSH_SEARCH_SPAN_MAX               64u

#define MSH_REG_LOOPS                     0x06Cu
#define MSH_LOOPS_RESET                   0x00082344u
#define MSH_LOOPS_CARRIER_KP_SHIFT_SHIFT  0u
#define MSH_LOOPS_CARRIER_KP_SHIFT_MASK   0x0000000Fu
#define MSH_LOOPS_CARRIER_KI_SHIFT_SHIFT  4u
#define MSH_LOOPS_CARRIER_KI_SHIFT_MASK   0x000000F0u
#define MSH_LOOPS_SAMPLING_KP_SHIFT_SHIFT 8u
#define MSH_LOOPS_SAMPLING_KP_SHIFT_MASK  0x00000F00u
#define MSH_LOOPS_SAMPLING_KI_SHIFT_SHIFT 12u
#define MSH_LOOPS_SAMPLING_KI_SHIFT_MASK  0x0000F000u
#define MSH_LOOPS_LOCK_LOSS_COUNT_SHIFT   16u
#define MSH_LOOPS_LOCK_LOSS_COUNT_MASK    0x00FF0000u

#define MSH_REG_FINE_TIMING               0x070u
#define MSH_FINE_TIMING_RESET             0x04000010u
#define MSH_FINE_TIMING_MOVE_BOUND_SHIFT  0u
#define MSH_FINE_TIMING_MOVE_BOUND_MASK   0x0000007Fu
#define MSH_FINE_TIMING_THRESHOLD_SHIFT   16u
#define MSH_FINE_TIMING_THRESHOLD_MASK    0xFFFF0000u

#define MSH_REG_FT_MARGIN                 0x074u
#define MSH_FT_MARGIN_RESET               0x00000008u
#define MSH_FT_MARGIN_MARGIN_SHIFT        0u
#define MSH_FT_MARGIN_MARGIN_MASK         0x00FFFFFFu

#define MSH_REG_EQUALIZER                 0x078u
#define MSH_EQUALIZER_RESET               0x01000000u
#define MSH_EQUALIZER_FREQ_INTERP_SHIFT   0u
#define MSH_EQUALIZER_FREQ_INTERP_MASK    0x00000003u
#define MSH_EQUALIZER_CSI_SCALE_SHIFT     16u
#define MSH_EQUALIZER_CSI_SCALE_MASK      0xFFFF0000u
#define MSH_FREQ_INTERP_LINEAR            0u
#define MSH_FREQ_INTERP_WIENER            1u
#define MSH_FREQ_INTERP_HOLD              2u

#define MSH_REG_TPS                       0x07Cu
#define MSH_TPS_RESET                     0x00040377u
#define MSH_TPS_PARITY_POLY_SHIFT         0u
#define MSH_TPS_PARITY_POLY_MASK          0x00003FFFu
#define MSH_TPS_LOSS_COUNT_SHIFT          16u
#define MSH_TPS_LOSS_COUNT_MASK           0x00FF0000u

/* Power settings, act at once */
#define MSH_REG_WAKE_TIME                 0x080u
#define MSH_WAKE_TIME_RESET               0x00000000u
#define MSH_WAKE_TIME_TIME_SHIFT          0u
#define MSH_WAKE_TIME_TIME_MASK           0xFFFFFFFFu

#define MSH_REG_TUNER_LEAD                0x084u
#define MSH_TUNER_LEAD_RESET              0x0000FA00u
#define MSH_TUNER_LEAD_LEAD_SHIFT         0u
#define MSH_TUNER_LEAD_LEAD_MASK          0x00FFFFFFu

#define MSH_REG_DRAIN_TIMEOUT             0x088u
#define MSH_DRAIN_TIMEOUT_RESET           0x00010000u
#define MSH_DRAIN_TIMEOUT_TIMEOUT_SHIFT   0u
#define MSH_DRAIN_TIMEOUT_TIMEOUT_MASK    0x00FFFFFFu

#define MSH_REG_SLEEP                     0x08Cu
#define MSH_SLEEP_RESET                   0x00000100u
#define MSH_SLEEP_SLEEP_REQUEST_SHIFT     0u
#define MSH_SLEEP_SLEEP_REQUEST_MASK      0x00000001u
#define MSH_SLEEP_WAKE_REQUEST_SHIFT      1u
#define MSH_SLEEP_WAKE_REQUEST_MASK       0x00000002u
#define MSH_SLEEP_WARM_START_SHIFT        8u
#define MSH_SLEEP_WARM_START_MASK         0x00000100u

/* Branch settings, staged. BRANCH_ENABLE reads 1 in the one-branch build, and DIVERSITY exists
   in the two-branch build only. */
#define MSH_REG_BRANCH_ENABLE             0x090u
#define MSH_BRANCH_ENABLE_RESET           0x00000001u
#define MSH_BRANCH_ENABLE_ENABLE_SHIFT    0u
#define MSH_BRANCH_ENABLE_ENABLE_MASK     0x00000003u
#define MSH_BRANCH_ENABLE_BRANCH(a)       (1u << (a))

#define MSH_REG_DIVERSITY                 0x094u
#define MSH_DIVERSITY_RESET               0x04000308u
#define MSH_DIVERSITY_SETTLE_SHIFT        0u
#define MSH_DIVERSITY_SETTLE_MASK         0x000000FFu
#define MSH_DIVERSITY_NOISE_AVG_SHIFT     8u
#define MSH_DIVERSITY_NOISE_AVG_MASK      0x00000700u
#define MSH_DIVERSITY_SNR_FLOOR_SHIFT     16u
#define MSH_DIVERSITY_SNR_FLOOR_MASK      0xFFFF0000u

/* Status, read only */
#define MSH_REG_STATUS                    0x100u
#define MSH_STATUS_RX_STATE_SHIFT         0u
#define MSH_STATUS_RX_STATE_MASK          0x0000000Fu
#define MSH_STATUS_ACQ_DONE_SHIFT         4u
#define MSH_STATUS_ACQ_DONE_MASK          0x00000010u
#define MSH_STATUS_SEARCH_DONE_SHIFT      5u
#define MSH_STATUS_SEARCH_DONE_MASK       0x00000020u
#define MSH_STATUS_TRACK_LOCK_SHIFT       6u
#define MSH_STATUS_TRACK_LOCK_MASK        0x00000040u
#define MSH_STATUS_TPS_LOCK_SHIFT         7u
#define MSH_STATUS_TPS_LOCK_MASK          0x00000080u
#define MSH_STATUS_ASLEEP_SHIFT           8u
#define MSH_STATUS_ASLEEP_MASK            0x00000100u
#define MSH_STATUS_PILOT_PHASE_SHIFT      12u
#define MSH_STATUS_PILOT_PHASE_MASK       0x00003000u
#define MSH_RX_STATE_IDLE                 0u
#define MSH_RX_STATE_ACQUIRE              1u
#define MSH_RX_STATE_SET                  2u
#define MSH_RX_STATE_SEARCH               3u
#define MSH_RX_STATE_TRACK                4u
#define MSH_RX_STATE_WARM_CHECK           5u
#define MSH_RX_STATE_VERIFY               6u
#define MSH_RX_STATE_SLEEP                7u

#define MSH_REG_ACQ_RESULT                0x104u
#define MSH_ACQ_RESULT_MODE_SHIFT         0u
#define MSH_ACQ_RESULT_MODE_MASK          0x00000003u
#define MSH_ACQ_RESULT_GUARD_SHIFT        4u
#define MSH_ACQ_RESULT_GUARD_MASK         0x00000030u
#define MSH_ACQ_RESULT_QUALITY_SHIFT      16u
#define MSH_ACQ_RESULT_QUALITY_MASK       0xFFFF0000u

#define MSH_REG_ACQ_TIMING                0x108u
#define MSH_ACQ_TIMING_SYMBOL_START_SHIFT 0u
#define MSH_ACQ_TIMING_SYMBOL_START_MASK  0x00FFFFFFu

#define MSH_REG_ACQ_CFO                   0x10Cu
#define MSH_REG_OFFSET                    0x110u
#define MSH_OFFSET_INT_OFFSET_SHIFT       0u
#define MSH_OFFSET_INT_OFFSET_MASK        0x0000FFFFu
#define MSH_OFFSET_SEARCH_METRIC_SHIFT    16u
#define MSH_OFFSET_SEARCH_METRIC_MASK     0xFFFF0000u

#define MSH_REG_NCO_FREQ                  0x114u
#define MSH_REG_RATE_CORR                 0x118u
#define MSH_REG_GAIN                      0x11Cu
#define MSH_GAIN_TUNER_GAIN_SHIFT         0u
#define MSH_GAIN_TUNER_GAIN_MASK          0x000003FFu

#define MSH_REG_WINDOW                    0x120u
#define MSH_WINDOW_WIN_POS_SHIFT          0u
#define MSH_WINDOW_WIN_POS_MASK           0x0000FFFFu
#define MSH_WINDOW_FFT_EXPONENT_SHIFT     16u
#define MSH_WINDOW_FFT_EXPONENT_MASK      0x001F0000u

#define MSH_REG_TPS_WORD0                 0x124u
#define MSH_REG_TPS_WORD1                 0x128u
#define MSH_REG_TPS_WORD2                 0x12Cu
#define MSH_TPS_WORD2_BITS_SHIFT          0u
#define MSH_TPS_WORD2_BITS_MASK           0x0000000Fu

#define MSH_REG_TPS_POSITION              0x130u
#define MSH_TPS_POSITION_SYM_IN_FRAME_SHIFT 0u
#define MSH_TPS_POSITION_SYM_IN_FRAME_MASK  0x0000007Fu
#define MSH_TPS_POSITION_FRAME_SHIFT      8u
#define MSH_TPS_POSITION_FRAME_MASK       0x00000300u

#define MSH_REG_FINE_TIMING_STATUS        0x134u
#define MSH_FINE_TIMING_STATUS_FIRST_PATH_SHIFT 0u
#define MSH_FINE_TIMING_STATUS_FIRST_PATH_MASK  0x0000FFFFu
#define MSH_FINE_TIMING_STATUS_LAST_MOVE_SHIFT  16u
#define MSH_FINE_TIMING_STATUS_LAST_MOVE_MASK   0x00FF0000u
#define MSH_FINE_TIMING_STATUS_ENERGY_SHIFT     24u
#define MSH_FINE_TIMING_STATUS_ENERGY_MASK      0xFF000000u

/* Interrupts and counters */
#define MSH_REG_IRQ_STATUS                0x140u
#define MSH_REG_IRQ_ENABLE                0x144u
#define MSH_IRQ_RESET                     0x00000000u
#define MSH_REG_COUNTER_BASE              0x180u
#define MSH_REG_COUNTER(event)            (MSH_REG_COUNTER_BASE + 4u * (event))
#define MSH_COUNTER_COUNT_MASK            0x0000FFFFu
#define MSH_COUNTERS                      16u

#define MSH_EVENT_WAKE                    0u
#define MSH_EVENT_DRAIN_TIMEOUT           1u
#define MSH_EVENT_SLEEP_DISCARD           2u
#define MSH_EVENT_TPS_CHANGE              3u
#define MSH_EVENT_TPS_SYNDROME            4u
#define MSH_EVENT_TPS_LOCK                5u
#define MSH_EVENT_FIFO_TRUNCATE           6u
#define MSH_EVENT_FFT_OVERRUN             7u
#define MSH_EVENT_WINDOW_MOVE             8u
#define MSH_EVENT_MOVE_CLAMP              9u
#define MSH_EVENT_WARM_FAIL               10u
#define MSH_EVENT_LOCK_LOSS               11u
#define MSH_EVENT_SEARCH_FAIL             12u
#define MSH_EVENT_ACQ_FAIL                13u
#define MSH_EVENT_ACQ_DONE                14u
#define MSH_EVENT_ADC_DROP                15u
#define MSH_IRQ_BIT(event)                (1u << (event))

/* Branch status, read only, two-branch build only; branch a at base + 16 * a */
#define MSH_REG_BRANCH_BASE               0x1C0u
#define MSH_REG_BRANCH_STRIDE             16u
#define MSH_BRANCHES_MAX                  2u
#define MSH_REG_BRANCH_STATUS(a)          (MSH_REG_BRANCH_BASE + MSH_REG_BRANCH_STRIDE * (a))
#define MSH_REG_BRANCH_LEVEL(a)           (MSH_REG_BRANCH_STATUS(a) + 0x4u)
#define MSH_REG_BRANCH_NOISE(a)           (MSH_REG_BRANCH_STATUS(a) + 0x8u)
#define MSH_REG_BRANCH_PILOT(a)           (MSH_REG_BRANCH_STATUS(a) + 0xCu)
#define MSH_BRANCH_STATUS_GAIN_SHIFT      0u
#define MSH_BRANCH_STATUS_GAIN_MASK       0x000003FFu
#define MSH_BRANCH_STATUS_ENABLED_SHIFT   10u
#define MSH_BRANCH_STATUS_ENABLED_MASK    0x00000400u
#define MSH_BRANCH_STATUS_SETTLING_SHIFT  11u
#define MSH_BRANCH_STATUS_SETTLING_MASK   0x00000800u
#define MSH_BRANCH_STATUS_IN_SERVICE_SHIFT 12u
#define MSH_BRANCH_STATUS_IN_SERVICE_MASK  0x00001000u
#define MSH_BRANCH_STATUS_DISABLE_PENDING_SHIFT 13u
#define MSH_BRANCH_STATUS_DISABLE_PENDING_MASK  0x00002000u
#define MSH_BRANCH_STATUS_AVERAGED_SHIFT  14u
#define MSH_BRANCH_STATUS_AVERAGED_MASK   0x00004000u
#define MSH_BRANCH_STATUS_QUALIFIED_SHIFT 15u
#define MSH_BRANCH_STATUS_QUALIFIED_MASK  0x00008000u
#define MSH_BRANCH_STATUS_WEIGHT_SHIFT    16u
#define MSH_BRANCH_STATUS_WEIGHT_MASK     0xFFFF0000u
#define MSH_BRANCH_WEIGHT_ONE             0x8000u
#define MSH_BRANCH_LEVEL_LEVEL_SHIFT      0u
#define MSH_BRANCH_LEVEL_LEVEL_MASK       0x0000FFFFu

/* Map memories, entry i at base + 4 * i; depths of the default build */
#define MSH_MAP_CP_BASE                   0x1000u
#define MSH_MAP_CP_DEPTH                  512u
#define MSH_MAP_CP_ENTRY_MASK             0x00001FFFu
#define MSH_MAP_TPS_BASE                  0x1800u
#define MSH_MAP_TPS_DEPTH                 128u
#define MSH_MAP_TPS_ENTRY_MASK            0x00001FFFu
#define MSH_MAP_PREFILTER_BASE            0x1C00u
#define MSH_MAP_PREFILTER_DEPTH           16u
#define MSH_MAP_PREFILTER_ENTRY_MASK      0x0000FFFFu
#define MSH_MAP_WIENER_BASE               0x2000u
#define MSH_MAP_WIENER_ACTIVE_BASE        0x2200u
#define MSH_MAP_WIENER_DEPTH              128u
#define MSH_MAP_WIENER_TAPS               8u
#define MSH_MAP_WIENER_ENTRY_MASK         0x0000FFFFu
#define MSH_MAP_ENTRY(base, index)        ((base) + 4u * (index))

#endif /* MSH_REGS_H */
