// Shared parameters, record layouts and codes of the Balsam-OBB.
`ifndef OB_DEFS_VH
`define OB_DEFS_VH

// CONFIGURATION
// One configuration per build, chosen by OB_CFG_PNR or OB_CFG_FORMAL.
`ifdef OB_CFG_FORMAL
`define OB_INST        2
`define OB_INST_W      1
`define OB_ENGINES     2
`define OB_ENGINE_W    1
`define OB_LEVELS      4
`define OB_LEVEL_W     2
`define OB_PUB         2
`define OB_PUB_W       1
`define OB_BUCKETS     4
`define OB_BUCKET_W    2
`define OB_WAYS        4
`define OB_WAY_W       2
`define OB_CAM         2
`define OB_CAM_W       1
`define OB_PURGE       2
`define OB_PURGE_W     1
`define OB_FIFO        4
`define OB_FIFO_W      2
`define OB_REPLAY      2
`define OB_ROW_BANKS   1
`define OB_CHANNELS    2
`define OB_CHAN_W      1
`define OB_ROW_DEPTH_W 1
`elsif OB_CFG_PNR
`define OB_ENGINES     2
`define OB_ENGINE_W    1
`ifdef OB_CFG_PNR_REDUCED
// Reduced size for laying out the units past 40,000 cells alone, with one
// row bank so that the cold rows stay in macros
`define OB_INST        128
`define OB_INST_W      7
`define OB_LEVELS      4
`define OB_LEVEL_W     2
`define OB_PUB         2
`define OB_PUB_W       1
`define OB_WAYS        4
`define OB_WAY_W       2
`define OB_CAM         8
`define OB_CAM_W       3
`else
`define OB_INST        256
`define OB_INST_W      8
`define OB_LEVELS      64
`define OB_LEVEL_W     6
`define OB_PUB         32
`define OB_PUB_W       5
`define OB_WAYS        16
`define OB_WAY_W       4
`define OB_CAM         16
`define OB_CAM_W       4
`endif
`define OB_BUCKETS     1024
`define OB_BUCKET_W    10
`define OB_PURGE       8
`define OB_PURGE_W     3
`define OB_FIFO        512
`define OB_FIFO_W      9
`ifdef OB_CFG_PNR_REDUCED
`define OB_REPLAY      8
`define OB_ROW_BANKS   1
`define OB_ROW_DEPTH_W 6
`else
`define OB_REPLAY      16
`define OB_ROW_BANKS   16
`define OB_ROW_DEPTH_W 7
`endif
`define OB_CHANNELS    16
`define OB_CHAN_W      4
`else
`define OB_INST        2048
`define OB_INST_W      11
`define OB_ENGINES     8
`define OB_ENGINE_W    3
`define OB_LEVELS      64
`define OB_LEVEL_W     6
`define OB_PUB         32
`define OB_PUB_W       5
`define OB_BUCKETS     16384
`define OB_BUCKET_W    14
`define OB_WAYS        16
`define OB_WAY_W       4
`define OB_CAM         256
`define OB_CAM_W       8
`define OB_PURGE       16
`define OB_PURGE_W     4
`define OB_FIFO        512
`define OB_FIFO_W      9
`define OB_REPLAY      16
`define OB_ROW_BANKS   16
`define OB_CHANNELS    16
`define OB_CHAN_W      4
`define OB_ROW_DEPTH_W 10
`endif

// Buckets per order-table bank and instruments per row bank
`define OB_BANK_ROWS   (`OB_BUCKETS / 2)
`define OB_BANK_ROW_W  (`OB_BUCKET_W - 1)
`define OB_ROW_DEPTH   (`OB_INST / 2)

// Dead-incarnation masks of the purge table
`define OB_PURGE_MASK_W (`OB_PURGE * `OB_INC_VALS)

// Output queues and issue credits
`define OB_OUTQ        32
`define OB_OUTQ_W      5

// Beats of s_msg held in the stages ahead of the FIFO
`define OB_PRE_FIFO    3

// MESSAGE BEAT (s_msg_tdata)
`define OB_MSG_W       256
`define OB_MSG_TYPE    3:0
`define OB_MSG_CHAN    7:4
`define OB_MSG_SEQ     39:8
`define OB_MSG_INST    55:40
`define OB_MSG_SIDE    56
`define OB_MSG_ID      127:64
`define OB_MSG_PRICE   159:128
`define OB_MSG_QTY     191:160
`define OB_MSG_EPOCH   207:192

// Message types; 0 and 11 to 15 are reserved
`define OB_T_ADD       4'd1
`define OB_T_MODIFY    4'd2
`define OB_T_EXECUTE   4'd3
`define OB_T_CANCEL    4'd4
`define OB_T_DELETE    4'd5
`define OB_T_CLEAR     4'd6
`define OB_T_SNAP_BEGIN 4'd7
`define OB_T_SNAP_LEVEL 4'd8
`define OB_T_SNAP_END  4'd9
`define OB_T_EPOCH     4'd10

`define OB_SIDE_BID    1'b0
`define OB_SIDE_ASK    1'b1

// Reject reasons
`define OB_R_NONE      4'd0
`define OB_R_BAD_TYPE  4'd1
`define OB_R_SEQ_STALE 4'd2
`define OB_R_BAD_INST  4'd3
`define OB_R_DISABLED  4'd4
`define OB_R_PRICE_BAND 4'd5
`define OB_R_TICK      4'd6
`define OB_R_BAD_QTY   4'd7
`define OB_R_DUP_ORDER 4'd8
`define OB_R_UNKNOWN   4'd9
`define OB_R_TABLE_FULL 4'd10
`define OB_R_SNAP_STATE 4'd11
`define OB_REASONS     11

// INTERNAL OPERATION (issue bus, fixed layout in every configuration)
`define OB_OP_W        240
`define OB_OP_TYPE     3:0
`define OB_OP_REJ      7:4
`define OB_OP_IS_MSG   8
`define OB_OP_KIND     10:9
`define OB_OP_STALE    11
`define OB_OP_SIDE     12
`define OB_OP_INC      15:13
`define OB_OP_INST     31:16
`define OB_OP_BUCKET   47:32
`define OB_OP_BANK     32
`define OB_OP_CHAN     51:48
`define OB_OP_PATH     55:52
`define OB_OP_USE_OTAB 56
`define OB_OP_USE_ROW  57
`define OB_OP_GAP      58
`define OB_OP_WAIT     62:59  // cycles lost before the issue stage, saturating
`define OB_WAIT_W      4
`define OB_OP_EPOCH    79:64
`define OB_OP_SEQ      111:80
`define OB_OP_ID       175:112
`define OB_OP_PRICE    207:176
`define OB_OP_QTY      239:208

// Internal operation kinds (IS_MSG low)
`define OB_K_WALK      2'd0
`define OB_K_FILL      2'd1
`define OB_K_COPY      2'd2

// Path field: 0 is the cold path, e+1 is hot engine e
`define OB_PATH_COLD   4'd0

// Copy direction, in the type field of a COPY operation
`define OB_COPY_BIND   4'd0
`define OB_COPY_UNBIND 4'd1

// ORDER-TABLE DECISION (otab to book path, beside the operation)
`define OB_DEC_W       139
`define OB_DEC_REJ     3:0
`define OB_DEC_SIDE    4
`define OB_DEC_SUB_V   5
`define OB_DEC_SUB_CNT 6
`define OB_DEC_SUB_PRICE 38:7
`define OB_DEC_SUB_QTY 70:39
`define OB_DEC_ADD_V   71
`define OB_DEC_ADD_CNT 72
`define OB_DEC_ADD_PRICE 104:73
`define OB_DEC_ADD_QTY 136:105
`define OB_DEC_FAULT   137
`define OB_DEC_IN_CAM  138

// ORDER-TABLE SLOT (144 bits)
`define OB_SLOT_W      144
`define OB_SLOT_VALID  0
`define OB_SLOT_INC    3:1
`define OB_SLOT_ID     67:4
`define OB_SLOT_INST   78:68
`define OB_SLOT_SIDE   79
`define OB_SLOT_PRICE  111:80
`define OB_SLOT_QTY    143:112
`define OB_INC_W       3
`define OB_INC_VALS    8

// LEVEL ENTRY (80 bits) and SIDE STATE
`define OB_LVL_W       80
`define OB_LVL_PRICE   31:0
`define OB_LVL_QTY     63:32
`define OB_LVL_COUNT   79:64
`define OB_ROW_W       (`OB_LEVELS * `OB_LVL_W)
`define OB_SIDE_W      105
`define OB_SIDE_BCNT   18:0
`define OB_SIDE_BQTY   69:19
`define OB_SIDE_FAULT  70
`define OB_SIDE_PSTALE 71
`define OB_SIDE_RESCAN 72
`define OB_SIDE_BOUND  104:73
`define OB_BCNT_W      19
`define OB_BQTY_W      51

// SIDE REPORT (side datapath to the book path, one per operation)
`define OB_SRPT_W       215
`define OB_SRPT_REQUEST 0
`define OB_SRPT_FILLED  1
`define OB_SRPT_SUB_V   2
`define OB_SRPT_SUB_CNT 3
`define OB_SRPT_SUB_PRICE 35:4
`define OB_SRPT_SUB_QTY 67:36
`define OB_SRPT_ADD_V   68
`define OB_SRPT_ADD_CNT 69
`define OB_SRPT_ADD_PRICE 101:70
`define OB_SRPT_ADD_QTY 133:102
`define OB_SRPT_PUSH_V  134
`define OB_SRPT_PUSH_PRICE 166:135
`define OB_SRPT_PUSH_QTY 198:167
`define OB_SRPT_PUSH_CNT 214:199

// m_depth RECORD (384 bits)
`define OB_DREC_W      384
`define OB_DREC_KIND   2:0
`define OB_DREC_SIDE   3
`define OB_DREC_REASON 7:4
`define OB_DREC_TYPE   11:8
`define OB_DREC_CHAN   15:12
`define OB_DREC_INST   31:16
`define OB_DREC_EPOCH  47:32
`define OB_DREC_SEQ    79:48
`define OB_DREC_CHG0   96
`define OB_CHG_W       96
`define OB_CHG_OP      1:0
`define OB_CHG_INDEX   15:8
`define OB_CHG_PRICE   47:16
`define OB_CHG_QTY     79:48
`define OB_CHG_COUNT   95:80

`define OB_KIND_LEVEL  3'd0
`define OB_KIND_CLEAR  3'd1
`define OB_KIND_INFO   3'd2
`define OB_KIND_REJECT 3'd3
`define OB_KIND_FILL   3'd4

`define OB_CHG_NONE    2'd0
`define OB_CHG_INSERT  2'd1
`define OB_CHG_UPDATE  2'd2
`define OB_CHG_DELETE  2'd3

// m_bbo RECORD and read-port answer (256 bits)
`define OB_BREC_W      256
`define OB_BREC_INST   15:0
`define OB_BREC_EPOCH  31:16
`define OB_BREC_CHAN   35:32
`define OB_BREC_STALE  36
`define OB_BREC_CROSSED 37
`define OB_BREC_LOCKED 38
`define OB_BREC_DINC   39
`define OB_BREC_BID_V  40
`define OB_BREC_ASK_V  41
`define OB_BREC_SEQ    79:48
`define OB_BREC_BID_PRICE 111:80
`define OB_BREC_BID_QTY 143:112
`define OB_BREC_ASK_PRICE 175:144
`define OB_BREC_ASK_QTY 207:176

// DIRECTORY ENTRY (per copy)
`define OB_DIR_W       171
`define OB_DIR_EN      0
`define OB_DIR_HOT     1
`define OB_DIR_CHAN    5:2
`define OB_DIR_BAND_LO 37:6
`define OB_DIR_BAND_HI 69:38
`define OB_DIR_TICK    101:70
`define OB_DIR_SHIFT   106:102
`define OB_DIR_INV     138:107
`define OB_DIR_LIMIT   170:139

// CSR ADDRESS MAP (byte addresses)
`define OB_CSR_AW      12
`define OB_A_ID        12'h000
`define OB_A_CONTROL   12'h004
`define OB_A_STATUS    12'h008
`define OB_A_INST_COUNT 12'h00C
`define OB_A_HASH_KEY0 12'h010
`define OB_A_HASH_KEY1 12'h014
`define OB_A_HASH_KEY2 12'h018
`define OB_A_HASH_KEY3 12'h01C
`define OB_A_DIR_INDEX 12'h020
`define OB_A_DIR_CTRL  12'h024
`define OB_A_DIR_BAND_LO 12'h028
`define OB_A_DIR_BAND_HI 12'h02C
`define OB_A_DIR_TICK  12'h030
`define OB_A_DIR_CMD   12'h034
`define OB_A_DIR_STATUS 12'h038
`define OB_A_DIR_PENDING 12'h03C
`define OB_A_RB_CTRL   12'h040
`define OB_A_RB_BAND_LO 12'h044
`define OB_A_RB_BAND_HI 12'h048
`define OB_A_RB_TICK   12'h04C
`define OB_A_EPOCH     12'h050
`define OB_A_OCCUPANCY 12'h054
`define OB_A_FIFO_LEVEL 12'h058
`define OB_A_CAM_HWM   12'h05C
`define OB_A_FAULT     12'h060
`define OB_A_IRQ_STATUS 12'h064
`define OB_A_IRQ_ENABLE 12'h068
`define OB_A_SEQ_SYNC  12'h070
`define OB_A_REJ_BASE  12'h080
`define OB_A_BIND_BASE 12'h0C0
`define OB_A_MIGR_STATUS 12'h0E0
`define OB_A_MIGR_COUNT 12'h0E4
`define OB_A_MIGR_WORST 12'h0E8
`define OB_A_RESCAN_STATUS 12'h0F0
`define OB_A_RESCAN_COUNT 12'h0F4
`define OB_A_RESCAN_ABORT 12'h0F8
`define OB_A_SEQ_BASE  12'h100
`define OB_A_FAULT_COUNT 12'h06C
`define OB_A_STALE_COUNT 12'h074
`define OB_A_COUNT_CLEAR 12'h078
`define OB_A_COUNT_HIGH 12'h07C
`define OB_A_ORDER_COUNT 12'h0AC
`define OB_A_ACC_BASE  12'h140
`define OB_A_GAP_BASE  12'h180

// Integrity-fault causes, FAULT bits 20:16
`define OB_CAUSES      5
`define OB_CAUSE_LEVEL_OVER 0
`define OB_CAUSE_LEVEL_UNDER 1
`define OB_CAUSE_BEYOND_OVER 2
`define OB_CAUSE_BEYOND_UNDER 3
`define OB_CAUSE_DUP_KEY 4

// Orders held by the order table, ways and CAM
`define OB_ORDER_W     19

`define OB_ID_VALUE    32'h4F42_0100

`endif
