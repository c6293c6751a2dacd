#ifndef GDK_CONC_REGS_H
#define GDK_CONC_REGS_H

/* SIZES */
#define GDK_MODULES             3u
#define GDK_CELLS_PER_MODULE    48u
#define GDK_CELLS               144u
#define GDK_LANES               36u
#define GDK_CELL(module, cell)  (GDK_CELLS_PER_MODULE * (module) + (cell))

/* IDENTIFICATION */
#define GDK_REG_CHIP_ID         0x0000u
#define GDK_REG_REVISION        0x0001u
#define GDK_REG_BUILD           0x0002u

#define GDK_CHIP_ID_VALUE       0x47u
#define GDK_REVISION_VALUE      0x03u

#define GDK_BUILD_BEST_CHOICE_SHIFT  0u
#define GDK_BUILD_BEST_CHOICE_MASK   0x01u
#define GDK_BUILD_SUPER_CELL_SHIFT   1u
#define GDK_BUILD_SUPER_CELL_MASK    0x02u
#define GDK_BUILD_REPEATER_SHIFT     2u
#define GDK_BUILD_REPEATER_MASK      0x04u
#define GDK_BUILD_AUTOENCODER_SHIFT  3u
#define GDK_BUILD_AUTOENCODER_MASK   0x08u

/* CONTROL */
#define GDK_REG_ENABLE          0x0010u
#define GDK_REG_OUT_LANES       0x0011u
#define GDK_REG_REF_LATENCY     0x0012u
#define GDK_REG_LOCK_GOOD       0x0013u
#define GDK_REG_LOCK_BAD        0x0014u
#define GDK_REG_MODE            0x0015u
#define GDK_REG_BC_COUNT        0x0016u
#define GDK_REG_RPT_PERIOD      0x0017u

#define GDK_ENABLE_MASK         0x07u
#define GDK_ENABLE_MODULE(module)  (1u << (module))
#define GDK_OUT_LANES_MASK      0x0Fu
#define GDK_REF_LATENCY_MASK    0x0Fu
#define GDK_LOCK_GOOD_MASK      0x0Fu
#define GDK_LOCK_BAD_MASK       0x0Fu
#define GDK_BC_COUNT_MASK       0x1Fu
#define GDK_RPT_PERIOD_MASK     0xFFu

#define GDK_ENABLE_RESET        0x07u
#define GDK_OUT_LANES_RESET     12u
#define GDK_REF_LATENCY_RESET   4u
#define GDK_LOCK_GOOD_RESET     4u
#define GDK_LOCK_BAD_RESET      4u
#define GDK_MODE_RESET          0x00u
#define GDK_BC_COUNT_RESET      16u
#define GDK_RPT_PERIOD_RESET    1u

#define GDK_MODE_SHIFT(module)  (2u * (module))
#define GDK_MODE_MASK(module)   (0x3u << GDK_MODE_SHIFT(module))
#define GDK_MODE_THRESHOLD      0u
#define GDK_MODE_BEST_CHOICE    1u
#define GDK_MODE_SUPER_CELL     2u
#define GDK_MODE_REPEATER       3u

/* AUTOENCODER */
#define GDK_REG_AE_SELECT       0x001Cu
#define GDK_REG_AE_WIDTH        0x001Du
#define GDK_REG_AE_SHIFT1       0x001Eu
#define GDK_REG_AE_SHIFT2       0x001Fu

#define GDK_AE_SELECT_MASK      0x07u
#define GDK_AE_SELECT_MODULE(module)  (1u << (module))
#define GDK_AE_WIDTH_MASK       0x0Fu
#define GDK_AE_WIDTH_MIN        1u
#define GDK_AE_WIDTH_MAX        8u
#define GDK_AE_SHIFT1_MASK      0x0Fu
#define GDK_AE_SHIFT2_MASK      0x1Fu

#define GDK_AE_SELECT_RESET     0x00u
#define GDK_AE_WIDTH_RESET      4u
#define GDK_AE_SHIFT1_RESET     0u
#define GDK_AE_SHIFT2_RESET     0u

#define GDK_AE_CHANNELS         3u
#define GDK_AE_KERNEL           3u
#define GDK_AE_FILTERS          8u
#define GDK_AE_CONV_OUTPUTS     32u
#define GDK_AE_LATENTS          16u

/* Present in the default build only */
#define GDK_REG_AE_CONV_WEIGHT(f, k, i, j)  (0x1000u + 27u * (f) + 9u * (k) + 3u * (i) + (j))
#define GDK_REG_AE_CONV_BIAS(f)             (0x1100u + 2u * (f))
#define GDK_REG_AE_DENSE_WEIGHT(n, o)       (0x1200u + 32u * (n) + (o))
#define GDK_REG_AE_DENSE_BIAS(n)            (0x1400u + 2u * (n))
#define GDK_AE_WEIGHT_MASK      0x3Fu
#define GDK_AE_BIAS_BYTES       2u
#define GDK_AE_BIAS_MASK        0xFFFFu
#define GDK_AE_WEIGHT_RESET     0u
#define GDK_AE_BIAS_RESET       0u

/* BUFFER ECC INJECTION */
#define GDK_REG_ECC_INJECT      0x0018u
#define GDK_ECC_INJECT_BYTES    4u
#define GDK_ECC_INJECT_RESET    0x00000000u

#define GDK_ECC_INJECT_INDEX_SHIFT   0u
#define GDK_ECC_INJECT_INDEX_MASK    0x0000003Fu
#define GDK_ECC_INJECT_FIRST_SHIFT   8u
#define GDK_ECC_INJECT_FIRST_MASK    0x00003F00u
#define GDK_ECC_INJECT_SECOND_SHIFT  16u
#define GDK_ECC_INJECT_SECOND_MASK   0x003F0000u
#define GDK_ECC_INJECT_ARMED_SHIFT   24u
#define GDK_ECC_INJECT_ARMED_MASK    0x01000000u
#define GDK_ECC_INJECT_TWO_SHIFT     25u
#define GDK_ECC_INJECT_TWO_MASK      0x02000000u

#define GDK_ECC_GROUP_WORDS     42u
#define GDK_ECC_CODE_BITS       39u
#define GDK_ECC_ENTRY_BITS      48u

/* BUFFER LIMITS */
#define GDK_REG_RESERVATION(module)  (0x0020u + 2u * (module))
#define GDK_REG_CAP(module)          (0x0028u + 2u * (module))
#define GDK_RESERVATION_BYTES   2u
#define GDK_RESERVATION_MASK    0x01FFu
#define GDK_CAP_BYTES           2u
#define GDK_CAP_MASK            0x01FFu
#define GDK_RESERVATION_RESET   64u
#define GDK_CAP_RESET           96u

/* CELL SETTINGS */
#define GDK_REG_MASK(module)    (0x0030u + 8u * (module))
#define GDK_MASK_BYTES          6u
#define GDK_MASK_CELL(cell)     (1ull << (cell))
#define GDK_MASK_RESET          0x0ull

#define GDK_REG_GAIN(cell)      (0x0100u + 2u * (cell))
#define GDK_GAIN_BYTES          2u
#define GDK_GAIN_MASK           0x0FFFu
#define GDK_GAIN_UNITY          0x0800u
#define GDK_GAIN_RESET          GDK_GAIN_UNITY

#define GDK_REG_THRESHOLD(cell) (0x0400u + 4u * (cell))
#define GDK_THRESHOLD_BYTES     4u
#define GDK_THRESHOLD_MASK      0x003FFFFFu
#define GDK_THRESHOLD_RESET     0x003FFFFFu

/* STATUS */
#define GDK_REG_STATUS          0x0800u
#define GDK_STATUS_CONFIG_ERROR_SHIFT  0u
#define GDK_STATUS_CONFIG_ERROR_MASK   0x01u
#define GDK_STATUS_OVERFLOW_SHIFT      1u
#define GDK_STATUS_OVERFLOW_MASK       0x02u
#define GDK_STATUS_PHASE_FIXED_SHIFT   2u
#define GDK_STATUS_PHASE_FIXED_MASK    0x04u
#define GDK_STATUS_LOCK_LOST_SHIFT     3u
#define GDK_STATUS_LOCK_LOST_MASK      0x08u
#define GDK_STATUS_FC_ERROR_SHIFT      4u
#define GDK_STATUS_FC_ERROR_MASK       0x10u
#define GDK_STATUS_ECC_ERROR_SHIFT     5u
#define GDK_STATUS_ECC_ERROR_MASK      0x20u
#define GDK_STATUS_STICKY_MASK         0x3Au

#define GDK_REG_CONFIG_ERROR    0x0801u
#define GDK_CONFIG_ERROR_CAP_UNDER_SHIFT         0u
#define GDK_CONFIG_ERROR_CAP_UNDER_MASK          0x01u
#define GDK_CONFIG_ERROR_RESERVATION_OVER_SHIFT  1u
#define GDK_CONFIG_ERROR_RESERVATION_OVER_MASK   0x02u
#define GDK_CONFIG_ERROR_MODE_NOT_BUILT_SHIFT    2u
#define GDK_CONFIG_ERROR_MODE_NOT_BUILT_MASK     0x04u
#define GDK_CONFIG_ERROR_LANE_RANGE_SHIFT        3u
#define GDK_CONFIG_ERROR_LANE_RANGE_MASK         0x08u
#define GDK_CONFIG_ERROR_N_RANGE_SHIFT           4u
#define GDK_CONFIG_ERROR_N_RANGE_MASK            0x10u
#define GDK_CONFIG_ERROR_K_RANGE_SHIFT           5u
#define GDK_CONFIG_ERROR_K_RANGE_MASK            0x20u
#define GDK_CONFIG_ERROR_AE_WIDTH_RANGE_SHIFT    6u
#define GDK_CONFIG_ERROR_AE_WIDTH_RANGE_MASK     0x40u

#define GDK_REG_UPSETS          0x0802u
#define GDK_UPSETS_BYTES        2u

#define GDK_REG_LANE_LOCK       0x0808u
#define GDK_LANE_LOCK_BYTES     5u
#define GDK_LANE_LOCK_LANE(lane)  (1ull << (lane))

/* CROSSING COUNTERS */
#define GDK_REG_XID             0x0810u
#define GDK_XID_MASK            0x1Fu
#define GDK_REG_BUNCH           0x0812u
#define GDK_BUNCH_BYTES         2u
#define GDK_BUNCH_MASK          0x0FFFu
#define GDK_REG_ORBIT           0x0814u
#define GDK_ORBIT_BYTES         4u

/* ERROR COUNTERS */
#define GDK_REG_FC_ERRORS       0x0818u
#define GDK_REG_PHASE_ERRORS    0x081Au
#define GDK_REG_XID_MISMATCH    0x081Cu
#define GDK_REG_ECC_CORRECTED       0x0820u
#define GDK_REG_ECC_UNCORRECTABLE   0x0822u
#define GDK_ERROR_COUNTER_BYTES 2u

/* MODULE COUNTERS */
#define GDK_REG_MODULE_COUNTERS(module)  (0x0840u + 0x20u * (module))
#define GDK_MODCNT_PACKETS      0x00u
#define GDK_MODCNT_TRUNCATIONS  0x04u
#define GDK_MODCNT_DROPS        0x08u
#define GDK_MODCNT_DISCARDS     0x0Au
#define GDK_MODCNT_LOCK_LOSS    0x0Cu
#define GDK_MODCNT_RELOCK       0x0Eu
#define GDK_MODCNT_PACKETS_BYTES      4u
#define GDK_MODCNT_TRUNCATIONS_BYTES  4u
#define GDK_MODCNT_SHORT_BYTES        2u

#define GDK_REG_PACKETS(module)      (GDK_REG_MODULE_COUNTERS(module) + GDK_MODCNT_PACKETS)
#define GDK_REG_TRUNCATIONS(module)  (GDK_REG_MODULE_COUNTERS(module) + GDK_MODCNT_TRUNCATIONS)
#define GDK_REG_DROPS(module)        (GDK_REG_MODULE_COUNTERS(module) + GDK_MODCNT_DROPS)
#define GDK_REG_DISCARDS(module)     (GDK_REG_MODULE_COUNTERS(module) + GDK_MODCNT_DISCARDS)
#define GDK_REG_LOCK_LOSS(module)    (GDK_REG_MODULE_COUNTERS(module) + GDK_MODCNT_LOCK_LOSS)
#define GDK_REG_RELOCK(module)       (GDK_REG_MODULE_COUNTERS(module) + GDK_MODCNT_RELOCK)

/* SNAPSHOT */
#define GDK_REG_SNAP_WORD(lane) (0x0900u + 4u * (lane))
#define GDK_SNAP_WORD_BYTES     4u
#define GDK_REG_SNAP_BUNCH      0x0990u
#define GDK_SNAP_BUNCH_BYTES    2u
#define GDK_REG_SNAP_ORBIT      0x0994u
#define GDK_SNAP_ORBIT_BYTES    4u
#define GDK_REG_SNAP_XID        0x0998u

#define GDK_LANE_HEADER_SHIFT   28u
#define GDK_LANE_HEADER_MASK    0xF0000000u
#define GDK_LANE_SLOT_SHIFT(slot)  (21u - 7u * (slot))
#define GDK_LANE_SLOT_MASK(slot)   (0x7Fu << GDK_LANE_SLOT_SHIFT(slot))

/* STATUS WORD */
#define GDK_STATUS_WORD_SYNC_SHIFT           24u
#define GDK_STATUS_WORD_SYNC_MASK            0xFF000000u
#define GDK_STATUS_WORD_SYNC                 0xBCu
#define GDK_STATUS_WORD_LANES_SHIFT          20u
#define GDK_STATUS_WORD_LANES_MASK           0x00F00000u
#define GDK_STATUS_WORD_OVERFLOW_SHIFT       19u
#define GDK_STATUS_WORD_OVERFLOW_MASK        0x00080000u
#define GDK_STATUS_WORD_CONFIG_ERROR_SHIFT   18u
#define GDK_STATUS_WORD_CONFIG_ERROR_MASK    0x00040000u
#define GDK_STATUS_WORD_UNLOCKED_SHIFT       17u
#define GDK_STATUS_WORD_UNLOCKED_MASK        0x00020000u
#define GDK_STATUS_WORD_APPLIED_SHIFT        16u
#define GDK_STATUS_WORD_APPLIED_MASK         0x00010000u
#define GDK_STATUS_WORD_COUNT_SHIFT          10u
#define GDK_STATUS_WORD_COUNT_MASK           0x0000FC00u
#define GDK_STATUS_WORD_COUNT                62u
#define GDK_STATUS_WORD_UNCORRECTABLE_SHIFT  9u
#define GDK_STATUS_WORD_UNCORRECTABLE_MASK   0x00000200u
#define GDK_STATUS_WORD_START_LANE_SHIFT     5u
#define GDK_STATUS_WORD_START_LANE_MASK      0x000001E0u
#define GDK_STATUS_WORD_NO_START_LANE        0u
#define GDK_STATUS_WORD_INDEX_SHIFT          0u
#define GDK_STATUS_WORD_INDEX_MASK           0x0000001Fu

#endif
