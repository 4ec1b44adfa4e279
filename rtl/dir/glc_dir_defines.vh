// Directory operation and transaction-kind encodings shared by the HT and the directory
`ifndef GLC_DIR_DEFINES_VH
`define GLC_DIR_DEFINES_VH

// Operations
`define GLC_DIR_OP_LOOKUP 1'b0
`define GLC_DIR_OP_UPDATE 1'b1

// LOOKUP kinds
`define GLC_DIR_KIND_W 3
`define GLC_DIR_KIND_RD_SHARED 3'd0
`define GLC_DIR_KIND_RD_OWN 3'd1
`define GLC_DIR_KIND_UPGRADE 3'd2
`define GLC_DIR_KIND_WRITE_BACK 3'd3
`define GLC_DIR_KIND_CONSULT_SHARED 3'd4
`define GLC_DIR_KIND_CONSULT_OWN 3'd5
`define GLC_DIR_KIND_PUSH 3'd6

// UPDATE kinds
`define GLC_DIR_UPD_CLEAR 3'd0
`define GLC_DIR_UPD_CONF_UP 3'd1
`define GLC_DIR_UPD_CONF_DOWN 3'd2

`endif
