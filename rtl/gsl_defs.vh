// Widths, message fields, opcodes and states shared by the Gongola-SUL units.
`ifndef GSL_DEFS_VH
`define GSL_DEFS_VH

// BUS WIDTHS
`define GSL_DATA_W 1024
`define GSL_STRB_W 128
`define GSL_ADDR_W 64
`define GSL_ID_W 8
`define GSL_MID_W 11
`define GSL_AGENT_W 10
`define GSL_TAG_W 9
`define GSL_RADDR_W 54
`define GSL_APB_AW 12
`define GSL_ENT_W 10
`define GSL_LOCAL_ENTRIES 64

// FLIT
`define GSL_FLIT_W 2048
`define GSL_UNIT_W 64
`define GSL_UNITS 31
`define GSL_UNITS_W 1984
`define GSL_BODY_W 2016
`define GSL_SEQ_W 12
`define GSL_SEQ_MOD 4096
`define GSL_ROW_W 2048
`define GSL_ROW_STRB_W 256
`define GSL_ROW_UNITS 32
`define GSL_BE_UNITS 4

// flit header fields
`define GSL_FH_TYPE 1:0
`define GSL_FH_NAK 2
`define GSL_FH_REPLAYED 3
`define GSL_FH_SEQ 15:4
`define GSL_FH_ACK 27:16
`define GSL_FH_ZERO 31:28

// flit types
`define GSL_FT_IDLE 2'd0
`define GSL_FT_PROT 2'd1
`define GSL_FT_INIT 2'd2
`define GSL_FT_RSVD 2'd3

// credit unit fields
`define GSL_CU_REQ 11:0
`define GSL_CU_RSP 23:12
`define GSL_CU_DAT 35:24
`define GSL_CU_MGT 47:36
`define GSL_CU_SNP 59:48
`define GSL_CU_CNT_W 12
`define GSL_CU_CADENCE 8

// init unit fields
`define GSL_INIT_SEEN 0
`define GSL_INIT_ROOT 1
`define GSL_INIT_VER 7:4
`define GSL_PROTO_VERSION 4'd1

// OPCODES
`define GSL_OP_W 4
`define GSL_OP_NOP 4'd0
`define GSL_OP_RD_S 4'd1
`define GSL_OP_WR_S 4'd2
`define GSL_OP_RD_L 4'd3
`define GSL_OP_WR_L 4'd4
`define GSL_OP_ATOM 4'd5
`define GSL_OP_SNP 4'd6
`define GSL_OP_CPL 4'd7
`define GSL_OP_CPL_D 4'd8
`define GSL_OP_CPL_A 4'd9
`define GSL_OP_SRSP 4'd10
`define GSL_OP_GO 4'd11
`define GSL_OP_MGT 4'd12
`define GSL_OP_GRANT 4'd13

// request and completion header unit 0
`define GSL_HDR_OP 3:0
`define GSL_HDR_TAG 12:4
`define GSL_HDR_SRC 22:13
`define GSL_HDR_DST 32:23
`define GSL_HDR_SADDR 63:33
`define GSL_HDR_COH 33
`define GSL_HDR_BE 34
`define GSL_HDR_AKIND 36:35
`define GSL_HDR_AOP 39:37
`define GSL_HDR_ASIZE 40
`define GSL_HDR_AENDIAN 41
`define GSL_HDR_STATUS 34:33

// short form covers address bits 38:8
`define GSL_SADDR_HI 38
`define GSL_SADDR_LO 8

// long form unit 1
`define GSL_HDR_LADDR 53:0

// atomic kinds
`define GSL_AK_STORE 2'd0
`define GSL_AK_LOAD 2'd1
`define GSL_AK_SWAP 2'd2
`define GSL_AK_COMPARE 2'd3

// completion status, AXI encoding
`define GSL_ST_OKAY 2'd0
`define GSL_ST_EXOKAY 2'd1
`define GSL_ST_SLVERR 2'd2
`define GSL_ST_DECERR 2'd3

// grant
`define GSL_GR_AGENT 13:4
`define GSL_GR_ROOT 14
`define GSL_GR_REQ 8:0
`define GSL_GR_RSP 17:9
`define GSL_GR_DAT 26:18
`define GSL_GR_MGT 30:27
`define GSL_GR_SNP 39:31

// management header
`define GSL_MH_TYPE 11:4
`define GSL_MH_PLEN 13:12
`define GSL_MH_POISON 14
`define GSL_MH_INDEX 23:16
`define GSL_MH_LAST 24
`define GSL_MH_EMPTY 25

// management types
`define GSL_MT_CAP_REQ 8'h01
`define GSL_MT_CAP_RSP 8'h02
`define GSL_MT_RSTPREP_REQ 8'h03
`define GSL_MT_RSTPREP_RSP 8'h04
`define GSL_MT_TSYNC_REQ 8'h10
`define GSL_MT_TSYNC_RSP 8'h11

// management request retry, every 2^W cycles without an answer
`define GSL_MGT_RETRY_W 16

// coherence header unit 0
`define GSL_CH_TXN 15:4
`define GSL_CH_SRC 25:16
`define GSL_CH_DST 35:26
`define GSL_CH_TYPE 38:36
`define GSL_CH_LINE 53:6
`define GSL_TXN_W 12
`define GSL_CTYPE_W 3
`define GSL_LINE_W 48

// CHANNELS, bit positions in channel masks
`define GSL_CH_W 5
`define GSL_CHB_REQ 0
`define GSL_CHB_RSP 1
`define GSL_CHB_DAT 2
`define GSL_CHB_MGT 3
`define GSL_CHB_SNP 4
`define GSL_CRED_W 9

// message classes for the per-flit caps
`define GSL_MC_W 3
`define GSL_MC_READ 3'd0
`define GSL_MC_WRITE 3'd1
`define GSL_MC_DCPL 3'd2
`define GSL_MC_RSP 3'd3
`define GSL_MC_MGT 3'd4
`define GSL_MC_SNP 3'd5

// LINK STATES
`define GSL_LS_W 3
`define GSL_LS_DOWN 3'd0
`define GSL_LS_INIT 3'd1
`define GSL_LS_BOOT 3'd2
`define GSL_LS_CAP 3'd3
`define GSL_LS_ACTIVE 3'd4
`define GSL_LS_RSTPREP 3'd5

// LATENCIES, cycles
`define GSL_LAT_CAL 14
`define GSL_LAT_LTX 4
`define GSL_LAT_LRX 3
`define GSL_LAT_XRX 5
`define GSL_LAT_EXEC 8
`define GSL_LAT_ISSUE 16
`define GSL_T_REPLAY 24
`define GSL_GAP_SLOTS 4096

// RECEIVED REQUEST ENTRY (REQ ingress to gsl_rx_exec)
`define GSL_RQ_W 112
`define GSL_RQ_OP 3:0
`define GSL_RQ_TAG 12:4
`define GSL_RQ_SRC 22:13
`define GSL_RQ_DST 32:23
`define GSL_RQ_COH 33
`define GSL_RQ_BE 34
`define GSL_RQ_AKIND 36:35
`define GSL_RQ_AOP 39:37
`define GSL_RQ_ASIZE 40
`define GSL_RQ_AENDIAN 41
`define GSL_RQ_ADDR 95:42
`define GSL_RQ_ROW 103:96
`define GSL_RQ_OPERAND_OK 104
`define GSL_RQ_KEPT 105  // bits above are always zero

// RECEIVED COMPLETION ENTRY (RSP ingress to gsl_cpl)
`define GSL_RS_W 112
`define GSL_RS_OP 3:0
`define GSL_RS_TAG 12:4
`define GSL_RS_SRC 22:13
`define GSL_RS_STATUS 24:23
`define GSL_RS_DATA 88:25
`define GSL_RS_KEPT 89  // bits above are always zero

// SRSP and GO in RSP ingress
`define GSL_RS_CTXN 34:23
`define GSL_RS_CTYPE 37:35
`define GSL_RS_CLINE 85:38

// COHERENCE MESSAGE ENTRY (SNP ingress and the coherence port)
`define GSL_CM_W 73
`define GSL_CM_AGENT 9:0
`define GSL_CM_TXN 21:10
`define GSL_CM_TYPE 24:22
`define GSL_CM_LINE 72:25
`define GSL_GOCNT_W 12

// ERROR STATUS BITS
`define GSL_ERRC_W 6
`define GSL_ERRC_BAD_FLIT 0
`define GSL_ERRC_REPLAY 1
`define GSL_ERRC_MGT_POISON 2
`define GSL_ERRC_TIMEOUT 3
`define GSL_ERRC_LATE_RSP 4
`define GSL_ERRC_PEER_RESET 5
`define GSL_ERRU_W 5
`define GSL_ERRU_RETRY_LIMIT 0
`define GSL_ERRU_PROTOCOL 1
`define GSL_ERRU_UNEXP_CPL 2
`define GSL_ERRU_QUARANTINE 3
`define GSL_ERRU_LINK_DOWN 4

// WINDOW TABLE
`define GSL_WIN_AW 46
`define GSL_WCTRL_W 5
`define GSL_WC_VALID 0
`define GSL_WC_R 1
`define GSL_WC_W 2
`define GSL_WC_A 3
`define GSL_WC_NONCOH 4

// TIMEBASE
`define GSL_TB_NS_W 64
`define GSL_TB_FRAC_W 32
`define GSL_TB_W 96
`define GSL_TB_INCR_W 40

// ATOMIC HAZARD ENTRY STATES
`define GSL_AS_W 4
`define GSL_AS_FREE 4'd0
`define GSL_AS_PEND 4'd1
`define GSL_AS_WAIT_B 4'd2
`define GSL_AS_RD_REQ 4'd3
`define GSL_AS_RD_WAIT 4'd4
`define GSL_AS_ALU 4'd5
`define GSL_AS_WR_REQ 4'd6
`define GSL_AS_WR_WAIT 4'd7
`define GSL_AS_CPL 4'd8
`define GSL_AS_GRANT 4'd9

// atomic store and load operations
`define GSL_AOP_ADD 3'd0
`define GSL_AOP_CLR 3'd1
`define GSL_AOP_EOR 3'd2
`define GSL_AOP_SET 3'd3
`define GSL_AOP_SMAX 3'd4
`define GSL_AOP_SMIN 3'd5
`define GSL_AOP_UMAX 3'd6
`define GSL_AOP_UMIN 3'd7

`endif
