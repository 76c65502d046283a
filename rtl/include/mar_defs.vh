// Marostica-NoC shared definitions

`ifndef MAR_DEFS_VH
`define MAR_DEFS_VH

// Mesh geometry
`define MAR_COORD_W 3
`define MAR_NODE_W 6

// Router ports
`define MAR_PORTS 5
`define MAR_PORT_W 3
`define MAR_PORT_LOCAL 0
`define MAR_PORT_NORTH 1
`define MAR_PORT_EAST 2
`define MAR_PORT_SOUTH 3
`define MAR_PORT_WEST 4

// Mesh link directions of a node, router port = direction + 1
`define MAR_DIRS 4
`define MAR_DIR_NORTH 0
`define MAR_DIR_EAST 1
`define MAR_DIR_SOUTH 2
`define MAR_DIR_WEST 3

// Port masks of the admissible set
`define MAR_SET_W 5
`define MAR_SET_LOCAL 5'b00001
`define MAR_SET_NORTH 5'b00010
`define MAR_SET_EAST 5'b00100
`define MAR_SET_SOUTH 5'b01000
`define MAR_SET_WEST 5'b10000

// Virtual channels: vc = {class, lane}
`define MAR_VC_W 2
`define MAR_NUM_VC 4
`define MAR_VC_CLASS 1
`define MAR_VC_LANE 0
`define MAR_LANES 2
`define MAR_CLASS_REQ 1'b0
`define MAR_CLASS_RSP 1'b1

// Depth of every VC buffer behind a link, router input or interface ejection
`define MAR_VC_DEPTH 8
`define MAR_SLOT_W 3
`define MAR_CREDIT_W 4
`define MAR_CLASS_CREDIT_W 5

// Congestion report on the reverse wires, class 1 only
`define MAR_CONG_W 5
`define MAR_MEASURE_FULL 5'd16

// Flit
`define MAR_FLIT_W 288
`define MAR_DATA_W 256
`define MAR_STRB_W 32
`define MAR_F_DATA 255:0
`define MAR_F_STRB 287:256
`define MAR_WORD_BYTES 32
`define MAR_PKT_BYTES 256
`define MAR_PKT_FLITS 8
`define MAR_FLITS_W 4

// Router fields, in the strobe field of every head flit
`define MAR_RT_SET 260:256
`define MAR_RT_DST_X 263:261
`define MAR_RT_DST_Y 266:264
`define MAR_RT_SRC_X 269:267
`define MAR_RT_MODE 271:270
`define MAR_RT_STRICT 272
`define MAR_RT_PATH 273
`define MAR_RT_PRIO 274
`define MAR_RT_HEADER 275
`define MAR_RT_TIME 287:276

// Reorder fields, at the bottom of every header and in the strobe field of the
// second flit of a read response that has no head flit
`define MAR_H_FLITS 3:0
`define MAR_H_RESP 5:4
`define MAR_H_TAG 17:6
`define MAR_H_RID 22:18
`define MAR_H_TYPE 25:23
`define MAR_H_PKT_NUM 31:26
`define MAR_H_ORDER_W 32

// Rest of a header, in the data field of a head flit with RT_HEADER set
`define MAR_H_SRC_Y 34:32
`define MAR_H_LANE 35
`define MAR_H_AXI_ID 43:36
`define MAR_H_ADDR 83:44
`define MAR_H_LEN 91:84
`define MAR_H_SIZE 94:92
`define MAR_H_BURST 96:95
`define MAR_H_LOCK 97
`define MAR_H_CACHE 101:98
`define MAR_H_PROT 104:102
`define MAR_H_QOS 108:105
`define MAR_H_REGION 112:109
`define MAR_H_USED_W 113

// Head field widths
`define MAR_TYPE_W 3
`define MAR_RID_W 5
`define MAR_TAG_W 12
`define MAR_PKT_NUM_W 6
`define MAR_TIME_W 12

// Mesh time, of which TIME carries the bits above MAR_TIME_SHIFT
`define MAR_CYCLE_W 15
`define MAR_TIME_SHIFT 3

// Packet types
`define MAR_PKT_RD_REQ 3'd0
`define MAR_PKT_WR_REQ 3'd1
`define MAR_PKT_RD_RSP 3'd4
`define MAR_PKT_WR_RSP 3'd5

// Mesh link protection
`define MAR_LINK_SEQ_W 4
`define MAR_LINK_REPLAY 8
`define MAR_LINK_REPLAY_W 3
`define MAR_LINK_RQ_W 2
`define MAR_LINK_TIMEOUT 16
`define MAR_LINK_COUNT_W 16
`define MAR_LINK_FAIL_W 4
`define MAR_LINK_FAIL_RESET 4'd8

// Forward word of a mesh link, flit payload at the bottom
`define MAR_FWD_W 314
`define MAR_FWD_PAYLOAD 287:0
`define MAR_FWD_DATA 255:0
`define MAR_FWD_STRB 287:256
`define MAR_FWD_VALID 288
`define MAR_FWD_VC 290:289
`define MAR_FWD_HEAD 291
`define MAR_FWD_TAIL 292
`define MAR_FWD_SEQ 296:293
`define MAR_FWD_CCHK 303:297
`define MAR_FWD_DCHK 313:304
`define MAR_FWD_BIT_W 9

// Extended Hamming codes: k data bits, r Hamming check bits, then the parity bit
`define MAR_CCODE_K 41
`define MAR_CCODE_R 6
`define MAR_CCODE_DATA 296:256
`define MAR_CCODE_HAMMING 302:297
`define MAR_CCODE_PARITY 303
`define MAR_DCODE_K 256
`define MAR_DCODE_R 9
`define MAR_DCODE_DATA 255:0
`define MAR_DCODE_HAMMING 312:304
`define MAR_DCODE_PARITY 313
`define MAR_RCODE_K 27
`define MAR_RCODE_R 6
`define MAR_RCODE_DATA 26:0
`define MAR_RCODE_HAMMING 32:27
`define MAR_RCODE_PARITY 33

// Reverse word of a mesh link, CREDIT of VC v in bits 4v+3:4v
`define MAR_REV_W 34
`define MAR_REV_CREDIT 15:0
`define MAR_REV_ACK 19:16
`define MAR_REV_RQ 21:20
`define MAR_REV_CONG 26:22
`define MAR_REV_RCHK 33:27

// Routing modes
`define MAR_MODE_W 2
`define MAR_MODE_XY 2'd0
`define MAR_MODE_OE 2'd1
`define MAR_MODE_DP 2'd2

// Congestion threshold, up to the free credits of a class
`define MAR_THRESH_W 5
`define MAR_THRESH_MAX 5'd16
`define MAR_THRESH_RESET 5'd12

// AXI4
`define MAR_ADDR_W 40
`define MAR_AXI_DATA_W 128
`define MAR_AXI_STRB_W 16
`define MAR_AXI_ID_W 8
`define MAR_M_ID_W 14
`define MAR_LEN_W 8
`define MAR_SIZE_W 3
`define MAR_BURST_W 2
`define MAR_CACHE_W 4
`define MAR_PROT_W 3
`define MAR_QOS_W 4
`define MAR_REGION_W 4
`define MAR_RESP_W 2

`define MAR_BURST_FIXED 2'b00
`define MAR_BURST_INCR 2'b01
`define MAR_BURST_WRAP 2'b10

`define MAR_RESP_OKAY 2'b00
`define MAR_RESP_EXOKAY 2'b01
`define MAR_RESP_SLVERR 2'b10
`define MAR_RESP_DECERR 2'b11

// Interface sizes
`define MAR_REMAP_ENTRIES 32
`define MAR_OUTSTANDING 32
`define MAR_OST_W 5
`define MAR_ROB_SLOTS 128
`define MAR_ROB_SLOT_W 7
`define MAR_ROB_BANK_ROWS 64
`define MAR_ROB_BANK_ADDR_W 6
`define MAR_CDC_DEPTH 8
`define MAR_CDC_PTR_W 4

// APB
`define MAR_APB_ADDR_W 12
`define MAR_APB_DATA_W 32

// Register offsets
`define MAR_REG_ID 12'h000
`define MAR_REG_NODE 12'h004
`define MAR_REG_CTRL 12'h008
`define MAR_REG_STATUS 12'h00C
`define MAR_REG_THRESH 12'h010
`define MAR_REG_TILE_BASE_LO 12'h020
`define MAR_REG_TILE_BASE_HI 12'h024
`define MAR_REG_TILE_SHIFT 12'h028
`define MAR_REG_ILV_BASE_LO 12'h030
`define MAR_REG_ILV_BASE_HI 12'h034
`define MAR_REG_ILV_SHIFT 12'h038
`define MAR_REG_ILV_TILES 12'h03C
`define MAR_REG_QOS_CTRL 12'h040
`define MAR_REG_RD_REGULATOR 12'h044
`define MAR_REG_WR_REGULATOR 12'h048
`define MAR_REG_ERR_STATUS 12'h050
`define MAR_REG_ERR_ADDR_LO 12'h054
`define MAR_REG_ERR_ADDR_HI 12'h058
`define MAR_REG_ERR_INFO 12'h05C
`define MAR_REG_IRQ_ENABLE 12'h060
`define MAR_REG_CNT_CTRL 12'h07C
`define MAR_REG_INJ_FLITS_REQ 12'h080
`define MAR_REG_INJ_FLITS_RSP 12'h084
`define MAR_REG_EJ_FLITS_REQ 12'h088
`define MAR_REG_EJ_FLITS_RSP 12'h08C
`define MAR_REG_INJ_PKTS_REQ 12'h090
`define MAR_REG_INJ_PKTS_RSP 12'h094
`define MAR_REG_EJ_PKTS_REQ 12'h098
`define MAR_REG_EJ_PKTS_RSP 12'h09C
`define MAR_REG_LINK_CNT_NORTH 12'h0A0
`define MAR_REG_LINK_CNT_EAST 12'h0A4
`define MAR_REG_LINK_CNT_SOUTH 12'h0A8
`define MAR_REG_LINK_CNT_WEST 12'h0AC
`define MAR_REG_LINK_STATUS 12'h0B0
`define MAR_REG_LINK_CTRL 12'h0B4
`define MAR_REG_LINK_INJECT 12'h0B8

// Error log types
`define MAR_ERR_TYPE_W 2
`define MAR_ERR_TYPE_AXI 2'd0
`define MAR_ERR_TYPE_FWD_WORD 2'd1
`define MAR_ERR_TYPE_LINK_FAIL 2'd2
`define MAR_ERR_TYPE_REV_WORD 2'd3

`define MAR_ID_VALUE 32'h4D41_0100

`endif
