#ifndef EPH_DMC_REGS_H
#define EPH_DMC_REGS_H

/* Ephraim-DMC APB register map. Offsets are in bytes from the block's APB base. */

#define EPH_ID                  0x000u
#define EPH_ID_VALUE            0x45504831u /* "EPH1" */
#define EPH_CMD                 0x004u
#define EPH_STATE               0x008u
#define EPH_IRQ_STATUS          0x00Cu
#define EPH_IRQ_ENABLE          0x010u
#define EPH_CMD_ERROR           0x014u
#define EPH_COUNTER_CLEAR       0x018u

/* ECC build only; unmapped on the 32-bit build */
#define EPH_ECC_CTRL            0x01Cu /* check_enable[0] scrub_enable[1] ce_threshold[31:16], 0 is off */
#define EPH_ECC_CTRL_RESET      0x00000001u
#define EPH_ECC_CTRL_CHECK      (1u << 0)
#define EPH_ECC_CTRL_SCRUB      (1u << 1)
#define EPH_ECC_CTRL_THRESHOLD_SHIFT 16u
#define EPH_ECC_INJECT_DATA     0x020u /* data bits to invert [31:0] */
#define EPH_ECC_INJECT          0x024u /* check bits to invert[7:0] beat[11:8] arm[16] */
#define EPH_ECC_INJECT_BEAT_SHIFT 8u
#define EPH_ECC_INJECT_ARM      (1u << 16)
#define EPH_ECC_LOG_CLEAR       0x028u
#define EPH_ECC_LOG_CLEAR_CE    (1u << 0)
#define EPH_ECC_LOG_CLEAR_UE    (1u << 1)

/* EPH_CMD: write exactly one bit */
#define EPH_CMD_LOAD_TIMING     (1u << 0)
#define EPH_CMD_RUN_INIT        (1u << 1)
#define EPH_CMD_ARM             (1u << 2)
#define EPH_CMD_DISARM          (1u << 3)
#define EPH_CMD_FORCE_TRIGGER   (1u << 4)
#define EPH_CMD_FILL            (1u << 5) /* ECC build only */

/* EPH_STATE */
#define EPH_STATE_CAPTURE_MASK  0x7u
#define EPH_STATE_IDLE          0u
#define EPH_STATE_ARMED         1u
#define EPH_STATE_TRIGGERED     2u
#define EPH_STATE_STOPPING      3u
#define EPH_STATE_DONE          4u
#define EPH_STATE_INIT_DONE     (1u << 3)
#define EPH_STATE_INIT_BUSY     (1u << 4)
#define EPH_STATE_TIMING_LOADED (1u << 5)
#define EPH_STATE_LOSS          (1u << 6)
#define EPH_STATE_ORDER_ERROR   (1u << 7)
#define EPH_STATE_WRITES_BUSY   (1u << 8)
#define EPH_STATE_PHY_READY     (1u << 9)
#define EPH_STATE_TRIGGER_SEEN  (1u << 10)
#define EPH_STATE_POWER_SHIFT   11u
#define EPH_STATE_POWER_MASK    (0x3u << 11)
#define EPH_POWER_ACTIVE        0u
#define EPH_POWER_DOWN          1u
#define EPH_POWER_SELF_REFRESH  2u
#define EPH_POWER_CHANGING      3u /* entering or leaving power-down or self-refresh */

/* EPH_IRQ_STATUS and EPH_IRQ_ENABLE; status bits are write-one-to-clear */
#define EPH_IRQ_TRIGGER         (1u << 0)
#define EPH_IRQ_CAPTURE_DONE    (1u << 1)
#define EPH_IRQ_LOSS            (1u << 2)
#define EPH_IRQ_ORDER_ERROR     (1u << 3)
#define EPH_IRQ_INIT_DONE       (1u << 4)
#define EPH_IRQ_UPDATE_TIMEOUT  (1u << 5)
#define EPH_IRQ_ECC_UNCORRECTABLE (1u << 6) /* ECC build only */
#define EPH_IRQ_ECC_CORRECTED   (1u << 7) /* ECC build only */
#define EPH_IRQ_FILL_DONE       (1u << 8) /* ECC build only */

/* EPH_CMD_ERROR: reason of the last refused command, cleared by the next accepted one */
#define EPH_ERR_NONE            0u
#define EPH_ERR_LOCKED          1u /* armed, init running, writes in flight, an update or a fill */
#define EPH_ERR_TIMING          2u /* LOAD_TIMING: inconsistent timing values */
#define EPH_ERR_REFRESH_MODE    3u /* LOAD_TIMING: REFsb settings in normal refresh mode */
#define EPH_ERR_BUFFER          4u /* LOAD_TIMING: buffer or scrub range beyond the DRAM, buffer empty; FILL: scrub range empty */
#define EPH_ERR_POLICY          5u /* LOAD_TIMING: watermarks, batch, age caps, refresh limit, scrub pacing */
#define EPH_ERR_NO_TIMING       6u /* RUN_INIT or ARM before LOAD_TIMING */
#define EPH_ERR_NO_INIT         7u /* ARM before init, RUN_INIT before the PHY is ready */
#define EPH_ERR_ARM_SIZE        8u /* ARM: pre + 1 + post exceeds the buffer in records, less one on the ECC build */
#define EPH_ERR_NOT_ARMED       9u /* FORCE_TRIGGER or DISARM while idle */
#define EPH_ERR_COMMAND         10u /* zero or several bits, or a bit that names no command */

/* staging set, applied by LOAD_TIMING; writable only while disarmed and idle */
#define EPH_T_CL_CWL            0x040u /* tCL[7:0] tCWL[15:8] tRCD[23:16] tRP[31:24] */
#define EPH_T_RAS_RC            0x044u /* tRAS[7:0] tRC[15:8] tRRD_S[23:16] tRRD_L[31:24] */
#define EPH_T_CCD_FAW           0x048u /* tCCD_S[7:0] tCCD_L[15:8] tCCD_L_WR[23:16] tFAW[31:24] */
#define EPH_T_WR_RTP            0x04Cu /* tWR[7:0] tWTR_S[15:8] tWTR_L[23:16] tRTP[31:24] */
#define EPH_T_RFC               0x050u /* tRFC[9:0] tRFCsb[25:16] */
#define EPH_T_REFI              0x054u /* tREFI[15:0] tREFSBRD[23:16] */
#define EPH_T_PD                0x058u /* tXP[7:0] tXS[25:16] */
#define EPH_REF_CTRL            0x05Cu /* fgr_mode[0] refsb_enable[1] refresh_limit[7:4] */
#define EPH_BUF_BASE_LO         0x060u /* byte address bits [31:6] in [31:6]; [5:0] read as zero */
#define EPH_BUF_BASE_HI         0x064u /* byte address bit [32] in [0] */
#define EPH_BUF_SIZE            0x068u /* buffer size in 64-byte bursts [26:0] */
#define EPH_PRE_COUNT           0x06Cu /* records kept before the trigger [27:0] */
#define EPH_POST_COUNT          0x070u /* records stored after the trigger record [27:0] */
#define EPH_AGE                 0x074u /* age_cap[11:0], cycles */
#define EPH_AGE_RESET           1000u
#define EPH_WATERMARK           0x078u /* high[6:0] low[14:8] batch_count[21:16] */
#define EPH_WATERMARK_RESET     0x00142840u /* high 64, low 40, batch_count 20 */
#define EPH_BATCH_TIME          0x07Cu /* time after which an unblocked read is due [15:0], cycles */
#define EPH_BATCH_TIME_RESET    320u
#define EPH_HASH_BG0            0x080u /* row mask for bank group bit 0 [15:0] */
#define EPH_HASH_BG1            0x084u
#define EPH_HASH_BG2            0x088u
#define EPH_HASH_BA0            0x08Cu
#define EPH_HASH_BA1            0x090u
#define EPH_IDLE                0x094u /* power-down idle [15:0], self-refresh idle [31:16], cycles */
#define EPH_UPDATE              0x098u /* phyupd_limit[11:0] ctrlupd_interval[31:16], cycles */
#define EPH_UPDATE_RESET        0x00000704u /* phyupd_limit 1796, controller updates off */
#define EPH_INIT_LEN            0x09Cu /* init table entries to play [6:0] */
#define EPH_T_POWER             0x0A0u /* tPD[7:0] tCSR[15:8] tCPDED[23:16] */
#define EPH_T_POWER_RESET       0x000C2412u /* tPD 18, tCSR 36, tCPDED 12 */
#define EPH_CAPTURE_AGE         0x0A4u /* capture_age_cap[11:0], cycles, at most age_cap */
#define EPH_CAPTURE_AGE_RESET   192u
#define EPH_ADMIT               0x0A8u /* batch_min[5:0] reads, read_headroom[14:8] records */
#define EPH_ADMIT_RESET         0x00000D14u /* batch_min 20, read_headroom 13 */
#define EPH_SCRUB_BASE          0x0ACu /* ECC build only: first burst address of the scrub range [26:0] */
#define EPH_SCRUB_SIZE          0x0B0u /* ECC build only: scrub range in bursts [26:0], 0 is empty */
#define EPH_SCRUB_INTERVAL      0x0B4u /* ECC build only: cycles between scrub line starts [23:0] */
#define EPH_SCRUB_INTERVAL_RESET 1024u
#define EPH_SCRUB_WAIT          0x0B8u /* ECC build only: cycles before a scrub read makes a read phase due [15:0] */
#define EPH_SCRUB_WAIT_RESET    2048u

/* status; reading a _LO word latches its _HI word until the next _LO read */
#define EPH_TRIG_ADDR_LO        0x100u
#define EPH_TRIG_ADDR_HI        0x104u
#define EPH_OLDEST_LO           0x108u
#define EPH_OLDEST_HI           0x10Cu
#define EPH_COMMIT_LO           0x110u
#define EPH_COMMIT_HI           0x114u
#define EPH_RECORDS_LO          0x118u /* records stored since ARM */
#define EPH_RECORDS_HI          0x11Cu
#define EPH_LOSS_TOTAL          0x120u
#define EPH_ORDER_ERRORS        0x124u
#define EPH_ORDER_STREAMS       0x128u /* sticky order error bit per stream */
#define EPH_LOSS_STREAM(n)      (0x140u + 4u * (n))
#define EPH_ROW_HITS            0x160u
#define EPH_ROW_MISSES          0x164u
#define EPH_ROW_CONFLICTS       0x168u
#define EPH_HOST_READS          0x16Cu
#define EPH_LAT_SUM_LO          0x170u
#define EPH_LAT_SUM_HI          0x174u
#define EPH_LAT_MAX             0x178u
#define EPH_REF_MAX_POSTPONE    0x17Cu
#define EPH_PD_ENTRIES          0x180u /* PDE commands issued */
#define EPH_SR_ENTRIES          0x184u /* SRE commands issued */

/* ECC build only; unmapped on the 32-bit build */
#define EPH_ECC_CORRECTED       0x188u /* correctable codewords found */
#define EPH_ECC_UNCORRECTABLE   0x18Cu /* uncorrectable and poisoned codewords found */
#define EPH_ECC_CE_ADDR         0x190u /* burst address of the first correctable codeword [26:0] */
#define EPH_ECC_CE_INFO         0x194u /* beat[3:0] syndrome[15:8] source[17:16] valid[31] */
#define EPH_ECC_UE_ADDR         0x198u /* burst address of the first uncorrectable codeword [26:0] */
#define EPH_ECC_UE_INFO         0x19Cu /* as EPH_ECC_CE_INFO, with poisoned[18] */
#define EPH_ECC_INFO_BEAT_MASK  0xFu
#define EPH_ECC_INFO_SYNDROME_SHIFT 8u
#define EPH_ECC_INFO_SOURCE_SHIFT 16u
#define EPH_ECC_INFO_SOURCE_MASK (0x3u << 16)
#define EPH_ECC_SOURCE_HOST     0u
#define EPH_ECC_SOURCE_RMW      1u /* read of a read-modify-write */
#define EPH_ECC_SOURCE_SCRUB    2u
#define EPH_ECC_INFO_POISONED   (1u << 18)
#define EPH_ECC_INFO_VALID      (1u << 31)
#define EPH_ECC_STATUS          0x1A0u
#define EPH_ECC_STATUS_FILL_BUSY (1u << 0)
#define EPH_ECC_STATUS_FILL_DONE (1u << 1) /* until the next FILL */
#define EPH_ECC_STATUS_SCRUB_BUSY (1u << 2)
#define EPH_ECC_STATUS_INJECT_ARMED (1u << 3)
#define EPH_SCRUB_POS           0x1A4u /* burst address of the current scrub line [26:0] */
#define EPH_SCRUB_PASSES        0x1A8u /* completed passes over the scrub range */
#define EPH_RMW_COUNT           0x1ACu /* read-modify-writes issued */

/* init table window: 64 entries of four words */
#define EPH_INIT_TABLE(n)       (0x400u + 16u * (n))
#define EPH_INIT_WORD_CMD       0x0u /* cmd[3:0] bg[6:4] bank[9:8], RD, WR and REFsb refused */
#define EPH_INIT_WORD_ADDR      0x4u /* address or data [17:0] */
#define EPH_INIT_WORD_WAIT      0x8u /* DRAM clocks before the next entry [15:0] */

/* decoded DFI command codes */
#define EPH_DFI_NOP             0u
#define EPH_DFI_ACT             1u
#define EPH_DFI_RD              2u
#define EPH_DFI_WR              3u
#define EPH_DFI_PRE             4u
#define EPH_DFI_PREAB           5u
#define EPH_DFI_REFAB           6u
#define EPH_DFI_REFSB           7u
#define EPH_DFI_MRW             8u
#define EPH_DFI_MRR             9u
#define EPH_DFI_MPC             10u
#define EPH_DFI_PDE             11u
#define EPH_DFI_PDX             12u
#define EPH_DFI_SRE             13u
#define EPH_DFI_SRX             14u

#endif
