// cpg_bus register offsets, ring-table word and table operations
`ifndef CPG_BUS_DEFS_VH
`define CPG_BUS_DEFS_VH

// global registers (word offsets within 0x0000-0x00FF)
`define CPG_GLB_ID 6'h00
`define CPG_GLB_VERSION 6'h01
`define CPG_GLB_CONFIG 6'h02
`define CPG_GLB_SCRATCH 6'h03
`define CPG_GLB_IRQ_STATUS 6'h04
`define CPG_GLB_IRQ_ENABLE 6'h05
`define CPG_GLB_IRQ_PENDING 6'h06
`define CPG_GLB_RING_ERROR0 6'h08
`define CPG_GLB_RING_ERROR1 6'h09
`define CPG_GLB_RING_ERROR2 6'h0a
`define CPG_GLB_RING_ERROR3 6'h0b
`define CPG_GLB_RING_ERROR4 6'h0c
`define CPG_GLB_OFFSET_W 6

`define CPG_BUS_ID_VALUE 32'h43504701
`define CPG_BUS_VERSION_VALUE 32'h00010001

// ring table registers (word offsets within a ring's 32 bytes)
`define CPG_RREG_W 3
`define CPG_RREG_BASE_LO 3'd0
`define CPG_RREG_BASE_HI 3'd1
`define CPG_RREG_SIZE 3'd2
`define CPG_RREG_HEAD 3'd3
`define CPG_RREG_TAIL 3'd4
`define CPG_RREG_CTRL 3'd5
`define CPG_RREG_STATUS 3'd6

// ring-table RAM word
`define CPG_RWORD_W 90
`define CPG_RWORD_BASE 35:0
`define CPG_RWORD_SIZE 51:36
`define CPG_RWORD_HEAD 67:52
`define CPG_RWORD_TAIL 83:68
`define CPG_RWORD_ENABLE 84
`define CPG_RWORD_STOPPED 85
`define CPG_RWORD_RESP 87:86
`define CPG_RWORD_BUSY 88
// HEAD was moved while a read was in flight, so its commit keeps HEAD
`define CPG_RWORD_MOVED 89

`define CPG_RING_PTR_W 16
`define CPG_BEAT_ADDR_W 36

// read requests in flight per client, and taken requests in flight in all
`define CPG_RD_DEPTH 4
`define CPG_RD_SLOT_W 2
`define CPG_RD_TAKEN_MAX 8
`define CPG_RD_TAKEN_W 4

// table operations
`define CPG_TOP_W 3
`define CPG_TOP_REG_READ 3'd0
`define CPG_TOP_REG_WRITE 3'd1
`define CPG_TOP_RD_LOOKUP 3'd2
`define CPG_TOP_RD_COMMIT 3'd3
`define CPG_TOP_WR_LOOKUP 3'd4
`define CPG_TOP_WR_COMMIT 3'd5
`define CPG_TOP_SKIP 3'd6

// lookup outcomes
`define CPG_TRES_W 2
`define CPG_TRES_TAKEN 2'd0
`define CPG_TRES_REFUSED 2'd1
`define CPG_TRES_BUSY 2'd2

// AXI response codes
`define CPG_AXI_RESP_OKAY 2'b00
`define CPG_AXI_RESP_SLVERR 2'b10
`define CPG_AXI_RESP_DECERR 2'b11

`endif
