// Obihiro-PUSCH shared definitions
`ifndef PUD_DEFS_VH
`define PUD_DEFS_VH

// Build selection
`ifdef PUD_SMALL
`define PUD_ENGINES 1
`define PUD_LLR_LANES 8
`else
`define PUD_ENGINES 2
`define PUD_LLR_LANES 16
`endif
`define PUD_Z_LANES 384
`define PUD_UCI_LANES 32

// Soft value widths
`define PUD_LLR_W 8
`define PUD_APP_W 10
`define PUD_MSG_W 8
`define PUD_LLR_MAX 8'sd127
`define PUD_LLR_MIN -8'sd127

// Code and job limits
`define PUD_SLOTS 16
`define PUD_SLOT_W 4
`define PUD_TAG_W 16
`define PUD_ADDR_W 40
`define PUD_A_W 21
`define PUD_C_W 8
`define PUD_K_W 14
`define PUD_NCB_W 15
`define PUD_E_W 21
`define PUD_RE_W 12
`define PUD_SYM_LLR_W 17
`define PUD_ZC_W 9
`define PUD_ITER_W 6
`define PUD_OFFSET_W 4
`define PUD_ROWS_W 6
`define PUD_SYMBOLS 14

// HARQ memory lines
`define PUD_LINE_LLRS 32
`define PUD_LINE_W 256
`define PUD_NLINES_W 10
`define PUD_CB_STRIDE_BYTES 25600
`define PUD_CB_STRIDE4_BYTES 12800
`define PUD_HARQ_ID_W 5
`define PUD_HARQ_BURST 16

// Descriptor ring
`define PUD_DESC_BYTES 512
`define PUD_DESC_DATA_W 64
`define PUD_DESC_ID_W 4

// AXI codes
`define PUD_AXI_RESP_OKAY 2'b00
`define PUD_AXI_RESP_SLVERR 2'b10
`define PUD_AXI_BURST_INCR 2'b01

// Encodings
`define PUD_BG1 1'b0
`define PUD_BG2 1'b1
`define PUD_CRC_24B 2'd0
`define PUD_CRC_24A 2'd1
`define PUD_CRC_16 2'd2
`define PUD_UCI_NONE 2'd0
`define PUD_UCI_SMALL 2'd1
`define PUD_UCI_RM 2'd2
`define PUD_UCI_POLAR 2'd3
`define PUD_RM_REPEAT 2'd0
`define PUD_RM_PUNCTURE 2'd1
`define PUD_RM_SHORTEN 2'd2
`define PUD_STOP_LIMIT 2'd0
`define PUD_STOP_SYNDROME 2'd1
`define PUD_STOP_CRC 2'd2
`define PUD_STOP_DEADLINE 2'd3

// Per-job error flags
`define PUD_ERR_W 8
`define PUD_ERR_DESC 0
`define PUD_ERR_FRAME 1
`define PUD_ERR_HARQ_AXI 2
`define PUD_ERR_DESC_AXI 3
`define PUD_ERR_ABORT 4

// Ingest job record: front end to ingest, forwarded to the demultiplexer
`define PUD_IJOB_SLOT 3:0
`define PUD_IJOB_TAG 19:4
`define PUD_IJOB_CINIT 50:20
`define PUD_IJOB_BYPASS 51
`define PUD_IJOB_DRAIN 52
`define PUD_IJOB_PART1 53
`define PUD_IJOB_ULSCH 54
`define PUD_IJOB_ACK_SMALL 55
`define PUD_IJOB_QM 59:56
`define PUD_IJOB_NL 62:60
`define PUD_IJOB_NSYM 66:63
`define PUD_IJOB_LLR_PER_RE 72:67
`define PUD_IJOB_TOTAL_LLR 93:73
`define PUD_IJOB_W 94

// Symbol record: front end to ingest, forwarded to the demultiplexer
`define PUD_SREC_NLLR 16:0
`define PUD_SREC_NRE 28:17
`define PUD_SREC_RSV_CNT 40:29
`define PUD_SREC_RSV_D 52:41
`define PUD_SREC_ACK_CNT 64:53
`define PUD_SREC_ACK_D 76:65
`define PUD_SREC_CSI1_CNT 88:77
`define PUD_SREC_CSI1_D 100:89
`define PUD_SREC_CSI2_CNT 112:101
`define PUD_SREC_CSI2_D 124:113
`define PUD_SREC_HOP 125
`define PUD_SREC_DMRS 126
`define PUD_SREC_LAST 127
`define PUD_SREC_W 128

// UCI job record: front end to one UCI rate recovery instance
`define PUD_UJOB_SLOT 3:0
`define PUD_UJOB_TAG 19:4
`define PUD_UJOB_MODE 21:20
`define PUD_UJOB_OBITS 32:22
`define PUD_UJOB_ETOTAL 53:33
`define PUD_UJOB_TWO_SEG 54
`define PUD_UJOB_NLOG2 58:55
`define PUD_UJOB_ESEG 72:59
`define PUD_UJOB_RM_TYPE 74:73
`define PUD_UJOB_TRI_T 82:75
`define PUD_UJOB_QM 86:83
`define PUD_UJOB_DROP 87
`define PUD_UJOB_W 88

// UL-SCH job record: front end to UL-SCH rate recovery
`define PUD_LJOB_SLOT 3:0
`define PUD_LJOB_QM 7:4
`define PUD_LJOB_C 15:8
`define PUD_LJOB_E0 36:16
`define PUD_LJOB_E1 57:37
`define PUD_LJOB_C_E0 65:58
`define PUD_LJOB_EROW0 83:66
`define PUD_LJOB_EROW1 101:84
`define PUD_LJOB_K0NF 116:102
`define PUD_LJOB_NF_LEN 131:117
`define PUD_LJOB_NLINES 141:132
`define PUD_LJOB_W 142

// HARQ block record: front end to HARQ manager, one per code block. NLINES
// counts 32-value lines in both formats, so a 4-bit block spans half as many
// memory lines.
`define PUD_HBLK_SLOT 3:0
`define PUD_HBLK_CB 11:4
`define PUD_HBLK_ADDR 51:12
`define PUD_HBLK_NLINES 61:52
`define PUD_HBLK_COMBINE 62
`define PUD_HBLK_LAST_CB 63
`define PUD_HBLK_HARQ4 64
`define PUD_HBLK_W 65

// Engine command: front end to scheduler to engine, one per code block
`define PUD_ECMD_SLOT 3:0
`define PUD_ECMD_CB 11:4
`define PUD_ECMD_C 19:12
`define PUD_ECMD_BG 20
`define PUD_ECMD_ILS 23:21
`define PUD_ECMD_ZC 32:24
`define PUD_ECMD_KP 46:33
`define PUD_ECMD_F 60:47
`define PUD_ECMD_NF_LEN 75:61
`define PUD_ECMD_ROWS 81:76
`define PUD_ECMD_ITER_LIMIT 87:82
`define PUD_ECMD_OFFSET 91:88
`define PUD_ECMD_ES_SYN 92
`define PUD_ECMD_ES_CRC 93
`define PUD_ECMD_CRC_SEL 95:94
`define PUD_ECMD_A 116:96
`define PUD_ECMD_TAG 132:117
`define PUD_ECMD_GOV 133
`define PUD_ECMD_CBS 134
`define PUD_ECMD_MIN_ITER 140:135
`define PUD_ECMD_DEADLINE 172:141
`define PUD_ECMD_T_ITER 181:173
`define PUD_ECMD_SOFT 182
`define PUD_ECMD_W 183

// Scheduler command: the engine command plus the bits that only the
// scheduler uses. Engines get bits PUD_ECMD_W-1 to 0.
`define PUD_XCMD_URGENT 183
`define PUD_XCMD_HARQ4 184
`define PUD_XCMD_W 185

// Decoded block header: engine to scheduler to CRC and desegmentation
`define PUD_DHDR_SLOT 3:0
`define PUD_DHDR_CB 11:4
`define PUD_DHDR_C 19:12
`define PUD_DHDR_KP 33:20
`define PUD_DHDR_CRC_SEL 35:34
`define PUD_DHDR_A 56:36
`define PUD_DHDR_TAG 72:57
`define PUD_DHDR_ITERS 78:73
`define PUD_DHDR_STOP 80:79
`define PUD_DHDR_CAP 86:81
`define PUD_DHDR_T 118:87
`define PUD_DHDR_DURATION 134:119
`define PUD_DHDR_CAPPED 135
`define PUD_DHDR_GOV 136
`define PUD_DHDR_CBS 137
`define PUD_DHDR_DEADLINE 169:138
`define PUD_DHDR_W 170
`define PUD_DEC_W 64

// Soft packet header: engine to scheduler to the soft output, one per block
// of a job with SOFT
`define PUD_SHDR_SLOT 3:0
`define PUD_SHDR_CB 11:4
`define PUD_SHDR_LAST_CB 12
`define PUD_SHDR_TAG 28:13
`define PUD_SHDR_W 29

// Preemption: park ring slots
`define PUD_PARK_BLOCKS_W 8
`define PUD_PARK_STRIDE_BYTES 25600

// Transport block status word: last beat of a TB packet and completion record
`define PUD_TBST_CRC_OK 0
`define PUD_TBST_ABORT 1
`define PUD_TBST_FAILED_CBS 15:8
`define PUD_TBST_C 23:16
`define PUD_TBST_MAX_ITERS 29:24
`define PUD_TBST_EARLY_STOPS 39:32
`define PUD_TBST_ITER_SUM 55:40
`define PUD_TBST_DEADLINE_STOPS 63:56
`define PUD_TBST_W 64

// Per-block status word: one TB beat per block of a job with CBS
`define PUD_CBST_CRC_OK 0
`define PUD_CBST_STOP 2:1
`define PUD_CBST_ITERS 8:3
`define PUD_CBST_CAP 14:9
`define PUD_CBST_DURATION 31:16
`define PUD_CBST_T 63:32

// Governor summary of a TB: CRC and desegmentation to the registers
`define PUD_TBGOV_CAPPED 7:0
`define PUD_TBGOV_MIN_CAP 13:8
`define PUD_TBGOV_LATE 14
`define PUD_TBGOV_W 15

// Completion record word 3
`define PUD_COMP3_RING_INDEX 15:0
`define PUD_COMP3_CAPPED 23:16
`define PUD_COMP3_MIN_CAP 29:24
`define PUD_COMP3_LATE 30

// Completion record word 0, preemption flags
`define PUD_COMP0_PREEMPTED 27
`define PUD_COMP0_NO_PREEMPT 28

// Slot-deadline governor
`define PUD_TIME_W 32
`define PUD_T_ITER_W 9
`define PUD_DURATION_W 16
`define PUD_ETA_W 20
`ifdef PUD_SMALL
`define PUD_T_LOAD 160
`define PUD_T_TAIL 200
`else
`define PUD_T_LOAD 160
`define PUD_T_TAIL 320
`endif

// 4-bit HARQ storage: the seven magnitudes of code indices 1 to 7
`define PUD_H4_CODES 64
`define PUD_H4_LEVEL1 7'd3
`define PUD_H4_LEVEL2 7'd6
`define PUD_H4_LEVEL3 7'd9
`define PUD_H4_LEVEL4 7'd12
`define PUD_H4_LEVEL5 7'd42
`define PUD_H4_LEVEL6 7'd72
`define PUD_H4_LEVEL7 7'd102

// Output stream sideband
`define PUD_UCI_USER_TAG 15:0
`define PUD_UCI_USER_SEG 16
`define PUD_UCI_USER_ABORT 17
`define PUD_UCI_USER_W 18
`define PUD_TB_USER_TAG 15:0
`define PUD_TB_USER_STATUS 16
`define PUD_TB_USER_ABORT 17
`define PUD_TB_USER_W 18
`define PUD_SOFT_USER_TAG 15:0
`define PUD_SOFT_USER_CB 23:16
`define PUD_SOFT_USER_LAST_CB 24
`define PUD_SOFT_USER_ABORT 25
`define PUD_SOFT_USER_W 26

// LLR stream sideband
`define PUD_LLR_USER_SYMBOL 0
`define PUD_LLR_USER_JOB 1
`define PUD_LLR_USER_W 2

`endif
