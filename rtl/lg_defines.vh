// Lagos-EGR shared widths, encodings, fields and states
`ifndef LG_DEFINES_VH
`define LG_DEFINES_VH

// The formatter would drop the value column's alignment
// verilog_format: off

// Build options
`ifndef LG_HAS_CACHE
`define LG_HAS_CACHE 1
`endif
`ifndef LG_HAS_UPDATE
`define LG_HAS_UPDATE 1
`endif

// Sizes
`define LG_NUM_QUEUES      16
`define LG_QUEUE_W         4
`define LG_NUM_TABLES      64
`define LG_TABLE_W         6
`define LG_NUM_JOBS        32
`define LG_JOB_W           5
`define LG_NUM_LANES       8
`define LG_LANE_W          3
`define LG_WIN_SLOTS       64
`define LG_WIN_W           6
`define LG_NUM_ENTRIES     512
`define LG_ENTRY_W         9
`define LG_NUM_CHUNKS      512
`define LG_CHUNK_W         9
`define LG_LAND_BEATS      1024
`define LG_LAND_ADDR_W     10
`define LG_WAITER_W        11
`define LG_NUM_USLOTS      8
`define LG_USLOT_W         3
`define LG_ROW_W           32
`define LG_ROWS_W          33
`define LG_DIM_W           11
`define LG_GROUP_W         4
`define LG_NUM_GROUPS      16
`define LG_BEATS_W         7
`define LG_BAG_W           32
`define LG_BAGLEN_W        17
`define LG_POS_W           32
`define LG_GEN_W           16
`define LG_KEY_W           39
`define LG_REFCNT_W        6
`define LG_STAGE_PER_QUEUE 8

// Row cache geometry
`define LG_CACHE_SETS      128
`define LG_CACHE_SET_W     7
`define LG_CACHE_WAYS      4
`define LG_CACHE_WAY_W     2
`define LG_CACHE_LINE_BEATS 8
`define LG_CACHE_COPY_BACKLOG 2

// Update unit: one 4 KB buffer of 16-lane FP32 words per slot
`define LG_UPD_LANES       16
`define LG_UPD_BUF_WORDS   64
`define LG_UPD_BUF_W       6
`define LG_UPD_COUNT_W     32

// Buses
`define LG_ADDR_W          64
`define LG_DATA_W          512
`define LG_STRB_W          64
`define LG_RD_ID_W         6
`define LG_WR_ID_W         4
`define LG_AXIL_ADDR_W     16
`define LG_AXIL_DATA_W     32
`define LG_TUSER_W         72
`define LG_LANES           64
`define LG_LANE_DATA_W     2048
`define LG_CHUNK_DATA_W    1024
`define LG_SR_TAG_W        8
`define LG_SR_CLIENT_W     2

// AXI constants
`define LG_AXI_BURST_INCR  2'd1
`define LG_AXI_SIZE_64B    3'd6
`define LG_AXI_RESP_OKAY   2'd0
`define LG_AXI_RESP_EXOKAY 2'd1
`define LG_AXI_RESP_SLVERR 2'd2
`define LG_AXI_RESP_DECERR 2'd3

// Longest result or update burst on the write port
`define LG_WR_BURST_BEATS  16

// Write IDs by traffic class
`define LG_WID_RESULT      4'd0
`define LG_WID_ERROR       4'd1
`define LG_WID_COMPLETION  4'd2
`define LG_WID_UPDATE      4'd3

// Stream-read clients
`define LG_SR_QUEUE        2'd0
`define LG_SR_INDEX        2'd1
`define LG_SR_UPDATE       2'd2

// Row formats
`define LG_FMT_W           3
`define LG_FMT_FP32        3'd0
`define LG_FMT_BF16        3'd1
`define LG_FMT_FP16        3'd2
`define LG_FMT_FP8         3'd3
`define LG_FMT_INT8        3'd4
`define LG_FMT_INT4        3'd5

// Job operations and modes
`define LG_OP_GATHER       1'b0
`define LG_OP_UPDATE       1'b1
`define LG_POOL_SUM        2'd0
`define LG_POOL_MEAN       2'd1
`define LG_POOL_WSUM       2'd2
`define LG_POOL_MAX        2'd3
`define LG_OOB_ERROR       2'd0
`define LG_OOB_SKIP        2'd1
`define LG_OOB_CLAMP       2'd2
`define LG_OPT_SGD         1'b0
`define LG_OPT_ADAGRAD     1'b1

// Job descriptor (128 bytes, bit offsets)
`define LG_JD_W            1024
`define LG_JD_OP           0
`define LG_JD_TABLE        8
`define LG_JD_FLAGS        16
`define LG_JD_F_FENCE      16
`define LG_JD_F_IDX64      17
`define LG_JD_F_RELAXED    18
`define LG_JD_F_OUT_BF16   19
`define LG_JD_F_OUT_STREAM 20
`define LG_JD_POOL         24
`define LG_JD_OOB          26
`define LG_JD_OPT          28
`define LG_JD_TAG          32
`define LG_JD_PAD          64
`define LG_JD_BAGS         128
`define LG_JD_NUM_IDX      160
`define LG_JD_IDX_BASE     192
`define LG_JD_OFF_BASE     256
`define LG_JD_WGT_BASE     320
`define LG_JD_OUT_BASE     384
`define LG_JD_OUT_STRIDE   448
`define LG_JD_ERR_BASE     512
`define LG_JD_STATE_BASE   576
`define LG_JD_LR           640
`define LG_JD_EPS          672

// Table descriptor as stored
`define LG_TD_W            160
`define LG_TD_BASE         0
`define LG_TD_ROWS         64
`define LG_TD_DIM          97
`define LG_TD_FMT          108
`define LG_TD_STRIDE       111
`define LG_TD_CACHE        143
`define LG_TD_GEN          144

// Job slot record, one per job slot
`define LG_JI_W            818
`define LG_JI_VALID        0
`define LG_JI_OP           1
`define LG_JI_TABLE        2
`define LG_JI_GEN_SLOT     8
`define LG_JI_GEN          9
`define LG_JI_TAG          25
`define LG_JI_IDX64        57
`define LG_JI_RELAXED      58
`define LG_JI_OUT_BF16     59
`define LG_JI_OUT_STREAM   60
`define LG_JI_POOL         61
`define LG_JI_OOB          63
`define LG_JI_OPT          65
`define LG_JI_PAD          66
`define LG_JI_BAGS         130
`define LG_JI_NUM_IDX      162
`define LG_JI_IDX_BASE     194
`define LG_JI_OFF_BASE     258
`define LG_JI_WGT_BASE     322
`define LG_JI_OUT_BASE     386
`define LG_JI_OUT_STRIDE   450
`define LG_JI_ERR_BASE     482
`define LG_JI_STATE_BASE   546
`define LG_JI_LR           610
`define LG_JI_EPS          642
`define LG_JI_TBL_BASE     674
`define LG_JI_TBL_ROWS     738
`define LG_JI_TBL_DIM      771
`define LG_JI_TBL_FMT      782
`define LG_JI_TBL_STRIDE   785
`define LG_JI_TBL_CACHE    817

// Job context slices. Admission composes the job record above and each unit
// stores only its own slice of it, in the same cycle, at the slot written.

// lg_index
`define LG_XI_W            359
`define LG_XI_IDX_BASE     0
`define LG_XI_OFF_BASE     64
`define LG_XI_WGT_BASE     128
`define LG_XI_PAD          192
`define LG_XI_NUM_IDX      256
`define LG_XI_TBL_ROWS     288
`define LG_XI_TBL_DIM      321
`define LG_XI_TBL_FMT      332
`define LG_XI_BASE_LO      335
`define LG_XI_STRIDE_LO    341
`define LG_XI_TABLE        347
`define LG_XI_GEN_SLOT     353
`define LG_XI_IDX64        354
`define LG_XI_POOL         355
`define LG_XI_OOB          357

// lg_assemble
`define LG_XA_W            27
`define LG_XA_BASE_LO      0
`define LG_XA_STRIDE_LO    6
`define LG_XA_TBL_DIM      12
`define LG_XA_TBL_FMT      23
`define LG_XA_RELAXED      26

// lg_reduce
`define LG_XR_W            13
`define LG_XR_POOL         0
`define LG_XR_TBL_DIM      2

// lg_output
`define LG_XO_W            205
`define LG_XO_OUT_BASE     0
`define LG_XO_ERR_BASE     64
`define LG_XO_OUT_STRIDE   128
`define LG_XO_TAG          160
`define LG_XO_TBL_DIM      192
`define LG_XO_OUT_BF16     203
`define LG_XO_OUT_STREAM   204

// lg_update
`define LG_XU_W            506
`define LG_XU_IDX_BASE     0
`define LG_XU_GRAD_BASE    64
`define LG_XU_STATE_BASE   128
`define LG_XU_TBL_BASE     192
`define LG_XU_PAD          256
`define LG_XU_NUM_IDX      320
`define LG_XU_LR           352
`define LG_XU_EPS          384
`define LG_XU_TBL_STRIDE   416
`define LG_XU_TBL_ROWS     448
`define LG_XU_TBL_DIM      481
`define LG_XU_TBL_FMT      492
`define LG_XU_TABLE        495
`define LG_XU_GEN_SLOT     501
`define LG_XU_IDX64        502
`define LG_XU_OOB          503
`define LG_XU_OPT          505

// Completion record (32 bytes, bit offsets)
`define LG_CR_W            256
`define LG_CR_TAG          0
`define LG_CR_STATUS       32
`define LG_CR_REJECT       40
`define LG_CR_QUEUE        48
`define LG_CR_TABLE        56
`define LG_CR_GEN          64
`define LG_CR_GEN_SLOT     80
`define LG_CR_BAGS         96
`define LG_CR_ERR_BAGS     128

`define LG_CS_OK           8'd0
`define LG_CS_ERRORS       8'd1
`define LG_CS_REJECTED     8'd2
`define LG_CS_ABORTED      8'd3

// Reject causes
`define LG_RJ_NONE         8'd0
`define LG_RJ_TABLE        8'd1
`define LG_RJ_FIELD        8'd2
`define LG_RJ_ALIGN        8'd3
`define LG_RJ_FORMAT       8'd4
`define LG_RJ_NO_UPDATE    8'd5

// Error record (16 bytes, bit offsets)
`define LG_ER_W            128
`define LG_ER_TAG          0
`define LG_ER_BAG          32
`define LG_ER_CAUSE        64
`define LG_ER_RESP         72
`define LG_ER_QUEUE        80
`define LG_ER_POS          96

// Bag error causes
`define LG_EC_W            3
`define LG_EC_NONE         3'd0
`define LG_EC_OOB          3'd1
`define LG_EC_MALFORMED    3'd2
`define LG_EC_ROW_READ     3'd3
`define LG_EC_INDEX_READ   3'd4
`define LG_EC_WRITE        3'd5
`define LG_EC_ABORTED      3'd6

// Queue states
`define LG_QS_W            3
`define LG_QS_IDLE         3'd0
`define LG_QS_RUNNING      3'd1
`define LG_QS_PAUSED       3'd2
`define LG_QS_DRAINING     3'd3
`define LG_QS_ERROR        3'd4
`define LG_QS_ABORTING     3'd5
`define LG_QS_ABORTED      3'd6

// Queue commands
`define LG_QC_W            3
`define LG_QC_NONE         3'd0
`define LG_QC_RESUME       3'd1
`define LG_QC_PAUSE        3'd2
`define LG_QC_DRAIN        3'd3
`define LG_QC_ABORT        3'd4

// Queue error causes
`define LG_QE_NONE         8'd0
`define LG_QE_DESC_READ    8'd1
`define LG_QE_CMPL_WRITE   8'd2

// Table commands and results
`define LG_TC_W            2
`define LG_TC_NONE         2'd0
`define LG_TC_DEFINE       2'd1
`define LG_TC_ACTIVATE     2'd2
`define LG_TC_INVALIDATE   2'd3
`define LG_TR_W            4
`define LG_TR_OK           4'd0
`define LG_TR_BUSY         4'd1
`define LG_TR_INVALID      4'd2
`define LG_TR_NOT_DEFINED  4'd3

// Interrupt status bits
`define LG_IRQ_QERR        16
`define LG_IRQ_TBL_DONE    17
`define LG_IRQ_RETIRE      18
`define LG_IRQ_ABORT_DONE  19
`define LG_IRQ_W           20

// Tracker entry states
`define LG_TS_W            3
`define LG_TS_FREE         3'd0
`define LG_TS_WAIT_WRITE   3'd1
`define LG_TS_FETCHING     3'd2
`define LG_TS_LANDED       3'd3
`define LG_TS_ERROR        3'd4

// Per-queue configuration vector from the registers
`define LG_QCFG_W          174
`define LG_QCFG_SQ_BASE    0
`define LG_QCFG_SQ_LOG2    64
`define LG_QCFG_SQ_TAIL    69
`define LG_QCFG_CQ_BASE    85
`define LG_QCFG_CQ_LOG2    149
`define LG_QCFG_CQ_HEAD    154
`define LG_QCFG_WEIGHT     170

// Register offsets
`define LG_REG_ID            16'h0000
`define LG_REG_CAPS          16'h0004
`define LG_REG_STATUS        16'h0008
`define LG_REG_IRQ_STATUS    16'h0010
`define LG_REG_IRQ_ENABLE    16'h0014
`define LG_REG_RETIRED_LO    16'h0020
`define LG_REG_RETIRED_HI    16'h0024
`define LG_REG_TBL_BASE_LO   16'h0100
`define LG_REG_TBL_BASE_HI   16'h0104
`define LG_REG_TBL_ROWS_LO   16'h0108
`define LG_REG_TBL_ROWS_HI   16'h010C
`define LG_REG_TBL_DIM       16'h0110
`define LG_REG_TBL_FMT       16'h0114
`define LG_REG_TBL_STRIDE    16'h0118
`define LG_REG_TBL_GEN       16'h011C
`define LG_REG_INV_FIRST     16'h0120
`define LG_REG_INV_COUNT_LO  16'h0124
`define LG_REG_INV_COUNT_HI  16'h0128
`define LG_REG_TBL_CMD       16'h0130
`define LG_REG_TBL_CMD_STAT  16'h0134
`define LG_REG_TBL_SEL       16'h0140
`define LG_REG_TBL_INFO      16'h0144
`define LG_REG_TBL_REFCNT    16'h0148
`define LG_REG_TBL_GENS      16'h014C
`define LG_REG_QUEUE_BASE    16'h1000
`define LG_REG_QUEUE_STRIDE  16'h0040
`define LG_REG_Q_SQ_BASE_LO  6'h00
`define LG_REG_Q_SQ_BASE_HI  6'h04
`define LG_REG_Q_SQ_SIZE     6'h08
`define LG_REG_Q_SQ_TAIL     6'h0C
`define LG_REG_Q_SQ_HEAD     6'h10
`define LG_REG_Q_CQ_BASE_LO  6'h14
`define LG_REG_Q_CQ_BASE_HI  6'h18
`define LG_REG_Q_CQ_SIZE     6'h1C
`define LG_REG_Q_CQ_TAIL     6'h20
`define LG_REG_Q_CQ_HEAD     6'h24
`define LG_REG_Q_CMD         6'h28
`define LG_REG_Q_STATUS      6'h2C
`define LG_REG_Q_WEIGHT      6'h30
`define LG_ID_VALUE          32'h4C475231

// verilog_format: on

`endif
