// cpg_gen register offsets and reset values
`ifndef CPG_GEN_DEFS_VH
`define CPG_GEN_DEFS_VH

// code memory registers (word offsets within 0x0700)
`define CPG_GREG_W 6
`define CPG_GREG_CODE_TARGET 6'h00
`define CPG_GREG_CODE_SELECT 6'h01
`define CPG_GREG_CODE_INDEX 6'h02
`define CPG_GREG_CODE_DATA 6'h03
`define CPG_GREG_FILL_CMD 6'h04
`define CPG_GREG_FILL_STATUS 6'h05

// fill status bits
`define CPG_FILL_BUSY 0
`define CPG_FILL_DONE 1
`define CPG_FILL_REFUSED 2

// per-target registers (word offsets within a target's 64 bytes)
`define CPG_TREG_W 4
`define CPG_TREG_CODE_LEN 4'h0
`define CPG_TREG_SEC_LEN 4'h1
`define CPG_TREG_BOC 4'h2
`define CPG_TREG_BAND 4'h3
`define CPG_TREG_KAID 4'h4
`define CPG_TREG_CODE_NOM_LO 4'h5
`define CPG_TREG_CODE_NOM_HI 4'h6

// field widths of the target configuration
`define CPG_CODE_LEN_W 14
`define CPG_SEC_LEN_W 12

// reset values per band
`define CPG_L1_CODE_LEN 14'd1023
`define CPG_L5_CODE_LEN 14'd10230
`define CPG_L1_KAID 32'd178492147
`define CPG_L1_CODE_NOM 40'd54975581389
`define CPG_L5_CODE_NOM 40'd274877906944

`define CPG_L5_KAID 32'd2390242669

// code memory layout in 64-bit words
`define CPG_CODE_RAM_ADDR_W 13
`define CPG_CODE_SEC_WORD 8'd160

// C/A fill
`define CPG_CA_LEN 1023
`define CPG_CA_WORDS 16

`endif
