// Pamplona-VLC shared constants
`ifndef PVL_DEFS_VH
`define PVL_DEFS_VH

// Frame format
`define PVL_NFFT              1024
`define PVL_NHALF             512
`define PVL_CP_LEN            64
`define PVL_SYM_LEN           1088
`define PVL_HDR_EXT_LEN       1152
`define PVL_HDR_SLOT_LEN      2176
`define PVL_SHORT_LEN         1088
`define PVL_GUARD_MIN         4352
`define PVL_MAX_DATA_SYMBOLS  2000
`define PVL_NUM_PILOTS        16
`define PVL_PILOT_FIRST       17
`define PVL_PILOT_SPACING     32
`define PVL_HDR_BITS          64
`define PVL_HDR_COPIES_DCO    7
`define PVL_HDR_COPIES_ACO    3
`define PVL_HDR_VERSION       4'd1
`define PVL_MAX_BITS          10

// Offsets from the first training body (raw samples at the ADC)
`define PVL_OFS_TRAIN2_BODY   1088
`define PVL_OFS_HDR_BODY      3264
`define PVL_OFS_DATA0_BODY    4352
`define PVL_OFS_PREAMBLE      (-1152)

// Widths
`define PVL_ADC_W             12
`define PVL_SAMPLE_W          16
`define PVL_INDEX_W           32
`define PVL_TIMEBASE_W        64
`define PVL_GAIN_W            6
`define PVL_BIN_W             16
`define PVL_LLR_W             8
`define PVL_LLR_LANES         8
`define PVL_SYMNUM_W          11
`define PVL_CYCLE_W           16
`define PVL_K_W               9

// Symbol types carried in the symbol tag
`define PVL_TYPE_W            3
`define PVL_TYPE_TRAIN1       3'd0
`define PVL_TYPE_TRAIN2       3'd1
`define PVL_TYPE_HEADER       3'd2
`define PVL_TYPE_DATA         3'd3
`define PVL_TYPE_FLUSH        3'd4
`define PVL_TYPE_DISCARD      3'd5

// Symbol tag fields
`define PVL_STAG_W            49
`define PVL_STAG_EPOCH        0
`define PVL_STAG_FRAME        2:1
`define PVL_STAG_TYPE         5:3
`define PVL_STAG_SYMBOL       16:6
`define PVL_STAG_BULK         32:17
`define PVL_STAG_RELEASE      48:33

// LLR stream sideband
`define PVL_LLR_TUSER_W       16
`define PVL_TUSER_HEADER      0
`define PVL_TUSER_SOS         1
`define PVL_TUSER_EOS         2
`define PVL_TUSER_ABORT       3
`define PVL_TUSER_SYMBOL      14:4
`define PVL_LLR_BUF_BEATS     640

// Report stream
`define PVL_RPT_TUSER_W       1
`define PVL_RPT_BEATS         134
`define PVL_RPT_FIXED_BEATS   6

// Report status bits
`define PVL_ST_HDR_OK         0
`define PVL_ST_CRC_ERR        1
`define PVL_ST_FIELD_ERR      2
`define PVL_ST_LLR_DROP       3
`define PVL_ST_ABORTED        4
`define PVL_ST_NO_STATS       5
`define PVL_ST_HDR_TIMEOUT    6

// Header scrambling sequence seed
`define PVL_HDR_SCRAMBLE_SEED 9'h1A3

// Effective SNR, unsigned float: zero when the exponent is zero, otherwise
// (1 + FRAC / 2^11) x 2^(EXP - PVL_SNR_BIAS)
`define PVL_SNR_W             16
`define PVL_SNR_EXP           15:11
`define PVL_SNR_FRAC          10:0
`define PVL_SNR_FRAC_W        11
`define PVL_SNR_BIAS          8

// Configuration bus fields (shadowed registers, committed together)
`define PVL_CFG_W             276
`define PVL_CFG_ADC_OFFSET    11:0
`define PVL_CFG_GAIN_DELAY    19:12
`define PVL_CFG_SETTLE        27:20
`define PVL_CFG_AGC_EN        28
`define PVL_CFG_MANUAL_CODE   34:29
`define PVL_CFG_AGC_TARGET    50:35
`define PVL_CFG_AGC_MIN_CODE  56:51
`define PVL_CFG_AGC_MAX_CODE  62:57
`define PVL_CFG_SAT_LIMIT     78:63
`define PVL_CFG_DET_THRESH    94:79
`define PVL_CFG_DET_RELEASE   110:95
`define PVL_CFG_XCORR_THRESH  126:111
`define PVL_CFG_LUT_EN        127
`define PVL_CFG_LUT_BANK      128
`define PVL_CFG_LUT_BIAS      144:129
`define PVL_CFG_FINE_REF      160:145
`define PVL_CFG_BACKOFF       166:161
`define PVL_CFG_SCO_KP        182:167
`define PVL_CFG_SCO_KI        198:183
`define PVL_CFG_SMOOTH        201:199
`define PVL_CFG_CAL_EN        202
`define PVL_CFG_CLIP_LOW      218:203
`define PVL_CFG_CLIP_HIGH     234:219
`define PVL_CFG_BIAS          250:235
`define PVL_CFG_LLR_SCALE     266:251
`define PVL_CFG_TABLE_BANK    267
`define PVL_CFG_MMSE_EN       268
`define PVL_CFG_SCO_EN        269
`define PVL_CFG_TRACK_DEPTH   275:270

// TIA gain table (64 entries of 16 bits, unsigned Q2.14)
`define PVL_TIA_ENTRIES       64
`define PVL_TIA_W             16
`define PVL_TIA_BUS_W         1024

// Register addresses (byte offsets)
`define PVL_APB_ADDR_W        16
`define PVL_REG_ID            16'h0000
`define PVL_REG_BUILD         16'h0004
`define PVL_REG_CTRL          16'h0008
`define PVL_REG_STATUS        16'h000C
`define PVL_REG_IRQ_STATUS    16'h0010
`define PVL_REG_IRQ_ENABLE    16'h0014
`define PVL_REG_VERSION       16'h0018
`define PVL_REG_CNT_FRAMES    16'h0020
`define PVL_REG_CNT_HDR_ERR   16'h0024
`define PVL_REG_CNT_LLR_DROP  16'h0028
`define PVL_REG_CNT_RPT_DROP  16'h002C
`define PVL_REG_CNT_FALSE     16'h0030
`define PVL_REG_CNT_REJECT    16'h0034
`define PVL_REG_CNT_NO_STATS  16'h0038
`define PVL_REG_SAT_TOTAL     16'h003C
`define PVL_REG_SAT_FRAME     16'h0040
`define PVL_REG_SLIPS         16'h0044
`define PVL_REG_INSERTS       16'h0048
`define PVL_REG_GAIN_NOW      16'h004C
`define PVL_REG_BACKGROUND    16'h0050
`define PVL_REG_AMBIENT       16'h0054
`define PVL_REG_SCO_RATE      16'h0058
`define PVL_REG_FINE_OFFSET   16'h005C
`define PVL_REG_STAMP_LO      16'h0060
`define PVL_REG_STAMP_HI      16'h0064
`define PVL_REG_CNT_CAND_DROP 16'h0068
`define PVL_REG_ADC_OFFSET    16'h0100
`define PVL_REG_GAIN_TIMING   16'h0104
`define PVL_REG_AGC_CTRL      16'h0108
`define PVL_REG_AGC_TARGET    16'h010C
`define PVL_REG_AGC_LIMITS    16'h0110
`define PVL_REG_DET_THRESH    16'h0114
`define PVL_REG_XCORR_THRESH  16'h0118
`define PVL_REG_LUT_CTRL      16'h011C
`define PVL_REG_LUT_BIAS      16'h0120
`define PVL_REG_FINE_REF      16'h0124
`define PVL_REG_BACKOFF       16'h0128
`define PVL_REG_SCO_GAINS     16'h012C
`define PVL_REG_CHEST_CTRL    16'h0130
`define PVL_REG_CLIP_LEVELS   16'h0134
`define PVL_REG_BIAS          16'h0138
`define PVL_REG_LLR_SCALE     16'h013C
`define PVL_REG_TABLE_BANK    16'h0140
`define PVL_REG_EQ_CTRL       16'h0144
`define PVL_WIN_TIA_BASE      16'h0200
`define PVL_WIN_CAL_BASE      16'h0300
`define PVL_WIN_LUT_BASE      16'h4000
`define PVL_WIN_TABLE_BASE    16'h8000

// Event counters of the register file, by index
`define PVL_COUNTERS          10
`define PVL_COUNT_FRAMES      0
`define PVL_COUNT_HDR_ERR     1
`define PVL_COUNT_LLR_DROP    2
`define PVL_COUNT_RPT_DROP    3
`define PVL_COUNT_FALSE       4
`define PVL_COUNT_REJECT      5
`define PVL_COUNT_NO_STATS    6
`define PVL_COUNT_SLIPS       7
`define PVL_COUNT_INSERTS     8
`define PVL_COUNT_CAND_DROP   9

// Link phase calibration table (64 entries of 16 bits, signed)
`define PVL_CAL_ENTRIES       64
`define PVL_CAL_W             16
`define PVL_CAL_BUS_W         1024

// Reset values that differ between the builds
`define PVL_XCORR_RESET_DCO   16'h4000
`define PVL_XCORR_RESET_ACO   16'h1800

// RAM windows
`define PVL_LUT_ENTRIES       1024
`define PVL_LUT_ADDR_W        10
`define PVL_LUT_DATA_W        32
`define PVL_TABLE_WORDS       256
`define PVL_TABLE_ADDR_W      8
`define PVL_TABLE_ENTRY_W     4

`define PVL_ID_VALUE          32'h50564C01
`define PVL_VERSION_MAJOR     8'd1
`define PVL_VERSION_MINOR     8'd0
`define PVL_L_FIX             4096

// Pipeline latencies in clocks
`define PVL_LAT_AFE           5
`define PVL_LAT_DET           7
`define PVL_LAT_BUF           2
`define PVL_LAT_LUT           9
`define PVL_RECIP_LAT         6
`define PVL_CORDIC_LAT        19

`endif
