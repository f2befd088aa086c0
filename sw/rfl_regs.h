/* Rafaela-OFDM register map */

#ifndef RFL_REGS_H
#define RFL_REGS_H

/* Byte addresses on the 12-bit APB address, fields as bit positions */

#define RFL_APB_AW                   12
#define RFL_ID_VALUE                 0x52464C31u

/* General */
#define RFL_REG_ID                   0x000u
#define RFL_REG_CTRL                 0x004u
#define RFL_REG_STATE                0x008u
#define RFL_REG_EVENTS               0x00Cu
#define RFL_REG_IRQ_MASK             0x010u
#define RFL_REG_SAMPLE_TIME          0x014u
#define RFL_REG_SLOT_TIME            0x018u
#define RFL_REG_POSITION             0x01Cu
#define RFL_REG_INPUT_DROPS          0x020u

/* Programmed bank */
#define RFL_REG_CARRIER              0x040u
#define RFL_REG_WINDOW               0x044u
#define RFL_REG_CARRIER_PHASE        0x048u

/* Grid placement and slips */
#define RFL_REG_GRID_TIME            0x050u
#define RFL_REG_GRID_POS             0x054u
#define RFL_REG_SLIP                 0x058u

/* Active bank, read only */
#define RFL_REG_CARRIER_ACT          0x060u
#define RFL_REG_WINDOW_ACT           0x064u
#define RFL_REG_CARRIER_PHASE_ACT    0x068u

/* Ingress, applied at once */
#define RFL_REG_ING_CTRL             0x080u
#define RFL_REG_NCO_FREQ             0x084u
#define RFL_REG_DC_EST0              0x088u
#define RFL_REG_DC_EST1              0x08Cu
#define RFL_REG_PWR0                 0x090u
#define RFL_REG_PWR1                 0x094u
#define RFL_REG_CLIP                 0x098u

/* Wiener coefficient port */
#define RFL_REG_WCOEF_ADDR           0x0A0u
#define RFL_REG_WCOEF_DATA           0x0A4u

/* Job FIFO, attach and status FIFO */
#define RFL_REG_JOB_PUSH             0x0C0u
#define RFL_REG_ATTACH               0x0C4u
#define RFL_REG_STATUS               0x0C8u
#define RFL_REG_STATUS_BEATS         0x0CCu
#define RFL_REG_STATUS_POP           0x0D0u

/* Job staging area */
#define RFL_REG_JOB_TARGET           0x100u
#define RFL_REG_JOB_FLAGS            0x104u
#define RFL_REG_JOB_SSB              0x108u
#define RFL_REG_JOB_CORESET0         0x10Cu
#define RFL_REG_JOB_CORESET1         0x110u
#define RFL_REG_JOB_CS0_PDCCH        0x114u
#define RFL_REG_JOB_CS1_PDCCH        0x118u

/* PDSCH part, at the staging base and at the attach base */
#define RFL_REG_PD_BASE              0x120u
#define RFL_REG_ATT_BASE             0x160u
#define RFL_PD_ALLOC0                0x000u
#define RFL_PD_ALLOC1                0x004u
#define RFL_PD_ALLOC2                0x008u
#define RFL_PD_ALLOC3                0x00Cu
#define RFL_PD_SYMBOLS               0x010u
#define RFL_PD_DMRS                  0x014u
#define RFL_PD_NID                   0x018u
#define RFL_PD_WIENER                0x01Cu
#define RFL_PD_RM0                   0x020u
#define RFL_PD_RM1                   0x024u
#define RFL_PD_WORDS                 10

/* Noise bias per coefficient set */
#define RFL_REG_NBIAS_BASE           0x1C0u
#define RFL_NBIAS_RESET              0x00001000u

/* SSB path configuration */
#define RFL_REG_SSB_CFG              0x200u
#define RFL_REG_SEARCH               0x204u
#define RFL_REG_SEARCH_LEN           0x208u
#define RFL_REG_SEARCH_THRESH        0x20Cu
#define RFL_REG_SEARCH_DET           0x210u
#define RFL_REG_SSB_SERV             0x214u
#define RFL_REG_SSB_SHARE            0x218u
#define RFL_REG_NBR_BASE             0x220u
#define RFL_NBR_STRIDE               0x008u
#define RFL_NBR_CELL                 0x000u
#define RFL_NBR_OFFSET               0x004u
#define RFL_NNBR                     4

/* Search results, one block per peak */
#define RFL_REG_PEAK_BASE            0x240u
#define RFL_PEAK_STRIDE              0x020u
#define RFL_PEAK_TIME                0x000u
#define RFL_PEAK_CELL                0x004u
#define RFL_PEAK_HF_TIME             0x008u
#define RFL_PEAK_FFO                 0x00Cu
#define RFL_PEAK_RSRP                0x010u
#define RFL_PEAK_SINR                0x014u
#define RFL_PEAK_METRIC              0x018u
#define RFL_NPEAK                    4

/* Tracking */
#define RFL_REG_TRK_CTRL             0x300u
#define RFL_REG_TRK_HOLD             0x304u
#define RFL_REG_TRK_TLIMIT           0x308u
#define RFL_REG_TRK_FREQ             0x310u
#define RFL_REG_TRK_DRIFT            0x314u
#define RFL_REG_TRK_TIME             0x318u
#define RFL_REG_TRK_TDRIFT           0x31Cu
#define RFL_REG_TRK_STATE            0x320u

/* Connected-mode results, cell 0 serving, 1 to 4 neighbours */
#define RFL_REG_MEAS_BASE            0x400u
#define RFL_MEAS_STRIDE              0x010u
#define RFL_MEAS_TIME                0x000u
#define RFL_MEAS_RSRP                0x004u
#define RFL_MEAS_SINR                0x008u
#define RFL_MEAS_STATUS              0x00Cu
#define RFL_NMEAS                    5

/* CTRL bits */
#define RFL_CTRL_SOFT_RESET          0
#define RFL_CTRL_COMMIT              1
#define RFL_CTRL_GRID_START          2

/* STATE fields */
#define RFL_STATE_GRID_RUN           0
#define RFL_STATE_GRID_ARMED         1
#define RFL_STATE_JOB_LEVEL_LSB      2
#define RFL_STATE_STAT_LEVEL_LSB     5
#define RFL_STATE_CTX_BUSY_LSB       8
#define RFL_STATE_CARRIER_PEND       10

/* EVENTS bits, sticky, write 1 to clear */
#define RFL_EV_INPUT_OVERRUN         0
#define RFL_EV_REBUF_OVERRUN         1
#define RFL_EV_JOB_LATE              2
#define RFL_EV_PUSH_REFUSED          3
#define RFL_EV_NO_CONTEXT            4
#define RFL_EV_INVALID_DESC          5
#define RFL_EV_ATTACH_REFUSED        6
#define RFL_EV_ATTACH_MISSED         7
#define RFL_EV_STATUS_POSTED         8
#define RFL_EV_STATUS_LOST           9
#define RFL_EV_POWER_READY           10
#define RFL_EV_GRID_STARTED          11
#define RFL_EV_SEARCH_DONE           12
#define RFL_EV_SSB_MEAS              13
#define RFL_EV_SSB_SKIPPED           14
#define RFL_EV_PBCH_DROP             15
#define RFL_EV_TRACK_LOST            16
#define RFL_EV_TIMING_UNLOCK         17
#define RFL_EV_N                     18

/* CARRIER fields */
#define RFL_CARRIER_MU               0
#define RFL_CARRIER_NRB_LSB          8
#define RFL_CARRIER_CRB0_LSB         16

/* GRID_POS and POSITION fields */
#define RFL_POS_SLOT_LSB             0
#define RFL_POS_SYM_LSB              8
#define RFL_POS_FRAME_LSB            16

/* SLIP bits */
#define RFL_SLIP_LATE                0
#define RFL_SLIP_EARLY               1

/* ING_CTRL fields */
#define RFL_ING_DC_SHIFT_LSB         0
#define RFL_ING_DC_FREEZE            4
#define RFL_ING_GAIN_LSB             8
#define RFL_ING_PWR_LOG2_LSB         16

/* JOB_TARGET fields */
#define RFL_JT_TAG_LSB               0
#define RFL_JT_SLOT_LSB              8
#define RFL_JT_FRAME_LSB             16

/* JOB_FLAGS bits */
#define RFL_JF_PDSCH                 0
#define RFL_JF_PENDING               1
#define RFL_JF_PBCH                  2
#define RFL_JF_PDCCH0                3
#define RFL_JF_PDCCH1                4

/* JOB_CSn_PDCCH fields */
#define RFL_JCP_NID_LSB              0
#define RFL_JCP_BUNDLE_LSB           16
#define RFL_JCP_GRAN                 20

/* Rectangle words (SSB, CORESET, rate-matching pattern) */
#define RFL_RECT_RB0_LSB             0
#define RFL_RECT_NRB_LSB             8
#define RFL_RECT_SYM_LSB             16

/* PD_SYMBOLS fields */
#define RFL_PDS_PDSCH_LSB            0
#define RFL_PDS_DMRS_LSB             16

/* PD_DMRS fields */
#define RFL_PDD_TYPE                 0
#define RFL_PDD_LAYERS               1
#define RFL_PDD_PORT0_LSB            4
#define RFL_PDD_PORT1_LSB            8
#define RFL_PDD_CDM_LSB              12
#define RFL_PDD_NSCID                16
#define RFL_PDD_PRG_LSB              20
#define RFL_PDD_RBG_LSB              24

/* PD_WIENER fields */
#define RFL_PDW_INTERIOR_LSB         0
#define RFL_PDW_LEFT_LSB             4
#define RFL_PDW_RIGHT_LSB            8

/* STATUS fields */
#define RFL_STATUS_TAG_LSB           0
#define RFL_STATUS_CODE_LSB          8
#define RFL_STATUS_VALID             31

/* STATUS_BEATS fields */
#define RFL_SB_DATA_LSB              0
#define RFL_SB_CTRL_LSB              16

/* SSB_CFG fields */
#define RFL_SSBC_MU                  0
#define RFL_SSBC_CASE_LSB            1
#define RFL_SSBC_L8                  3
#define RFL_SSBC_SHIFT_LSB           16

/* SEARCH bits and threshold fields */
#define RFL_SEARCH_START             0
#define RFL_SRT_THRESH_LSB           0
#define RFL_SRT_SPACING_LSB          16
#define RFL_SEARCH_LEN_RESET         61440u
#define RFL_SEARCH_THRESH_RESET      0x00101800u
#define RFL_SEARCH_DET_RESET         0x00004000u

/* SSB_SERV and NBRn_CELL fields */
#define RFL_SERV_NID_LSB             0
#define RFL_SERV_INDEX_LSB           16
#define RFL_SERV_HF                  19
#define RFL_SERV_PERIOD_LSB          20
#define RFL_SERV_EN                  31
#define RFL_NBR_NID_LSB              0
#define RFL_NBR_EN                   31

/* PEAKn_CELL fields */
#define RFL_PKC_NID2_LSB             0
#define RFL_PKC_INDEX_LSB            4
#define RFL_PKC_HALF                 7
#define RFL_PKC_NID_LSB              16
#define RFL_PKC_VALID                30
#define RFL_PKC_DETECTED             31

/* MEASc_STATUS fields */
#define RFL_MST_COUNT_LSB            0
#define RFL_MST_SKIPPED              16
#define RFL_MST_VALID                31

/* TRK_CTRL fields and TRK_STATE bits */
#define RFL_TRC_FREQ_EN              0
#define RFL_TRC_TIME_EN              1
#define RFL_TRC_PHASE_EN             2
#define RFL_TRC_KF_P_LSB             8
#define RFL_TRC_KF_I_LSB             12
#define RFL_TRC_KT_P_LSB             16
#define RFL_TRC_KT_I_LSB             20
#define RFL_TRC_KF_L_LSB             24
#define RFL_TRC_LOCK_TH_LSB          28
#define RFL_TRK_CTRL_RESET           0x00848400u
#define RFL_TRK_HOLD_RESET           20u
#define RFL_TRK_TLIMIT_RESET         1024u
#define RFL_TRS_LOCK                 0
#define RFL_TRS_HOLD                 1
#define RFL_TRS_LOST                 2
#define RFL_TRS_UNLOCK               3
#define RFL_TRS_SLIPS_LSB            16

/* STATUS code values */
#define RFL_STAT_DONE                0
#define RFL_STAT_LATE                1
#define RFL_STAT_NO_CTX              2
#define RFL_STAT_ABORTED             3
#define RFL_STAT_ATTACH_MISSED       4

#endif
