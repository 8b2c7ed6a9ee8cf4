// ============================================================================
// atq_defs.vh : shared widths, cell fields and register map
// ============================================================================
`ifndef ATQ_DEFS_VH
`define ATQ_DEFS_VH

// ----------------------------------------------------------------------------
// Datapath and cell geometry
// ----------------------------------------------------------------------------
`define ATQ_BEAT_W 128
`define ATQ_KEEP_W 16
`define ATQ_CELL_BEATS 5
`define ATQ_PAYLOAD_BEATS 4
`define ATQ_PAYLOAD_BYTES 64
`define ATQ_PAYLOAD_W 512
`define ATQ_CELL_W 640
`define ATQ_MAX_PKT_BYTES 1536
`define ATQ_MAX_PKT_CELLS 24
`define ATQ_PORT_W 4
`define ATQ_MAX_PORTS 16
`define ATQ_CLASS_W 2
`define ATQ_CLASSES 4
`define ATQ_VOQ_W 6
`define ATQ_VOQS 64
`define ATQ_INDEX_W 5
`define ATQ_BYTES_W 7
`define ATQ_LEN_W 11
`define ATQ_SEQ_W 16
`define ATQ_TS_W 16
`define ATQ_PAIR_W 4
`define ATQ_CRC_W 32
`define ATQ_PROT_CLASS 2'd0

// AXI4-Stream tuser
`define ATQ_TUSER_W 8
`define ATQ_TUSER_DEST 3:0
`define ATQ_TUSER_CLASS 5:4
`define ATQ_TUSER_SRC 3:0
`define ATQ_TUSER_ERR 6

// ----------------------------------------------------------------------------
// Slot timing
// ----------------------------------------------------------------------------
`define ATQ_PHASE_W 3
`define ATQ_SLOT_CYCLES 5
`define ATQ_SLOT_W 16
`define ATQ_SEND_DELAY 3
`define ATQ_SE_QUEUE_DEPTH 4
`define ATQ_PLANES 2

// ----------------------------------------------------------------------------
// Cell header, beat 0 of every cell
// ----------------------------------------------------------------------------
`define ATQ_HDR_DEST 3:0
`define ATQ_HDR_SRC 7:4
`define ATQ_HDR_CLASS 9:8
`define ATQ_HDR_FIRST 10
`define ATQ_HDR_LAST 11
`define ATQ_HDR_PROT 12
`define ATQ_HDR_PAIRED 13
`define ATQ_HDR_IERR 14
`define ATQ_HDR_INDEX 20:16
`define ATQ_HDR_BYTES 30:24
`define ATQ_HDR_LEN 42:32
`define ATQ_HDR_PAIR 47:44
`define ATQ_HDR_SEQ 79:64
`define ATQ_HDR_TS 95:80
`define ATQ_HDR_CRC 127:96

// ----------------------------------------------------------------------------
// Fabric sideband, SECDED protected
// ----------------------------------------------------------------------------
`define ATQ_SB_DATA_W 16
`define ATQ_SB_CODE_W 22
`define ATQ_RAM_DATA_W 64
`define ATQ_RAM_CODE_W 72
`define ATQ_SB_DEST 3:0
`define ATQ_SB_SRC 7:4
`define ATQ_SB_CLASS 9:8
`define ATQ_SB_PAIRED 10
`define ATQ_SB_PAIR 14:11
`define ATQ_SB_PROT 15
`define ATQ_SB_SRC_LSB 4
`define ATQ_SB_PAIR_LSB 11

// Twin roles seen by the switch elements
`define ATQ_ROLE_W 2
`define ATQ_ROLE_SINGLE 2'd0
`define ATQ_ROLE_ORIGINAL 2'd1
`define ATQ_ROLE_REPLICA 2'd2

// Twin record copy position: -1 unsent, stage index, P passed the outlet
`define ATQ_POS_W 4
`define ATQ_TW_ID_W 8

// Ingress fetch modes
`define ATQ_FETCH_MODE_W 1
`define ATQ_FETCH_NEW 1'b0
`define ATQ_FETCH_KEPT 1'b1

// ----------------------------------------------------------------------------
// Buffers and credits
// ----------------------------------------------------------------------------
`define ATQ_CELL_DEPTH 1024
`define ATQ_ADDR_W 10
`define ATQ_CREDIT_W 11
`define ATQ_QUOTA_MAX 1024
`define ATQ_TWIN_RECORDS 16
`define ATQ_AGE_W 8
`define ATQ_AGING_MAX 8'd20
`define ATQ_TAU_W 4
`define ATQ_DEPTH_W 5
`define ATQ_WEIGHT_W 4
`define ATQ_CLASS_WT_W 16
`define ATQ_LAG_W 3

// ----------------------------------------------------------------------------
// Ingress drop reasons
// ----------------------------------------------------------------------------
`define ATQ_DROP_W 4
`define ATQ_DROP_VOQ 4'd0
`define ATQ_DROP_CLASS 4'd1
`define ATQ_DROP_FULL 4'd2
`define ATQ_DROP_OVERSIZE 4'd3
`define ATQ_DROP_TKEEP 4'd4
`define ATQ_DROP_DEST 4'd5
`define ATQ_DROP_IN_DIS 4'd6
`define ATQ_DROP_OUT_DIS 4'd7
`define ATQ_DROP_FLUSH 4'd8

// ----------------------------------------------------------------------------
// Per-port event counters, index into the counter block
// ----------------------------------------------------------------------------
`define ATQ_EV_W 40
`define ATQ_EV_ADMIT_C0 0
`define ATQ_EV_DROP_BASE 4
`define ATQ_EV_ING_ECC_COR 13
`define ATQ_EV_ING_ECC_UNC 14
`define ATQ_EV_TWIN_WAIT 15
`define ATQ_EV_TX_PKT_C0 16
`define ATQ_EV_TX_CELLS 20
`define ATQ_EV_RSQ_FAILED 21
`define ATQ_EV_RSQ_LATE 22
`define ATQ_EV_RSQ_GAP 23
`define ATQ_EV_RSQ_ELIM 24
`define ATQ_EV_RASM_DISC 25
`define ATQ_EV_RASM_CRC 26
`define ATQ_EV_EGR_ECC_COR 27
`define ATQ_EV_EGR_ECC_UNC 28
`define ATQ_EV_OUT_ERR_P0 29
`define ATQ_EV_OUT_ERR_P1 30
`define ATQ_EV_RX_PKT 31
`define ATQ_EV_LAG_DROP 32
`define ATQ_EV_TWIN_CANCEL 33
`define ATQ_EV_ING_FLUSH 34
`define ATQ_EV_DC_FLUSH 35
`define ATQ_EV_RSQ_FLUSH 36
`define ATQ_EV_RASM_FLUSH 37

// ----------------------------------------------------------------------------
// Register map, byte addresses on APB
// ----------------------------------------------------------------------------
`define ATQ_APB_ADDR_W 16
`define ATQ_REG_ID 16'h0000
`define ATQ_REG_CONFIG 16'h0004
`define ATQ_REG_CTRL 16'h0008
`define ATQ_REG_TAU 16'h000C
`define ATQ_REG_DEPTH 16'h0010
`define ATQ_REG_CLASS_WT 16'h0014
`define ATQ_REG_PLANE_CTRL 16'h0018
`define ATQ_REG_PLANE_STAT 16'h001C
`define ATQ_REG_AGING 16'h0020
`define ATQ_REG_LAG 16'h0024
`define ATQ_REG_GAP_AGE 16'h0028
`define ATQ_REG_INJ_CTRL 16'h002C
`define ATQ_REG_INJ_BIT 16'h0030
`define ATQ_REG_IRQ_STATUS 16'h0034
`define ATQ_REG_IRQ_ENABLE 16'h0038
`define ATQ_REG_IN_DISABLE 16'h0040
`define ATQ_REG_OUT_DISABLE 16'h0044
`define ATQ_REG_IN_FLUSH 16'h0048
`define ATQ_REG_OUT_FLUSH 16'h004C
`define ATQ_REG_PMON_WINDOW 16'h0050
`define ATQ_REG_PMON_THRESH 16'h0054
`define ATQ_REG_SB_COR 16'h0058
`define ATQ_REG_SB_UNC 16'h005C
`define ATQ_REG_UNID_STAT 16'h0060

// Per-port block: base + port * stride
`define ATQ_PORT_BASE 16'h1000
`define ATQ_PORT_STRIDE 16'h0100
`define ATQ_P_VOQ_THRESH 8'h00
`define ATQ_P_CLASS_THRESH 8'h04
`define ATQ_P_PROT_BUCKET 8'h14
`define ATQ_P_SHAPER 8'h18
`define ATQ_P_CLASS_QUANTUM 8'h1C
`define ATQ_P_IN_WEIGHT_LO 8'h20
`define ATQ_P_IN_WEIGHT_HI 8'h24
`define ATQ_P_QUOTA 8'h40

// Counter block: base + port * stride + index * 8, low word then high word
`define ATQ_CNT_BASE 16'h8000
`define ATQ_CNT_STRIDE 16'h0200
`define ATQ_CNT_PER_PORT 64

// ----------------------------------------------------------------------------
// Register reset values
// ----------------------------------------------------------------------------
`define ATQ_ID_VALUE 32'h41545153
`define ATQ_VERSION 8'h01
`define ATQ_RST_TAU 4'd2
`define ATQ_RST_DEPTH 5'd4
`define ATQ_RST_CLASS_WT 16'h2248
`define ATQ_RST_AGING 8'd16
`define ATQ_RST_LAG 3'd2
`define ATQ_RST_GAP_AGE 16'd256
`define ATQ_RST_VOQ_THRESH 11'd64
`define ATQ_RST_CLASS_THRESH 11'd256
`define ATQ_RST_PMON_WINDOW 16'd4096
`define ATQ_RST_PMON_THRESH 8'd4

// Interrupt status bits
`define ATQ_IRQ_PLANE0_ERR 0
`define ATQ_IRQ_PLANE1_ERR 1
`define ATQ_IRQ_PLANE0_DRN 2
`define ATQ_IRQ_PLANE1_DRN 3
`define ATQ_IRQ_ING_ECC 4
`define ATQ_IRQ_EGR_ECC 5
`define ATQ_IRQ_GAP 6
`define ATQ_IRQ_READ_CRC 7
`define ATQ_IRQ_FLUSH_DONE 8
`define ATQ_IRQ_UNID 9
`define ATQ_IRQ_W 10

`endif
