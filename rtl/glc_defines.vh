// Shared widths, encodings and size parameters of the bridge
`ifndef GLC_DEFINES_VH
`define GLC_DEFINES_VH

// Size set: full size by default, layout size with GLC_PNR_SIZE
`ifdef GLC_PNR_SIZE
`define GLC_DIR_SETS 256
`define GLC_DIR_SET_W 8
`define GLC_HT_ENTRIES 64
`define GLC_HT_IDX_W 6
`define GLC_RT_ENTRIES 64
`define GLC_RT_IDX_W 6
`define GLC_BUF_FLITS 32
`define GLC_BUF_IDX_W 5
`else
`define GLC_DIR_SETS 2048
`define GLC_DIR_SET_W 11
`define GLC_HT_ENTRIES 256
`define GLC_HT_IDX_W 8
`define GLC_RT_ENTRIES 256
`define GLC_RT_IDX_W 8
`define GLC_BUF_FLITS 128
`define GLC_BUF_IDX_W 7
`endif

// Plane
`define GLC_NSOCK 8
`define GLC_SOCK_W 3
`define GLC_DIM_W 2
`define GLC_NLINK 3
`define GLC_NPORT 4
`define GLC_PORT_W 2
`define GLC_PORT_LOCAL 2'd3

// Addresses: a line address is physical address bits [39:6]
`define GLC_PADDR_W 40
`define GLC_LADDR_W 34
`define GLC_HOME_MSB 33
`define GLC_HOME_LSB 31

// Data
`define GLC_BEAT_W 256
`define GLC_LINE_W 512
`define GLC_TAG_W 8

// Tracker and buffer organisation
`define GLC_TRK_BANKS 4
`define GLC_TRK_BANK_W 2
`define GLC_SNP_SLOTS 32
`define GLC_SNP_IDX_W 5
`define GLC_PUSH_SLOTS 32
`define GLC_PUSH_SLOT_W 5
`define GLC_PUSH_DELAY_W 13
`define GLC_PUSH_BUCKET_W 9
`define GLC_PUSHBUF_LINES 64
`define GLC_PB_IDX_W 6
`define GLC_NSRC 10
`define GLC_SRC_W 4
`define GLC_SRC_PUSH 4'd8
`define GLC_SRC_EVICT 4'd9

// Push reports from the home tracker to the push engine
`define GLC_PUSH_RPT_W 3
`define GLC_PUSH_RPT_ISSUED 3'd0
`define GLC_PUSH_RPT_USED 3'd1
`define GLC_PUSH_RPT_UNUSED 3'd2
`define GLC_PUSH_RPT_DROPPED 3'd3
`define GLC_PUSH_RPT_LATE 3'd4
`define GLC_PUSH_RPT_CANCELLED 3'd5
`define GLC_PUSH_RPT_SERVED_LATE 3'd6

// Directory: set index is line address bits [SET_W:1], bit 0 is implied by
// the half parity and is never stored
`define GLC_DIR_WAYS 16
`define GLC_DIR_WAY_W 4
`define GLC_DIR_BANKS 4
`define GLC_DIR_TAG_W (`GLC_LADDR_W - 1 - `GLC_DIR_SET_W)
`define GLC_DIR_CONF_W 2
`define GLC_DIR_ENTRY_W (`GLC_DIR_TAG_W + 1 + `GLC_NSOCK + 2 * `GLC_SOCK_W + `GLC_DIR_CONF_W)

// Directory entry fields, from bit 0 upward
`define GLC_DE_CONF_LSB 0
`define GLC_DE_READER_LSB 2
`define GLC_DE_WRITER_LSB 5
`define GLC_DE_VEC_LSB 8
`define GLC_DE_OWNED_BIT 16
`define GLC_DE_TAG_LSB 17

// Link flit: payload, header, control field, CRC
`define GLC_FLIT_W 384
`define GLC_RFLIT_W 320
`define GLC_PAYLOAD_W 256
`define GLC_HDR_W 64
`define GLC_CTRL_W 32
`define GLC_CRC_W 32
`define GLC_CRC_DATA_W 352
`define GLC_FL_PAYLOAD 255:0
`define GLC_FL_HDR 319:256
`define GLC_FL_CTRL 351:320
`define GLC_FL_CRC 383:352
`define GLC_FL_CRC_DATA 351:0

// Header fields, bit positions within the 64-bit header
`define GLC_H_DEST 2:0
`define GLC_H_SRC 5:3
`define GLC_H_CLASS 7:6
`define GLC_H_SET 8
`define GLC_H_VC 8:6
`define GLC_H_LA_PORT 10:9
`define GLC_H_LA_SET 11
`define GLC_H_POS 12
`define GLC_H_OP 15:13
`define GLC_H_TAG 23:16
`define GLC_H_ADDR 57:24
`define GLC_H_AUX 31:24
`define GLC_H_FLAGS 60:58
`define GLC_H_RSVD 63:61

// Message classes and virtual channels (vc = set * 4 + class)
`define GLC_CLASS_W 2
`define GLC_NCLASS 4
`define GLC_CLASS_REQ 2'd0
`define GLC_CLASS_SNP 2'd1
`define GLC_CLASS_RSP 2'd2
`define GLC_CLASS_DAT 2'd3
`define GLC_NVC 8
`define GLC_VC_W 3

// Link opcodes, three bits within each class
`define GLC_OP_W 3
`define GLC_OP_RD_SHARED 3'd0
`define GLC_OP_RD_OWN 3'd1
`define GLC_OP_UPGRADE 3'd2
`define GLC_OP_SNP_SHARED 3'd0
`define GLC_OP_SNP_INV 3'd1
`define GLC_OP_SNP_RSP 3'd0
`define GLC_OP_COMP_ACK 3'd1
`define GLC_OP_PUSH_ACK 3'd2
`define GLC_OP_COMP_UPGRADE 3'd3
`define GLC_OP_WB_ACK 3'd4
`define GLC_OP_RETRY 3'd5
`define GLC_OP_CREDIT_GRANT 3'd6
`define GLC_OP_ERR_RSP 3'd7
`define GLC_OP_DATA_S 3'd0
`define GLC_OP_DATA_M 3'd1
`define GLC_OP_SNP_RSP_DATA 3'd2
`define GLC_OP_WRITE_BACK 3'd3
`define GLC_OP_PUSH_DATA 3'd4

// Message flags
`define GLC_FLAGS_W 3
`define GLC_FLAG_SHARED 0
`define GLC_FLAG_PUSH_USED 1
`define GLC_FLAG_PUSHED 2
`define GLC_FLAG_KEPT 0
`define GLC_FLAG_LATE 1

// Link control field
`define GLC_C_KIND 1:0
`define GLC_C_CMD 4:2
`define GLC_C_SEQ 12:5
`define GLC_C_ACK 20:13
`define GLC_C_CRD_VC 23:21
`define GLC_C_CRD_CNT 31:24
`define GLC_SEQ_W 8
`define GLC_CRD_W 8
`define GLC_KIND_IDLE 2'd0
`define GLC_KIND_PAYLOAD 2'd1
`define GLC_CMD_W 3
`define GLC_CMD_NONE 3'd0
`define GLC_CMD_REPLAY 3'd1
`define GLC_CMD_STBY_REQ 3'd2
`define GLC_CMD_STBY_ACK 3'd3
`define GLC_CMD_STBY_NAK 3'd4
`define GLC_CMD_AWAKE 3'd5
`define GLC_CMD_INIT 3'd6
`define GLC_CMD_INIT_ACK 3'd7

// Router buffering
`define GLC_VC_RESERVE 2
`define GLC_EJ_DEPTH 4
`define GLC_EJ_DAT_DEPTH 8

// Message layer staging queue, messages per channel and lane
`define GLC_MSG_STAGE_DEPTH 2

// Socket port: s_req opcodes
`define GLC_SREQ_OP_W 2
`define GLC_SREQ_RD_SHARED 2'd0
`define GLC_SREQ_RD_OWN 2'd1
`define GLC_SREQ_UPGRADE 2'd2
`define GLC_SREQ_WRITE_BACK 2'd3

// Socket port: s_snp consults
`define GLC_SSNP_CONSULT_SHARED 1'b0
`define GLC_SSNP_CONSULT_OWN 1'b1

// Socket port: s_rsp opcodes
`define GLC_SRSP_OP_W 3
`define GLC_SRSP_SNP_I 3'd0
`define GLC_SRSP_SNP_S 3'd1
`define GLC_SRSP_SNP_I_DATA 3'd2
`define GLC_SRSP_SNP_S_DATA 3'd3
`define GLC_SRSP_MEM_WR_DONE 3'd4
`define GLC_SRSP_MEM_RD_DONE 3'd5

// Socket port: s_dat kinds
`define GLC_SDAT_KIND_W 2
`define GLC_SDAT_WB 2'd0
`define GLC_SDAT_SNP 2'd1
`define GLC_SDAT_MEM 2'd2

// Socket port: m_req opcodes
`define GLC_MREQ_OP_W 2
`define GLC_MREQ_RD_SHARED 2'd0
`define GLC_MREQ_RD_OWN 2'd1
`define GLC_MREQ_WR 2'd2

// Socket port: m_snp opcodes
`define GLC_MSNP_SHARED 1'b0
`define GLC_MSNP_INV 1'b1

// Socket port: m_rsp opcodes
`define GLC_MRSP_OP_W 3
`define GLC_MRSP_GRANT_S 3'd0
`define GLC_MRSP_GRANT_M 3'd1
`define GLC_MRSP_UPGRADE_DONE 3'd2
`define GLC_MRSP_WB_DONE 3'd3
`define GLC_MRSP_REQ_ERROR 3'd4
`define GLC_MRSP_CONSULT_DONE 3'd5
`define GLC_MRSP_CONSULT_DATA 3'd6
`define GLC_MRSP_CONSULT_ERROR 3'd7

// Socket port: m_dat kinds
`define GLC_MDAT_KIND_W 2
`define GLC_MDAT_RD 2'd0
`define GLC_MDAT_CONSULT 2'd1
`define GLC_MDAT_MEM_WR 2'd2

// APB
`define GLC_APB_ADDR_W 12
`define GLC_APB_DATA_W 32

// Power manager: clock-gated units, in the order of the UNITn_EN counters.
// Counters 9 to 16 count the tracker entry banks, under the unit gates.
`define GLC_PM_UNITS 17
`define GLC_PM_GATES 9
`define GLC_PM_HT 0
`define GLC_PM_RT 1
`define GLC_PM_DIR 2
`define GLC_PM_MSG 3
`define GLC_PM_RTR 4
`define GLC_PM_LINK0 5
`define GLC_PM_PUSH 8
`define GLC_PM_HT_BANK0 9
`define GLC_PM_RT_BANK0 13
`define GLC_PM_HOLD_W 9

// Power manager: arrivals watched per unit
`define GLC_PM_HT_IN_W 14
`define GLC_PM_RT_IN_W 11
`define GLC_PM_DIR_IN_W 1
`define GLC_PM_MSG_IN_W 12
`define GLC_PM_RTR_IN_W 12
`define GLC_PM_LINK_IN_W 4
`define GLC_PM_PUSH_IN_W 4

// Power manager: unit idle bits of the status register
`define GLC_PM_IDLE_W 10

`endif
