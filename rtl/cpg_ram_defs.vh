// RAM wrapper flop limit
`ifndef CPG_RAM_DEFS_VH
`define CPG_RAM_DEFS_VH

// Largest array, in bits, that a wrapper builds from flops once the macros are
// in use. Synthesis refuses larger flop memories, so keep the two equal.
`define CPG_RAM_FLOP_BITS 4096

// Whether a WIDTH by DEPTH array is tiled from the platform's macros
`ifdef CPG_RAM_MACROS
`define CPG_RAM_USE_MACROS(width, depth) ((width) * (depth) > `CPG_RAM_FLOP_BITS)
`else
`define CPG_RAM_USE_MACROS(width, depth) 0
`endif

`endif
