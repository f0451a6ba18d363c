// Shared encodings
`ifndef AKG_DEFS_VH
`define AKG_DEFS_VH

// Fixed port geometry
`define AKG_ADDR_W 40
`define AKG_LINE_W 34
`define AKG_SID_W 8
`define AKG_MID_W 6
`define AKG_BEAT_W 256
`define AKG_LINE_BITS 512
`define AKG_PART_W 2

// Front resources
`define AKG_QID_W 4
`define AKG_QDEPTH 16
`define AKG_SLOT_W 6
`define AKG_SLOTS 64

// Scrubber interval field and its floor
`define AKG_SCRUB_INTERVAL_W 24
`define AKG_SCRUB_INTERVAL_MIN 24'd4

// AXI response codes
`define AKG_RESP_OKAY 2'b00
`define AKG_RESP_EXOKAY 2'b01
`define AKG_RESP_SLVERR 2'b10
`define AKG_RESP_DECERR 2'b11

// AXI burst types
`define AKG_BURST_FIXED 2'b00
`define AKG_BURST_INCR 2'b01
`define AKG_BURST_WRAP 2'b10

// Data array op kinds
`define AKG_DOP_W 3
`define AKG_DOP_READ 3'd0
`define AKG_DOP_WRITE 3'd1
`define AKG_DOP_EVICT 3'd2
`define AKG_DOP_WTHRU 3'd3
`define AKG_DOP_FWD 3'd4
`define AKG_DOP_FILL 3'd5
`define AKG_DOP_RESP 3'd6
`define AKG_DOP_RETIRE 3'd7

// Error log classes
`define AKG_ERR_W 4
`define AKG_ERR_NONE 4'd0
`define AKG_ERR_MALFORMED 4'd1
`define AKG_ERR_FILL 4'd2
`define AKG_ERR_WBACK 4'd3
`define AKG_ERR_WTHRU 4'd4
`define AKG_ERR_DATA_CE 4'd5
`define AKG_ERR_DATA_UE 4'd6
`define AKG_ERR_TAG_CE 4'd7
`define AKG_ERR_TAG_UE 4'd8
`define AKG_ERR_STATE 4'd9
`define AKG_ERR_FLT_OVF 4'd10
`define AKG_ERR_RDB_UE 4'd11
`define AKG_ERR_WDB_UE 4'd12
`define AKG_ERR_WBUF_UE 4'd13
`define AKG_ERR_MLB_UE 4'd14
`define AKG_ERR_BUF_CE 4'd15

// Counter events
`define AKG_EVT_W 2
`define AKG_EVT_HIT 2'd0
`define AKG_EVT_MISS 2'd1
`define AKG_EVT_EVICT 2'd2
`define AKG_EVT_WBACK 2'd3

`endif
