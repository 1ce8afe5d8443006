/* ========================================================================== */
/* pmc_regs.h : Snowpack-PMC register offsets and fields                      */
/* ========================================================================== */

#ifndef PMC_REGS_H
#define PMC_REGS_H

/* ========================================================================== */
/* Global                                                                     */
/* ========================================================================== */

#define PMC_GLB_ID                0x0000u
#define PMC_GLB_CTRL              0x0004u
#define PMC_GLB_INT_STATUS        0x0008u
#define PMC_GLB_INT_ENABLE        0x000Cu
#define PMC_GLB_PST_COMMIT        0x0010u
#define PMC_GLB_PST_DONE          0x0014u
#define PMC_GLB_PST_REFUSED       0x0018u
#define PMC_GLB_PST_FAILED        0x001Cu
#define PMC_GLB_COEF_COMMIT       0x0020u
#define PMC_GLB_COEF_DONE         0x0024u
#define PMC_GLB_TBL_COMMIT        0x0028u
#define PMC_GLB_TBL_DONE          0x002Cu
#define PMC_GLB_TBL_REFUSED       0x0030u
#define PMC_GLB_SNAPSHOT          0x0034u
#define PMC_GLB_TABLE_VALID       0x0038u

#define PMC_GLB_ID_VALUE          0x504D4301u

#define PMC_CTRL_ENABLE           (1u << 0)
#define PMC_CTRL_LOCK             (1u << 1)

#define PMC_TBL_LEAK              (1u << 0)
#define PMC_TBL_BUDGET            (1u << 1)

#define PMC_VALID_PST_LSB         0
#define PMC_VALID_COEF_LSB        9
#define PMC_VALID_LEAK            (1u << 17)
#define PMC_VALID_BUDGET          (1u << 18)

/* ========================================================================== */
/* Interrupt status bits                                                      */
/* ========================================================================== */

#define PMC_INT_PST_DONE          (1u << 0)
#define PMC_INT_PST_REFUSED       (1u << 1)
#define PMC_INT_PST_FAILED        (1u << 2)
#define PMC_INT_COEF_DONE         (1u << 3)
#define PMC_INT_TBL_DONE          (1u << 4)
#define PMC_INT_TBL_REFUSED       (1u << 5)
#define PMC_INT_TLM_ERROR         (1u << 6)
#define PMC_INT_TLM_GAP           (1u << 7)
#define PMC_INT_TLM_STALE         (1u << 8)
#define PMC_INT_SENSOR_ERROR      (1u << 9)
#define PMC_INT_VR_TIMEOUT        (1u << 10)
#define PMC_INT_VR_BAD_ACK        (1u << 11)
#define PMC_INT_DIV_TIMEOUT       (1u << 12)
#define PMC_INT_CRIT_TRIP         (1u << 13)
#define PMC_INT_HOT_CHANGE        (1u << 14)
#define PMC_INT_DROOP             (1u << 15)
#define PMC_INT_ALERT             (1u << 16)
#define PMC_INT_FLOOR_BIND        (1u << 17)
#define PMC_INT_LDO_FAULT         (1u << 18)
#define PMC_INT_SBX_LEASE         (1u << 19)
#define PMC_INT_SBX_BOARD_REFUSED (1u << 20)
#define PMC_INT_SBX_DROP          (1u << 21)
#define PMC_NUM_INTERRUPTS        22

/* ========================================================================== */
/* Telemetry ingest                                                           */
/* ========================================================================== */

#define PMC_EVT_STATUS            0x0100u
#define PMC_EVT_ACCEPTED          0x0104u
#define PMC_EVT_DUPLICATE         0x0108u
#define PMC_EVT_LATE              0x010Cu
#define PMC_EVT_GAP               0x0110u
#define PMC_EVT_MALFORMED         0x0114u
#define PMC_EVT_STALE_LO          0x0118u
#define PMC_EVT_STALE_HI          0x011Cu
#define PMC_EVT_CLEAR             0x0120u

/* ========================================================================== */
/* Power estimator                                                            */
/* ========================================================================== */

#define PMC_PWE_INTERVAL          0x0200u
#define PMC_PWE_TICK              0x0204u
#define PMC_PWE_THERMAL           0x0208u
#define PMC_PWE_UNCORE_DYN        0x020Cu
#define PMC_PWE_LEAK_AXIS         0x0210u
#define PMC_PWE_STATUS            0x0214u
#define PMC_PWE_LEAK_SCALE(d)     (0x0220u + 4u * (d))
#define PMC_PWE_POWER_LO(d)       (0x0280u + 8u * (d))
#define PMC_PWE_POWER_HI(d)       (0x0284u + 8u * (d))
#define PMC_PWE_PACKAGE_LO        0x02C8u
#define PMC_PWE_PACKAGE_HI        0x02CCu

#define PMC_PWE_INTERVAL_RESET    400u
#define PMC_PWE_TICK_RESET        1u
#define PMC_PWE_THERMAL_RESET     1u
#define PMC_PWE_LEAK_SCALE_RESET  0x1000u

#define PMC_LEAK_AXIS_TEMP_BASE_LSB   0
#define PMC_LEAK_AXIS_TEMP_SHIFT_LSB  12
#define PMC_LEAK_AXIS_VID_BASE_LSB    16
#define PMC_LEAK_AXIS_VID_SHIFT_LSB   24

/* ========================================================================== */
/* Thermal sensing                                                            */
/* ========================================================================== */

#define PMC_TSN_HOT_SET           0x0300u
#define PMC_TSN_HOT_CLEAR         0x0304u
#define PMC_TSN_CRITICAL          0x0308u
#define PMC_TSN_SLOPE             0x030Cu
#define PMC_TSN_STATUS            0x0310u
#define PMC_TSN_BAD_INDEX         0x0314u
#define PMC_TSN_CLEAR             0x0318u
#define PMC_TSN_DOMAIN_TEMP(d)    (0x0320u + 4u * (d))

#define PMC_TSN_HOT_SET_RESET     0x320u
#define PMC_TSN_HOT_CLEAR_RESET   0x2F8u
#define PMC_TSN_CRITICAL_RESET    0x3C0u
#define PMC_TSN_SLOPE_RESET       0x0u

/* ========================================================================== */
/* Limiter                                                                    */
/* ========================================================================== */

#define PMC_LIM_PL1               0x0400u
#define PMC_LIM_PL2               0x0404u
#define PMC_LIM_CURRENT           0x0408u
#define PMC_LIM_TEMP              0x040Cu
#define PMC_LIM_ALERT_LEVEL       0x0410u
#define PMC_LIM_MIN_BUDGET        0x0414u
#define PMC_LIM_MAX_BUDGET        0x0418u
#define PMC_LIM_PL1_ALPHA         0x041Cu
#define PMC_LIM_PL2_ALPHA         0x0420u
#define PMC_LIM_PL1_KP            0x0424u
#define PMC_LIM_PL1_KI            0x0428u
#define PMC_LIM_PL2_KP            0x042Cu
#define PMC_LIM_PL2_KI            0x0430u
#define PMC_LIM_CURRENT_KP        0x0434u
#define PMC_LIM_CURRENT_KI        0x0438u
#define PMC_LIM_THERMAL_KP        0x043Cu
#define PMC_LIM_THERMAL_KI        0x0440u
#define PMC_LIM_STATUS            0x0444u
#define PMC_LIM_BUDGET            0x0448u
#define PMC_LIM_PL1_AVERAGE       0x044Cu
#define PMC_LIM_PL2_AVERAGE       0x0450u
#define PMC_LIM_CURRENT_NOW       0x0454u

#define PMC_LIM_POWER_RESET       0xFA00u
#define PMC_LIM_CURRENT_RESET     0xFA00u
#define PMC_LIM_TEMP_RESET        0x348u
#define PMC_LIM_MIN_RESET         0x280u
#define PMC_LIM_PL1_ALPHA_RESET   0x000B8000u
#define PMC_LIM_PL2_ALPHA_RESET   0x00698000u
#define PMC_LIM_PL1_KP_RESET      0x00004000u
#define PMC_LIM_PL1_KI_RESET      0x00098000u
#define PMC_LIM_PL2_KP_RESET      0x00004000u
#define PMC_LIM_PL2_KI_RESET      0x00058000u
#define PMC_LIM_CURRENT_KP_RESET  0x00058000u
#define PMC_LIM_CURRENT_KI_RESET  0x00068000u
#define PMC_LIM_THERMAL_KP_RESET  0x00028000u
#define PMC_LIM_THERMAL_KI_RESET  0x00068000u

#define PMC_FRAC_LSB              0
#define PMC_SHIFT_LSB             16

/* LIM_PL2_ALPHA bits 24:21, PL2 forecast dead time D in intervals           */
#define PMC_LIM_PL2_LEAD_LSB      21
#define PMC_LIM_PL2_LEAD_MASK     (0xFu << 21)
#define PMC_LIM_PL2_LEAD_RESET    3u

#define PMC_REASON_NONE           0u
#define PMC_REASON_PL1            1u
#define PMC_REASON_PL2            2u
#define PMC_REASON_CURRENT        3u
#define PMC_REASON_THERMAL        4u
#define PMC_REASON_ALERT          5u
#define PMC_REASON_FLOOR          6u

/* ========================================================================== */
/* Allocator                                                                  */
/* ========================================================================== */

#define PMC_BUD_WEIGHT(d)         (0x0500u + 16u * (d))
#define PMC_BUD_CAP(d)            (0x0504u + 16u * (d))
#define PMC_BUD_FLOOR(d)          (0x0508u + 16u * (d))
#define PMC_BUD_STATUS            0x0590u
#define PMC_BUD_FLOOR_SUM         0x0594u
#define PMC_BUD_BUDGET            0x0598u
#define PMC_BUD_GRANT(d)          (0x05A0u + 4u * (d))

/* ========================================================================== */
/* Sequencer                                                                  */
/* ========================================================================== */

#define PMC_SEQ_REQUEST(d)        (0x0600u + 4u * (d))
#define PMC_SEQ_ACK_TIMEOUT       0x0630u
#define PMC_SEQ_READY_TIMEOUT     0x0634u
#define PMC_SEQ_DIV_TIMEOUT       0x0638u
#define PMC_SEQ_ERROR             0x063Cu
#define PMC_SEQ_BAD_ACK           0x0640u
#define PMC_SEQ_CLEAR             0x0644u
#define PMC_SEQ_HYSTERESIS        0x0648u
#define PMC_SEQ_STATE(d)          (0x0650u + 4u * (d))

#define PMC_SEQ_TIMEOUT_RESET     0xFFFFu
#define PMC_SEQ_HYSTERESIS_RESET  0x5u

#define PMC_SEQ_ERR_ACK_LSB       0
#define PMC_SEQ_ERR_READY_LSB     9
#define PMC_SEQ_ERR_DIV_LSB       18

#define PMC_SEQ_STATE_APPLIED_LSB 0
#define PMC_SEQ_STATE_TARGET_LSB  5
#define PMC_SEQ_STATE_BUSY        (1u << 10)
#define PMC_SEQ_STATE_KNOWN       (1u << 11)
#define PMC_SEQ_STATE_VID_LOW_LSB  16
#define PMC_SEQ_STATE_VID_HIGH_LSB 24

/* ========================================================================== */
/* Accounting                                                                 */
/* ========================================================================== */

#define PMC_ACC_ENERGY_LO(d)      (0x0700u + 8u * (d))
#define PMC_ACC_ENERGY_HI(d)      (0x0704u + 8u * (d))
#define PMC_ACC_RESIDENCY_LO(r)   (0x0780u + 8u * (r))
#define PMC_ACC_RESIDENCY_HI(r)   (0x0784u + 8u * (r))

#define PMC_RESIDENCY_PL1         0u
#define PMC_RESIDENCY_PL2         1u
#define PMC_RESIDENCY_CURRENT     2u
#define PMC_RESIDENCY_THERMAL     3u
#define PMC_RESIDENCY_ALERT       4u
#define PMC_RESIDENCY_DROOP       5u
#define PMC_RESIDENCY_HOT         6u
#define PMC_RESIDENCY_FLOOR       7u
#define PMC_RESIDENCY_PREDICT     8u

/* ========================================================================== */
/* Monitors                                                                   */
/* ========================================================================== */

#define PMC_CPM_THRESHOLD(c)      (0x0800u + 4u * (c))
#define PMC_CPM_MIN_CLEAR         0x0820u
#define PMC_CPM_CLUSTER_MIN(c)    (0x0840u + 4u * (c))
#define PMC_CPM_CORE_MIN(k)       (0x0A00u + 4u * (k))

#define PMC_CPM_THRESHOLD_RESET   0x0u

/* ========================================================================== */
/* Droop response                                                             */
/* ========================================================================== */

#define PMC_DRP_LEVEL             0x0900u
#define PMC_DRP_HOLD              0x0904u
#define PMC_DRP_RELEASE           0x0908u
#define PMC_DRP_DWELL             0x090Cu
#define PMC_DRP_ESCALATE          0x0910u
#define PMC_DRP_THROTTLE          0x0914u
#define PMC_DRP_FALLBACK          0x0918u
#define PMC_DRP_THROTTLE_STEP     0x091Cu
#define PMC_DRP_STATUS            0x0920u
#define PMC_DRP_SKIP(c)           (0x0940u + 4u * (c))

#define PMC_DRP_LEVEL_RESET         0x8u
#define PMC_DRP_HOLD_RESET          0x40u
#define PMC_DRP_RELEASE_RESET       0x1u
#define PMC_DRP_DWELL_RESET         0x10u
#define PMC_DRP_ESCALATE_RESET      0x2u
#define PMC_DRP_THROTTLE_RESET      0x24u
#define PMC_DRP_FALLBACK_RESET      0x4u
#define PMC_DRP_THROTTLE_STEP_RESET 0x1u

/* ========================================================================== */
/* Di/dt predictor                                                            */
/* ========================================================================== */

#define PMC_DDT_CTRL(c)           (0x0B00u + 4u * (c))
#define PMC_DDT_DETECT(c)         (0x0B20u + 4u * (c))
#define PMC_DDT_RESPONSE(c)       (0x0B40u + 4u * (c))
#define PMC_DDT_TIMING(c)         (0x0B60u + 4u * (c))
#define PMC_DDT_EVENTS(c)         (0x0B80u + 4u * (c))
#define PMC_DDT_CLEAR             0x0BA0u
#define PMC_DDT_STATUS            0x0BA4u
#define PMC_DDT_LEVEL(c)          (0x0BC0u + 4u * (c))

#define PMC_DDT_CTRL_RESET        0x0u
#define PMC_DDT_DETECT_RESET      0x00201804u
#define PMC_DDT_RESPONSE_RESET    0x04u
#define PMC_DDT_TIMING_RESET      0x00080020u

#define PMC_DDT_CTRL_ENABLE       (1u << 0)
#define PMC_DDT_WINDOW_LSB        0
#define PMC_DDT_RISE_LSB          8
#define PMC_DDT_LEVEL_LSB         16
#define PMC_DDT_THROTTLE_LSB      0
#define PMC_DDT_SKIP_LSB          4
#define PMC_DDT_HOLD_LSB          0
#define PMC_DDT_DWELL_LSB         16
#define PMC_DDT_LEVEL_PT_LSB      0
#define PMC_DDT_LEVEL_PS_LSB      4

#define PMC_DDT_WINDOW_MIN        1u
#define PMC_DDT_WINDOW_MAX        8u
#define PMC_DDT_RISE_MIN          1u
#define PMC_DDT_RISE_MAX          120u

/* ========================================================================== */
/* Voltage trimming                                                           */
/* ========================================================================== */

#define PMC_VTR_CTRL(c)           (0x0C00u + 4u * (c))
#define PMC_VTR_LIMIT(c)          (0x0C20u + 4u * (c))
#define PMC_VTR_TARGET(c)         (0x0C40u + 4u * (c))
#define PMC_VTR_WINDOW(c)         (0x0C60u + 4u * (c))
#define PMC_VTR_STATUS(c)         (0x0C80u + 4u * (c))
#define PMC_VTR_LOWERED(c)        (0x0CA0u + 4u * (c))
#define PMC_VTR_RAISED(c)         (0x0CC0u + 4u * (c))
#define PMC_VTR_BACKOFFS(c)       (0x0CE0u + 4u * (c))
#define PMC_VTR_CLEAR             0x0D00u

#define PMC_VTR_CTRL_RESET        0x0u
#define PMC_VTR_LIMIT_RESET       0x0u
#define PMC_VTR_TARGET_RESET      0x0000FF00u
#define PMC_VTR_WINDOW_RESET      0x04020004u

#define PMC_VTR_CTRL_ENABLE       (1u << 0)
#define PMC_VTR_LIMIT_LSB         0
#define PMC_VTR_LOWER_LSB         0
#define PMC_VTR_UPPER_LSB         8
#define PMC_VTR_WINDOW_LSB        0
#define PMC_VTR_BACKOFF_LSB       16
#define PMC_VTR_HOLDOFF_LSB       24
#define PMC_VTR_TRIM_LSB          0
#define PMC_VTR_IMPLIED_LSB       8
#define PMC_VTR_MEMORY_LSB        16

#define PMC_VTR_WINDOW_MIN        1u
#define PMC_VTR_WINDOW_MAX        256u
#define PMC_VTR_BACKOFF_MIN       1u
#define PMC_VTR_BACKOFF_MAX       31u

/* ========================================================================== */
/* Per-core LDO control                                                       */
/* ========================================================================== */

#define PMC_LDO_LOWERED(c)        (0x0D40u + 4u * (c))
#define PMC_LDO_RAISED(c)         (0x0D60u + 4u * (c))
#define PMC_LDO_BACKOFFS(c)       (0x0D80u + 4u * (c))
#define PMC_LDO_TRANSFERS(c)      (0x0DA0u + 4u * (c))
#define PMC_LDO_DROPOUT(c)        (0x0DC0u + 4u * (c))
#define PMC_LDO_BOOSTS(c)         (0x0DE0u + 4u * (c))
#define PMC_LDO_CORE(k)           (0x0E00u + 4u * (k))
#define PMC_LDO_CTRL(c)           (0x0F00u + 4u * (c))
#define PMC_LDO_LIMIT(c)          (0x0F20u + 4u * (c))
#define PMC_LDO_TARGET(c)         (0x0F40u + 4u * (c))
#define PMC_LDO_LOOP(c)           (0x0F60u + 4u * (c))
#define PMC_LDO_FAULT(c)          (0x0F80u + 4u * (c))
#define PMC_LDO_CLEAR             0x0FA0u
#define PMC_LDO_BOOST(c)          (0x0FC0u + 4u * (c))

#define PMC_LDO_CTRL_RESET        0x0000FF00u
#define PMC_LDO_LIMIT_RESET       0x0u
#define PMC_LDO_TARGET_RESET      0x0000FF00u
#define PMC_LDO_LOOP_RESET        0x04200804u
#define PMC_LDO_BOOST_RESET       0x20040200u

#define PMC_LDO_CTRL_ENABLE       (1u << 0)
#define PMC_LDO_MASK_LSB          8
#define PMC_LDO_LIMIT_LSB         0
#define PMC_LDO_LOWER_LSB         0
#define PMC_LDO_UPPER_LSB         8
#define PMC_LDO_COARSE_LSB        0
#define PMC_LDO_RAMP_LSB          8
#define PMC_LDO_FLOOR_LSB         16
#define PMC_LDO_HOLDOFF_LSB       24
#define PMC_LDO_CORE_U_LSB        0
#define PMC_LDO_CORE_COUNT_LSB    8
#define PMC_LDO_CORE_MODE_LSB     16
#define PMC_LDO_CORE_FAULT        (1u << 24)
#define PMC_LDO_BOOST_ENABLE        (1u << 0)
#define PMC_LDO_BOOST_WINDOW_LSB    8
#define PMC_LDO_BOOST_THRESHOLD_LSB 16
#define PMC_LDO_BOOST_HOLD_LSB      24

#define PMC_LDO_MODE_BYPASS       0u
#define PMC_LDO_MODE_REGULATE     1u
#define PMC_LDO_MODE_RAMP         2u

#define PMC_LDO_COARSE_MIN        1u
#define PMC_LDO_RAMP_MIN          1u
#define PMC_LDO_BOOST_WINDOW_MIN    1u
#define PMC_LDO_BOOST_WINDOW_MAX    4u
#define PMC_LDO_BOOST_THRESHOLD_MIN 1u

/* ========================================================================== */
/* Socket budget exchange                                                     */
/* ========================================================================== */

#define PMC_SBX_CTRL              0x3000u
#define PMC_SBX_PERIOD            0x3004u
#define PMC_SBX_RETRY             0x3008u
#define PMC_SBX_LEASE             0x300Cu
#define PMC_SBX_BOARD             0x3010u
#define PMC_SBX_STATUS            0x3014u
#define PMC_SBX_MEMBER            0x3018u
#define PMC_SBX_NUMBERS           0x301Cu
#define PMC_SBX_FLOOR(s)          (0x3020u + 4u * (s))
#define PMC_SBX_CAP(s)            (0x3030u + 4u * (s))
#define PMC_SBX_GRANT(s)          (0x3040u + 4u * (s))
#define PMC_SBX_OUTSTANDING(s)    (0x3050u + 4u * (s))
#define PMC_SBX_DEMAND(s)         (0x3060u + 4u * (s))
#define PMC_SBX_GRANTS            0x3070u
#define PMC_SBX_RETRIES           0x3074u
#define PMC_SBX_DROPPED           0x3078u
#define PMC_SBX_LEASE_LOSSES      0x307Cu
#define PMC_SBX_CLEAR             0x3080u

#define PMC_SBX_CTRL_RESET        0x0u
#define PMC_SBX_PERIOD_RESET      16u
#define PMC_SBX_RETRY_RESET       4096u
#define PMC_SBX_LEASE_RESET       18u
#define PMC_SBX_BOARD_RESET       0x0000FA00u
#define PMC_SBX_FLOOR_RESET       0x00000280u
#define PMC_SBX_CAP_RESET         0x0000FA00u

#define PMC_SBX_CTRL_ENABLE            (1u << 0)
#define PMC_SBX_STATUS_BOARD_LSB       0
#define PMC_SBX_STATUS_ACTIVE          (1u << 18)
#define PMC_SBX_STATUS_COORDINATOR     (1u << 19)
#define PMC_SBX_STATUS_SOCKET_LSB      20
#define PMC_SBX_STATUS_COUNT_LSB       22
#define PMC_SBX_STATUS_RESYNCED        (1u << 25)
#define PMC_SBX_STATUS_LEASE_LIVE      (1u << 26)
#define PMC_SBX_STATUS_LOST            (1u << 27)
#define PMC_SBX_MEMBER_CEILING_LSB     0
#define PMC_SBX_MEMBER_FLOOR_LSB       16
#define PMC_SBX_NUMBERS_EPOCH_LSB      0
#define PMC_SBX_NUMBERS_SEQ_LSB        4
#define PMC_SBX_NUMBERS_REPORT_LSB     8
#define PMC_SBX_GRANT_ACKED_LSB        0
#define PMC_SBX_GRANT_COUNTED_LSB      16
#define PMC_SBX_OUTSTANDING_GRANT_LSB  0
#define PMC_SBX_OUTSTANDING_VALID      (1u << 16)
#define PMC_SBX_OUTSTANDING_STATE_LSB  17
#define PMC_SBX_OUTSTANDING_EPOCH_LSB  20
#define PMC_SBX_OUTSTANDING_SEQ_LSB    24
#define PMC_SBX_DEMAND_LSB             0
#define PMC_SBX_AVERAGE_LSB            16

#define PMC_SBX_STATE_ABSENT      0u
#define PMC_SBX_STATE_SYNCING     1u
#define PMC_SBX_STATE_ACTIVE      2u
#define PMC_SBX_STATE_EXPIRED     3u

#define PMC_SBX_PERIOD_MIN        10u
#define PMC_SBX_PERIOD_MAX        20u
#define PMC_SBX_RETRY_MIN         2176u
#define PMC_SBX_LEASE_MAX         23u
#define PMC_SBX_LEASE_GAP         2u
#define PMC_SBX_FLOOR_MIN         0x0280u

/* ========================================================================== */
/* Tables                                                                     */
/* ========================================================================== */

#define PMC_TBL_LEAK_BASE         0x1000u
#define PMC_TBL_MON_OFFSET_BASE   0x1400u
#define PMC_TBL_SENSOR_CAL_BASE   0x1800u
#define PMC_TBL_COEF_BASE         0x2000u
#define PMC_TBL_PSTATE_BASE       0x4000u

#define PMC_LEAK(i)               (0x1000u + 4u * (i))
#define PMC_MON_OFFSET(m)         (0x1400u + 4u * (m))
#define PMC_SENSOR_CAL(s)         (0x1800u + 4u * (s))
#define PMC_COEF(k, e)            (0x2000u + 4u * (16u * (k) + (e)))
#define PMC_PSTATE_W0(d, e)       (0x4000u + 256u * (d) + 8u * (e))
#define PMC_PSTATE_W1(d, e)       (0x4004u + 256u * (d) + 8u * (e))

#define PMC_SENSOR_CAL_RESET      0x00001000u
#define PMC_TABLE_WAIT_MAX        96u

#endif
